// Word SECDED encoder

module pgh_ram_encoder #(
    parameter int unsigned Width = 64,
    parameter int unsigned SegmentWidth = 64,
    localparam int unsigned SegmentBits = (Width < SegmentWidth) ? Width : SegmentWidth,
    localparam int unsigned NumSegments = (Width + SegmentBits - 1) / SegmentBits,
    localparam int unsigned CheckWidth = $clog2(SegmentBits + $clog2(SegmentBits + 1) + 1) + 1,
    localparam int unsigned StoredWidth = Width + NumSegments * CheckWidth
) (
    input  logic [      Width-1:0] data_i,
    output logic [StoredWidth-1:0] word_o
);

  logic [NumSegments*SegmentBits-1:0] padded_data;

  // Pad the last segment with zeros
  assign padded_data = (NumSegments * SegmentBits)'(data_i);

  // Encode every segment
  for (genvar s = 0; s < NumSegments; s++) begin : gen_segment
    pgh_secded_enc #(
        .DataWidth (SegmentBits),
        .CheckWidth(CheckWidth)
    ) u_encoder (
        .data_i (padded_data[s*SegmentBits+:SegmentBits]),
        .check_o(word_o[Width+s*CheckWidth+:CheckWidth])
    );
  end

  assign word_o[Width-1:0] = data_i;

endmodule
