// Two-port RAM with SECDED

module pgh_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter bit Scrub = 1'b0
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
    input  logic                     scrub_enable_i,
    output logic                     ecc_corrected_o,
    output logic                     ecc_uncorrectable_o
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

  logic functional_read;
  logic functional_write;
  logic sweep_read;
  logic sweep_write;
  logic [AddressWidth-1:0] sweep_address;
  logic [StoredWidth-1:0] sweep_word;
  logic scrub_result;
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
  logic read_valid_q;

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
      .scrub_enable_i,
      .read_busy_i     (functional_read),
      .write_busy_i    (functional_write),
      .write_address_i (write_address_i),
      .read_word_i     (decoded_word),
      .read_corrected_i(decoded_corrected),
      .read_o          (sweep_read),
      .write_o         (sweep_write),
      .address_o       (sweep_address),
      .write_word_o    (sweep_word),
      .scrub_result_o  (scrub_result),
      .init_done_o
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
  assign array_read_address = functional_read ? read_address_i : sweep_address;
  assign array_write = functional_write || sweep_write;
  assign array_write_address = functional_write ? write_address_i : sweep_address;
  assign array_write_word = functional_write ? encoded_word : sweep_word;

  pgh_ram_array_1r1w #(
      .Width(StoredWidth),
      .Depth(Depth)
  ) u_array (
      .clk_i,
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= functional_read;
    end
  end

  assign read_data_o = decoded_word[Width-1:0];
  assign read_valid_o = read_valid_q;
  assign ecc_corrected_o = (read_valid_q || scrub_result) && decoded_corrected;
  assign ecc_uncorrectable_o = (read_valid_q || scrub_result) && decoded_uncorrectable;

  // Port rules
  `PGH_ASSERT_KNOWN(ReadRequestKnown, read_request_i)
  `PGH_ASSERT_KNOWN(WriteRequestKnown, write_request_i)
  `PGH_ASSERT(ReadAfterInit, read_request_i |-> init_done_o)
  `PGH_ASSERT(WriteAfterInit, write_request_i |-> init_done_o)
  `PGH_ASSERT(OneReadAtATime, !(read_valid_q && scrub_result))

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(ReadAddressRange, read_request_i |-> read_address_i <= AddressWidth'(Depth - 1))
    `PGH_ASSERT(WriteAddressRange, write_request_i |-> write_address_i <= AddressWidth'(Depth - 1))
  end

endmodule
