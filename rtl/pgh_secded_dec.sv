// SECDED decoder

module pgh_secded_dec #(
    parameter int unsigned DataWidth  = 64,
    parameter int unsigned CheckWidth = $clog2(DataWidth + $clog2(DataWidth + 1) + 1) + 1
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] check_o,
    output logic                  corrected_o,
    output logic                  uncorrectable_o
);

  localparam int unsigned HammingWidth = CheckWidth - 1;
  localparam int unsigned LastPosition = DataWidth + HammingWidth;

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
    $error("pgh_secded_dec: CheckWidth %0d does not fit DataWidth %0d", CheckWidth, DataWidth);
  end

  // Compute the syndrome
  logic [HammingWidth-1:0] syndrome;
  logic parity_error;
  logic single_error;

  for (genvar j = 0; j < HammingWidth; j++) begin : gen_syndrome
    localparam logic [DataWidth-1:0] Mask = check_mask(j);
    assign syndrome[j] = check_i[j] ^ ^(data_i & Mask);
  end

  assign parity_error = ^{data_i, check_i};

  // A syndrome past the last position can only come from three or more flips
  if (LastPosition + 1 < 2 ** HammingWidth) begin : gen_shortened
    assign single_error = parity_error && (syndrome <= HammingWidth'(LastPosition));
  end else begin : gen_perfect
    assign single_error = parity_error;
  end

  assign corrected_o = single_error;
  assign uncorrectable_o = parity_error ? !single_error : (syndrome != '0);

  // Flip the bit the syndrome points at
  for (genvar i = 0; i < DataWidth; i++) begin : gen_data
    localparam logic [HammingWidth-1:0] Position = HammingWidth'(data_position(i));
    assign data_o[i] = data_i[i] ^ (single_error && syndrome == Position);
  end

  for (genvar j = 0; j < HammingWidth; j++) begin : gen_check
    localparam logic [HammingWidth-1:0] Position = HammingWidth'(1 << j);
    assign check_o[j] = check_i[j] ^ (single_error && syndrome == Position);
  end

  assign check_o[HammingWidth] = check_i[HammingWidth] ^ (single_error && syndrome == '0);

endmodule
