// Single-port RAM with SECDED

module pgh_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter bit Scrub = 1'b0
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
    $error("pgh_ram_1p: Depth must be at least 2");
  end

  logic functional;
  logic sweep_read;
  logic sweep_write;
  logic [AddressWidth-1:0] sweep_address;
  logic [StoredWidth-1:0] sweep_word;
  logic scrub_result;
  logic [StoredWidth-1:0] encoded_word;
  logic array_request;
  logic array_write;
  logic [AddressWidth-1:0] array_address;
  logic [StoredWidth-1:0] array_write_word;
  logic [StoredWidth-1:0] array_read_word;
  logic [StoredWidth-1:0] decoded_word;
  logic decoded_corrected;
  logic decoded_uncorrectable;
  logic read_valid_q;

  // Refuse requests until the array is cleared
  assign functional = request_i && init_done_o;

  // Clear and scrub in idle cycles
  pgh_ram_sweep #(
      .Depth      (Depth),
      .StoredWidth(StoredWidth),
      .Scrub      (Scrub)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .scrub_enable_i,
      .read_busy_i     (functional),
      .write_busy_i    (functional),
      .write_address_i (address_i),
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

  // Share the single port
  assign array_request = functional || sweep_read || sweep_write;
  assign array_write = functional ? write_i : sweep_write;
  assign array_address = functional ? address_i : sweep_address;
  assign array_write_word = functional ? encoded_word : sweep_word;

  pgh_ram_array_1p #(
      .Width(StoredWidth),
      .Depth(Depth)
  ) u_array (
      .clk_i,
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= functional && !write_i;
    end
  end

  assign read_data_o = decoded_word[Width-1:0];
  assign read_valid_o = read_valid_q;
  assign ecc_corrected_o = (read_valid_q || scrub_result) && decoded_corrected;
  assign ecc_uncorrectable_o = (read_valid_q || scrub_result) && decoded_uncorrectable;

  // Port rules
  `PGH_ASSERT_KNOWN(RequestKnown, request_i)
  `PGH_ASSERT(RequestAfterInit, request_i |-> init_done_o)
  `PGH_ASSERT(OneReadAtATime, !(read_valid_q && scrub_result))

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(AddressRange, request_i |-> address_i <= AddressWidth'(Depth - 1))
  end

endmodule
