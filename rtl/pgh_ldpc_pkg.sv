// LDPC engine definitions

package pgh_ldpc_pkg;

  import pgh_pkg::*;

  // Engine geometry
  localparam int unsigned Slots = 2;
  localparam int unsigned BankDepth = NumColumns / Slots;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned HardDepth = InfoColumns / Slots;
  localparam int unsigned MaxLayerWords = 32;
  localparam int unsigned WordIndexWidth = $clog2(MaxLayerWords);
  localparam int unsigned EdgeWidth = WordIndexWidth + 1;
  localparam int unsigned LayerWidth = $clog2(NumLayers);
  localparam int unsigned MagnitudeWidth = MessageWidth - 1;
  localparam int unsigned CleanWidth = $clog2(CleanLayersToStop + 1);
  localparam int unsigned TablePrefetch = 4;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QueueAddrWidth = $clog2(QueueDepth);
  localparam int unsigned ResultDepth = 2;
  localparam int unsigned UnloadColumns = 2;
  localparam int unsigned SummaryParts = 8;
  localparam int unsigned SummaryPartWidth = $clog2(SummaryParts);

  // SECDED segments of 72 bits, so that a queue entry fits 73 two-port macro columns
  localparam int unsigned WideSegmentWidth = 72;

  typedef logic [MagnitudeWidth-1:0] magnitude_t;
  typedef logic [EdgeWidth-1:0] edge_t;

  localparam magnitude_t MagnitudeMax = '1;
  localparam message_t MessageMax = message_t'(2 ** (MessageWidth - 1) - 1);
  localparam app_t AppMax = app_t'(2 ** (AppWidth - 1) - 1);

  // Check-node summary of one check row
  typedef struct packed {
    logic sign;
    edge_t index;
    magnitude_t min2;
    magnitude_t min1;
  } check_summary_t;

  // Control carried with one table word through the read side
  typedef struct packed {
    logic [Slots-1:0] slot_valid;
    column_t [Slots-1:0] column;
    logic [Slots-1:0][ShiftWidth-1:0] shift;
    logic [Slots-1:0] first_visit;
    logic layer_end;
    logic [WordIndexWidth-1:0] word_index;
    logic [LayerWidth-1:0] layer;
    logic [TableAddrWidth-1:0] address;
    logic first_pass;
  } word_control_t;

  // Control carried with one table word through the write side
  typedef struct packed {
    logic [Slots-1:0] slot_valid;
    column_t [Slots-1:0] column;
    logic [Slots-1:0][ShiftWidth-1:0] shift;
    logic [WordIndexWidth-1:0] word_index;
  } write_control_t;

  // Saturate a wide signed value to a message
  function automatic message_t saturate_message(input logic signed [AppWidth:0] value);
    if (value > (AppWidth + 1)'(MessageMax)) begin
      return MessageMax;
    end
    if (value < -(AppWidth + 1)'(MessageMax)) begin
      return -MessageMax;
    end
    return message_t'(value);
  endfunction

  // Saturate a wide signed value to an APP
  function automatic app_t saturate_app(input logic signed [AppWidth:0] value);
    if (value > (AppWidth + 1)'(AppMax)) begin
      return AppMax;
    end
    if (value < -(AppWidth + 1)'(AppMax)) begin
      return -AppMax;
    end
    return app_t'(value);
  endfunction

  // Rebuild a check message from its summary
  function automatic message_t check_message(input check_summary_t summary, input edge_t edge_id,
                                             input logic edge_sign);
    magnitude_t magnitude;
    magnitude_t offset_magnitude;
    magnitude = (edge_id == summary.index) ? summary.min2 : summary.min1;
    offset_magnitude = (magnitude > magnitude_t'(MinSumOffset)) ?
        magnitude - magnitude_t'(MinSumOffset) : '0;
    return (summary.sign ^ edge_sign) ? -message_t'({1'b0, offset_magnitude}) :
        message_t'({1'b0, offset_magnitude});
  endfunction

endpackage
