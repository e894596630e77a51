// Pipelined circulant rotator

module pgh_ldpc_shifter
  import pgh_pkg::*;
#(
    parameter int unsigned Lanes = Circulant,
    parameter int unsigned ElementWidth = AppWidth,
    parameter bit Left = 1'b0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic [ShiftWidth-1:0]                   shift_i,
    input  logic [     Lanes-1:0][ElementWidth-1:0] data_i,
    output logic [     Lanes-1:0][ElementWidth-1:0] data_o
);

  `include "pgh_assert.svh"

  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned FirstSteps = (LaneBits + 1) / 2;

  typedef logic [Lanes-1:0][ElementWidth-1:0] lanes_t;

  if (Lanes < 2 || Lanes != 2 ** LaneBits || LaneBits > ShiftWidth) begin : gen_bad_lanes
    $error("pgh_ldpc_shifter: Lanes must be a power of two between 2 and Circulant");
  end

  lanes_t first_value;
  lanes_t middle_q;
  lanes_t second_value;
  lanes_t data_q;
  logic [LaneBits-1:0] shift_q;

  // Rotate by 2**step when enabled, a right rotation moving lane i + d to lane i
  function automatic lanes_t rotate(input lanes_t value, input int unsigned step,
                                    input logic enable);
    lanes_t result;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (Left) begin
        result[lane] = value[(lane+Lanes-(1<<step))%Lanes];
      end else begin
        result[lane] = value[(lane+(1<<step))%Lanes];
      end
    end
    return enable ? result : value;
  endfunction

  // Apply the low steps
  always_comb begin
    first_value = data_i;
    for (int unsigned step = 0; step < FirstSteps; step++) begin
      first_value = rotate(first_value, step, shift_i[step]);
    end
  end

  always_ff @(posedge clk_i) begin
    middle_q <= first_value;
    shift_q  <= shift_i[LaneBits-1:0];
  end

  // Apply the high steps
  always_comb begin
    second_value = middle_q;
    for (int unsigned step = FirstSteps; step < LaneBits; step++) begin
      second_value = rotate(second_value, step, shift_q[step]);
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= second_value;
  end

  assign data_o = data_q;

  `PGH_ASSERT_KNOWN(ShiftKnown, valid_i ? shift_i : '0)

endmodule
