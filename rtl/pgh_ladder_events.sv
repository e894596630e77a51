// Ladder event stage

module pgh_ladder_events
  import pgh_pkg::*;
  import pgh_ladder_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions,
    parameter int unsigned Contexts   = NumContexts
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  partition_config_t [Partitions-1:0] config_i,
    input  context_entry_t    [  Contexts-1:0] entry_i,
    // event sources
    input  logic                               error_valid_i,
    output logic                               error_ready_o,
    input  context_t                           error_context_i,
    input  logic                               stranded_valid_i,
    input  context_t                           stranded_context_i,
    input  logic                               read_done_valid_i,
    output logic                               read_done_ready_o,
    input  read_done_t                         read_done_i,
    input  logic              [NumEngines-1:0] decode_valid_i,
    output logic              [NumEngines-1:0] decode_ready_o,
    input  decode_result_t    [NumEngines-1:0] decode_i,
    input  logic              [    NumBch-1:0] bch_valid_i,
    output logic              [    NumBch-1:0] bch_ready_o,
    input  bch_result_t       [    NumBch-1:0] bch_i,
    input  logic                               admission_valid_i,
    output logic                               admission_ready_o,
    input  admission_t                         admission_i,
    input  logic                               booking_valid_i,
    input  context_t                           booking_context_i,
    // context and queue updates
    input  logic                               append_block_i,
    output logic                               write_valid_o,
    output context_t                           write_context_o,
    output context_entry_t                     write_entry_o,
    output logic                               append_valid_o,
    output queue_t                             append_queue_o,
    output context_t                           append_context_o,
    // descriptor RAM
    output logic                               descriptor_write_o,
    output context_t                           descriptor_write_address_o,
    output nand_address_t                      descriptor_write_data_o,
    input  logic                               descriptor_busy_i,
    output logic                               descriptor_read_o,
    output context_t                           descriptor_read_address_o,
    input  logic                               descriptor_error_i,
    input  nand_address_t                      descriptor_data_i,
    // outputs
    output logic                               ready_valid_o,
    input  logic                               ready_ready_i,
    output read_verdict_t                      ready_o,
    output logic                               release_valid_o,
    output buffer_t                            release_buffer_o,
    output logic                               open_valid_o,
    input  logic                               open_ready_i,
    output slot_open_t                         open_o,
    output logic                               finish_valid_o,
    input  logic                               finish_ready_i,
    output slot_finish_t                       finish_o,
    output logic                               refresh_valid_o,
    input  logic                               refresh_ready_i,
    output refresh_request_t                   refresh_o,
    // patrol accounting
    output logic                               booked_o,
    output logic                               refund_valid_o,
    output partition_t                         refund_partition_o,
    output step_t                              refund_step_o,
    output logic                               patrol_result_valid_o,
    output patrol_result_t                     patrol_result_o,
    output logic                               busy_o,
    output logic                               tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned HostContexts = host_contexts_of(Contexts, Partitions);
  localparam int unsigned PartitionBits = partition_bits_of(Partitions);

  localparam int unsigned SourceError = 0;
  localparam int unsigned SourceStranded = 1;
  localparam int unsigned SourceReadDone = 2;
  localparam int unsigned SourceDecode = 3;
  localparam int unsigned SourceBch = SourceDecode + NumEngines;
  localparam int unsigned SourceAdmission = SourceBch + NumBch;
  localparam int unsigned SourceBooking = SourceAdmission + 1;
  localparam int unsigned NumSources = SourceBooking + 1;
  localparam int unsigned SourceWidth = $clog2(NumSources);

  typedef enum logic [1:0] {
    RefreshIdle = 2'd0,
    RefreshWaiting = 2'd1,
    RefreshReading = 2'd2
  } refresh_state_e;

  typedef struct packed {
    logic ready;
    logic release_buffer;
    logic open;
    logic finish;
    logic refresh;
    refresh_state_e refresh_state;
  } flags_t;

  typedef struct packed {
    partition_t partition;
    channel_t channel;
    context_t context_id;
    logic reason_step;
    logic reason_corrected;
    logic reason_uncorrectable;
  } refresh_pending_t;

  flags_t flags_d, flags_q;
  logic flags_mismatch;
  read_verdict_t ready_d, ready_q;
  buffer_t release_d, release_q;
  slot_open_t open_d, open_q;
  slot_finish_t finish_d, finish_q;
  slot_finish_t held_finish_d, held_finish_q;
  refresh_request_t refresh_d, refresh_q;
  refresh_pending_t pending_d, pending_q;
  logic ready_mismatch;
  logic release_mismatch;
  logic open_mismatch;
  logic finish_mismatch;
  logic held_finish_mismatch;
  logic refresh_mismatch;
  logic pending_mismatch;
  logic arbiter_mismatch;

  localparam int unsigned PickWidth = SourceWidth + ContextWidth + PartitionWidth + ChannelWidth +
      1;

  logic [NumSources-1:0] request;
  context_t [NumSources-1:0] source_context;
  context_t picked_target;
  partition_t pick_partition;
  channel_t pick_channel;
  partition_t picked_partition;
  channel_t picked_channel;
  logic [NumSources-1:0] candidates;
  logic pick_valid;
  logic [SourceWidth-1:0] pick_index;
  logic [PickWidth-1:0] pick_d;
  logic [PickWidth-1:0] pick_q;
  logic pick_mismatch;
  logic picked;
  logic source_valid;
  logic [SourceWidth-1:0] source;
  logic accept;

  // Outcome of the selected event
  context_t target;
  context_entry_t entry;
  context_entry_t next_entry;
  logic [ZeroCountWidth-1:0] erased_threshold;
  logic [2:0] retry_count;
  logic soft_enable;
  step_t refresh_step;
  logic [CorrectedWidth-1:0] refresh_corrected;
  logic state_ok;
  logic need_ready;
  logic need_release;
  logic need_open;
  logic need_finish;
  logic need_refresh;
  logic need_append;
  read_verdict_t action_ready;
  buffer_t action_release;
  slot_finish_t action_finish;
  logic reason_step;
  logic reason_corrected;
  logic reason_uncorrectable;
  logic target_patrol;
  logic need_park;
  logic held_patrol;
  logic held_leaves;

  // Arbitrate between event sources
  always_comb begin
    request = '0;
    request[SourceError] = error_valid_i;
    request[SourceStranded] = stranded_valid_i;
    request[SourceReadDone] = read_done_valid_i;
    request[SourceDecode+:NumEngines] = decode_valid_i;
    request[SourceBch+:NumBch] = bch_valid_i;
    request[SourceAdmission] = admission_valid_i;
    request[SourceBooking] = booking_valid_i;
  end

  always_comb begin
    source_context = '0;
    source_context[SourceError] = error_context_i;
    source_context[SourceStranded] = stranded_context_i;
    source_context[SourceReadDone] = read_done_i.context_id;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      source_context[SourceDecode+e] = decode_i[e].context_id;
    end
    for (int unsigned b = 0; b < NumBch; b++) begin
      source_context[SourceBch+b] = bch_i[b].context_id;
    end
    source_context[SourceAdmission] = admission_i.context_id;
    source_context[SourceBooking]   = booking_context_i;
  end

  // Pick the next event and its context one cycle ahead
  // The choice is registered to keep the arbiter off the context update. The source taken in
  // this cycle sits out the next choice. A source that has dropped its request or moved to
  // another context by the time its turn comes is skipped, because the booking and the
  // stranded sources can change their context while they wait.
  always_comb begin
    candidates = request;
    if (picked) candidates[source] = 1'b0;
  end

  pgh_ladder_arbiter #(
      .Width(NumSources)
  ) u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (candidates),
      .advance_i     (pick_valid),
      .valid_o       (pick_valid),
      .index_o       (pick_index),
      .tmr_mismatch_o(arbiter_mismatch)
  );

  // Look up the queue of the picked context early
  // A context keeps its partition and channel from its admission until it is freed, and no
  // event is taken for a free context other than its admission, so the lookup stays current.
  always_comb begin
    if (pick_index == SourceWidth'(SourceAdmission)) begin
      pick_partition = admission_i.partition;
      pick_channel   = admission_i.channel;
    end else begin
      pick_partition = entry_i[source_context[pick_index]].partition;
      pick_channel   = entry_i[source_context[pick_index]].channel;
    end
  end

  assign pick_d = {
    pick_valid, pick_index, source_context[pick_index], pick_partition, pick_channel
  };

  pgh_tmr_reg #(
      .Width(PickWidth)
  ) u_pick (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pick_d),
      .q_o       (pick_q),
      .mismatch_o(pick_mismatch)
  );

  assign {picked, source, picked_target, picked_partition, picked_channel} = pick_q;
  assign source_valid = picked && request[source] && source_context[source] == picked_target;

  // Decide the action for the selected event
  always_comb begin
    decode_result_t decode;
    bch_result_t bch;
    logic finishes_read;

    decode = decode_i[0];
    bch = bch_i[0];
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (source == SourceWidth'(SourceDecode + e)) decode = decode_i[e];
    end
    for (int unsigned b = 0; b < NumBch; b++) begin
      if (source == SourceWidth'(SourceBch + b)) bch = bch_i[b];
    end

    target = picked_target;
    entry = entry_i[target];
    erased_threshold = config_i[picked_partition].erased_threshold;
    retry_count = config_i[picked_partition].retry_count;
    soft_enable = config_i[picked_partition].soft_enable;
    refresh_step = config_i[picked_partition].refresh_step;
    refresh_corrected = config_i[picked_partition].refresh_corrected;
    next_entry = entry;
    state_ok = 1'b0;
    need_ready = 1'b0;
    need_release = 1'b0;
    need_open = 1'b0;
    need_finish = 1'b0;
    need_append = 1'b0;
    finishes_read = 1'b0;
    action_ready = '0;
    action_release = read_done_i.buffer;
    action_finish = '0;
    action_finish.context_id = target;
    action_finish.step = entry.step;

    if (source == SourceWidth'(SourceError)) begin
      // Lost descriptor word
      // The read never reached a channel, so it holds no buffer, and the issue stage has
      // already dropped its claim.
      state_ok = (entry.state == ContextReading);
      need_finish = 1'b1;
      action_finish.status = StatusMemoryError;
    end else if (source == SourceWidth'(SourceStranded)) begin
      // Relink a context whose queue link was lost
      state_ok = (entry.state == ContextStranded);
      need_append = 1'b1;
    end else if (source == SourceWidth'(SourceReadDone)) begin
      state_ok = (entry.state == ContextReading) && (entry.step == read_done_i.step);
      if (read_done_i.status == ReadChannelError) begin
        need_release = 1'b1;
        need_finish = 1'b1;
        action_finish.status = StatusChannelError;
      end else if (read_done_i.status == ReadMemoryError) begin
        need_release = 1'b1;
        need_finish = 1'b1;
        action_finish.status = StatusMemoryError;
      end else if (entry.step == StepHard && read_done_i.zero_count <= erased_threshold) begin
        need_release = 1'b1;
        need_finish = 1'b1;
        action_finish.status = StatusErased;
        action_finish.erased_fill = 1'b1;
      end else begin
        need_ready = 1'b1;
        action_ready.verdict = VerdictDecode;
        action_ready.buffer = read_done_i.buffer;
        action_ready.channel = entry.channel;
        action_ready.partition = entry.partition;
        action_ready.context_id = target;
        action_ready.step = entry.step;
        next_entry.state = ContextDecoding;
      end
    end else if (source < SourceWidth'(SourceBch)) begin
      state_ok = (entry.state == ContextDecoding) && (decode.context_id == target) &&
          (entry.step == decode.step) &&
          (decode.status == DecodeMemoryError ||
           (decode.status == DecodeRaw) == (entry.step == StepRaw));
      case (decode.status)
        DecodeConverged, DecodeRaw: begin
          next_entry.state = ContextChecking;
          next_entry.iterations = decode.iterations;
          next_entry.corrected = decode.corrected;
        end
        DecodeFailed: begin
          need_append = 1'b1;
          next_entry.step = next_step(entry.step, retry_count, soft_enable);
        end
        default: begin
          need_finish = 1'b1;
          action_finish.status = StatusMemoryError;
        end
      endcase
    end else if (source < SourceWidth'(SourceAdmission)) begin
      state_ok = (entry.state == ContextChecking) && (bch.context_id == target) &&
          (entry.step == bch.step) &&
          (bch.status == BchMemoryError || (bch.status == BchRaw) == (entry.step == StepRaw));
      case (bch.status)
        BchCorrected: begin
          need_finish = 1'b1;
          finishes_read = 1'b1;
          action_finish.status = StatusOk;
          action_finish.iterations = entry.iterations;
          action_finish.ldpc_corrected = entry.corrected;
          action_finish.bch_corrected = bch.corrected;
          action_finish.sector_follows = 1'b1;
        end
        BchFailed: begin
          need_append = 1'b1;
          next_entry.step = next_step(entry.step, retry_count, soft_enable);
        end
        BchRaw: begin
          need_finish = 1'b1;
          finishes_read = 1'b1;
          action_finish.status = StatusUncorrectable;
          action_finish.sector_follows = 1'b1;
        end
        default: begin
          need_finish = 1'b1;
          action_finish.status = StatusMemoryError;
        end
      endcase
    end else if (source == SourceWidth'(SourceBooking)) begin
      // Queue a parked patrol step once its cost is booked
      state_ok = (entry.state == ContextParked);
      need_append = 1'b1;
    end else begin
      // Admit a descriptor or a patrol read
      state_ok = (entry.state == ContextFree);
      next_entry = '0;
      next_entry.partition = admission_i.partition;
      next_entry.channel = admission_i.channel;
      need_open = !admission_i.patrol;
      action_finish.step = StepHard;
      if (admission_i.malformed) begin
        need_finish = 1'b1;
        action_finish.status = StatusDescriptorError;
      end else begin
        need_append = 1'b1;
      end
    end

    // Park a patrol step until the scrub unit has booked its cost. A relinked step keeps
    // the booking it already holds.
    target_patrol = (target >= context_t'(HostContexts));
    need_park = need_append && target_patrol && source != SourceWidth'(SourceStranded) &&
        source != SourceWidth'(SourceBooking);
    if (need_park) need_append = 1'b0;

    if (need_finish) next_entry.state = ContextFinished;
    if (need_append) next_entry.state = ContextQueued;
    if (need_park) next_entry.state = ContextParked;

    // Post a refresh when a read crosses a threshold or fails
    reason_step = finishes_read && (refresh_step != '0) && (action_finish.step >= refresh_step);
    reason_corrected = finishes_read && (refresh_corrected != '0) &&
        (action_finish.ldpc_corrected >= refresh_corrected);
    reason_uncorrectable = finishes_read && (action_finish.status == StatusUncorrectable);
    need_refresh = reason_step || reason_corrected || reason_uncorrectable;
    action_finish.refresh = need_refresh;
  end

  // Take the event only when every output it needs is free
  assign accept = source_valid && !append_block_i &&
      (!need_ready || !flags_q.ready) &&
      (!need_release || !flags_q.release_buffer) &&
      (!need_open || (!flags_q.open && !flags_q.finish)) &&
      (!need_finish || (!flags_q.finish && flags_q.refresh_state == RefreshIdle)) &&
      (!need_refresh || !flags_q.refresh);

  assign error_ready_o = accept && (source == SourceWidth'(SourceError));
  assign read_done_ready_o = accept && (source == SourceWidth'(SourceReadDone));
  assign admission_ready_o = accept && (source == SourceWidth'(SourceAdmission));
  for (genvar e = 0; e < NumEngines; e++) begin : gen_decode_ready
    assign decode_ready_o[e] = accept && (source == SourceWidth'(SourceDecode + e));
  end
  for (genvar b = 0; b < NumBch; b++) begin : gen_bch_ready
    assign bch_ready_o[b] = accept && (source == SourceWidth'(SourceBch + b));
  end

  assign write_valid_o = accept;
  assign write_context_o = target;
  assign write_entry_o = next_entry;
  assign append_valid_o = accept && need_append;
  assign append_queue_o = queue_of(picked_channel, picked_partition, PartitionBits);
  assign append_context_o = target;

  // Report patrol bookings, steps that end without a decode, and patrol outcomes
  assign booked_o = accept && (source == SourceWidth'(SourceBooking));
  assign refund_valid_o = accept && target_patrol && entry.state == ContextReading && need_finish;
  assign refund_partition_o = entry.partition;
  assign refund_step_o = entry.step;

  // Report a finish that waits for its refresh address when it leaves, because a lost
  // descriptor word turns it into a memory error
  assign held_patrol = pending_q.context_id >= context_t'(HostContexts);
  assign held_leaves = flags_q.refresh_state == RefreshReading;

  always_comb begin
    patrol_result_valid_o = accept && target_patrol && need_finish && !need_refresh;
    patrol_result_o = '{
        partition: entry.partition,
        status: action_finish.status,
        step: action_finish.step,
        corrected: action_finish.ldpc_corrected
    };
    if (held_leaves) begin
      patrol_result_valid_o = held_patrol;
      patrol_result_o = '{
          partition: pending_q.partition,
          status: descriptor_error_i ? StatusMemoryError : held_finish_q.status,
          step: held_finish_q.step,
          corrected: held_finish_q.ldpc_corrected
      };
    end
  end

  assign descriptor_write_o = accept && (source == SourceWidth'(SourceAdmission));
  assign descriptor_write_address_o = target;
  assign descriptor_write_data_o = admission_i.address;

  // Load the output registers
  always_comb begin
    flags_d = flags_q;
    ready_d = ready_q;
    release_d = release_q;
    open_d = open_q;
    finish_d = finish_q;
    held_finish_d = held_finish_q;
    refresh_d = refresh_q;
    pending_d = pending_q;

    if (ready_ready_i) flags_d.ready = 1'b0;
    flags_d.release_buffer = 1'b0;
    if (open_ready_i) flags_d.open = 1'b0;
    if (finish_valid_o && finish_ready_i) flags_d.finish = 1'b0;
    if (refresh_ready_i) flags_d.refresh = 1'b0;

    if (accept && need_ready) begin
      flags_d.ready = 1'b1;
      ready_d = action_ready;
    end
    if (accept && need_release) begin
      flags_d.release_buffer = 1'b1;
      release_d = action_release;
    end
    if (accept && need_open) begin
      flags_d.open = 1'b1;
      open_d.context_id = target;
      open_d.partition = admission_i.partition;
      open_d.tag = admission_i.tag;
      open_d.destination = admission_i.destination;
    end
    if (accept && need_finish && !need_refresh) begin
      flags_d.finish = 1'b1;
      finish_d = action_finish;
    end

    // Fetch the NAND address before a refresh finish leaves
    if (accept && need_refresh) begin
      flags_d.refresh_state = RefreshWaiting;
      held_finish_d = action_finish;
      pending_d.partition = entry.partition;
      pending_d.channel = entry.channel;
      pending_d.context_id = target;
      pending_d.reason_step = reason_step;
      pending_d.reason_corrected = reason_corrected;
      pending_d.reason_uncorrectable = reason_uncorrectable;
    end
    if (flags_q.refresh_state == RefreshWaiting && !descriptor_busy_i) begin
      flags_d.refresh_state = RefreshReading;
    end
    if (flags_q.refresh_state == RefreshReading) begin
      flags_d.refresh_state = RefreshIdle;
      flags_d.finish = 1'b1;
      finish_d = held_finish_q;
      if (descriptor_error_i) begin
        finish_d.status  = StatusMemoryError;
        finish_d.refresh = 1'b0;
      end else begin
        flags_d.refresh = 1'b1;
        refresh_d.partition = pending_q.partition;
        refresh_d.channel = pending_q.channel;
        refresh_d.address = descriptor_data_i;
        refresh_d.reason_step = pending_q.reason_step;
        refresh_d.reason_corrected = pending_q.reason_corrected;
        refresh_d.reason_uncorrectable = pending_q.reason_uncorrectable;
      end
    end
  end

  assign descriptor_read_o = (flags_q.refresh_state == RefreshWaiting) && !descriptor_busy_i;
  assign descriptor_read_address_o = pending_q.context_id;

  pgh_tmr_reg #(
      .Width($bits(flags_t))
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flags_d),
      .q_o       (flags_q),
      .mismatch_o(flags_mismatch)
  );

  // Vote every output register
  // The NAND address of a refresh and the counts of a finish are voted with the context ids
  // and slot numbers they travel with, because no later check covers them.
  pgh_tmr_reg #(
      .Width($bits(read_verdict_t))
  ) u_ready (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ready_d),
      .q_o       (ready_q),
      .mismatch_o(ready_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(buffer_t))
  ) u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (release_d),
      .q_o       (release_q),
      .mismatch_o(release_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(slot_open_t))
  ) u_open (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (open_d),
      .q_o       (open_q),
      .mismatch_o(open_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(slot_finish_t))
  ) u_finish (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (finish_d),
      .q_o       (finish_q),
      .mismatch_o(finish_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(slot_finish_t))
  ) u_held_finish (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (held_finish_d),
      .q_o       (held_finish_q),
      .mismatch_o(held_finish_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(refresh_request_t))
  ) u_refresh (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (refresh_d),
      .q_o       (refresh_q),
      .mismatch_o(refresh_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(refresh_pending_t))
  ) u_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(pending_mismatch)
  );

  assign ready_valid_o = flags_q.ready;
  assign ready_o = ready_q;
  assign release_valid_o = flags_q.release_buffer;
  assign release_buffer_o = release_q;
  assign open_valid_o = flags_q.open;
  assign open_o = open_q;

  // Hold a finish behind any pending open so that completion never sees a finish for a slot
  // it has not opened yet
  assign finish_valid_o = flags_q.finish && !flags_q.open;
  assign finish_o = finish_q;
  assign refresh_valid_o = flags_q.refresh;
  assign refresh_o = refresh_q;
  assign busy_o = flags_q.ready || flags_q.release_buffer || flags_q.open || flags_q.finish ||
      flags_q.refresh || (flags_q.refresh_state != RefreshIdle);
  assign tmr_mismatch_o = flags_mismatch || pick_mismatch || arbiter_mismatch || ready_mismatch ||
      release_mismatch || open_mismatch || finish_mismatch || held_finish_mismatch ||
      refresh_mismatch || pending_mismatch;

  // Check every event against its context
  `PGH_ASSERT(EventMatchesContext, accept |-> state_ok)
  `PGH_ASSERT(
      PickedQueueCurrent,
      accept |-> (next_entry.partition == picked_partition && next_entry.channel == picked_channel))
  logic retry_taken;
  assign retry_taken = accept && (need_append || need_park) &&
      source != SourceWidth'(SourceStranded) && source != SourceWidth'(SourceAdmission) &&
      source != SourceWidth'(SourceBooking);
  `PGH_ASSERT(RawOnlyAtLastStep, retry_taken |-> (entry.step != StepRaw))
  `PGH_ASSERT(OneOutcome, accept |-> !(need_finish && (need_append || need_ready)))
  `PGH_ASSERT(OnePatrolResult, !(held_leaves && accept && need_finish))
  `PGH_ASSERT_STABLE(ReadyStable, ready_valid_o, ready_ready_i, ready_o)
  `PGH_ASSERT_STABLE(OpenStable, open_valid_o, open_ready_i, open_o)
  `PGH_ASSERT_STABLE(FinishStable, finish_valid_o, finish_ready_i, finish_o)
  `PGH_ASSERT_STABLE(RefreshStable, refresh_valid_o, refresh_ready_i, refresh_o)

endmodule
