// Single-port RAM with SECDED

module pgh_ram_1p
  import pgh_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter bit Scrub = 1'b0,
    parameter int unsigned WidthScale = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     request_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] address_i,
    input  logic [        Width-1:0] write_data_i,
    output logic [        Width-1:0] read_data_o,
    output logic                     read_valid_o,
    output logic                     init_done_o,
    input  logic                     scrub_step_i,
    output ram_event_t               event_o,
    output logic                     tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned AddressWidth = $clog2(Depth);
  localparam int unsigned SegmentBits = (Width < SegmentWidth) ? Width : SegmentWidth;
  localparam int unsigned NumSegments = (Width + SegmentBits - 1) / SegmentBits;
  localparam int unsigned CheckWidth = $clog2(SegmentBits + $clog2(SegmentBits + 1) + 1) + 1;
  localparam int unsigned StoredWidth = Width + NumSegments * CheckWidth;

  if (Depth < 2) begin : gen_bad_depth
    $error("pgh_ram_1p: Depth must be at least 2");
  end

  if (AddressWidth > RamAddressWidth) begin : gen_bad_address
    $error("pgh_ram_1p: Depth exceeds the event address");
  end

  logic functional;
  logic functional_read;
  logic functional_write;
  logic sweep_read;
  logic [AddressWidth-1:0] sweep_read_address;
  logic sweep_write;
  logic [AddressWidth-1:0] sweep_write_address;
  logic [StoredWidth-1:0] sweep_word;
  logic read_valid;
  logic scrub_result;
  logic scrub_pass;
  logic [AddressWidth-1:0] result_address;
  logic [StoredWidth-1:0] encoded_word;
  logic array_request;
  logic array_write;
  logic [AddressWidth-1:0] array_address;
  logic [StoredWidth-1:0] array_write_word;
  logic [StoredWidth-1:0] array_read_word;
  logic [StoredWidth-1:0] decoded_word;
  logic decoded_corrected;
  logic decoded_uncorrectable;

  // Refuse requests until the array is cleared
  assign functional = request_i && init_done_o;
  assign functional_read = functional && !write_i;
  assign functional_write = functional && write_i;

  // Clear and scrub in idle cycles
  pgh_ram_sweep #(
      .Depth      (Depth),
      .StoredWidth(StoredWidth),
      .Scrub      (Scrub)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .scrub_step_i,
      .read_busy_i     (functional),
      .write_busy_i    (functional),
      .read_i          (functional_read),
      .read_address_i  (address_i),
      .write_i         (functional_write),
      .write_address_i (address_i),
      .read_word_i     (decoded_word),
      .read_corrected_i(decoded_corrected),
      .read_o          (sweep_read),
      .read_address_o  (sweep_read_address),
      .write_o         (sweep_write),
      .write_address_o (sweep_write_address),
      .write_word_o    (sweep_word),
      .read_valid_o    (read_valid),
      .scrub_result_o  (scrub_result),
      .result_address_o(result_address),
      .scrub_pass_o    (scrub_pass),
      .init_done_o,
      .tmr_mismatch_o
  );

  // Encode the write data
  pgh_ram_encoder #(
      .Width       (Width),
      .SegmentWidth(SegmentWidth)
  ) u_encoder (
      .data_i(write_data_i),
      .word_o(encoded_word)
  );

  // Share the single port
  assign array_request = functional || sweep_read || sweep_write;
  assign array_write = functional ? write_i : sweep_write;
  assign array_address = functional ? address_i : (sweep_write ? sweep_write_address :
      sweep_read_address);
  assign array_write_word = functional ? encoded_word : sweep_word;

  pgh_ram_array_1p #(
      .Width     (StoredWidth),
      .Depth     (Depth),
      .WidthScale(WidthScale)
  ) u_array (
      .clk_i,
      .rst_ni,
      .request_i   (array_request),
      .write_i     (array_write),
      .address_i   (array_address),
      .write_data_i(array_write_word),
      .read_data_o (array_read_word)
  );

  // Decode and correct the read word
  pgh_ram_decoder #(
      .Width       (Width),
      .SegmentWidth(SegmentWidth)
  ) u_decoder (
      .word_i         (array_read_word),
      .word_o         (decoded_word),
      .corrected_o    (decoded_corrected),
      .uncorrectable_o(decoded_uncorrectable)
  );

  // Report the result
  assign read_data_o = decoded_word[Width-1:0];
  assign read_valid_o = read_valid;
  assign event_o.corrected = (read_valid || scrub_result) && decoded_corrected;
  assign event_o.uncorrectable = (read_valid || scrub_result) && decoded_uncorrectable;
  assign event_o.scrub_pass = scrub_pass;
  assign event_o.address = RamAddressWidth'(result_address);

  // Port rules
  `PGH_ASSERT_KNOWN(RequestKnown, request_i)
  `PGH_ASSERT_KNOWN(ScrubStepKnown, scrub_step_i)
  `PGH_ASSERT(RequestAfterInit, request_i |-> init_done_o)
  `PGH_ASSERT(OneReadAtATime, !(read_valid && scrub_result))
  `PGH_ASSERT(SweepNotBoth, !(sweep_read && sweep_write))
  `PGH_ASSERT(OneAccessPerCycle, !(functional && (sweep_read || sweep_write)))

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(AddressRange, request_i |-> address_i <= AddressWidth'(Depth - 1))
  end

endmodule
