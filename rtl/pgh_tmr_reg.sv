// Triplicated register

(* keep_hierarchy *)
module pgh_tmr_reg #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             mismatch_o
);

  `include "pgh_assert.svh"

  (* keep *)logic [Width-1:0] copy_a_q;
  (* keep *)logic [Width-1:0] copy_b_q;
  (* keep *)logic [Width-1:0] copy_c_q;

  // Rewrite every copy every cycle so that an upset lasts one cycle at most.
  // The keep on each block stops Yosys from merging the three equal flops.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_a_q <= ResetValue;
    end else begin
      copy_a_q <= d_i;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_b_q <= ResetValue;
    end else begin
      copy_b_q <= d_i;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_c_q <= ResetValue;
    end else begin
      copy_c_q <= d_i;
    end
  end

  // Vote bit by bit
  assign q_o = (copy_a_q & copy_b_q) | (copy_a_q & copy_c_q) | (copy_b_q & copy_c_q);
  assign mismatch_o = |((copy_a_q ^ q_o) | (copy_b_q ^ q_o) | (copy_c_q ^ q_o));

  `PGH_ASSERT_KNOWN(VoteKnown, q_o)

endmodule
