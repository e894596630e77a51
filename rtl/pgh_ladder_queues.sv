// Ladder read queues and read issue

module pgh_ladder_queues
  import pgh_pkg::*;
  import pgh_ladder_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions,
    parameter int unsigned Channels   = NumChannels,
    parameter int unsigned Contexts   = NumContexts
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  partition_config_t [Partitions-1:0] config_i,
    input  logic                               scrub_step_i,
    input  logic                               start_i,
    input  context_entry_t    [  Contexts-1:0] entry_i,
    output logic                               init_done_o,
    // read claims
    input  logic              [Partitions-1:0] can_claim_i,
    output logic                               claim_valid_o,
    output partition_t                         claim_partition_o,
    output logic                               cancel_valid_o,
    output partition_t                         cancel_partition_o,
    // read commands
    output logic              [  Channels-1:0] command_valid_o,
    input  logic              [  Channels-1:0] command_ready_i,
    output read_command_t     [  Channels-1:0] command_o,
    // appends from the event stage
    input  logic                               append_valid_i,
    input  queue_t                             append_queue_i,
    input  context_t                           append_context_i,
    output logic                               append_block_o,
    // descriptor RAM read port, shared with the event stage
    input  logic                               hold_i,
    output logic                               descriptor_read_o,
    output context_t                           descriptor_address_o,
    input  logic                               descriptor_valid_i,
    input  logic                               descriptor_error_i,
    input  nand_address_t                      descriptor_data_i,
    // context updates
    output logic                               issue_valid_o,
    output context_t                           issue_context_o,
    output logic                               strand_valid_o,
    output queue_t                             strand_queue_o,
    // reads that lost their descriptor
    output logic                               error_valid_o,
    input  logic                               error_ready_i,
    output context_t                           error_context_o,
    output logic                               busy_o,
    output ram_event_t                         link_event_o,
    output logic                               tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned Queues = queue_count_of(Channels, Partitions);
  localparam int unsigned PartitionBits = partition_bits_of(Partitions);
  localparam int unsigned ContextBits = context_bits_of(Contexts);

  typedef struct packed {
    queue_t queue_id;
    channel_t channel;
    partition_t partition;
    context_t context_id;
    step_t step;
    read_kind_e kind;
    offset_t offset;
    logic link_needed;
  } stage_t;

  typedef struct packed {
    logic stage_valid;
    logic error_valid;
    logic cancel_valid;
    logic [Channels-1:0] command_valid;
  } flags_t;

  typedef struct packed {
    context_t   context_id;
    partition_t partition;
  } lost_read_t;

  queue_state_t [Queues-1:0] queue_d, queue_q;
  logic [Queues-1:0] queue_mismatch;
  flags_t flags_d, flags_q;
  logic flags_mismatch;
  stage_t stage_d, stage_q;
  logic stage_mismatch;
  read_command_t [Channels-1:0] command_d, command_q;
  logic command_mismatch;
  lost_read_t lost_read_d, lost_read_q;
  logic lost_read_mismatch;

  logic [Channels-1:0] channel_open;
  logic [Channels-1:0][Partitions-1:0] eligible;
  logic [Channels-1:0][Partitions-1:0] partition_request;
  logic [Channels-1:0] channel_candidates;
  logic [Channels-1:0] channel_request;
  logic [Channels-1:0][PartitionWidth-1:0] channel_choice;
  logic [Channels-1:0] channel_advance;
  logic [Channels-1:0] partition_arbiter_mismatch;
  logic channel_arbiter_mismatch;
  logic issue_allowed;
  logic choice_valid;
  channel_t choice_channel;
  localparam int unsigned PickWidth = ChannelWidth + PartitionWidth + 1;
  logic [PickWidth-1:0] pick_d;
  logic [PickWidth-1:0] pick_q;
  logic pick_mismatch;
  logic pick_valid;
  channel_t pick_channel;
  partition_t pick_partition;
  queue_t pick_queue;
  context_t pick_context;
  logic pop;

  logic link_read;
  logic link_write;
  context_t link_write_address;
  context_t link_data;
  logic link_valid;
  logic link_uncorrectable;
  logic link_mismatch;
  logic link_init_done;
  logic link_error;
  logic stage_error;

  // Find queue heads that can issue now. Only a head ever claims a read, so a patrol read
  // waiting behind its queue, or for scrub budget before it was queued, counts in no quota.
  for (genvar c = 0; c < Channels; c++) begin : gen_channel
    assign channel_open[c] = command_ready_i[c] && !flags_q.command_valid[c];

    for (genvar p = 0; p < Partitions; p++) begin : gen_partition
      assign eligible[c][p] = queue_q[c*Partitions+p].valid &&
          !queue_q[c*Partitions+p].pending && can_claim_i[p] && channel_open[c];
    end

    // Show the arbiters only the issued read in the cycle of an issue, so that they move
    // past it and not past a later choice
    always_comb begin
      partition_request[c] = eligible[c];
      if (pop && pick_channel == channel_t'(c)) begin
        partition_request[c] = Partitions'(1) << pick_partition;
      end else if (pop) begin
        partition_request[c] = '0;
      end
    end

    pgh_ladder_arbiter #(
        .Width(Partitions)
    ) u_partition_arbiter (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .request_i     (partition_request[c]),
        .advance_i     (channel_advance[c]),
        .valid_o       (channel_request[c]),
        .index_o       (channel_choice[c]),
        .tmr_mismatch_o(partition_arbiter_mismatch[c])
    );

    assign channel_advance[c] = pop && (pick_channel == channel_t'(c));
  end

  // Pick one channel per cycle
  assign issue_allowed = start_i && !hold_i && !flags_q.stage_valid && !flags_q.error_valid;

  assign channel_candidates = pop ? (Channels'(1) << pick_channel) : channel_request;

  pgh_ladder_arbiter #(
      .Width(Channels)
  ) u_channel_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (channel_candidates),
      .advance_i     (pop),
      .valid_o       (choice_valid),
      .index_o       (choice_channel),
      .tmr_mismatch_o(channel_arbiter_mismatch)
  );

  // Register the choice and issue it in the following cycle
  // The choice is registered to keep the quota check of the buffer unit off the issue. A
  // choice whose queue, channel or quota no longer allows it by then is dropped, and the
  // arbiters move on only when a read is issued.
  assign pick_d = {choice_valid, choice_channel, channel_choice[choice_channel]};

  pgh_tmr_reg #(
      .Width(PickWidth)
  ) u_pick (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pick_d),
      .q_o       (pick_q),
      .mismatch_o(pick_mismatch)
  );

  assign {pick_valid, pick_channel, pick_partition} = pick_q;
  assign pop = pick_valid && eligible[pick_channel][pick_partition] && issue_allowed;
  assign pick_queue = queue_of(pick_channel, pick_partition, PartitionBits);
  assign pick_context = queue_q[pick_queue].head;

  // Claim the read and fetch the head descriptor
  assign claim_valid_o = pop;
  assign claim_partition_o = pick_partition;
  assign descriptor_read_o = pop;
  assign descriptor_address_o = pick_context;
  assign link_read = pop && (queue_q[pick_queue].head != queue_q[pick_queue].tail);

  assign issue_valid_o = pop;
  assign issue_context_o = pick_context;

  always_comb begin
    step_t step;
    step = entry_i[pick_context].step;
    stage_d = stage_q;
    if (pop) begin
      stage_d.queue_id = pick_queue;
      stage_d.channel = pick_channel;
      stage_d.partition = pick_partition;
      stage_d.context_id = pick_context;
      stage_d.step = step;
      stage_d.kind = kind_of(step);
      stage_d.offset = offset_of(
        step,
        config_i[pick_partition].base_offset,
        config_i[pick_partition].soft_offset,
        config_i[pick_partition].retry_offset
      );
      stage_d.link_needed = link_read;
    end
  end

  // Finish the issue one cycle later
  assign stage_error = flags_q.stage_valid && descriptor_error_i;
  assign link_error = flags_q.stage_valid && stage_q.link_needed && link_uncorrectable;
  assign append_block_o = link_error;
  assign strand_valid_o = link_error;
  assign strand_queue_o = stage_q.queue_id;

  always_comb begin
    flags_d = flags_q;
    command_d = command_q;
    lost_read_d = lost_read_q;

    for (int unsigned c = 0; c < Channels; c++) begin
      if (command_ready_i[c]) flags_d.command_valid[c] = 1'b0;
    end

    if (error_ready_i) flags_d.error_valid = 1'b0;
    flags_d.cancel_valid = stage_error;

    flags_d.stage_valid  = pop;
    if (flags_q.stage_valid && !stage_error) begin
      flags_d.command_valid[stage_q.channel] = 1'b1;
      command_d[stage_q.channel].context_id = stage_q.context_id;
      command_d[stage_q.channel].step = stage_q.step;
      command_d[stage_q.channel].partition = stage_q.partition;
      command_d[stage_q.channel].request.address = descriptor_data_i;
      command_d[stage_q.channel].request.kind = stage_q.kind;
      command_d[stage_q.channel].request.offset = stage_q.offset;
    end
    if (stage_error) begin
      flags_d.error_valid = 1'b1;
      lost_read_d.context_id = stage_q.context_id;
      lost_read_d.partition = stage_q.partition;
    end
  end

  // Update queue heads and tails
  always_comb begin
    queue_d = queue_q;
    link_write = 1'b0;
    link_write_address = '0;

    if (pop) begin
      if (queue_q[pick_queue].head == queue_q[pick_queue].tail) begin
        queue_d[pick_queue].valid = 1'b0;
      end else begin
        queue_d[pick_queue].pending = 1'b1;
      end
    end

    if (flags_q.stage_valid && stage_q.link_needed) begin
      queue_d[stage_q.queue_id].pending = 1'b0;
      if (link_error) begin
        queue_d[stage_q.queue_id].valid = 1'b0;
      end else begin
        queue_d[stage_q.queue_id].head = link_data;
      end
    end

    // Link a new tail behind the old one
    if (append_valid_i) begin
      if (!queue_d[append_queue_i].valid) begin
        queue_d[append_queue_i].valid = 1'b1;
        queue_d[append_queue_i].head  = append_context_i;
      end else begin
        link_write = 1'b1;
        link_write_address = queue_q[append_queue_i].tail;
      end
      queue_d[append_queue_i].tail = append_context_i;
    end
  end

  // Keep the links in a scrubbed RAM rather than in 128 voted registers. A pop then waits
  // one cycle for the next head, which the one-read-per-two-cycles issue rate hides.
  pgh_ram_1r1w #(
      .Width($bits(context_t)),
      .Depth(Contexts),
      .SegmentWidth($bits(context_t)),
      .Scrub(1'b1)
  ) u_link_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_request_i (link_read),
      .read_address_i (pick_context[ContextBits-1:0]),
      .read_data_o    (link_data),
      .read_valid_o   (link_valid),
      .write_request_i(link_write),
      .write_address_i(link_write_address[ContextBits-1:0]),
      .write_data_i   (append_context_i),
      .init_done_o    (link_init_done),
      .scrub_step_i   (scrub_step_i),
      .event_o        (link_event_o),
      .tmr_mismatch_o (link_mismatch)
  );

  assign init_done_o = link_init_done;

  // Registers
  for (genvar q = 0; q < Queues; q++) begin : gen_queue
    pgh_tmr_reg #(
        .Width($bits(queue_state_t))
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (queue_d[q]),
        .q_o       (queue_q[q]),
        .mismatch_o(queue_mismatch[q])
    );
  end

  pgh_tmr_reg #(
      .Width($bits(flags_t))
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flags_d),
      .q_o       (flags_q),
      .mismatch_o(flags_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(stage_t))
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_d),
      .q_o       (stage_q),
      .mismatch_o(stage_mismatch)
  );

  // Vote the waiting commands as well, because nothing downstream checks their address,
  // buffer or context
  pgh_tmr_reg #(
      .Width($bits(command_q))
  ) u_command (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (command_d),
      .q_o       (command_q),
      .mismatch_o(command_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(lost_read_t))
  ) u_lost_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (lost_read_d),
      .q_o       (lost_read_q),
      .mismatch_o(lost_read_mismatch)
  );

  assign command_valid_o = flags_q.command_valid;
  assign command_o = command_q;
  assign error_valid_o = flags_q.error_valid;
  assign error_context_o = lost_read_q.context_id;
  assign cancel_valid_o = flags_q.cancel_valid;
  assign cancel_partition_o = lost_read_q.partition;
  assign busy_o = flags_q.stage_valid || flags_q.error_valid || flags_q.cancel_valid ||
      (|flags_q.command_valid);
  assign link_uncorrectable = link_event_o.uncorrectable;
  assign tmr_mismatch_o = (|queue_mismatch) || flags_mismatch || link_mismatch || pick_mismatch ||
      (|partition_arbiter_mismatch) || channel_arbiter_mismatch || stage_mismatch ||
      command_mismatch || lost_read_mismatch;

  // Check heads, reads and handshakes
  logic head_matches;
  assign head_matches = entry_i[pick_context].state == ContextQueued &&
      entry_i[pick_context].channel == pick_channel &&
      entry_i[pick_context].partition == pick_partition;
  `PGH_ASSERT(PopsQueuedHead, pop |-> head_matches)
  `PGH_ASSERT(ClaimOnlyWhenAllowed, claim_valid_o |-> can_claim_i[claim_partition_o])
  `PGH_ASSERT(CancelWithLostRead, cancel_valid_o |-> flags_q.error_valid)
  `PGH_ASSERT(DescriptorReturns, flags_q.stage_valid |-> descriptor_valid_i)
  `PGH_ASSERT(LinkReturns, (flags_q.stage_valid && stage_q.link_needed) |-> link_valid)
  `PGH_ASSERT(AppendNotBlocked, append_block_o |-> !append_valid_i)
  logic append_repeats_tail;
  assign append_repeats_tail = queue_q[append_queue_i].valid &&
      append_context_i == queue_q[append_queue_i].tail;
  `PGH_ASSERT(AppendNewContext, append_valid_i |-> !append_repeats_tail)
  `PGH_ASSERT(NoPopDuringInit, pop |-> init_done_o)

  for (genvar c = 0; c < Channels; c++) begin : gen_command_check
    `PGH_ASSERT_STABLE(CommandStable, command_valid_o[c], command_ready_i[c], command_o[c])
  end

endmodule
