// BCH Chien search

module pgh_bch_chien
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  locator_t                         locator_i,
    output logic                             busy_o,
    output logic                             done_o,
    output logic        [RootCountWidth-1:0] root_count_o,
    output error_list_t                      errors_o,
    output logic                             tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned EntryWidth = $clog2(BchT + 1);
  localparam logic [ChienCycleWidth-1:0] LastCycle = ChienCycleWidth'(ChienCycles - 1);
  localparam logic [ChienWays-1:0] LastCycleMask = {
    {(ChienWays - ChienLastWays) {1'b0}}, {ChienLastWays{1'b1}}
  };

  typedef struct packed {
    logic busy;
    logic [ChienCycleWidth-1:0] cycle;
    logic stage_valid;
    logic [ChienCycleWidth-1:0] stage_cycle;
    logic stage_last;
    logic [RootCountWidth-1:0] root_count;
    logic [EntryWidth-1:0] entry_count;
    logic done;
  } control_t;

  control_t control_d;
  control_t control_q;
  locator_t terms_q;
  locator_t terms_d;
  locator_t initial_terms;
  locator_t stepped_terms;
  gf_t [ChienWays-1:0][BchT:0] weighted;
  gf_t [ChienWays-1:0] evaluation;
  logic [ChienWays-1:0] hits;
  logic [ChienWays-1:0] stage_hits_q;
  logic [ChienWays-1:0] in_range_hits;
  logic [RootCountWidth-1:0] new_roots;
  error_list_t errors_q;
  error_list_t errors_d;
  logic control_mismatch;
  logic errors_mismatch;

  // Start at bit 0, the coefficient of x^LastDegree, and advance 32 bits a cycle
  assign initial_terms[0] = locator_i[0];
  assign stepped_terms[0] = terms_q[0];
  for (genvar k = 1; k <= BchT; k++) begin : gen_term
    pgh_gf_const_mul #(
        .Exponent(GfOrder - (LastDegree * k) % GfOrder)
    ) u_initial (
        .value_i  (locator_i[k]),
        .product_o(initial_terms[k])
    );

    pgh_gf_const_mul #(
        .Exponent(ChienWays * k)
    ) u_step (
        .value_i  (terms_q[k]),
        .product_o(stepped_terms[k])
    );
  end

  assign terms_d = start_i ? initial_terms : control_q.busy ? stepped_terms : terms_q;

  // Evaluate the locator at 32 neighbouring positions
  for (genvar p = 0; p < ChienWays; p++) begin : gen_way
    assign weighted[p][0] = terms_q[0];
    for (genvar k = 1; k <= BchT; k++) begin : gen_term
      pgh_gf_const_mul #(
          .Exponent((p * k) % GfOrder)
      ) u_weight (
          .value_i  (terms_q[k]),
          .product_o(weighted[p][k])
      );
    end

    always_comb begin
      evaluation[p] = '0;
      for (int k = 0; k <= BchT; k++) begin
        evaluation[p] = evaluation[p] ^ weighted[p][k];
      end
    end

    assign hits[p] = evaluation[p] == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_q <= '0;
      stage_hits_q <= '0;
    end else begin
      terms_q <= terms_d;
      if (control_q.busy) begin
        stage_hits_q <= hits;
      end
    end
  end

  // Drop the pad positions of the last cycle and count the roots
  assign in_range_hits = control_q.stage_last ? (stage_hits_q & LastCycleMask) : stage_hits_q;

  // Add up the hits as a tree to keep the path short
  always_comb begin
    logic [RootCountWidth-1:0] partial[2*ChienWays];
    for (int p = 0; p < ChienWays; p++) begin
      partial[ChienWays+p] = RootCountWidth'(in_range_hits[p]);
    end
    for (int node = ChienWays - 1; node >= 1; node--) begin
      partial[node] = partial[2*node] + partial[2*node+1];
    end
    partial[0] = '0;
    new_roots  = partial[1];
  end

  // Step the search and keep every cycle that found a root
  always_comb begin
    control_d = control_q;
    control_d.done = 1'b0;
    errors_d = errors_q;

    if (start_i) begin
      control_d = '0;
      control_d.busy = 1'b1;
      errors_d = '0;
    end else begin
      control_d.stage_valid = control_q.busy;
      control_d.stage_cycle = control_q.cycle;
      control_d.stage_last  = control_q.busy && control_q.cycle == LastCycle;
      if (control_q.busy) begin
        control_d.cycle = control_q.cycle + 1'b1;
        if (control_q.cycle == LastCycle) begin
          control_d.busy = 1'b0;
        end
      end

      if (control_q.stage_valid) begin
        control_d.root_count = control_q.root_count + new_roots;
        if (in_range_hits != '0 && control_q.entry_count < EntryWidth'(BchT)) begin
          errors_d[control_q.entry_count] = '{
              valid: 1'b1,
              cycle: control_q.stage_cycle,
              hits: in_range_hits
          };
          control_d.entry_count = control_q.entry_count + 1'b1;
        end
        if (control_q.stage_last) begin
          control_d.done = 1'b1;
        end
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
      .mismatch_o(control_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(error_list_t))
  ) u_errors (
      .clk_i,
      .rst_ni,
      .d_i       (errors_d),
      .q_o       (errors_q),
      .mismatch_o(errors_mismatch)
  );

  assign tmr_mismatch_o = control_mismatch || errors_mismatch;

  assign busy_o = control_q.busy || control_q.stage_valid;
  assign done_o = control_q.done;
  assign root_count_o = control_q.root_count;
  assign errors_o = errors_q;

  // Search rules
  `PGH_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `PGH_ASSERT(LocatorConstantTerm, start_i |-> locator_i[0] != '0)
  `PGH_ASSERT(RootsBounded, control_q.root_count <= RootCountWidth'(BchT))

endmodule
