// SECDED encoder

module pgh_secded_enc #(
    parameter int unsigned DataWidth  = 64,
    parameter int unsigned CheckWidth = $clog2(DataWidth + $clog2(DataWidth + 1) + 1) + 1
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  localparam int unsigned HammingWidth = CheckWidth - 1;

  // Data bit index to Hamming position, skipping the powers of two
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned j = 0; (32'd1 << j) <= position; j++) begin
      position++;
    end
    return position;
  endfunction

  function automatic logic [DataWidth-1:0] check_mask(input int unsigned check);
    logic [DataWidth-1:0] mask;
    int unsigned position;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      position = data_position(i);
      mask[i]  = ((position >> check) & 1) != 0;
    end
    return mask;
  endfunction

  // Check the parameters
  if (DataWidth == 0 || (1 << HammingWidth) < DataWidth + HammingWidth + 1 ||
      (1 << (HammingWidth - 1)) >= DataWidth + HammingWidth) begin : gen_bad_width
    $error("pgh_secded_enc: CheckWidth %0d does not fit DataWidth %0d", CheckWidth, DataWidth);
  end

  // Compute the Hamming checks
  logic [HammingWidth-1:0] hamming;

  for (genvar j = 0; j < HammingWidth; j++) begin : gen_check
    localparam logic [DataWidth-1:0] Mask = check_mask(j);
    assign hamming[j] = ^(data_i & Mask);
  end

  // Add overall parity so that every codeword has even weight
  assign check_o = {^{data_i, hamming}, hamming};

endmodule
