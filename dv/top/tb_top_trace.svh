// Event trace of the isolation runs

  int trace_file = 0;
  int trace_posted[NumPartitions];
  int trace_retired[NumPartitions];
  int trace_state[NumContexts];
  bit trace_presented[NumChannels];

  // Open the trace named by +trace=<file>, if any
  function automatic void open_trace();
    string path;
    if (!$value$plusargs("trace=%s", path)) return;
    trace_file = $fopen(path, "w");
    if (trace_file == 0) $display("trace: cannot open %s", path);
    foreach (trace_state[x]) trace_state[x] = -1;
    foreach (trace_presented[c]) trace_presented[c] = 1'b0;
    foreach (trace_posted[p]) begin
      trace_posted[p]  = 0;
      trace_retired[p] = 0;
    end
  endfunction

`ifndef PGH_GATE_LEVEL
  // Write one line per queue entry, command, request, bind, verdict, load, usage, slot sample,
  // ranks, engine fill, decode start, post and retirement
  always @(posedge clk) begin
    if (rst_n && trace_file != 0 && breakdown_on && first_doorbell != 0) begin
      automatic longint at = cycle - first_doorbell;

      // Log the channel side, with the partitions that had a queued read on the channel
      for (int c = 0; c < NumChannels; c++) begin
        if (u_top.command_valid[c] && u_top.command_ready[c]) begin
          automatic logic [NumPartitions-1:0] queued = '0;
          for (int x = 0; x < NumContexts; x++) begin
            if (int'(u_top.u_ladder.entry_q[x].state) == int'(pgh_ladder_pkg::ContextQueued) &&
                int'(u_top.u_ladder.entry_q[x].channel) == c)
              queued[u_top.u_ladder.entry_q[x].partition] = 1'b1;
          end
          $fdisplay(trace_file, "%0d issue %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", at, c,
                    u_top.command[c].partition, u_top.command[c].context_id,
                    u_top.command[c].step, u_top.command[c].request.address.die,
                    u_top.command[c].request.address.block,
                    u_top.command[c].request.address.page,
                    u_top.command[c].request.address.codeword, queued, u_top.can_claim);
        end
        if (u_top.command_valid[c] && !trace_presented[c])
          $fdisplay(trace_file, "%0d present %0d %0d %0d %0d", at, c, u_top.command[c].partition,
                    u_top.command[c].context_id, u_top.command[c].step);
        trace_presented[c] = u_top.command_valid[c] && !u_top.command_ready[c];
        if (chan_req_valid[c] && chan_req_ready[c])
          $fdisplay(trace_file, "%0d request %0d %0d", at, c, chan_req[c].kind);
      end
      if (u_top.bind_valid)
        $fdisplay(trace_file, "%0d bind %0d %0d", at, u_top.bind_partition, u_top.bind_buffer);
      if (u_top.ready_valid && u_top.ready_ready)
        $fdisplay(trace_file, "%0d verdict %0d %0d %0d %0d %0d %0d", at, u_top.ready.buffer,
                  u_top.ready.channel, u_top.ready.partition, u_top.ready.context_id,
                  u_top.ready.step, u_top.ready.verdict);

      // Log the engine side
      if (u_top.load_valid && u_top.load_ready)
        $fdisplay(trace_file, "%0d load %0d %0d %0d %0d %0d %0d", at, u_top.load.engine,
                  u_top.load.buffer, u_top.load.job.partition, u_top.load.job.context_id,
                  u_top.load.job.step, u_top.load.job.iteration_limit);
      for (int e = 0; e < NumEngines; e++) begin
        if (u_top.usage_valid[e])
          $fdisplay(trace_file, "%0d usage %0d %0d %0d", at, e, u_top.usage[e].partition,
                    u_top.usage[e].cycles);
      end

      // Log the slot samples and the input halves of the engines
      if (u_top.u_match.sample) begin
        $fdisplay(trace_file, "%0d slot %0d %0d", at, u_top.u_match.decision_d.free,
                  u_top.engine_free);
        $fdisplay(trace_file, "%0d ranks %0h", at, u_top.u_match.rank_snapshot_d);
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (u_top.engine_load_start[e]) $fdisplay(trace_file, "%0d fill %0d", at, e);
        if (u_top.engine_load_valid[e] && u_top.engine_load_ready[e] && u_top.engine_load_last[e])
          $fdisplay(trace_file, "%0d filled %0d", at, e);
      end
      if (u_top.g_engine[0].u_ldpc.input_start) $fdisplay(trace_file, "%0d start 0", at);
      if (u_top.g_engine[1].u_ldpc.input_start) $fdisplay(trace_file, "%0d start 1", at);
      if (u_top.g_engine[2].u_ldpc.input_start) $fdisplay(trace_file, "%0d start 2", at);
      if (u_top.g_engine[3].u_ldpc.input_start) $fdisplay(trace_file, "%0d start 3", at);

      // Log every context that enters the queue of its channel
      for (int x = 0; x < NumContexts; x++) begin
        automatic int state = int'(u_top.u_ladder.entry_q[x].state);
        if (state != trace_state[x] && state == int'(pgh_ladder_pkg::ContextQueued))
          $fdisplay(trace_file, "%0d queued %0d %0d %0d %0d", at,
                    u_top.u_ladder.entry_q[x].channel, u_top.u_ladder.entry_q[x].partition, x,
                    u_top.u_ladder.entry_q[x].step);
        trace_state[x] = state;
      end

      // Log the ring side
      for (int p = 0; p < NumPartitions; p++) begin
        if (posted[p] != trace_posted[p])
          $fdisplay(trace_file, "%0d posted %0d %0d", at, p, posted[p]);
        if (retired[p] != trace_retired[p])
          $fdisplay(trace_file, "%0d retired %0d %0d", at, p, retired[p]);
        trace_posted[p]  = posted[p];
        trace_retired[p] = retired[p];
      end
    end
  end
`endif
