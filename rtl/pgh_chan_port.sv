// Channel port

module pgh_chan_port
  import pgh_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 command_valid_i,
    output logic                                 command_ready_o,
    input  read_command_t                        command_i,
    output logic                                 req_valid_o,
    input  logic                                 req_ready_i,
    output nand_request_t                        req_o,
    input  logic                                 data_valid_i,
    output logic                                 data_ready_o,
    input  logic          [ChannelBeatWidth-1:0] data_i,
    input  logic                                 data_last_i,
    input  logic                                 data_error_i,
    input  logic          [ RequestTagWidth-1:0] data_tag_i,
    input  logic          [ChanTimeoutWidth-1:0] timeout_i,
    output logic                                 bind_request_o,
    output partition_t                           bind_partition_o,
    input  logic                                 bind_grant_i,
    input  buffer_t                              bind_buffer_i,
    output logic                                 write_valid_o,
    output buffer_write_t                        write_o,
    output logic                                 done_valid_o,
    input  logic                                 done_pop_i,
    output read_done_t                           done_o,
    output logic                                 idle_o,
    output logic          [                 1:0] fault_count_o,
    output ram_event_t                           ram_event_o,
    output logic                                 tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned BeatWidth = $clog2(BeatsPerCodeword);
  localparam int unsigned LaneBeatWidth = $clog2(BeatsPerColumn);
  localparam int unsigned CountWidth = $clog2(MaxOutstandingReads + 1);
  localparam int unsigned ShiftBits = Circulant - ChannelBeatWidth;
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(BeatsPerCodeword - 1);
  localparam logic [LaneBeatWidth-1:0] FirstLaneBeat = '0;
  localparam logic [LaneBeatWidth-1:0] LastLaneBeat = '1;

  typedef logic [RequestTagWidth-1:0] tag_t;

  typedef enum logic [1:0] {
    TransferCenter = 2'd0,
    TransferLow    = 2'd1,
    TransferHigh   = 2'd2
  } transfer_e;

  typedef struct packed {
    context_t     context_id;
    step_t        step;
    partition_t   partition;
    buffer_t      buffer;
    read_kind_e   kind;
    tag_t         tag;
    read_status_e status;
  } slot_t;

  typedef struct packed {
    logic                  running;
    logic                  head;
    logic [CountWidth-1:0] used;
    logic [CountWidth-1:0] requested;
    logic [CountWidth-1:0] finished;
    logic                  request_valid;
    logic                  request_dead;
    tag_t                  tag_next;
    logic                  streaming;
    logic                  bound;
    transfer_e             transfer;
    logic [BeatWidth-1:0]  beat;
    logic                  drop;
    tag_t                  drop_tag;
    logic                  orphan;
    logic [1:0]            fault_count;
    logic                  channel_error;
    logic                  memory_error;
    logic                  epoch;
    logic                  column_valid;
    transfer_e             column_transfer;
    buffer_t               column_buffer;
    column_t               column_index;
    logic                  fetch;
    logic                  fetch_epoch;
    logic                  return_epoch;
    column_t               fetch_column;
    slot_t [1:0]           slot;
  } control_t;

  typedef struct packed {
    nand_request_t                  request;
    logic [1:0][ZeroCountWidth-1:0] slot_zeros;
    logic [ZeroCountWidth-1:0]      zeros;
  } held_t;

  control_t control_d, control_q;
  held_t held_d, held_q;
  logic [ChanTimeoutWidth-1:0] timer_d, timer_q;

  logic [ShiftBits-1:0] shift_d, shift_q;
  logic [Circulant-1:0] column_data_d, column_data_q;
  logic [Circulant-1:0] low_q;

  logic merge_request, merge_write, merge_init_done;
  column_t merge_address;
  logic commanded_buffer;
  logic merge_read_valid, merge_uncorrectable;
  logic merge_mismatch, control_mismatch, held_mismatch, timer_mismatch;
  logic [Circulant-1:0] merge_read_data;

  logic receive_slot, tail_slot, receiving, sensing;
  buffer_t   receive_buffer;
  transfer_e final_transfer;
  logic accept_command, request_fire, accept_beat;
  logic tag_match, live, bind_wait, data_beat, drop_beat, run_start;
  logic at_count, keep_beat, transfer_end, finish;
  logic framing_fault, timeout_fault, fault, counting;
  logic [CountWidth-1:0] failing_reads, bound_reads;
  logic memory_error_now;
  logic [ZeroCountWidth-1:0] beat_zeros, zeros_total;
  logic [LaneBeatWidth-1:0] lane_beat;

  // Count zero bits of one beat
  always_comb begin
    beat_zeros = '0;
    for (int bit_index = 0; bit_index < ChannelBeatWidth; bit_index++) begin
      beat_zeros = beat_zeros + ZeroCountWidth'(!data_i[bit_index]);
    end
  end

  // Locate the receiving and free slots
  always_comb begin
    receive_slot = control_q.head ^ control_q.finished[0];
    tail_slot = control_q.head ^ control_q.used[0];
    receive_buffer = control_q.slot[receive_slot].buffer;
    receiving = (control_q.requested > control_q.finished) && !control_q.orphan;
    final_transfer = (control_q.slot[receive_slot].kind == ReadSoft) ? TransferHigh :
        TransferCenter;
    lane_beat = control_q.beat[LaneBeatWidth-1:0];

    // Time the answer of the live reads
    // A presented request counts as well, and a beat of the receiving read that waits for its
    // buffer holds the timer. The compare uses the registered count, so a timeout takes effect
    // before a beat of the same cycle.
    live = receiving || (control_q.request_valid && !control_q.request_dead);
    tag_match = data_tag_i == control_q.slot[receive_slot].tag;
    bind_wait = data_valid_i && receiving && tag_match && !control_q.bound;
    timeout_fault = live && (timeout_i != '0) && (timer_q >= timeout_i);
  end

  always_comb begin
    control_d = control_q;
    held_d = held_q;
    timer_d = timer_q;
    shift_d = shift_q;
    column_data_d = column_data_q;

    // Take the next command only once no request is left sensing. Its read counts in the
    // partition quota from its issue, and the sequencer cannot start the next sense before
    // the current one ends, so an earlier command would only hold a quota place idle.
    sensing = control_q.request_valid ||
        (control_q.requested != control_q.finished + CountWidth'(control_q.streaming));

    // Handshakes
    // Every beat that is not the receiving read's is taken at once and dropped.
    command_ready_o = control_q.running && (control_q.used < CountWidth'(MaxOutstandingReads)) &&
        !sensing;
    accept_command = command_valid_i && command_ready_o;
    request_fire = control_q.request_valid && req_ready_i;
    data_ready_o = control_q.running && receiving && control_q.bound;
    if (!(receiving && tag_match) || timeout_fault) data_ready_o = control_q.running;
    accept_beat = data_valid_i && data_ready_o;

    // Classify the beat
    memory_error_now = merge_read_valid && merge_uncorrectable &&
        (control_q.return_epoch == control_q.epoch);
    data_beat = accept_beat && receiving && tag_match && !timeout_fault;
    drop_beat = accept_beat && !data_beat;
    run_start = drop_beat && (!control_q.drop || data_tag_i != control_q.drop_tag);
    at_count = control_q.beat == LastBeat;
    framing_fault = data_beat && (data_last_i != at_count);
    transfer_end = data_beat && data_last_i && at_count;
    finish = transfer_end && (control_q.transfer == final_transfer);
    keep_beat = data_beat && !framing_fault && !data_error_i && !control_q.channel_error &&
        !control_q.memory_error;
    fault = framing_fault || timeout_fault;
    zeros_total = held_q.zeros;
    if (data_beat && control_q.transfer == TransferCenter) begin
      zeros_total = held_q.zeros + beat_zeros;
    end

    // Count, clear or hold the timer
    counting = live && !data_beat && !bind_wait;
    if (!live || request_fire || data_beat || fault) begin
      timer_d = '0;
    end else if (counting && timer_q != '1) begin
      timer_d = timer_q + 1'b1;
    end

    // Assemble the column block
    control_d.column_valid = keep_beat && (lane_beat == LastLaneBeat);
    if (keep_beat) begin
      if (lane_beat == LastLaneBeat) begin
        column_data_d = {data_i, shift_q};
        control_d.column_transfer = control_q.transfer;
        control_d.column_buffer = receive_buffer;
        control_d.column_index = column_t'(control_q.beat >> LaneBeatWidth);
      end else begin
        shift_d[lane_beat*ChannelBeatWidth+:ChannelBeatWidth] = data_i;
      end
    end

    // Fetch the low read of the column during the high transfer
    control_d.fetch = keep_beat && (control_q.transfer == TransferHigh) &&
        (lane_beat == FirstLaneBeat);
    if (control_d.fetch) begin
      control_d.fetch_column = column_t'(control_q.beat >> LaneBeatWidth);
      control_d.fetch_epoch  = control_q.epoch;
    end
    if (control_q.fetch) begin
      control_d.return_epoch = control_q.fetch_epoch;
    end

    // Track errors and the beat position
    if (data_beat && data_error_i) begin
      control_d.channel_error = 1'b1;
    end
    if (memory_error_now) begin
      control_d.memory_error = 1'b1;
    end
    if (data_beat) begin
      held_d.zeros = zeros_total;
      if (transfer_end) begin
        control_d.beat = '0;
        control_d.transfer = transfer_e'(control_q.transfer + 2'd1);
      end else begin
        control_d.beat = control_q.beat + BeatWidth'(1);
      end
    end

    // Bind the buffer before the first beat of the read
    // The first transfer of a soft read already goes into the buffer, so every read binds at
    // the first beat of its first transfer.
    if (bind_grant_i) begin
      control_d.bound = 1'b1;
      control_d.slot[receive_slot].buffer = bind_buffer_i;
    end

    // Note the first beat of the final transfer
    if (data_beat && control_q.transfer == final_transfer) begin
      control_d.streaming = 1'b1;
    end

    // Close the read on its final last
    if (finish) begin
      control_d.streaming = 1'b0;
      control_d.bound = 1'b0;
      control_d.transfer = TransferCenter;
      control_d.channel_error = 1'b0;
      control_d.memory_error = 1'b0;
      control_d.epoch = !control_q.epoch;
      held_d.zeros = '0;
      held_d.slot_zeros[receive_slot] = zeros_total;
      if (control_q.channel_error || data_error_i) begin
        control_d.slot[receive_slot].status = ReadChannelError;
      end else if (control_q.memory_error || memory_error_now) begin
        control_d.slot[receive_slot].status = ReadMemoryError;
      end else begin
        control_d.slot[receive_slot].status = ReadOk;
      end
    end

    // Fail every read of the channel at a fault
    // Only the receiving read can hold a buffer. A read without one is kept as the orphan
    // until a bind gives its verdict a buffer to release, because the ladder releases the
    // buffer named in every failed completion. A presented request stays presented, and the
    // data of every failed read is dropped by its retired tag.
    failing_reads = control_q.used - control_q.finished;
    bound_reads = CountWidth'(control_q.bound);
    if (fault) begin
      control_d.streaming = 1'b0;
      control_d.bound = 1'b0;
      control_d.transfer = TransferCenter;
      control_d.beat = '0;
      control_d.channel_error = 1'b0;
      control_d.memory_error = 1'b0;
      control_d.epoch = !control_q.epoch;
      control_d.orphan = failing_reads > bound_reads;
      held_d.zeros = '0;
      if (control_q.bound) begin
        control_d.slot[receive_slot].status = ReadChannelError;
        held_d.slot_zeros[receive_slot] = '0;
      end
    end

    // Give the orphan its verdict once it holds a buffer
    if (control_q.orphan && bind_grant_i) begin
      control_d.bound = 1'b0;
      control_d.orphan = 1'b0;
      control_d.slot[receive_slot].status = ReadChannelError;
      held_d.slot_zeros[receive_slot] = '0;
    end

    // Count each run of dropped beats once, a run ending at a new tag or a taken beat
    case ({drop_beat, data_beat})
      2'b10: begin
        control_d.drop = 1'b1;
        control_d.drop_tag = data_tag_i;
      end
      2'b01: begin
        control_d.drop = 1'b0;
      end
      default: ;
    endcase
    control_d.fault_count = 2'(fault) + 2'(run_start);

    // Take a command and issue its request with the next tag
    if (request_fire) begin
      control_d.request_valid = 1'b0;
      control_d.request_dead  = 1'b0;
    end else if (fault && control_q.request_valid) begin
      control_d.request_dead = 1'b1;
    end
    if (accept_command) begin
      control_d.request_valid = 1'b1;
      control_d.tag_next = control_q.tag_next + 1'b1;
      held_d.request = command_i.request;
      held_d.request.tag = control_q.tag_next;
      control_d.slot[tail_slot].context_id = command_i.context_id;
      control_d.slot[tail_slot].step = command_i.step;
      control_d.slot[tail_slot].partition = command_i.partition;
      control_d.slot[tail_slot].kind = command_i.request.kind;
      control_d.slot[tail_slot].tag = control_q.tag_next;
      control_d.slot[tail_slot].status = ReadOk;
    end

    // Update the slot counts
    // A fault counts every read it fails as requested, a presented one included, so the
    // later acceptance of a failed request changes no count.
    control_d.used = control_q.used + CountWidth'(accept_command) - CountWidth'(done_pop_i);
    control_d.requested = control_q.requested +
        CountWidth'(request_fire && !control_q.request_dead) - CountWidth'(done_pop_i);
    control_d.finished = control_q.finished + CountWidth'(finish) - CountWidth'(done_pop_i);
    if (fault) begin
      control_d.requested = control_q.used - CountWidth'(done_pop_i);
      control_d.finished = control_d.finished + bound_reads;
    end
    if (control_q.orphan && bind_grant_i) begin
      control_d.finished = control_d.finished + CountWidth'(1);
    end
    control_d.head = control_q.head ^ done_pop_i;
    control_d.running = merge_init_done;
  end

  pgh_tmr_reg #(
      .Width($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Hold the response timer
  pgh_tmr_reg #(
      .Width(ChanTimeoutWidth)
  ) u_timer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (timer_d),
      .q_o       (timer_q),
      .mismatch_o(timer_mismatch)
  );

  // Hold the request and zero counts
  pgh_tmr_reg #(
      .Width($bits(held_t))
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (held_d),
      .q_o       (held_q),
      .mismatch_o(held_mismatch)
  );

  // Keep the beat data in single flops. An upset there is one more raw bit error of the
  // codeword, which the LDPC decode corrects like any channel error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      column_data_q <= '0;
      low_q <= '0;
    end else begin
      shift_q <= shift_d;
      column_data_q <= column_data_d;
      if (merge_read_valid) begin
        low_q <= merge_read_data;
      end
    end
  end

  // Merge plane
  assign merge_write   = control_q.column_valid && (control_q.column_transfer == TransferLow);
  assign merge_request = merge_write || control_q.fetch;
  assign merge_address = merge_write ? control_q.column_index : control_q.fetch_column;

  pgh_ram_1p #(
      .Width       (Circulant),
      .Depth       (NumColumns),
      .SegmentWidth(64),
      .Scrub       (1'b0)
  ) u_merge (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (merge_request),
      .write_i            (merge_write),
      .address_i          (merge_address),
      .write_data_i       (column_data_q),
      .read_data_o        (merge_read_data),
      .read_valid_o       (merge_read_valid),
      .init_done_o        (merge_init_done),
      .scrub_step_i  (1'b0),
      .event_o       (ram_event_o),
      .tmr_mismatch_o(merge_mismatch)
  );

  assign merge_uncorrectable = ram_event_o.uncorrectable;
  assign tmr_mismatch_o = control_mismatch || held_mismatch || timer_mismatch || merge_mismatch;

  // Column writes into the codeword buffer
  assign write_valid_o = control_q.column_valid && (control_q.column_transfer != TransferLow);
  assign write_o.buffer = control_q.column_buffer;
  assign write_o.column = control_q.column_index;
  assign write_o.plane = control_q.column_transfer == TransferHigh;
  assign write_o.data = write_o.plane ? ~(column_data_q ^ low_q) : column_data_q;

  // Ask for a buffer while the first beat of a read waits, or for the verdict of the orphan
  assign bind_request_o = control_q.running && ((bind_wait && !timeout_fault) || control_q.orphan);
  assign bind_partition_o = control_q.slot[control_q.head ^ control_q.finished[0]].partition;

  // Request and completion outputs
  assign req_valid_o = control_q.request_valid;
  assign req_o = held_q.request;
  assign done_valid_o = control_q.finished != '0;
  assign done_o.context_id = control_q.slot[control_q.head].context_id;
  assign done_o.step = control_q.slot[control_q.head].step;
  assign done_o.buffer = control_q.slot[control_q.head].buffer;
  assign done_o.status = control_q.slot[control_q.head].status;
  assign done_o.zero_count = held_q.slot_zeros[control_q.head];
  assign idle_o = (control_q.used == '0) && !control_q.request_valid;
  assign fault_count_o = control_q.fault_count;

  // Slot invariants
  // Buffer held by a read in flight
  assign commanded_buffer = (control_q.used != '0) &&
      ((control_q.slot[control_q.head].buffer == write_o.buffer) ||
       ((control_q.used == CountWidth'(2)) &&
        (control_q.slot[!control_q.head].buffer == write_o.buffer)));

  `PGH_ASSERT(OutstandingLimit_A, control_q.used <= CountWidth'(MaxOutstandingReads))
  `PGH_ASSERT(RequestedWithinUsed_A, control_q.requested <= control_q.used)
  `PGH_ASSERT(FinishedWithinRequested_A, control_q.finished <= control_q.requested)
  `PGH_ASSERT(RequestPending_A,
              (control_q.request_valid && !control_q.request_dead) ==
                  (control_q.requested != control_q.used))
  `PGH_ASSERT(StreamingReceives_A, control_q.streaming |-> receiving)
  `PGH_ASSERT(PopOnlyFinished_A, done_pop_i |-> done_valid_o)

  // Handshakes
  `PGH_ASSERT_STABLE(RequestStable_A, req_valid_o, req_ready_i, req_o)
  `PGH_ASSERT_STABLE(CommandStable_A, command_valid_i, command_ready_o, command_i)
  `PGH_ASSERT(BindRequested_A, bind_grant_i |-> bind_request_o)
  `PGH_ASSERT(BoundWhileReceiving_A, control_q.bound |-> receiving)
  `PGH_ASSERT(BeatBound_A, data_beat |-> control_q.bound)

  // Faults, tags and the timer
  `PGH_ASSERT(DeadRequestPresented_A, control_q.request_dead |-> control_q.request_valid)
  `PGH_ASSERT(NoLiveReadAfterFault_A, fault |=> !receiving)
  `PGH_ASSERT(TimerStopped_A, !live |-> timer_q == '0)
  `PGH_ASSERT(TimerCountsLive_A, (timer_d > timer_q) |-> counting)
  `PGH_ASSERT(OrphanAlone_A,
              control_q.orphan |->
                  (!(control_q.request_valid && !control_q.request_dead) &&
                   control_q.requested == control_q.finished + CountWidth'(1)))
  `PGH_ASSERT(OneUnboundAtFault_A, fault |-> failing_reads <= bound_reads + 1'b1)
  `PGH_ASSERT(FaultWithoutBind_A, !(fault && bind_grant_i))
  `PGH_ASSERT(ErrorOnlyOnData_A, (control_d.channel_error && !control_q.channel_error) |->
                                     data_beat)

  // Buffer and merge plane writes
  `PGH_ASSERT(ColumnInRange_A, write_valid_o |-> write_o.column < column_t'(NumColumns))
  `PGH_ASSERT(MergeColumnInRange_A, merge_request |-> merge_address < column_t'(NumColumns))
  `PGH_ASSERT(MergeSingleAccess_A, !(merge_write && control_q.fetch))
  `PGH_ASSERT(WriteCommandedBuffer_A, write_valid_o |-> commanded_buffer)
  `PGH_ASSERT_KNOWN(WriteValidKnown_A, write_valid_o)
  `PGH_ASSERT_KNOWN(FaultKnown_A, fault_count_o)

`ifndef SYNTHESIS
  // Keep the reads taken by the port apart from the slot counts, to check one verdict each
  typedef struct packed {
    context_t context_id;
    step_t    step;
  } sent_read_t;

  sent_read_t [MaxOutstandingReads-1:0] sent_q;
  int unsigned sent_count_q;
  sent_read_t sent_now;

  assign sent_now.context_id = command_i.context_id;
  assign sent_now.step = command_i.step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      sent_count_q <= 0;
    end else begin
      automatic sent_read_t [MaxOutstandingReads:0] queue = {sent_now, sent_q};
      automatic int unsigned count = sent_count_q;
      if (done_pop_i && count > 0) begin
        for (int unsigned index = 0; index < MaxOutstandingReads - 1; index++) begin
          queue[index] = queue[index+1];
        end
        count--;
      end
      if (accept_command && count < MaxOutstandingReads) begin
        queue[count] = sent_now;
        count++;
      end
      sent_q <= queue[MaxOutstandingReads-1:0];
      sent_count_q <= count;
    end
  end

  `PGH_ASSERT(VerdictForSentRead_A,
              done_pop_i |->
                  (sent_count_q > 0 && done_o.context_id == sent_q[0].context_id &&
                   done_o.step == sent_q[0].step))
  `PGH_ASSERT(SentWithinLimit_A, !(accept_command && sent_count_q == MaxOutstandingReads &&
                                    !done_pop_i))
  `PGH_ASSERT(NoVerdictOwedWhenIdle_A, (control_q.used == '0) |-> sent_count_q == 0)
`endif

endmodule
