// Channel ports and read completions

module pgh_chan
  import pgh_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic          [NumChannels-1:0]                       command_valid_i,
    output logic          [NumChannels-1:0]                       command_ready_o,
    input  read_command_t [NumChannels-1:0]                       command_i,
    output logic          [NumChannels-1:0]                       chan_req_valid_o,
    input  logic          [NumChannels-1:0]                       chan_req_ready_i,
    output nand_request_t [NumChannels-1:0]                       chan_req_o,
    input  logic          [NumChannels-1:0]                       chan_data_valid_i,
    output logic          [NumChannels-1:0]                       chan_data_ready_o,
    input  logic          [NumChannels-1:0][ChannelBeatWidth-1:0] chan_data_i,
    input  logic          [NumChannels-1:0]                       chan_data_last_i,
    input  logic          [NumChannels-1:0]                       chan_data_error_i,
    input  logic          [NumChannels-1:0][ RequestTagWidth-1:0] chan_data_tag_i,
    input  logic          [ChanTimeoutWidth-1:0]                  timeout_i,
    input  logic          [NumPartitions-1:0]                     can_bind_i,
    output logic                                                  bind_valid_o,
    output partition_t                                            bind_partition_o,
    input  buffer_t                                               bind_buffer_i,
    output logic          [NumChannels-1:0]                       write_valid_o,
    output buffer_write_t [NumChannels-1:0]                       write_o,
    output logic                                                  done_valid_o,
    input  logic                                                  done_ready_i,
    output read_done_t                                            done_o,
    output logic                                                  idle_o,
    output logic          [NumChannels-1:0][                 1:0] fault_count_o,
    output ram_event_t [NumChanRams-1:0] ram_event_o,
    output logic                                                  tmr_mismatch_o
);

  `include "pgh_assert.svh"

  typedef struct packed {
    logic                      valid;
    channel_t                  pointer;
    context_t                  context_id;
    step_t                     step;
    buffer_t                   buffer;
    read_status_e              status;
    logic [ZeroCountWidth-1:0] zero_count;
  } done_control_t;

  typedef struct packed {
    logic     valid;
    channel_t channel;
    channel_t pointer;
  } bind_control_t;

  logic [NumChannels-1:0] port_done_valid, port_done_pop, port_idle;
  logic [NumChannels-1:0] bind_request, bind_allowed, bind_grant;
  partition_t [NumChannels-1:0] bind_partition;
  bind_control_t bind_d, bind_q;
  logic bind_mismatch, bind_found;
  logic [NumChannels-1:0] port_mismatch;
  read_done_t [NumChannels-1:0] port_done;

  done_control_t done_d, done_q;
  logic done_mismatch, load_done, found;
  channel_t pick;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_port
    pgh_chan_port u_port (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .command_valid_i    (command_valid_i[channel]),
        .command_ready_o    (command_ready_o[channel]),
        .command_i          (command_i[channel]),
        .req_valid_o        (chan_req_valid_o[channel]),
        .req_ready_i        (chan_req_ready_i[channel]),
        .req_o              (chan_req_o[channel]),
        .data_valid_i       (chan_data_valid_i[channel]),
        .data_ready_o       (chan_data_ready_o[channel]),
        .data_i             (chan_data_i[channel]),
        .data_last_i        (chan_data_last_i[channel]),
        .data_error_i       (chan_data_error_i[channel]),
        .data_tag_i         (chan_data_tag_i[channel]),
        .timeout_i          (timeout_i),
        .bind_request_o     (bind_request[channel]),
        .bind_partition_o   (bind_partition[channel]),
        .bind_grant_i       (bind_grant[channel]),
        .bind_buffer_i      (bind_buffer_i),
        .write_valid_o      (write_valid_o[channel]),
        .write_o            (write_o[channel]),
        .done_valid_o       (port_done_valid[channel]),
        .done_pop_i         (port_done_pop[channel]),
        .done_o             (port_done[channel]),
        .idle_o             (port_idle[channel]),
        .fault_count_o      (fault_count_o[channel]),
        .ram_event_o        (ram_event_o[channel]),
        .tmr_mismatch_o     (port_mismatch[channel])
    );
  end

  // Pick a waiting transfer whose partition may bind, round-robin from the last pick
  // The pick is registered to keep the reserve sums of the buffer unit off the arbiter. A pick
  // whose port or partition no longer allows it a cycle later is dropped. The pick in flight is
  // left out of the next one, and is picked again later if it was dropped.
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      bind_allowed[channel] = bind_request[channel] && can_bind_i[bind_partition[channel]];
    end
    bind_valid_o = bind_q.valid && bind_allowed[bind_q.channel];
    bind_partition_o = bind_partition[bind_q.channel];
    bind_grant = '0;
    bind_grant[bind_q.channel] = bind_valid_o;
  end

  always_comb begin
    bind_d = bind_q;
    bind_found = 1'b0;
    bind_d.valid = 1'b0;
    for (int offset = 0; offset < NumChannels; offset++) begin
      channel_t channel;
      channel = channel_t'(bind_q.pointer + channel_t'(offset));
      if (!bind_found && bind_allowed[channel] &&
          !(bind_q.valid && channel == bind_q.channel)) begin
        bind_found = 1'b1;
        bind_d.valid = 1'b1;
        bind_d.channel = channel;
        bind_d.pointer = channel_t'(channel + channel_t'(1));
      end
    end
  end

  pgh_tmr_reg #(
      .Width($bits(bind_control_t))
  ) u_bind (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bind_d),
      .q_o       (bind_q),
      .mismatch_o(bind_mismatch)
  );

  // Pick the next completion round-robin
  always_comb begin
    found = 1'b0;
    pick  = done_q.pointer;
    for (int offset = 0; offset < NumChannels; offset++) begin
      if (!found && port_done_valid[channel_t'(done_q.pointer+channel_t'(offset))]) begin
        found = 1'b1;
        pick  = channel_t'(done_q.pointer + channel_t'(offset));
      end
    end
  end

  // Load the completion register
  assign load_done = !done_q.valid || done_ready_i;

  always_comb begin
    done_d = done_q;
    port_done_pop = '0;
    if (load_done) begin
      done_d.valid = found;
      if (found) begin
        port_done_pop[pick] = 1'b1;
        done_d.pointer = channel_t'(pick + channel_t'(1));
        done_d.context_id = port_done[pick].context_id;
        done_d.step = port_done[pick].step;
        done_d.buffer = port_done[pick].buffer;
        done_d.status = port_done[pick].status;
        done_d.zero_count = port_done[pick].zero_count;
      end
    end
  end

  pgh_tmr_reg #(
      .Width($bits(done_control_t))
  ) u_done (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (done_d),
      .q_o       (done_q),
      .mismatch_o(done_mismatch)
  );

  assign done_valid_o = done_q.valid;
  assign done_o.context_id = done_q.context_id;
  assign done_o.step = done_q.step;
  assign done_o.buffer = done_q.buffer;
  assign done_o.status = done_q.status;
  assign done_o.zero_count = done_q.zero_count;

  // Status and safety events
  assign idle_o = (&port_idle) && !done_q.valid;
  assign tmr_mismatch_o = (|port_mismatch) || done_mismatch || bind_mismatch;

  `PGH_ASSERT_STABLE(DoneStable_A, done_valid_o, done_ready_i, done_o)
  `PGH_ASSERT(SinglePop_A, $onehot0(port_done_pop))
  `PGH_ASSERT(BindAllowed_A, bind_valid_o |-> can_bind_i[bind_partition_o])
  `PGH_ASSERT(BindRequested_A, bind_valid_o |-> bind_request[bind_q.channel])
  `PGH_ASSERT_KNOWN(BindValidKnown_A, bind_valid_o)
  `PGH_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)

endmodule
