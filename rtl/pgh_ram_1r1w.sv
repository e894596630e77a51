// Two-port RAM with SECDED

module pgh_ram_1r1w
  import pgh_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter bit Scrub = 1'b0,
    parameter bit SameWordRead = 1'b1,
    parameter int unsigned WidthScale = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     read_request_i,
    input  logic [$clog2(Depth)-1:0] read_address_i,
    output logic [        Width-1:0] read_data_o,
    output logic                     read_valid_o,
    input  logic                     write_request_i,
    input  logic [$clog2(Depth)-1:0] write_address_i,
    input  logic [        Width-1:0] write_data_i,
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
    $error("pgh_ram_1r1w: Depth must be at least 2");
  end

  if (AddressWidth > RamAddressWidth) begin : gen_bad_address
    $error("pgh_ram_1r1w: Depth exceeds the event address");
  end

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
  logic array_read;
  logic [AddressWidth-1:0] array_read_address;
  logic [StoredWidth-1:0] array_read_word;
  logic array_write;
  logic [AddressWidth-1:0] array_write_address;
  logic [StoredWidth-1:0] array_write_word;
  logic [StoredWidth-1:0] decoded_word;
  logic decoded_corrected;
  logic decoded_uncorrectable;

  // Refuse requests until the array is cleared
  assign functional_read  = read_request_i && init_done_o;
  assign functional_write = write_request_i && init_done_o;

  // Clear and scrub on whichever port is idle
  pgh_ram_sweep #(
      .Depth      (Depth),
      .StoredWidth(StoredWidth),
      .Scrub      (Scrub)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .scrub_step_i,
      .read_busy_i     (functional_read),
      .write_busy_i    (functional_write),
      .read_i          (functional_read),
      .read_address_i  (read_address_i),
      .write_i         (functional_write),
      .write_address_i (write_address_i),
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

  // Merge functional and sweep accesses
  assign array_read = functional_read || sweep_read;
  assign array_read_address = functional_read ? read_address_i : sweep_read_address;
  assign array_write = functional_write || sweep_write;
  assign array_write_address = functional_write ? write_address_i : sweep_write_address;
  assign array_write_word = functional_write ? encoded_word : sweep_word;

  // Keep the write hold of the macros while the scrubber may read the word being written
  pgh_ram_array_1r1w #(
      .Width       (StoredWidth),
      .Depth       (Depth),
      .SameWordRead(SameWordRead || Scrub),
      .WidthScale  (WidthScale)
  ) u_array (
      .clk_i,
      .rst_ni,
      .read_request_i (array_read),
      .read_address_i (array_read_address),
      .read_data_o    (array_read_word),
      .write_request_i(array_write),
      .write_address_i(array_write_address),
      .write_data_i   (array_write_word)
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
  `PGH_ASSERT_KNOWN(ReadRequestKnown, read_request_i)
  `PGH_ASSERT_KNOWN(WriteRequestKnown, write_request_i)
  `PGH_ASSERT_KNOWN(ScrubStepKnown, scrub_step_i)
  `PGH_ASSERT(ReadAfterInit, read_request_i |-> init_done_o)
  `PGH_ASSERT(WriteAfterInit, write_request_i |-> init_done_o)
  `PGH_ASSERT(OneReadAtATime, !(read_valid && scrub_result))
  `PGH_ASSERT(OneReadPerCycle, !(functional_read && sweep_read))
  `PGH_ASSERT(OneWritePerCycle, !(functional_write && sweep_write))

  if (!SameWordRead) begin : gen_no_same_word_read
    `PGH_ASSERT(NoSameWordRead,
                !(array_read && array_write && array_read_address == array_write_address))
  end

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(ReadAddressRange, read_request_i |-> read_address_i <= AddressWidth'(Depth - 1))
    `PGH_ASSERT(WriteAddressRange, write_request_i |-> write_address_i <= AddressWidth'(Depth - 1))
  end

endmodule
