// Word SECDED decoder

module pgh_ram_decoder #(
    parameter int unsigned Width = 64,
    parameter int unsigned SegmentWidth = 64,
    localparam int unsigned SegmentBits = (Width < SegmentWidth) ? Width : SegmentWidth,
    localparam int unsigned NumSegments = (Width + SegmentBits - 1) / SegmentBits,
    localparam int unsigned CheckWidth = $clog2(SegmentBits + $clog2(SegmentBits + 1) + 1) + 1,
    localparam int unsigned StoredWidth = Width + NumSegments * CheckWidth
) (
    input  logic [StoredWidth-1:0] word_i,
    output logic [StoredWidth-1:0] word_o,
    output logic                   corrected_o,
    output logic                   uncorrectable_o
);

  localparam int unsigned PaddedWidth = NumSegments * SegmentBits;

  logic [PaddedWidth-1:0] padded_data;
  logic [PaddedWidth-1:0] corrected_data;
  logic [NumSegments-1:0] segment_corrected;
  logic [NumSegments-1:0] segment_uncorrectable;

  // Pad the last segment with zeros
  assign padded_data = PaddedWidth'(word_i[Width-1:0]);

  // Decode every segment
  for (genvar s = 0; s < NumSegments; s++) begin : gen_segment
    pgh_secded_dec #(
        .DataWidth (SegmentBits),
        .CheckWidth(CheckWidth)
    ) u_decoder (
        .data_i         (padded_data[s*SegmentBits+:SegmentBits]),
        .check_i        (word_i[Width+s*CheckWidth+:CheckWidth]),
        .data_o         (corrected_data[s*SegmentBits+:SegmentBits]),
        .check_o        (word_o[Width+s*CheckWidth+:CheckWidth]),
        .corrected_o    (segment_corrected[s]),
        .uncorrectable_o(segment_uncorrectable[s])
    );
  end

  assign word_o[Width-1:0] = corrected_data[Width-1:0];
  assign corrected_o = |segment_corrected && !(|segment_uncorrectable);
  assign uncorrectable_o = |segment_uncorrectable;

  // Drop the pad bits
  if (PaddedWidth > Width) begin : gen_pad
    logic unused_pad;
    assign unused_pad = ^corrected_data[PaddedWidth-1:Width];
  end

endmodule
