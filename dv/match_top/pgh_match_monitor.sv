// Matcher decision slot monitor

module pgh_match_monitor
  import pgh_pkg::*;
#(
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Engines = NumEngines,
    parameter int unsigned ValueWidth = DeficitWidth + 1,
    localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned EngineIndexWidth = (Engines > 1) ? $clog2(Engines) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [ChannelIndexWidth-1:0] start_index_i,
    input logic [Channels-1:0][Engines-1:0] request_i,
    input logic signed [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_i,
    input logic done_i,
    input logic [Channels-1:0] accept_valid_i,
    input logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine_i
);

  int slot_file;
  string slot_path;
  longint cycle_q;
  int slots_q;
  logic pending_q;
  logic [ChannelIndexWidth-1:0] start_index_q;
  logic [Channels-1:0][Engines-1:0] request_q;
  logic signed [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_q;

  // Open the slot file named on the command line
  initial begin
    if (!$value$plusargs("match_slots=%s", slot_path)) $fatal(1, "%m: missing +match_slots=<file>");
    slot_file = $fopen(slot_path, "w");
    if (slot_file == 0) $fatal(1, "%m: cannot open %s", slot_path);
    $fwrite(slot_file, "# monitor %m\n");
    $fflush(slot_file);
    $display("%m: writing decision slots to %s", slot_path);
  end

  // Write one decision slot
  task automatic write_slot();
    string line;
    logic signed [ValueWidth-1:0] element;
    line = $sformatf("slot %0d %0d %0d %08h", slots_q, cycle_q, start_index_q, 32'(request_q));
    for (int i = 0; i < Channels; i++) begin
      line = {line, $sformatf(" %0d", accept_valid_i[i] ? int'(accept_engine_i[i]) : -1)};
    end
    for (int i = 0; i < Channels; i++) begin
      for (int j = 0; j < Engines; j++) begin
        // Copy each value out first because Verilator misprints $signed of a wide slice
        element = value_q[i][j];
        line = {line, $sformatf(" %0d", element)};
      end
    end
    $fwrite(slot_file, "%s\n", line);
    $fflush(slot_file);
  endtask

  // Capture the inputs at start and the accepts at done
  // Slot and cycle numbers count from the latest reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      start_index_q <= '0;
      request_q <= '0;
      value_q <= '0;
      cycle_q <= 0;
      slots_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (done_i && pending_q) begin
        write_slot();
        slots_q <= slots_q + 1;
      end
      if (start_i) begin
        if (pending_q && !done_i) begin
          $fwrite(slot_file, "error start at cycle %0d while slot %0d is open\n", cycle_q, slots_q);
          $fflush(slot_file);
        end
        start_index_q <= start_index_i;
        request_q <= request_i;
        value_q <= value_i;
      end
      pending_q <= start_i || (pending_q && !done_i);
    end
  end

  // Close the file at the end of the run
  final begin
    if (pending_q) $fwrite(slot_file, "# slot %0d still open at the end of the run\n", slots_q);
    $fclose(slot_file);
  end

endmodule

bind pgh_match_core pgh_match_monitor #(
    .Channels  (Channels),
    .Engines   (Engines),
    .ValueWidth(ValueWidth)
) u_match_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .start_index_i(start_index_i),
    .request_i(request_i),
    .value_i(value_i),
    .done_i(done_o),
    .accept_valid_i(accept_valid_o),
    .accept_engine_i(accept_engine_o)
);
