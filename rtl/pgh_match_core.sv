// Grant passing matcher core

module pgh_match_core
  import pgh_pkg::*;
#(
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Engines = NumEngines,
    parameter int unsigned ValueWidth = DeficitWidth + 1,
    localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned EngineIndexWidth = (Engines > 1) ? $clog2(Engines) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [ChannelIndexWidth-1:0] start_index_i,
    input logic [Channels-1:0][Engines-1:0] request_i,
    input logic signed [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_i,
    output logic done_o,
    output logic [Channels-1:0] accept_valid_o,
    output logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine_o,
    output logic tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned PassStepWidth = $clog2(PassSteps + 1);
  localparam int unsigned Spacing = Channels / Engines;
  localparam int unsigned ChannelRankWidth = ChannelIndexWidth;
  localparam int unsigned EngineRankWidth = EngineIndexWidth;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;
  typedef logic [EngineIndexWidth-1:0] engine_index_t;
  typedef logic [PassStepWidth-1:0] pass_step_t;

  typedef struct packed {
    logic busy;
    pass_step_t step;
    logic [Engines-1:0] granted;
    channel_index_t [Engines-1:0] holder;
    logic [Engines-1:0] sender_valid;
    channel_index_t [Engines-1:0] sender;
    pass_step_t [Engines-1:0] received;
  } core_state_t;

  core_state_t state_d;
  core_state_t state_q;

  // Wrap an index sum back into range
  // Every caller adds two indices below Channels, so one subtraction is enough.
  function automatic channel_index_t channel_wrap(input int unsigned sum);
    int unsigned wrapped;
    wrapped = sum;
    if (wrapped >= Channels) wrapped = wrapped - Channels;
    return channel_index_t'(wrapped);
  endfunction

  function automatic engine_index_t engine_wrap(input int unsigned sum);
    int unsigned wrapped;
    wrapped = sum;
    if (wrapped >= Engines) wrapped = wrapped - Engines;
    if (wrapped >= Engines) wrapped = wrapped - Engines;
    return engine_index_t'(wrapped);
  endfunction

  // Order a signed value for an unsigned compare
  function automatic logic [ValueWidth-1:0] value_order(input logic [ValueWidth-1:0] value);
    return {~value[ValueWidth-1], value[ValueWidth-2:0]};
  endfunction

  // Reduce the start index modulo Engines
  engine_index_t engine_start;

  always_comb begin
    int unsigned remainder;
    remainder = int'(start_index_i);
    for (int round = 0; round < (Channels + Engines - 1) / Engines; round++) begin
      if (remainder >= Engines) remainder = remainder - Engines;
    end
    engine_start = engine_index_t'(remainder);
  end

  // Rank channels and engines by distance from their pointers
  logic [Engines-1:0][Channels-1:0][ChannelRankWidth-1:0] grant_priority;
  logic [Engines-1:0][EngineRankWidth-1:0] engine_priority;

  always_comb begin
    for (int j = 0; j < Engines; j++) begin
      channel_index_t pointer;
      int unsigned distance;
      pointer = channel_wrap(int'(start_index_i) + j * Spacing);
      for (int i = 0; i < Channels; i++) begin
        distance = (i >= int'(pointer)) ? i - int'(pointer) : i + Channels - int'(pointer);
        grant_priority[j][i] = ChannelRankWidth'(Channels - 1 - distance);
      end
      distance = (j >= int'(engine_start)) ? j - int'(engine_start) : j + Engines - int'(engine_start);
      engine_priority[j] = EngineRankWidth'(Engines - 1 - distance);
    end
  end

  // Grant the best requester of each engine
  logic [Engines-1:0] grant_found;
  channel_index_t [Engines-1:0] grant_channel;

  for (genvar j = 0; j < Engines; j++) begin : gen_grant
    logic [Channels-1:0] grant_valid;
    logic [Channels-1:0][ValueWidth+ChannelRankWidth-1:0] grant_key;

    always_comb begin
      for (int i = 0; i < Channels; i++) begin
        grant_valid[i] = request_i[i][j];
        grant_key[i]   = {value_order(value_i[i][j]), grant_priority[j][i]};
      end
    end

    pgh_match_argmax #(
        .Count(Channels),
        .KeyWidth(ValueWidth + ChannelRankWidth)
    ) u_grant_argmax (
        .valid_i(grant_valid),
        .key_i  (grant_key),
        .found_o(grant_found[j]),
        .index_o(grant_channel[j])
    );
  end

  // Find held grants and ungranted channels
  logic [Channels-1:0][Engines-1:0] holds;
  logic [Channels-1:0] ungranted;
  logic [Channels-1:0] multiple;

  always_comb begin
    for (int i = 0; i < Channels; i++) begin
      logic seen_one;
      logic seen_two;
      seen_one = 1'b0;
      seen_two = 1'b0;
      for (int j = 0; j < Engines; j++) begin
        holds[i][j] = state_q.granted[j] && (state_q.holder[j] == channel_index_t'(i));
        if (holds[i][j]) begin
          seen_two = seen_one;
          seen_one = 1'b1;
        end
      end
      ungranted[i] = !seen_one;
      multiple[i]  = seen_two;
    end
  end

  // Find the receiver of each engine's grant
  logic [Engines-1:0] open_requester;
  logic [Engines-1:0] other_requester;
  channel_index_t [Engines-1:0] receiver;

  always_comb begin
    for (int j = 0; j < Engines; j++) begin
      logic [Channels-1:0] open_mask;
      logic [Channels-1:0] other_mask;
      logic [Channels-1:0] target_mask;
      channel_index_t holder;
      channel_index_t candidate;

      holder = state_q.holder[j];
      for (int k = 0; k < Channels; k++) begin
        open_mask[k] = request_i[k][j] && ungranted[k];
        other_mask[k] = request_i[k][j] && (channel_index_t'(k) != holder) &&
            !(state_q.sender_valid[j] && (channel_index_t'(k) == state_q.sender[j]));
      end
      open_requester[j] = |open_mask;
      other_requester[j] = |other_mask;
      target_mask = open_requester[j] ? open_mask : other_mask;

      receiver[j] = holder;
      for (int offset = Channels - 1; offset >= 1; offset--) begin
        candidate = channel_wrap(int'(holder) + offset);
        if (target_mask[candidate]) receiver[j] = candidate;
      end
    end
  end

  // Pick the grant each multiply granted channel passes
  logic [Channels-1:0][Engines-1:0] passes;

  always_comb begin
    for (int i = 0; i < Channels; i++) begin
      logic [Engines-1:0] open_candidate;
      logic [Engines-1:0] other_candidate;
      logic found;
      engine_index_t chosen;
      engine_index_t engine;
      pass_step_t earliest;

      for (int j = 0; j < Engines; j++) begin
        open_candidate[j]  = holds[i][j] && open_requester[j];
        other_candidate[j] = holds[i][j] && other_requester[j];
      end

      found = 1'b0;
      chosen = '0;
      earliest = '0;
      if (|open_candidate) begin
        for (int offset = Engines - 1; offset >= 0; offset--) begin
          engine = engine_wrap(int'(engine_start) + offset);
          if (open_candidate[engine]) chosen = engine;
        end
        found = 1'b1;
      end else begin
        for (int offset = 0; offset < Engines; offset++) begin
          engine = engine_wrap(int'(engine_start) + offset);
          if (other_candidate[engine] && (!found || state_q.received[engine] < earliest)) begin
            chosen = engine;
            earliest = state_q.received[engine];
            found = 1'b1;
          end
        end
      end

      for (int j = 0; j < Engines; j++) begin
        passes[i][j] = multiple[i] && found && (chosen == engine_index_t'(j));
      end
    end
  end

  // Advance the decision
  always_comb begin
    state_d = state_q;

    if (start_i) begin
      state_d.busy = 1'b1;
      state_d.step = '0;
      state_d.granted = grant_found;
      state_d.holder = grant_channel;
      state_d.sender_valid = '0;
      state_d.sender = '0;
      state_d.received = '0;
    end else if (state_q.busy && state_q.step == pass_step_t'(PassSteps)) begin
      state_d.busy = 1'b0;
    end else if (state_q.busy) begin
      state_d.step = state_q.step + 1'b1;
      for (int i = 0; i < Channels; i++) begin
        for (int j = 0; j < Engines; j++) begin
          if (passes[i][j]) begin
            state_d.holder[j] = receiver[j];
            state_d.sender[j] = channel_index_t'(i);
            state_d.sender_valid[j] = 1'b1;
            state_d.received[j] = state_q.step + 1'b1;
          end
        end
      end
    end
  end

  pgh_tmr_reg #(
      .Width($bits(core_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  // Accept the best held grant of each channel
  for (genvar i = 0; i < Channels; i++) begin : gen_accept
    logic [Engines-1:0][ValueWidth+EngineRankWidth-1:0] accept_key;
    logic accept_found;

    always_comb begin
      for (int j = 0; j < Engines; j++) begin
        accept_key[j] = {value_order(value_i[i][j]), engine_priority[j]};
      end
    end

    pgh_match_argmax #(
        .Count(Engines),
        .KeyWidth(ValueWidth + EngineRankWidth)
    ) u_accept_argmax (
        .valid_i(holds[i]),
        .key_i  (accept_key),
        .found_o(accept_found),
        .index_o(accept_engine_o[i])
    );

    assign accept_valid_o[i] = done_o && accept_found;
  end

  assign done_o = state_q.busy && (state_q.step == pass_step_t'(PassSteps));

  // Protocol
  `PGH_ASSERT(StartWhenIdle, start_i |-> !state_q.busy)
  `PGH_ASSERT(DoneInTime, start_i |-> ##(PassSteps+1) done_o)
  `PGH_ASSERT(InputsStable, state_q.busy |-> $stable(request_i) && $stable(value_i) && $stable
                            (start_index_i))
  `PGH_ASSERT(StartIndexRange, start_i |-> int'(start_index_i) < Channels)

  // Matching validity
  for (genvar j = 0; j < Engines; j++) begin : gen_engine_checks
    `PGH_ASSERT(HolderRequested,
                state_q.busy && state_q.granted[j] |->
                int'(state_q.holder[j]) < Channels && request_i[state_q.holder[j]][j])
    logic requested;

    always_comb begin
      requested = 1'b0;
      for (int i = 0; i < Channels; i++) requested |= request_i[i][j];
    end

    `PGH_ASSERT(GrantedWhenRequested,
                state_q.busy && state_q.step == '0 |-> state_q.granted[j] == requested)
  end

  for (genvar i = 0; i < Channels; i++) begin : gen_channel_checks
    `PGH_ASSERT(
        AcceptRequested,
        accept_valid_o[i] |-> request_i[i][accept_engine_o[i]] && holds[i][accept_engine_o[i]])
    for (genvar k = i + 1; k < Channels; k++) begin : gen_pair
      `PGH_ASSERT(
          AcceptDistinct,
          accept_valid_o[i] && accept_valid_o[k] |-> accept_engine_o[i] != accept_engine_o[k])
    end
  end

endmodule
