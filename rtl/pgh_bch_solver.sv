// BCH error locator solver

module pgh_bch_solver
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  odd_syndromes_t                   syndromes_i,
    output logic                             busy_o,
    output logic                             done_o,
    output locator_t                         locator_o,
    output logic           [DegreeWidth-1:0] degree_o,
    output logic                             tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned IterationStepWidth = $clog2(BchT);
  localparam logic [IterationStepWidth-1:0] LastStep = IterationStepWidth'(BchT - 1);

  typedef struct packed {
    logic busy;
    logic update;
    logic [IterationStepWidth-1:0] step;
    logic [DegreeWidth-1:0] degree;
    logic done;
  } control_t;

  control_t control_d;
  control_t control_q;
  syndromes_t syndromes_q;
  syndromes_t syndromes_d;
  locator_t locator_q;
  locator_t locator_d;
  locator_t previous_q;
  locator_t previous_d;
  gf_t gamma_q;
  gf_t gamma_d;
  gf_t discrepancy_q;
  gf_t discrepancy_d;
  locator_t window;
  locator_t scale_operand;
  locator_t scaled_locator;
  locator_t scaled_previous;
  logic lengthen;

  // Fill in the even syndromes by squaring
  always_comb begin
    for (int j = 1; j <= NumSyndromes; j++) begin
      if (j % 2 == 1) begin
        syndromes_d[j-1] = syndromes_i[j/2];
      end else begin
        syndromes_d[j-1] = gf_square(syndromes_d[j/2-1]);
      end
    end
  end

  // Pick S(2k+1-i) for every locator coefficient i
  always_comb begin
    for (int i = 0; i <= BchT; i++) begin
      window[i] = '0;
      for (int k = 0; k < BchT; k++) begin
        if (control_q.step == IterationStepWidth'(k) && 2 * k - i >= 0) begin
          window[i] = syndromes_q[2*k-i];
        end
      end
    end
  end

  // Share one multiplier row between the discrepancy and the update
  for (genvar i = 0; i <= BchT; i++) begin : gen_coefficient
    assign scale_operand[i] = control_q.update ? gamma_q : window[i];

    pgh_gf_mul u_scale_locator (
        .a_i      (locator_q[i]),
        .b_i      (scale_operand[i]),
        .product_o(scaled_locator[i])
    );

    pgh_gf_mul u_scale_previous (
        .a_i      (discrepancy_q),
        .b_i      (previous_q[i]),
        .product_o(scaled_previous[i])
    );
  end

  assign lengthen = discrepancy_q != '0 && control_q.degree <= DegreeWidth'(control_q.step);

  // Run two cycles per iteration, discrepancy then update. Only nine coefficients are kept,
  // which is exact while the degree stays at 8 or less, and a degree above 8 fails anyway.
  always_comb begin
    control_d = control_q;
    control_d.done = 1'b0;
    locator_d = locator_q;
    previous_d = previous_q;
    gamma_d = gamma_q;
    discrepancy_d = discrepancy_q;

    if (start_i) begin
      control_d = '{busy: 1'b1, update: 1'b0, step: '0, degree: '0, done: 1'b0};
      locator_d = locator_t'(1);
      previous_d = '0;
      previous_d[1] = gf_t'(1);
      gamma_d = gf_t'(1);
    end else if (control_q.busy && !control_q.update) begin
      discrepancy_d = '0;
      for (int i = 0; i <= BchT; i++) begin
        discrepancy_d = discrepancy_d ^ scaled_locator[i];
      end
      control_d.update = 1'b1;
    end else if (control_q.busy) begin
      for (int i = 0; i <= BchT; i++) begin
        locator_d[i] = scaled_locator[i] ^ scaled_previous[i];
      end
      previous_d = '0;
      for (int i = 2; i <= BchT; i++) begin
        previous_d[i] = lengthen ? locator_q[i-2] : previous_q[i-2];
      end
      if (lengthen) begin
        gamma_d = discrepancy_q;
        control_d.degree = DegreeWidth'(2 * control_q.step + 1) - control_q.degree;
      end
      control_d.update = 1'b0;
      control_d.step   = control_q.step + 1'b1;
      if (control_q.step == LastStep) begin
        control_d.busy = 1'b0;
        control_d.done = 1'b1;
      end
    end
  end

  pgh_tmr_reg #(
      .Width($bits(control_t))
  ) u_control (
      .clk_i,
      .rst_ni,
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(tmr_mismatch_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndromes_q   <= '0;
      locator_q     <= '0;
      previous_q    <= '0;
      gamma_q       <= '0;
      discrepancy_q <= '0;
    end else begin
      if (start_i) begin
        syndromes_q <= syndromes_d;
      end
      locator_q     <= locator_d;
      previous_q    <= previous_d;
      gamma_q       <= gamma_d;
      discrepancy_q <= discrepancy_d;
    end
  end

  assign busy_o = control_q.busy;
  assign done_o = control_q.done;
  assign locator_o = locator_q;
  assign degree_o = control_q.degree;

  // Start only when idle
  `PGH_ASSERT(StartWhenIdle, start_i |-> !control_q.busy)
  `PGH_ASSERT(GammaNonzero, control_q.busy |-> gamma_q != '0)

endmodule
