// Engine matcher

module pgh_match
  import pgh_pkg::*;
#(
    parameter int unsigned Channels   = NumChannels,
    parameter int unsigned Engines    = NumEngines,
    parameter int unsigned Partitions = NumPartitions
) (
    input logic clk_i,
    input logic rst_ni,
    input partition_config_t [Partitions-1:0] config_i,
    input logic ready_valid_i,
    output logic ready_ready_o,
    input read_verdict_t ready_i,
    input logic [Partitions-1:0] in_flight_i,
    input logic [Engines-1:0] engine_free_i,
    input logic [Engines-1:0] engine_load_start_i,
    input logic [Engines-1:0] usage_valid_i,
    input engine_usage_t [Engines-1:0] usage_i,
    input logic [Engines-1:0] busy_i,
    input partition_t [Engines-1:0] busy_partition_i,
    output logic load_valid_o,
    input logic load_ready_i,
    output load_command_t load_o,
    output logic [Partitions-1:0][31:0] engine_cycles_o,
    output logic signed [Partitions-1:0][DeficitWidth:0] rank_o,
    output logic decision_o,
    output logic tmr_mismatch_o
);

  `include "pgh_assert.svh"

  // Check the size
  // The partition order rotates by wrapping an index, which is a rotation only at a power
  // of two.
  if (Partitions < 1 || Partitions > NumPartitions || (Partitions & (Partitions - 1)) != 0)
  begin : gen_bad_size
    $error("pgh_match: partition count must be a power of two no larger than NumPartitions");
  end

  localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned EngineIndexWidth = (Engines > 1) ? $clog2(Engines) : 1;
  localparam int unsigned PartitionIndexWidth = (Partitions > 1) ? $clog2(Partitions) : 1;
  localparam int unsigned Entries = NumBuffers;
  localparam int unsigned EntryIndexWidth = $clog2(Entries);
  localparam int unsigned PhaseWidth = $clog2(DecisionPeriod);
  localparam int unsigned QueueCountWidth = $clog2(Engines + 1);
  localparam int unsigned RankWidth = DeficitWidth + 1;
  localparam int unsigned WideWidth = DeficitWidth + 3;
  localparam int unsigned CostWidth = CycleCountWidth + 2;
  localparam int unsigned SumWidth = CostWidth + $clog2(Engines + 1);
  localparam int unsigned BookingSumWidth = CostWidth + $clog2(Channels + 1);
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned QuantumShift = $clog2(Quantum);
  localparam int unsigned RoundBonus = 32;
  localparam int unsigned BonusShift = $clog2(RoundBonus);
  localparam int unsigned CapRounds = 6;
  localparam int unsigned ShareWidth = WeightWidth + QuantumShift - BonusShift + 1;
  localparam int unsigned ShareSumWidth = ShareWidth + $clog2(Partitions);
  localparam int unsigned RoundWidth = ShareSumWidth + BonusShift + 1;
  localparam int unsigned RoundStep = Engines * DecisionPeriod;
  localparam int unsigned JobCountWidth = 2;

  localparam logic [PhaseWidth-1:0] SamplePhase = 0;
  localparam logic [PhaseWidth-1:0] ValuePhase = 1;
  localparam logic [PhaseWidth-1:0] GrantPhase = 2;
  localparam logic [PhaseWidth-1:0] CommitPhase = PhaseWidth'(DecisionPeriod - 1);

  localparam int DeficitMax = (1 << (DeficitWidth - 1)) - 1;
  localparam int DeficitFloor = -int'(Engines * LargestCost);
  localparam int BookingMax = (1 << BookingWidth) - 1;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;
  typedef logic [EngineIndexWidth-1:0] engine_index_t;
  typedef logic [PartitionIndexWidth-1:0] partition_index_t;
  typedef logic [EntryIndexWidth-1:0] entry_index_t;
  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic [BookingWidth-1:0] booking_t;
  typedef logic signed [RankWidth-1:0] rank_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic [RoundWidth-1:0] round_t;

  typedef struct packed {
    logic valid;
    buffer_t buffer;
    channel_t channel;
    partition_t partition;
    context_t context_id;
    step_t step;
    logic long_decode;
  } entry_t;

  typedef struct packed {
    logic [PhaseWidth-1:0] phase;
    logic sampled;
    channel_index_t start;
    logic [Engines-1:0] pending;
    logic [QueueCountWidth-1:0] command_count;
    load_command_t [Engines-1:0] commands;
    round_t round;
    logic [Partitions-1:0] capped;
    logic [Engines-1:0][JobCountWidth-1:0] job_count;
    logic [Engines-1:0][1:0] job_long;
    logic [Engines-1:0][1:0] job_free;
  } control_t;

  typedef struct packed {
    logic [Entries-1:0] in_slot;
    logic [Entries-1:0] first_long;
    logic [Partitions-1:0] backlog;
    logic [Engines-1:0] free;
    logic [Channels-1:0][Engines-1:0] request;
    partition_index_t [Channels-1:0][Engines-1:0] best_partition;
    logic [Entries-1:0] oldest;
  } decision_t;

  // Leave reset in the value phase, so the first sample falls a full period later and the
  // ladder has that period to deliver verdicts for the first slot.
  localparam control_t ControlReset = '{
      phase: ValuePhase,
      sampled: 1'b0,
      start: '0,
      pending: '0,
      command_count: '0,
      commands: '0,
      round: '0,
      capped: '0,
      job_count: '0,
      job_long: '0,
      job_free: '0
  };

  entry_t [Entries-1:0] table_d;
  entry_t [Entries-1:0] table_q;
  logic [Entries-1:0][Entries-1:0] older_d;
  logic [Entries-1:0][Entries-1:0] older_q;
  deficit_t [Partitions-1:0] deficit_d;
  deficit_t [Partitions-1:0] deficit_q;
  booking_t [Partitions-1:0] booking_d;
  booking_t [Partitions-1:0] booking_q;
  control_t control_d;
  control_t control_q;
  decision_t decision_d;
  decision_t decision_q;
  logic [Channels-1:0][Engines-1:0] request_d;
  partition_index_t [Channels-1:0][Engines-1:0] best_partition_d;
  logic [Entries-1:0] oldest_d;

  logic [Partitions-1:0] capped_d;
  rank_t [Partitions-1:0] rank_snapshot_d;
  rank_t [Partitions-1:0] rank_snapshot_q;
  rank_t [Partitions-1:0] estimate_snapshot_d;
  rank_t [Partitions-1:0] estimate_snapshot_q;
  logic signed [Channels-1:0][Engines-1:0][RankWidth-1:0] value_d;
  logic signed [Channels-1:0][Engines-1:0][RankWidth-1:0] value_q;
  logic [Partitions-1:0][SumWidth-1:0] usage_cycles_d;
  logic [Partitions-1:0][SumWidth-1:0] usage_cycles_q;
  logic [Partitions-1:0][SumWidth-1:0] usage_free_d;
  logic [Partitions-1:0][SumWidth-1:0] usage_free_q;
  logic [Partitions-1:0][SumWidth-1:0] usage_cost_d;
  logic [Partitions-1:0][SumWidth-1:0] usage_cost_q;
  logic [Partitions-1:0][BookingSumWidth-1:0] booked_d;
  logic [Partitions-1:0][BookingSumWidth-1:0] booked_q;
  logic [Partitions-1:0][CounterWidth-1:0] engine_cycles_q;
  logic alive_q;

  logic sample;
  logic value_load;
  logic core_start;
  logic core_done;
  logic [Channels-1:0] accept_valid;
  logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine;

  // Iteration limit booked for a ladder step
  function automatic iteration_t step_limit(input iteration_t hard_limit,
                                            input iteration_t soft_limit, input step_t step);
    if (step == StepRaw) return '0;
    if (step == StepSoft) return soft_limit;
    return hard_limit;
  endfunction

  // Slot timing
  assign sample = (control_q.phase == SamplePhase);
  assign value_load = control_q.sampled && (control_q.phase == ValuePhase);
  assign core_start = control_q.sampled && (control_q.phase == GrantPhase);
  assign decision_o = core_done;

  // Sum usage reports per partition, apart for decodes charged only down to zero
  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      usage_cycles_d[p] = '0;
      usage_free_d[p]   = '0;
      usage_cost_d[p]   = '0;
      for (int e = 0; e < Engines; e++) begin
        if (usage_valid_i[e] && usage_i[e].partition == partition_t'(p)) begin
          if (control_q.job_free[e][0]) begin
            usage_free_d[p] = usage_free_d[p] + SumWidth'(usage_i[e].cycles);
          end else begin
            usage_cycles_d[p] = usage_cycles_d[p] + SumWidth'(usage_i[e].cycles);
          end
          usage_cost_d[p] = usage_cost_d[p] + SumWidth'(max_cost(usage_i[e].iteration_limit));
        end
      end
    end
  end

  // Charge reports a cycle after they arrive to keep the adder tree off the slot-rule path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usage_cycles_q <= '0;
      usage_free_q   <= '0;
    end else begin
      usage_cycles_q <= usage_cycles_d;
      usage_free_q   <= usage_free_d;
    end
  end

  // Find partitions with a ready buffer or a context in flight
  logic [Entries-1:0] entry_valid;
  partition_index_t [Entries-1:0] entry_partition;
  logic [Partitions-1:0] has_ready;
  logic [Partitions-1:0] backlog;

  always_comb begin
    has_ready = '0;
    for (int b = 0; b < Entries; b++) begin
      entry_valid[b] = table_q[b].valid;
      entry_partition[b] = partition_index_t'(table_q[b].partition);
      if (entry_valid[b]) has_ready[entry_partition[b]] = 1'b1;
    end
  end

  assign backlog = has_ready | in_flight_i;

  // Charge usage, and charge decodes granted without credit at most down to zero
  // Both charges come off the deficit at once and the clamps then pick a result, which
  // keeps a second subtraction off the rank path. A free charge stops at zero, or at the
  // charged deficit when that is already below zero. The sum of both charges needs one bit
  // more than the other terms.
  localparam int unsigned ChargeWidth = WideWidth + 1;
  typedef logic signed [ChargeWidth-1:0] charge_t;

  wide_t [Partitions-1:0] deficit_used;
  wide_t [Partitions-1:0] booking_sum;
  wide_t [Partitions-1:0] booking_next;
  wide_t [Partitions-1:0] deficit_credited;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      charge_t charged;
      charge_t both_charged;
      charged = charge_t'(deficit_q[p]) - charge_t'(usage_cycles_q[p]);
      both_charged = charged - charge_t'(usage_free_q[p]);
      deficit_used[p] = (charged < charge_t'(DeficitFloor)) ? wide_t'(DeficitFloor) :
          (both_charged >= 0) ? wide_t'(both_charged) : (charged < 0) ? wide_t'(charged) : '0;

      // Add the costs committed in the previous cycle and take back the reported ones
      // The sample cycle follows the commit cycle, so the rank snapshot must be taken from
      // this sum and not from booking_q, which lacks the last slot's loads.
      booking_sum[p] = wide_t'(booking_q[p]) + wide_t'(booked_q[p]) - wide_t'(usage_cost_q[p]);
      booking_next[p] = booking_sum[p];
      if (booking_sum[p] < 0) booking_next[p] = '0;
      if (booking_sum[p] > wide_t'(BookingMax)) booking_next[p] = wide_t'(BookingMax);
      booking_d[p] = booking_t'(booking_next[p]);

    end
  end

  // Credit one round, stopping at the cap
  // The comparisons take the round's credit off the cap beforehand, so that they run beside
  // the adder instead of after it.
  wide_t [Partitions-1:0] round_credit;
  wide_t [Partitions-1:0] credit_cap;
  wide_t [Partitions-1:0] cap_margin;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      round_credit[p] = wide_t'({config_i[p].weight, QuantumShift'(0)}) + wide_t'(RoundBonus);
      credit_cap[p] = wide_t'(config_i[p].weight) * wide_t'(CapRounds * Quantum);
      cap_margin[p] = credit_cap[p] - round_credit[p];
      if (deficit_used[p] >= credit_cap[p]) begin
        deficit_credited[p] = deficit_used[p];
      end else if (deficit_used[p] > cap_margin[p]) begin
        deficit_credited[p] = credit_cap[p];
      end else begin
        deficit_credited[p] = deficit_used[p] + round_credit[p];
      end
    end
  end

  // Advance the round clock by the engine cycles of one slot
  // A round lasts the credit of the backlogged partitions below their cap, counted in units
  // of the bonus, so that the credit a partition at its cap cannot take goes to the others.
  logic [Partitions-1:0] counted;
  logic [ShareSumWidth-1:0] share_sum;
  round_t round_cycles;
  round_t round_clamped;
  round_t round_next;
  logic replenish;

  always_comb begin
    share_sum = '0;
    for (int p = 0; p < Partitions; p++) begin
      logic [ShareSumWidth-1:0] share;
      share = ShareSumWidth'({config_i[p].weight, (QuantumShift - BonusShift)'(0)}) + 1'b1;
      counted[p] = backlog[p] && !control_q.capped[p];
      if (counted[p]) share_sum = share_sum + share;
    end
    round_cycles = RoundWidth'({share_sum, BonusShift'(0)});
    round_clamped = ((control_q.round < round_cycles) ? control_q.round : round_cycles) +
        RoundWidth'(RoundStep);
    replenish = (share_sum != '0) && (round_clamped >= round_cycles);
    round_next = replenish ? round_clamped - round_cycles : round_clamped;
  end

  // Pick the next deficit and its cap flag
  logic [Partitions-1:0] idle_drop;
  logic [Partitions-1:0] credit_taken;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      idle_drop[p] = sample && !backlog[p] && deficit_used[p] > 0;
      credit_taken[p] = sample && counted[p] && replenish;
      deficit_d[p] = deficit_t'(deficit_used[p]);
      if (idle_drop[p]) deficit_d[p] = '0;
      if (credit_taken[p]) deficit_d[p] = deficit_t'(deficit_credited[p]);

      // Test the cap on each candidate
      // A credited deficit reaches the cap exactly when the used one is at least the margin.
      capped_d[p] = (deficit_used[p] >= credit_cap[p]);
      if (idle_drop[p]) capped_d[p] = (credit_cap[p] <= 0);
      if (credit_taken[p]) capped_d[p] = (deficit_used[p] >= cap_margin[p]);
    end
  end

  // Subtract the booking from every candidate deficit
  // The snapshots take the booking off each deficit the credit rule may pick and then
  // select, so that the subtraction runs beside the cap comparisons instead of after the
  // selection. They equal the deficit chosen above minus the booking.
  wide_t [Partitions-1:0] booking_half;
  rank_t [Partitions-1:0] used_rank;
  rank_t [Partitions-1:0] used_estimate;
  rank_t [Partitions-1:0] cap_rank;
  rank_t [Partitions-1:0] cap_estimate;
  rank_t [Partitions-1:0] raised_rank;
  rank_t [Partitions-1:0] raised_estimate;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      booking_half[p] = booking_next[p] >>> 1;
      used_rank[p] = rank_t'(deficit_used[p] - booking_next[p]);
      used_estimate[p] = rank_t'(deficit_used[p] - booking_half[p]);
      cap_rank[p] = rank_t'(credit_cap[p] - booking_next[p]);
      cap_estimate[p] = rank_t'(credit_cap[p] - booking_half[p]);
      raised_rank[p] = rank_t'(deficit_used[p] + (round_credit[p] - booking_next[p]));
      raised_estimate[p] = rank_t'(deficit_used[p] + (round_credit[p] - booking_half[p]));
    end
  end

  // Pick the snapshot of the chosen deficit
  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      rank_snapshot_d[p] = used_rank[p];
      estimate_snapshot_d[p] = used_estimate[p];
      if (idle_drop[p]) begin
        rank_snapshot_d[p] = rank_t'(-booking_next[p]);
        estimate_snapshot_d[p] = rank_t'(-booking_half[p]);
      end
      if (credit_taken[p]) begin
        if (deficit_used[p] >= credit_cap[p]) begin
          rank_snapshot_d[p] = used_rank[p];
          estimate_snapshot_d[p] = used_estimate[p];
        end else if (deficit_used[p] > cap_margin[p]) begin
          rank_snapshot_d[p] = cap_rank[p];
          estimate_snapshot_d[p] = cap_estimate[p];
        end else begin
          rank_snapshot_d[p] = raised_rank[p];
          estimate_snapshot_d[p] = raised_estimate[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_snapshot_q <= '0;
      estimate_snapshot_q <= '0;
    end else if (sample) begin
      rank_snapshot_q <= rank_snapshot_d;
      estimate_snapshot_q <= estimate_snapshot_d;
    end
  end

  // Count half of each booking and scale down by the leading power of two of the weight
  logic [Partitions-1:0] positive;
  rank_t [Partitions-1:0] priority_value;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      logic [1:0] shift;
      logic [WeightWidth-1:1] weight_high;
      weight_high = config_i[p].weight[WeightWidth-1:1];
      shift = weight_high[3] ? 2'd3 : weight_high[2] ? 2'd2 : weight_high[1] ? 2'd1 : 2'd0;
      positive[p] = !rank_snapshot_q[p][RankWidth-1] && (rank_snapshot_q[p] != '0);
      priority_value[p] = $signed(estimate_snapshot_q[p]) >>> shift;
    end
  end

  // Find the engines that another partition backlogged at the sample may use
  logic [Partitions-1:0][Engines-1:0] shared;
  logic [Partitions-1:0] alone;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      shared[p] = '0;
      for (int q = 0; q < Partitions; q++) begin
        if (q != p && decision_q.backlog[q]) begin
          shared[p] = shared[p] | config_i[q].engine_mask[Engines-1:0];
        end
      end
      alone[p] = !(|(shared[p] & config_i[p].engine_mask[Engines-1:0]));
    end
  end

  // Long decodes wait for credit, one per partition and slot, and short ones may also use
  // engines that credit leaves idle
  // A partition that shares none of its engines with another backlogged partition takes its
  // long decodes without credit as free decodes. Its debt would otherwise hold it to one
  // long decode at a time while the other engines stand idle.
  logic [Entries-1:0] allowed;

  always_comb begin
    for (int b = 0; b < Entries; b++) begin
      allowed[b] = decision_q.in_slot[b] && (!table_q[b].long_decode ||
          ((positive[entry_partition[b]] || alone[entry_partition[b]]) &&
           decision_q.first_long[b]));
    end
  end

  // Find each channel's ready partitions
  logic [Channels-1:0][Partitions-1:0] present;

  always_comb begin
    present = '0;
    for (int b = 0; b < Entries; b++) begin
      if (allowed[b] && int'(table_q[b].channel) < Channels) begin
        present[table_q[b].channel][entry_partition[b]] = 1'b1;
      end
    end
  end

  // Rank partitions from the start index
  partition_index_t [Partitions-1:0] partition_priority;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      partition_priority[p] = ~(partition_index_t'(p) - partition_index_t'(control_q.start));
    end
  end

  // Pick the best partition of every channel and engine
  for (genvar i = 0; i < Channels; i++) begin : gen_value_channel
    for (genvar j = 0; j < Engines; j++) begin : gen_value_engine
      logic [Partitions-1:0] eligible;
      logic [Partitions-1:0][RankWidth+PartitionIndexWidth-1:0] partition_key;
      logic found;
      partition_index_t best;

      always_comb begin
        for (int p = 0; p < Partitions; p++) begin
          eligible[p] = present[i][p] && config_i[p].engine_mask[j];
          partition_key[p] = {
            ~priority_value[p][RankWidth-1], priority_value[p][RankWidth-2:0], partition_priority[p]
          };
        end
      end

      pgh_match_argmax #(
          .Count(Partitions),
          .KeyWidth(RankWidth + PartitionIndexWidth)
      ) u_partition_argmax (
          .valid_i(eligible),
          .key_i  (partition_key),
          .found_o(found),
          .index_o(best)
      );

      assign request_d[i][j] = decision_q.free[j] && found;
      assign best_partition_d[i][j] = best;
      assign value_d[i][j] = priority_value[best];
    end
  end

  // Mark the oldest allowed entry of every channel and partition
  always_comb begin
    for (int b = 0; b < Entries; b++) begin
      oldest_d[b] = allowed[b];
      for (int a = 0; a < Entries; a++) begin
        if (a != b && allowed[a] && older_q[a][b] &&
            table_q[a].channel == table_q[b].channel &&
            table_q[a].partition == table_q[b].partition) begin
          oldest_d[b] = 1'b0;
        end
      end
    end
  end

  // Mark the oldest long decode of every partition
  logic [Entries-1:0] first_long;

  always_comb begin
    for (int b = 0; b < Entries; b++) begin
      first_long[b] = entry_valid[b] && table_q[b].long_decode;
      for (int a = 0; a < Entries; a++) begin
        if (a != b && entry_valid[a] && table_q[a].long_decode && older_q[a][b] &&
            table_q[a].partition == table_q[b].partition) begin
          first_long[b] = 1'b0;
        end
      end
    end
  end

  // Keep the spare input half of an engine empty while it runs a long decode
  logic [Engines-1:0] long_busy;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      long_busy[e] = (control_q.job_count[e] != '0) && control_q.job_long[e][0];
    end
  end

  // Snapshot the ready set and free engines, then the values
  always_comb begin
    decision_d = decision_q;
    if (sample) begin
      decision_d.in_slot = entry_valid;
      decision_d.first_long = first_long;
      decision_d.backlog = backlog;
      decision_d.free = engine_free_i & ~control_q.pending & ~long_busy;
    end
    if (value_load) begin
      decision_d.request = request_d;
      decision_d.best_partition = best_partition_d;
      decision_d.oldest = oldest_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (value_load) begin
      value_q <= value_d;
    end
  end

  // Run grant, passing and accept
  logic core_mismatch;

  pgh_match_core #(
      .Channels(Channels),
      .Engines (Engines)
  ) u_core (
      .clk_i,
      .rst_ni,
      .start_i(core_start),
      .start_index_i(control_q.start),
      .request_i(decision_q.request),
      .value_i(value_q),
      .done_o(core_done),
      .accept_valid_o(accept_valid),
      .accept_engine_o(accept_engine),
      .tmr_mismatch_o(core_mismatch)
  );

  // Choose the buffer each accepting channel sends
  logic [Channels-1:0] commit_valid;
  entry_t [Channels-1:0] commit_source;
  load_command_t [Channels-1:0] commit_command;
  logic [Channels-1:0][CostWidth-1:0] commit_cost;
  logic [Entries-1:0] commit_entry;
  logic [Engines-1:0] commit_engine;
  logic [Engines-1:0] commit_long;
  logic [Engines-1:0] commit_free;

  always_comb begin
    commit_entry = '0;
    commit_engine = '0;
    commit_long = '0;
    commit_free = '0;
    for (int i = 0; i < Channels; i++) begin
      partition_index_t partition;
      iteration_t limit;

      partition = decision_q.best_partition[i][accept_engine[i]];
      commit_source[i] = '0;
      commit_valid[i] = 1'b0;
      for (int b = 0; b < Entries; b++) begin
        if (core_done && accept_valid[i] && decision_q.oldest[b] &&
            table_q[b].channel == channel_t'(i) &&
            table_q[b].partition == partition_t'(partition)) begin
          commit_source[i] = table_q[b];
          commit_valid[i]  = 1'b1;
          commit_entry[b]  = 1'b1;
        end
      end
      if (commit_valid[i]) commit_engine[accept_engine[i]] = 1'b1;

      limit = step_limit(config_i[partition].hard_limit, config_i[partition].soft_limit,
                         commit_source[i].step);
      commit_cost[i] = max_cost(limit);
      if (commit_valid[i] && int'(commit_cost[i]) > int'(LongCost))
        commit_long[accept_engine[i]] = 1'b1;
      if (commit_valid[i] && !positive[partition] && !shared[partition][accept_engine[i]])
        commit_free[accept_engine[i]] = 1'b1;
      commit_command[i].buffer = commit_source[i].buffer;
      commit_command[i].engine = engine_t'(accept_engine[i]);
      commit_command[i].job.context_id = commit_source[i].context_id;
      commit_command[i].job.partition = commit_source[i].partition;
      commit_command[i].job.step = commit_source[i].step;
      commit_command[i].job.iteration_limit = limit;
      commit_command[i].job.raw = (commit_source[i].step == StepRaw);
    end
  end

  // Price the buffer each channel would send to each engine
  // The booking sums select these costs by the accepted engine, so that the buffer search
  // and the cost run beside the accept stage of the core instead of after it. They match
  // the commit above for every accepted pair.
  logic [Channels-1:0][Engines-1:0] offer_valid;
  logic [Channels-1:0][Engines-1:0][CostWidth-1:0] offer_cost;

  always_comb begin
    for (int i = 0; i < Channels; i++) begin
      for (int j = 0; j < Engines; j++) begin
        partition_index_t partition;
        step_t step;
        partition = decision_q.best_partition[i][j];
        step = '0;
        offer_valid[i][j] = 1'b0;
        for (int b = 0; b < Entries; b++) begin
          if (decision_q.oldest[b] && table_q[b].channel == channel_t'(i) &&
              table_q[b].partition == partition_t'(partition)) begin
            step = table_q[b].step;
            offer_valid[i][j] = 1'b1;
          end
        end
        offer_cost[i][j] = max_cost(step_limit(config_i[partition].hard_limit,
                                               config_i[partition].soft_limit, step));
      end
    end
  end

  // Sum the maximum cost of every committed load per partition
  // The sums are registered and reach the booking a cycle later, because the path from the
  // slot control through the load costs and the booking add missed timing.
  localparam int unsigned BookingTerms = 2 ** $clog2(Channels);

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      logic [BookingTerms-1:0][BookingSumWidth-1:0] level;
      level = '0;
      for (int i = 0; i < Channels; i++) begin
        for (int j = 0; j < Engines; j++) begin
          if (core_done && accept_valid[i] && accept_engine[i] == EngineIndexWidth'(j) &&
              offer_valid[i][j] && decision_q.best_partition[i][j] == partition_index_t'(p)) begin
            level[i] = BookingSumWidth'(offer_cost[i][j]);
          end
        end
      end
      for (int width = BookingTerms / 2; width >= 1; width = width / 2) begin
        for (int k = 0; k < width; k++) begin
          level[k] = level[2*k] + level[2*k+1];
        end
      end
      booked_d[p] = level[0];
    end
  end

  // Take ready verdicts into the first free entry
  logic table_full;
  logic insert;
  logic insert_long;
  entry_index_t insert_index;
  iteration_t insert_limit;

  partition_index_t insert_partition;

  assign insert_partition = partition_index_t'(ready_i.partition);
  assign insert_limit = step_limit(config_i[insert_partition].hard_limit,
                                   config_i[insert_partition].soft_limit, ready_i.step);
  assign insert_long = int'(max_cost(insert_limit)) > int'(LongCost);

  always_comb begin
    table_full   = &entry_valid;
    insert_index = '0;
    for (int b = Entries - 1; b >= 0; b--) begin
      if (!entry_valid[b]) insert_index = entry_index_t'(b);
    end
  end

  assign ready_ready_o = alive_q && !table_full;
  // Release verdicts complete the handshake and are dropped
  assign insert = ready_valid_i && ready_ready_o && (ready_i.verdict == VerdictDecode);

  always_comb begin
    table_d = table_q;
    older_d = older_q;

    for (int b = 0; b < Entries; b++) begin
      if (commit_entry[b]) table_d[b].valid = 1'b0;
    end

    if (insert) begin
      table_d[insert_index].valid = 1'b1;
      table_d[insert_index].buffer = ready_i.buffer;
      table_d[insert_index].channel = ready_i.channel;
      table_d[insert_index].partition = ready_i.partition;
      table_d[insert_index].context_id = ready_i.context_id;
      table_d[insert_index].step = ready_i.step;
      table_d[insert_index].long_decode = insert_long;
      for (int b = 0; b < Entries; b++) begin
        older_d[b][insert_index] = entry_valid[b];
        older_d[insert_index][b] = 1'b0;
      end
    end
  end

  // Queue committed loads in channel order
  logic load_pop;

  assign load_valid_o = (control_q.command_count != '0);
  assign load_o = control_q.commands[0];
  assign load_pop = load_valid_o && load_ready_i;

  always_comb begin
    int unsigned tail;

    control_d = control_q;
    control_d.phase = (control_q.phase == CommitPhase) ? SamplePhase : control_q.phase + 1'b1;
    if (sample) control_d.sampled = 1'b1;

    if (load_pop) begin
      for (int k = 0; k < Engines - 1; k++) control_d.commands[k] = control_q.commands[k+1];
      control_d.commands[Engines-1] = '0;
    end
    tail = int'(control_q.command_count) - int'(load_pop);
    for (int i = 0; i < Channels; i++) begin
      if (commit_valid[i] && tail < Engines) begin
        control_d.commands[tail] = commit_command[i];
        tail++;
      end
    end
    control_d.command_count = QueueCountWidth'(tail);

    control_d.pending = (control_q.pending & ~engine_load_start_i) | commit_engine;

    if (sample) begin
      control_d.round  = round_next;
      control_d.capped = capped_d;
    end

    // Track the decodes booked into each engine, oldest first
    for (int e = 0; e < Engines; e++) begin
      logic [JobCountWidth-1:0] count;
      logic [1:0] long_flags;
      logic [1:0] free_flags;
      count = control_q.job_count[e];
      long_flags = control_q.job_long[e];
      free_flags = control_q.job_free[e];
      if (usage_valid_i[e] && count != '0) begin
        count = count - 1'b1;
        long_flags = {1'b0, long_flags[1]};
        free_flags = {1'b0, free_flags[1]};
      end
      if (commit_engine[e]) begin
        long_flags[count[0]] = commit_long[e];
        free_flags[count[0]] = commit_free[e];
        count = count + 1'b1;
      end
      control_d.job_count[e] = count;
      control_d.job_long[e] = long_flags;
      control_d.job_free[e] = free_flags;
    end

    if (core_done) begin
      control_d.start = (int'(control_q.start) == Channels - 1) ? '0 : control_q.start + 1'b1;
    end
  end

  // Triplicate the state that could starve a partition or misroute a load
  logic [7:0] mismatch;

  pgh_tmr_reg #(
      .Width($bits(table_q))
  ) u_table (
      .clk_i,
      .rst_ni,
      .d_i(table_d),
      .q_o(table_q),
      .mismatch_o(mismatch[0])
  );

  pgh_tmr_reg #(
      .Width($bits(older_q))
  ) u_older (
      .clk_i,
      .rst_ni,
      .d_i(older_d),
      .q_o(older_q),
      .mismatch_o(mismatch[1])
  );

  pgh_tmr_reg #(
      .Width($bits(deficit_q))
  ) u_deficit (
      .clk_i,
      .rst_ni,
      .d_i(deficit_d),
      .q_o(deficit_q),
      .mismatch_o(mismatch[2])
  );

  pgh_tmr_reg #(
      .Width($bits(booking_q))
  ) u_booking (
      .clk_i,
      .rst_ni,
      .d_i(booking_d),
      .q_o(booking_q),
      .mismatch_o(mismatch[3])
  );

  pgh_tmr_reg #(
      .Width($bits(booked_q))
  ) u_booked (
      .clk_i,
      .rst_ni,
      .d_i(booked_d),
      .q_o(booked_q),
      .mismatch_o(mismatch[6])
  );

  pgh_tmr_reg #(
      .Width($bits(usage_cost_q))
  ) u_usage_cost (
      .clk_i,
      .rst_ni,
      .d_i(usage_cost_d),
      .q_o(usage_cost_q),
      .mismatch_o(mismatch[7])
  );

  pgh_tmr_reg #(
      .Width($bits(control_t)),
      .ResetValue(ControlReset)
  ) u_control (
      .clk_i,
      .rst_ni,
      .d_i(control_d),
      .q_o(control_q),
      .mismatch_o(mismatch[4])
  );

  pgh_tmr_reg #(
      .Width($bits(decision_t))
  ) u_decision (
      .clk_i,
      .rst_ni,
      .d_i(decision_d),
      .q_o(decision_q),
      .mismatch_o(mismatch[5])
  );

  assign tmr_mismatch_o = (|mismatch) || core_mismatch;

  // Count engine cycles per partition
  logic [Partitions-1:0][EngineIndexWidth:0] busy_count;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      busy_count[p] = '0;
      for (int e = 0; e < Engines; e++) begin
        if (busy_i[e] && busy_partition_i[e] == partition_t'(p))
          busy_count[p] = busy_count[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_cycles_q <= '0;
    end else begin
      for (int p = 0; p < Partitions; p++) begin
        engine_cycles_q[p] <= engine_cycles_q[p] + CounterWidth'(busy_count[p]);
      end
    end
  end

  assign engine_cycles_o = engine_cycles_q;

  // Hold ready low through reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Report ranks, counting the costs still on their way into the booking
  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      rank_o[p] = rank_t'(wide_t'(deficit_q[p]) - wide_t'(booking_q[p]) - wide_t'(booked_q[p]));
    end
  end

  // Verdicts
  `PGH_ASSERT(VerdictChannel, ready_valid_i && ready_ready_o |-> int'(ready_i.channel) < Channels)
  `PGH_ASSERT(VerdictStep, ready_valid_i && ready_ready_o |-> ready_i.step <= StepRaw)
  `PGH_ASSERT(VerdictPartition, insert |-> int'(ready_i.partition) < Partitions)

  // Decision timing
  `PGH_ASSERT(DecisionInPeriod, core_done == (control_q.sampled && control_q.phase == CommitPhase))

  // Loads
  `PGH_ASSERT_STABLE(LoadStable, load_valid_o, load_ready_i, load_o)
  `PGH_ASSERT(QueueBound, int'(control_q.command_count) - int'(load_pop) + $countones(commit_valid)
              <= Engines)
  for (genvar j = 0; j < Engines; j++) begin : gen_engine_checks
    `PGH_ASSERT(LoadStartPending, engine_load_start_i[j] |-> control_q.pending[j])
    `PGH_ASSERT(CommitFreeEngine, commit_engine[j] |-> decision_q.free[j] && !control_q.pending[j])
    `PGH_ASSERT(UsageHasJob, usage_valid_i[j] |-> control_q.job_count[j] != '0)
    `PGH_ASSERT(UsagePartition, usage_valid_i[j] |-> int'(usage_i[j].partition) < Partitions)
    `PGH_ASSERT(BusyPartition, busy_i[j] |-> int'(busy_partition_i[j]) < Partitions)
    `PGH_ASSERT(CommitJobRoom,
                commit_engine[j] |-> int'(control_q.job_count[j]) - int'(usage_valid_i[j]) < 2)
  end

  // Matching validity
  for (genvar i = 0; i < Channels; i++) begin : gen_channel_checks
    `PGH_ASSERT(AcceptHasBuffer, accept_valid[i] |-> commit_valid[i])
    `PGH_ASSERT(
        CommitSource,
        commit_valid[i] |-> commit_source[i].valid && commit_source[i].channel == channel_t'(i))
    `PGH_ASSERT(CommitRequested, commit_valid[i] |-> decision_q.request[i][accept_engine[i]])
    `PGH_ASSERT(LongWithoutCreditFree,
                commit_valid[i] && commit_source[i].long_decode &&
                !positive[partition_index_t'(commit_command[i].job.partition)] |->
                commit_free[accept_engine[i]])
    `PGH_ASSERT(CommitMasked,
                commit_valid[i] |->
            config_i[partition_index_t'(commit_command[i].job.partition)]
                .engine_mask[commit_command[i].engine])
    for (genvar k = i + 1; k < Channels; k++) begin : gen_pair
      `PGH_ASSERT(CommitEngineOnce,
                  commit_valid[i] && commit_valid[k] |-> accept_engine[i] != accept_engine[k])
    end
  end
  `PGH_ASSERT(CommitEntryPerChannel, $countones(commit_entry) == $countones(commit_valid))

  // Long decodes committed and first long decodes marked, per partition
  logic [Partitions-1:0][Channels-1:0] commit_long_of;
  logic [Partitions-1:0][Entries-1:0] first_long_of;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      for (int i = 0; i < Channels; i++) begin
        commit_long_of[p][i] = commit_valid[i] && commit_source[i].long_decode &&
            commit_source[i].partition == partition_t'(p);
      end
      for (int b = 0; b < Entries; b++) begin
        first_long_of[p][b] = decision_q.first_long[b] && table_q[b].valid &&
            table_q[b].partition == partition_t'(p);
      end
    end
  end

  // Recompute the charge, snapshots and booking sums step by step
  // These references feed only the assertions below, which check that the parallel forms
  // above give the same values in every cycle.
  wide_t [Partitions-1:0] deficit_stepped;
  wide_t [Partitions-1:0] deficit_chosen;
  logic [Partitions-1:0][BookingSumWidth-1:0] booked_commits;

  always_comb begin
    for (int p = 0; p < Partitions; p++) begin
      wide_t charged;
      wide_t floored;
      wide_t free_charged;
      wide_t free_limit;
      charged = wide_t'(deficit_q[p]) - wide_t'(usage_cycles_q[p]);
      floored = (charged < wide_t'(DeficitFloor)) ? wide_t'(DeficitFloor) : charged;
      free_charged = floored - wide_t'(usage_free_q[p]);
      free_limit = (floored < 0) ? floored : '0;
      deficit_stepped[p] = (free_charged < free_limit) ? free_limit : free_charged;

      deficit_chosen[p] = deficit_used[p];
      if (idle_drop[p]) deficit_chosen[p] = '0;
      if (credit_taken[p]) deficit_chosen[p] = deficit_credited[p];

      booked_commits[p] = '0;
      for (int i = 0; i < Channels; i++) begin
        if (commit_valid[i] && commit_command[i].job.partition == partition_t'(p)) begin
          booked_commits[p] = booked_commits[p] + BookingSumWidth'(commit_cost[i]);
        end
      end
    end
  end

  // Deficit and booking bounds
  for (genvar p = 0; p < Partitions; p++) begin : gen_partition_checks
    `PGH_ASSERT(ChargeInOneStep, deficit_used[p] == deficit_stepped[p])
    `PGH_ASSERT(RankOfChosenDeficit,
                rank_snapshot_d[p] == rank_t'(deficit_chosen[p] - booking_next[p]))
    `PGH_ASSERT(EstimateOfChosenDeficit,
                estimate_snapshot_d[p] == rank_t'(deficit_chosen[p] - (booking_next[p] >>> 1)))
    `PGH_ASSERT(CapOfChosenDeficit, capped_d[p] == (deficit_chosen[p] >= credit_cap[p]))
    `PGH_ASSERT(BookedFromCommits, booked_d[p] == booked_commits[p])
    `PGH_ASSERT(DeficitBounds,
                int'(deficit_q[p]) >= DeficitFloor && int'(deficit_q[p]) <= DeficitMax)
    `PGH_ASSERT(FloorOnlyInDebt,
                wide_t'(deficit_q[p]) - wide_t'(usage_cycles_q[p]) <= wide_t'(DeficitFloor) |->
                deficit_q[p] < 0)
    `PGH_ASSERT(IdleCreditDropped, sample && !backlog[p] |=> int'(deficit_q[p]) <= 0)
    `PGH_ASSERT(RoundWithinCap,
                sample && replenish && counted[p] && deficit_used[p] < credit_cap[p] |->
                deficit_credited[p] <= credit_cap[p])
    `PGH_ASSERT(CappedOutOfRound, sample && control_q.capped[p] |-> !counted[p])
    `PGH_ASSERT(CappedAfterSample,
                sample |=> control_q.capped[p] == (wide_t'(deficit_q[p]) >= $past(credit_cap[p])))
    `PGH_ASSERT(OneLongPerSlot, $countones(commit_long_of[p]) <= 1)
    `PGH_ASSERT(OneFirstLong, $countones(first_long_of[p]) <= 1)
    `PGH_ASSERT(BookingNoUnderflow, usage_cost_q[p] <= SumWidth'(booking_q[p]))
    `PGH_ASSERT(BookingNoOverflow, booking_sum[p] <= wide_t'(BookingMax))
    `PGH_ASSERT(BookedAfterCommit, booked_q[p] != '0 |-> $past(core_done))
  end

endmodule
