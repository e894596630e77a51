// Engine share breakdown of the isolation runs

  typedef enum int {
    WaitAdmit,
    WaitQuota,
    WaitOther,
    WaitOwn,
    WaitBehind,
    WaitSense,
    WaitTransfer,
    WaitBind,
    WaitVerdict,
    WaitReady,
    NumWaits
  } wait_e;

  // Sense time of the sequencer model, used to place a sense that runs behind an earlier
  // read's transfer
  localparam longint ModelSenseCycles = 1600;

  // Counts per measurement step
  longint wait_cycles[IsolationMaxSteps][NumPartitions][NumWaits];
  longint ready_held[IsolationMaxSteps][NumPartitions];
  longint backlog_held[IsolationMaxSteps][NumPartitions];
  longint credit_held[IsolationMaxSteps][NumPartitions];
  longint claim_sum[IsolationMaxSteps][NumPartitions];
  longint held_sum[IsolationMaxSteps][NumPartitions];
  int claim_peak[IsolationMaxSteps][NumPartitions];
  int held_peak[IsolationMaxSteps][NumPartitions];
  int quota_at[IsolationMaxSteps][NumPartitions];
  int reserve_at[IsolationMaxSteps][NumPartitions];
  int reads_taken[IsolationMaxSteps][NumChannels][NumPartitions];
  longint channel_busy[IsolationMaxSteps][NumChannels];
  longint channel_sensing[IsolationMaxSteps][NumChannels];
  longint channel_beats[IsolationMaxSteps][NumChannels];
  longint channel_bind_wait[IsolationMaxSteps][NumChannels];
  longint engines_sum[IsolationMaxSteps];
  longint free_sum[IsolationMaxSteps];
  int free_low[IsolationMaxSteps];

  // Progress of every context's current read
  int context_seen[NumContexts];
  longint queued_at[NumContexts];
  bit handed[NumContexts];
  bit done_seen[NumContexts];
  longint sense_begin[NumContexts];
  longint sense_done[NumContexts];
  bit capture_pending[NumChannels];
  int capture_context[NumChannels];
  bit capture_soft[NumChannels];

`ifndef PGH_GATE_LEVEL
  // Channel port state, from pgh_chan_port control_q
  logic [1:0] probe_used[NumChannels];
  logic [1:0] probe_requested[NumChannels];
  logic [1:0] probe_finished[NumChannels];
  logic probe_head[NumChannels];
  logic probe_bound[NumChannels];
  logic [$clog2(BeatsPerCodeword)-1:0] probe_beat[NumChannels];
  context_t probe_context[NumChannels][2];
  partition_t probe_partition[NumChannels][2];

  // Sense pipeline of the sequencer model
  longint model_sense_free[NumChannels];
  longint model_cycle[NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : gen_port_probe
    assign probe_used[c] = u_top.u_chan.g_port[c].u_port.control_q.used;
    assign probe_requested[c] = u_top.u_chan.g_port[c].u_port.control_q.requested;
    assign probe_finished[c] = u_top.u_chan.g_port[c].u_port.control_q.finished;
    assign probe_head[c] = u_top.u_chan.g_port[c].u_port.control_q.head;
    assign probe_bound[c] = u_top.u_chan.g_port[c].u_port.control_q.bound;
    assign probe_beat[c] = u_top.u_chan.g_port[c].u_port.control_q.beat;
    for (genvar s = 0; s < 2; s++) begin : gen_slot
      assign probe_context[c][s] = u_top.u_chan.g_port[c].u_port.control_q.slot[s].context_id;
      assign probe_partition[c][s] = u_top.u_chan.g_port[c].u_port.control_q.slot[s].partition;
    end
    assign model_sense_free[c] = gen_channel[c].u_channel.sense_free;
    assign model_cycle[c] = gen_channel[c].u_channel.cycle;
  end
`endif

  task automatic clear_breakdown();
    for (int s = 0; s < IsolationMaxSteps; s++) begin
      engines_sum[s] = 0;
      free_sum[s] = 0;
      free_low[s] = NumBuffers;
      for (int p = 0; p < NumPartitions; p++) begin
        for (int k = 0; k < NumWaits; k++) wait_cycles[s][p][k] = 0;
        ready_held[s][p] = 0;
        backlog_held[s][p] = 0;
        credit_held[s][p] = 0;
        claim_sum[s][p] = 0;
        held_sum[s][p] = 0;
        claim_peak[s][p] = 0;
        held_peak[s][p] = 0;
        quota_at[s][p] = 0;
        reserve_at[s][p] = 0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        channel_busy[s][c] = 0;
        channel_sensing[s][c] = 0;
        channel_beats[s][c] = 0;
        channel_bind_wait[s][c] = 0;
        for (int p = 0; p < NumPartitions; p++) reads_taken[s][c][p] = 0;
      end
    end
  endtask

`ifndef PGH_GATE_LEVEL
  // Partition of the read that keeps a channel from taking the next command, -1 for none
  function automatic int channel_holder(input int c);
    if (u_top.command_valid[c]) return int'(u_top.command[c].partition);
    if (probe_used[c] != 0) return int'(probe_partition[c][probe_head[c]^(probe_used[c] == 2'd2)]);
    return -1;
  endfunction

  // Place an issued read within its channel
  function automatic wait_e issued_wait(input int x, input int c);
    if (u_top.command_valid[c] && int'(u_top.command[c].context_id) == x) return WaitBehind;
    for (int k = 0; k < int'(probe_used[c]); k++) begin
      int s = int'(probe_head[c]) ^ k;
      if (int'(probe_context[c][s]) != x) continue;
      if (k >= int'(probe_requested[c])) return WaitBehind;
      if (k < int'(probe_finished[c])) return WaitVerdict;
      if (k == int'(probe_finished[c])) begin
        if (probe_beat[c] != '0 || chan_data_valid[c]) return probe_bound[c] ? WaitTransfer : WaitBind;
        return WaitSense;
      end
      if (model_cycle[c] >= sense_begin[x] && model_cycle[c] < sense_done[x]) return WaitSense;
      return WaitBehind;
    end
    return done_seen[x] ? WaitVerdict : WaitBehind;
  endfunction
`endif

  // Follow every context and count where each partition stands, in step `step` when it is
  // not negative
  function automatic void tally_breakdown(input int step);
`ifndef PGH_GATE_LEVEL
    bit in_table[NumContexts];
    bit has_ready[NumPartitions];
    int oldest[NumPartitions];
    longint oldest_at[NumPartitions];
    int engines = 0;

    // Ready buffers, from the matcher's table_q
    foreach (in_table[x]) in_table[x] = 1'b0;
    foreach (has_ready[p]) begin
      has_ready[p] = 1'b0;
      oldest[p] = -1;
      oldest_at[p] = 0;
    end
    for (int b = 0; b < NumBuffers; b++) begin
      if (!u_top.u_match.table_q[b].valid) continue;
      in_table[int'(u_top.u_match.table_q[b].context_id)] = 1'b1;
      has_ready[int'(u_top.u_match.table_q[b].partition)] = 1'b1;
    end

    // Context states, from the ladder's entry_q
    for (int x = 0; x < NumContexts; x++) begin
      int state = int'(u_top.u_ladder.entry_q[x].state);
      int p = int'(u_top.u_ladder.entry_q[x].partition);
      bit unfinished;
      if (state != context_seen[x]) begin
        if (state == int'(pgh_ladder_pkg::ContextQueued)) queued_at[x] = cycle;
        if (state inside {int'(pgh_ladder_pkg::ContextQueued), int'(pgh_ladder_pkg::ContextReading)})
        begin
          handed[x] = 1'b0;
          done_seen[x] = 1'b0;
        end
        context_seen[x] = state;
      end
      unfinished = state inside {int'(pgh_ladder_pkg::ContextQueued),
                                 int'(pgh_ladder_pkg::ContextReading)} ||
          (state == int'(pgh_ladder_pkg::ContextDecoding) && (in_table[x] || !handed[x]));
      if (unfinished && (oldest[p] < 0 || queued_at[x] < oldest_at[p])) begin
        oldest[p] = x;
        oldest_at[p] = queued_at[x];
      end
    end

    // Count every partition
    if (step >= 0) begin
      for (int e = 0; e < NumEngines; e++) engines += int'(u_top.engine_busy[e]);
      engines_sum[step] += longint'(engines);
      free_sum[step] += longint'(u_top.buffers_free);
      if (int'(u_top.buffers_free) < free_low[step]) free_low[step] = int'(u_top.buffers_free);
      for (int p = 0; p < NumPartitions; p++) begin
        bit backlog = u_top.in_flight[p] || has_ready[p];
        int claimed = int'(u_top.reads_claimed[p]);
        int held = int'(u_top.buffers_held[p]);
        claim_sum[step][p] += longint'(claimed);
        held_sum[step][p] += longint'(held);
        if (claimed > claim_peak[step][p]) claim_peak[step][p] = claimed;
        if (held > held_peak[step][p]) held_peak[step][p] = held;
        quota_at[step][p] = int'(u_top.config_active[p].quota);
        reserve_at[step][p] = int'(u_top.config_active[p].reserve);
        if (has_ready[p]) ready_held[step][p]++;
        if (backlog) backlog_held[step][p]++;
        if (backlog && $signed(u_top.rank[p]) > 0) begin
          wait_e where;
          int x = oldest[p];
          int c;
          credit_held[step][p]++;
          if (has_ready[p]) begin
            where = WaitReady;
          end else if (x < 0) begin
            where = WaitAdmit;
          end else begin
            int state = int'(u_top.u_ladder.entry_q[x].state);
            c = int'(u_top.u_ladder.entry_q[x].channel);
            if (state == int'(pgh_ladder_pkg::ContextQueued)) begin
              int holder = channel_holder(c);
              if (!u_top.can_claim[p]) where = WaitQuota;
              else if (holder >= 0 && holder != p) where = WaitOther;
              else where = WaitOwn;
            end else if (state == int'(pgh_ladder_pkg::ContextReading)) begin
              where = issued_wait(x, c);
            end else begin
              where = WaitVerdict;
            end
          end
          wait_cycles[step][p][where]++;
        end
      end

      // Count every channel
      for (int c = 0; c < NumChannels; c++) begin
        if (u_top.command_valid[c] && u_top.command_ready[c])
          reads_taken[step][c][int'(u_top.command[c].partition)]++;
        if (channel_outstanding[c] > 0) channel_busy[step][c]++;
        if (model_sense_free[c] > model_cycle[c]) channel_sensing[step][c]++;
        if (chan_data_valid[c] && chan_data_ready[c]) channel_beats[step][c]++;
        if (chan_data_valid[c] && !probe_bound[c] && probe_requested[c] != probe_finished[c])
          channel_bind_wait[step][c]++;
      end
    end

    // Note handoffs for the next cycle
    if (u_top.ready_valid && u_top.ready_ready) handed[int'(u_top.ready.context_id)] = 1'b1;
    if (u_top.read_done_valid && u_top.read_done_ready)
      done_seen[int'(u_top.read_done.context_id)] = 1'b1;

    // Take the sense window of a request from the model one cycle after it is accepted
    for (int c = 0; c < NumChannels; c++) begin
      if (capture_pending[c]) begin
        longint senses = capture_soft[c] ? 3 : 1;
        sense_done[capture_context[c]] = model_sense_free[c];
        sense_begin[capture_context[c]] = model_sense_free[c] - senses * ModelSenseCycles;
        capture_pending[c] = 1'b0;
      end
      if (chan_req_valid[c] && chan_req_ready[c]) begin
        capture_pending[c] = 1'b1;
        capture_context[c] = int'(probe_context[c][int'(probe_head[c])^int'(probe_requested[c][0])]);
        capture_soft[c] = chan_req[c].kind == ReadSoft;
      end
    end
`endif
  endfunction

  // Print the column names once per run
  function automatic void print_breakdown_header();
    $display("# part test window partition weight judged share received fair ready backlog credit starved admit quota other own behind sense xfer bind verdict ready_wait claim_avg claim_max held_avg held_max quota_set reserve_set reads");
    $display("# chan test window channel r0 r1 r2 r3 r4 r5 r6 r7 busy sense xfer bindwait");
    $display("# pool test window engines_busy free_avg free_min");
  endfunction

  // Print the breakdown of window w over its steps
  function automatic void print_breakdown(input int w, input bit judged[NumPartitions]);
    longint span = longint'(IsolationWindow);
    longint engines = 0;
    longint free_total = 0;
    int free_min = NumBuffers;
    for (int s = w; s < w + IsolationSpan; s++) begin
      engines += engines_sum[s];
      free_total += free_sum[s];
      if (free_low[s] < free_min) free_min = free_low[s];
    end
    $display("pool %s %0d %.3f %.2f %0d", test_name, w, real'(engines) / real'(span),
             real'(free_total) / real'(span), free_min);

    for (int p = 0; p < NumPartitions; p++) begin
      longint waits[NumWaits];
      longint ready = 0, backlog = 0, credit = 0, starved = 0, claims = 0, helds = 0;
      int claim_max = 0, held_max = 0, reads = 0;
      longint received = used_at[w+IsolationSpan][p] - used_at[w][p];
      real fair = fair_at[w+IsolationSpan][p] - fair_at[w][p];
      string line;
      if (!partition_used[p]) continue;
      foreach (waits[k]) waits[k] = 0;
      for (int s = w; s < w + IsolationSpan; s++) begin
        for (int k = 0; k < NumWaits; k++) waits[k] += wait_cycles[s][p][k];
        ready += ready_held[s][p];
        backlog += backlog_held[s][p];
        credit += credit_held[s][p];
        claims += claim_sum[s][p];
        helds += held_sum[s][p];
        if (claim_peak[s][p] > claim_max) claim_max = claim_peak[s][p];
        if (held_peak[s][p] > held_max) held_max = held_peak[s][p];
        for (int c = 0; c < NumChannels; c++) reads += reads_taken[s][c][p];
      end
      for (int k = 0; k < int'(WaitReady); k++) starved += waits[k];
      line = $sformatf("part %s %0d %0d %0d %0d %.1f %0d %0d %0d %0d %0d %0d", test_name, w, p,
                       active_weight[p], judged[p], fair > 0.0 ? 100.0 * real'(received) / fair :
                       -1.0, received, longint'(fair + 0.5), ready, backlog, credit, starved);
      for (int k = 0; k < NumWaits; k++) line = {line, $sformatf(" %0d", waits[k])};
      line = {line, $sformatf(" %.2f %0d %.2f %0d %0d %0d %0d", real'(claims) / real'(span),
                              claim_max, real'(helds) / real'(span), held_max,
                              quota_at[w+IsolationSpan-1][p], reserve_at[w+IsolationSpan-1][p],
                              reads)};
      $display("%s", line);
    end

    for (int c = 0; c < NumChannels; c++) begin
      longint busy = 0, sensing = 0, beats = 0, bind_wait = 0;
      string line = $sformatf("chan %s %0d %0d", test_name, w, c);
      for (int p = 0; p < NumPartitions; p++) begin
        int reads = 0;
        for (int s = w; s < w + IsolationSpan; s++) reads += reads_taken[s][c][p];
        line = {line, $sformatf(" %0d", reads)};
      end
      for (int s = w; s < w + IsolationSpan; s++) begin
        busy += channel_busy[s][c];
        sensing += channel_sensing[s][c];
        beats += channel_beats[s][c];
        bind_wait += channel_bind_wait[s][c];
      end
      line = {line, $sformatf(" %.1f %.1f %.1f %.1f", 100.0 * real'(busy) / real'(span),
                              100.0 * real'(sensing) / real'(span),
                              100.0 * real'(beats) / real'(span),
                              100.0 * real'(bind_wait) / real'(span))};
      $display("%s", line);
    end
  endfunction
