// Engine to BCH decoder arbiter

module pgh_bch_arb
  import pgh_pkg::*;
#(
    parameter int unsigned Engines  = NumEngines,
    parameter int unsigned Decoders = NumBch
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Engine unload streams
    input  logic           [ Engines-1:0]                  engine_valid_i,
    output logic           [ Engines-1:0]                  engine_ready_o,
    input  unload_header_t [ Engines-1:0]                  engine_header_i,
    input  logic           [ Engines-1:0]                  engine_first_i,
    input  logic           [ Engines-1:0]                  engine_last_i,
    input  logic           [ Engines-1:0][UnloadWidth-1:0] engine_data_i,
    input  logic           [ Engines-1:0]                  engine_error_i,
    // Decoder input streams
    output logic           [Decoders-1:0]                  bch_valid_o,
    input  logic           [Decoders-1:0]                  bch_ready_i,
    output unload_header_t [Decoders-1:0]                  bch_header_o,
    output logic           [Decoders-1:0]                  bch_first_o,
    output logic           [Decoders-1:0]                  bch_last_o,
    output logic           [Decoders-1:0][UnloadWidth-1:0] bch_data_o,
    output logic           [Decoders-1:0]                  bch_error_o,
    output logic                                           tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned OwnerWidth = (Engines > 1) ? $clog2(Engines) : 1;
  localparam int unsigned DecoderWidth = (Decoders > 1) ? $clog2(Decoders) : 1;

  typedef logic [OwnerWidth-1:0] owner_t;

  typedef struct packed {
    logic [Decoders-1:0] busy;
    owner_t [Decoders-1:0] owner;
    owner_t pointer;
  } control_t;

  control_t control_d;
  control_t control_q;
  logic [Engines-1:0] assigned;
  logic [Engines-1:0] requesting;
  logic [Decoders-1:0] transfer;
  logic grant_found;
  owner_t grant_engine;
  logic decoder_found;
  logic [DecoderWidth-1:0] grant_decoder;

  // Engines already bound to a decoder
  always_comb begin
    assigned = '0;
    for (int d = 0; d < Decoders; d++) begin
      if (control_q.busy[d]) begin
        assigned[control_q.owner[d]] = 1'b1;
      end
    end
  end

  assign requesting = engine_valid_i & engine_first_i & ~assigned;

  // Pick the next requesting engine after the last one granted
  always_comb begin
    grant_found  = 1'b0;
    grant_engine = '0;
    for (int offset = Engines - 1; offset >= 0; offset--) begin
      if (requesting[(int'(control_q.pointer)+offset)%Engines]) begin
        grant_found  = 1'b1;
        grant_engine = owner_t'((int'(control_q.pointer) + offset) % Engines);
      end
    end
  end

  // Pick a free decoder that can take a sector now
  always_comb begin
    decoder_found = 1'b0;
    grant_decoder = '0;
    for (int d = Decoders - 1; d >= 0; d--) begin
      if (!control_q.busy[d] && bch_ready_i[d]) begin
        decoder_found = 1'b1;
        grant_decoder = DecoderWidth'(d);
      end
    end
  end

  // Connect each busy decoder to its engine
  always_comb begin
    engine_ready_o = '0;
    for (int d = 0; d < Decoders; d++) begin
      bch_valid_o[d] = control_q.busy[d] && engine_valid_i[control_q.owner[d]];
      bch_header_o[d] = engine_header_i[control_q.owner[d]];
      bch_first_o[d] = engine_first_i[control_q.owner[d]];
      bch_last_o[d] = engine_last_i[control_q.owner[d]];
      bch_data_o[d] = engine_data_i[control_q.owner[d]];
      bch_error_o[d] = engine_error_i[control_q.owner[d]];
      transfer[d] = bch_valid_o[d] && bch_ready_i[d];
      if (control_q.busy[d] && bch_ready_i[d]) begin
        engine_ready_o[control_q.owner[d]] = 1'b1;
      end
    end
  end

  // Bind and release whole codewords
  always_comb begin
    control_d = control_q;
    for (int d = 0; d < Decoders; d++) begin
      if (transfer[d] && bch_last_o[d]) begin
        control_d.busy[d] = 1'b0;
      end
    end
    if (grant_found && decoder_found) begin
      control_d.busy[grant_decoder] = 1'b1;
      control_d.owner[grant_decoder] = grant_engine;
      control_d.pointer = (int'(grant_engine) == Engines - 1) ? '0 : grant_engine + 1'b1;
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

`ifndef SYNTHESIS
  logic [Decoders-1:0] started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int d = 0; d < Decoders; d++) begin
        if (transfer[d]) begin
          started_q[d] <= !bch_last_o[d];
        end
      end
    end
  end

  for (genvar d = 0; d < Decoders; d++) begin : gen_decoder_checks
    `PGH_ASSERT_KNOWN(ReadyKnown, bch_ready_i[d])
    `PGH_ASSERT_STABLE(DecoderStable, bch_valid_o[d], bch_ready_i[d], {
                       bch_header_o[d], bch_first_o[d], bch_last_o[d], bch_data_o[d],
                       bch_error_o[d]})
    `PGH_ASSERT(FirstStartsCodeword, transfer[d] |-> bch_first_o[d] == !started_q[d])
    `PGH_ASSERT(OwnerHeldThroughCodeword,
                started_q[d] |-> control_q.busy[d] && $stable(control_q.owner[d]))
    for (genvar other = d + 1; other < Decoders; other++) begin : gen_pair
      `PGH_ASSERT(OwnersDistinct,
                  control_q.busy[d] && control_q.busy[other] |->
                                  control_q.owner[d] != control_q.owner[other])
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : gen_engine_checks
    `PGH_ASSERT_KNOWN(ValidKnown, engine_valid_i[e])
    `PGH_ASSERT_STABLE(EngineStable, engine_valid_i[e], engine_ready_o[e], {
                       engine_header_i[e], engine_first_i[e], engine_last_i[e], engine_data_i[e],
                       engine_error_i[e]})
    `PGH_ASSERT(ReadyOnlyWhenBound, engine_ready_o[e] |-> assigned[e])
    `PGH_ASSERT(UnboundStartsCodeword, engine_valid_i[e] && !assigned[e] |-> engine_first_i[e])
  end
`endif

endmodule
