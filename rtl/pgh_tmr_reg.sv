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

  logic [Width-1:0] copy_a_q;
  logic [Width-1:0] copy_b_q;
  logic [Width-1:0] copy_c_q;

  // Hold each copy in its own kept module, because Yosys merges equal flops of one module
  // (opt_dff -sat, abc -dff) in spite of keep attributes. This relies on a front end that keeps
  // the hierarchy (read_slang --keep-hierarchy, as the layout flow reads).
  (* keep *)
  pgh_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_a (
      .clk_i,
      .rst_ni,
      .d_i,
      .q_o(copy_a_q)
  );

  (* keep *)
  pgh_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_b (
      .clk_i,
      .rst_ni,
      .d_i,
      .q_o(copy_b_q)
  );

  (* keep *)
  pgh_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_c (
      .clk_i,
      .rst_ni,
      .d_i,
      .q_o(copy_c_q)
  );

  // Vote bit by bit
  assign q_o = (copy_a_q & copy_b_q) | (copy_a_q & copy_c_q) | (copy_b_q & copy_c_q);
  assign mismatch_o = |((copy_a_q ^ q_o) | (copy_b_q ^ q_o) | (copy_c_q ^ q_o));

  `PGH_ASSERT_KNOWN(VoteKnown, q_o)

endmodule
