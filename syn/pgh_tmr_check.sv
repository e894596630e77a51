// TMR preservation check top

module pgh_tmr_check (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [4:0] d_i,
    output logic [4:0] first_q_o,
    output logic [4:0] second_q_o,
    output logic       mismatch_o
);

  logic first_mismatch;
  logic second_mismatch;

  // Feed two instances the same input so that nothing but the attributes keeps them apart
  pgh_tmr_reg #(
      .Width(5)
  ) u_first (
      .clk_i,
      .rst_ni,
      .d_i,
      .q_o       (first_q_o),
      .mismatch_o(first_mismatch)
  );

  pgh_tmr_reg #(
      .Width(5)
  ) u_second (
      .clk_i,
      .rst_ni,
      .d_i,
      .q_o       (second_q_o),
      .mismatch_o(second_mismatch)
  );

  assign mismatch_o = first_mismatch || second_mismatch;

endmodule
