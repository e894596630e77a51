// Isolation scenarios and share measurement

  localparam int IsolationWarmup = 50_000;
  localparam int IsolationWindow = 100_000;
  localparam int IsolationStep = 10_000;
  localparam int IsolationSpan = IsolationWindow / IsolationStep;
  localparam int IsolationTargetPercent = 95;
  localparam int IsolationMinWindows = 10;
  localparam int IsolationMaxSteps = 64;
  localparam int SoftStep = 8;
  localparam logic [11:0] RegSchedule = 12'h2C;

  // Scenario events, in cycles from the first doorbell
  localparam int IdlePartition = 4;
  localparam longint IdleStart = 150_000;
  localparam longint IdleEnd = 230_000;
  localparam longint WeightChangeAt = 150_000;
  localparam int WeightDown = 4;
  localparam int WeightUp = 5;

  // Measurement state
  bit measuring = 1'b0;
  int isolation_steps;
  int steps_done;
  longint next_boundary;
  longint used_cycles[NumPartitions];
  longint read_cycles[NumPartitions];
  real fair_cycles[NumPartitions];
  bit steady[NumPartitions];
  bit touched[NumPartitions];
  bit backlogged[NumPartitions];
  bit ring_held[NumPartitions];
  bit applying[NumPartitions];
  int active_weight[NumPartitions];
  longint used_at[IsolationMaxSteps+1][NumPartitions];
  real fair_at[IsolationMaxSteps+1][NumPartitions];
  bit judged_step[IsolationMaxSteps][NumPartitions];
  bit touched_step[IsolationMaxSteps][NumPartitions];
  real lowest_share[NumPartitions];
  int lowest_window[NumPartitions];
  int windows_judged[NumPartitions];
  int windows_needed;

  bit breakdown_on = 1'b0;

  // Scenario progress
  int apply_stage;
  int applies_done;
  bit idle_done;
  bit trimmed;

  // Buffer hold from binding to release
  longint bound_at[NumBuffers];
  longint ready_at[NumBuffers];
  partition_t buffer_owner[NumBuffers];
  longint hold_sum[NumPartitions];
  longint read_sum[NumPartitions];
  longint hold_max[NumPartitions];
  int hold_count[NumPartitions];

  function automatic int weight_of(input int p);
    return int'(partition_words[p][5][11:8]);
  endfunction

  function automatic bit is_isolation(input string kind);
    return kind.len() >= 9 && kind.substr(0, 8) == "isolation";
  endfunction

  // Count engine cycles and weighted shares every cycle, and take a snapshot at every step
  // boundary
  always @(posedge clk) begin
    int busy[NumPartitions];
    int engines;
    int weights;
    if (!rst_n) begin
      foreach (used_cycles[p]) used_cycles[p] = 0;
    end else begin
      // Keep a count at the edge where the APB target registers the read of its ENGINE_CYCLES
      // word, because a decode still running adds to the monitor until the read returns
`ifndef PGH_GATE_LEVEL
      if (u_top.u_regs.u_apb.respond && !apb_pwrite && apb_paddr >= RegEngineCycles &&
          apb_paddr < RegEngineCycles + 12'(4 * NumPartitions)) begin
`else
      if (1'b0) begin
`endif
        int index;
        index = int'(apb_paddr - RegEngineCycles) / 4;
        read_cycles[index] = used_cycles[index];
      end

      engines = 0;
      weights = 0;
      foreach (busy[p]) busy[p] = 0;
      for (int e = 0; e < NumEngines; e++) begin
        if (u_top.engine_busy[e]) begin
          busy[int'(u_top.engine_partition[e])]++;
          engines++;
        end
      end
      for (int p = 0; p < NumPartitions; p++) begin
        used_cycles[p] += longint'(busy[p]);
        backlogged[p] = partition_used[p] && posted[p] > retired[p];
        if (backlogged[p]) weights += active_weight[p];
      end
      if (breakdown_on) tally_breakdown((measuring && steps_done > 0) ? steps_done - 1 : -1);
      if (measuring) begin
        for (int p = 0; p < NumPartitions; p++) begin
          if (backlogged[p])
            fair_cycles[p] += real'(engines) * real'(active_weight[p]) / real'(weights);
          if (!backlogged[p] || applying[p]) steady[p] = 1'b0;
          if (backlogged[p]) touched[p] = 1'b1;
        end
        if (cycle == next_boundary) take_snapshot();
      end
    end
  end

  function automatic void take_snapshot();
    for (int p = 0; p < NumPartitions; p++) begin
      used_at[steps_done][p] = used_cycles[p];
      fair_at[steps_done][p] = fair_cycles[p];
      if (steps_done > 0) begin
        judged_step[steps_done-1][p]  = steady[p];
        touched_step[steps_done-1][p] = touched[p];
      end
      steady[p]  = 1'b1;
      touched[p] = 1'b0;
    end
    steps_done++;
    next_boundary += longint'(IsolationStep);
    if (steps_done > isolation_steps) measuring = 1'b0;
  endfunction

  // Follow every buffer from its binding through its verdict to its release
  always @(posedge clk) begin
    int p;
    longint hold;
    if (rst_n) begin
      for (int b = 0; b < NumBuffers; b++) begin
`ifndef PGH_GATE_LEVEL
        if (u_top.u_llr.release_mask[b]) begin
`else
        if (1'b0) begin
`endif
          p = int'(buffer_owner[b]);
          if (measuring && ready_at[b] != 0) begin
            hold = cycle - bound_at[b];
            hold_sum[p] += hold;
            read_sum[p] += ready_at[b] - bound_at[b];
            hold_count[p]++;
            if (hold > hold_max[p]) hold_max[p] = hold;
          end
          ready_at[b] = 0;
        end
      end
      if (u_top.ready_valid && u_top.ready_ready) ready_at[int'(u_top.ready.buffer)] = cycle;
      if (u_top.bind_valid) begin
        bound_at[int'(u_top.bind_buffer)] = cycle;
        buffer_owner[int'(u_top.bind_buffer)] = u_top.bind_partition;
        ready_at[int'(u_top.bind_buffer)] = 0;
      end
    end
  end

  // Start measuring after the warm-up with every ring full
  task automatic start_isolation(input string kind);
    int windows = IsolationMinWindows;
    void'($value$plusargs("windows=%d", windows));
    windows_needed = IsolationMinWindows;
    void'($value$plusargs("judged_windows=%d", windows_needed));
    if (kind == "isolation_idle" || kind == "isolation_weight") windows += 20;
    isolation_steps = windows + IsolationSpan - 1;
    if (isolation_steps > IsolationMaxSteps) isolation_steps = IsolationMaxSteps;
    foreach (descriptors[i])
      if (descriptors[i].partition == 0)
        check(descriptors[i].step >= SoftStep, $sformatf(
              "partition 0 descriptor %0d reaches the soft step in the model (step %0d)",
              descriptors[i].index,
              descriptors[i].step
              ));

    // Clear the counts
    for (int p = 0; p < NumPartitions; p++) begin
      fair_cycles[p] = 0.0;
      steady[p] = 1'b1;
      touched[p] = 1'b0;
      ring_held[p] = 1'b0;
      applying[p] = 1'b0;
      active_weight[p] = weight_of(p);
      lowest_share[p] = 1.0e9;
      lowest_window[p] = -1;
      windows_judged[p] = 0;
      hold_sum[p] = 0;
      read_sum[p] = 0;
      hold_max[p] = 0;
      hold_count[p] = 0;
      if (!partition_used[p]) continue;
      $display("%s: partition %0d weight %2d, engine mask %h, quota %0d, reserve %0d", test_name,
               p, weight_of(p), partition_words[p][5][3:0], partition_words[p][5][20:16],
               partition_words[p][5][28:24]);
    end
    clear_breakdown();
    open_trace();
    breakdown_on = 1'b1;
    apply_stage = 0;
    applies_done = 0;
    idle_done = 1'b0;
    trimmed = 1'b0;

    // Publish the rings and arm the first boundary
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    steps_done = 0;
    next_boundary = first_doorbell + longint'(IsolationWarmup);
    measuring = 1'b1;
    $display("%s: warm-up %0d cycles, then %0d windows of %0d cycles, one every %0d cycles",
             test_name, IsolationWarmup, isolation_steps - IsolationSpan + 1, IsolationWindow,
             IsolationStep);
  endtask

  // Drive the mid-run events of the scenario from the collect loop
  task automatic isolation_events(input string kind);
    longint now = cycle - first_doorbell;
    logic [31:0] value;

    // Keep only the published descriptors once the last window is in
    if (!measuring && !trimmed) begin
      trimmed = 1'b1;
      for (int p = 0; p < NumPartitions; p++) begin
        hold_ring[p] = 1'b0;
        while (order[p].size() > posted[p]) void'(order[p].pop_back());
        if (partition_used[p])
          $display("%s: partition %0d finishes its %0d published descriptors", test_name, p,
                   posted[p]);
      end
      return;
    end

    // Stop and restart the ring of the idle partition
    if (kind == "isolation_idle" && !idle_done) begin
      if (!ring_held[IdlePartition] && now >= IdleStart && now < IdleEnd) begin
        ring_held[IdlePartition] = 1'b1;
        hold_ring[IdlePartition] = 1'b1;
        $display("%s: partition %0d stops publishing at cycle %0d", test_name, IdlePartition, now);
      end else if (ring_held[IdlePartition] && now >= IdleEnd) begin
        check(posted[IdlePartition] == retired[IdlePartition], $sformatf(
              "partition %0d drained before it returns (%0d posted, %0d retired)", IdlePartition,
              posted[IdlePartition], retired[IdlePartition]));
        hold_ring[IdlePartition] = 1'b0;
        idle_done = 1'b1;
        post(IdlePartition);
        ring_held[IdlePartition] = 1'b0;
        $display("%s: partition %0d publishes again at cycle %0d", test_name, IdlePartition, now);
      end
    end

    // Swap two weights with their quotas, lowering the reserve first
    if (kind == "isolation_weight" && applies_done < 2 && now >= WeightChangeAt) begin
      int p = (applies_done == 0) ? WeightDown : WeightUp;
      int q = (applies_done == 0) ? WeightUp : WeightDown;
      if (apply_stage == 0) begin
        logic [31:0] schedule = partition_words[p][5];
        schedule[11:8] = partition_words[q][5][11:8];
        schedule[28:16] = partition_words[q][5][28:16];
        write_reg(part_reg(p, RegSchedule), schedule);
        applying[p] = 1'b1;
        write_reg(part_reg(p, RegPartControl), 32'h3);
        apply_stage = 1;
        $display("%s: partition %0d applies weight %0d at cycle %0d", test_name, p,
                 int'(schedule[11:8]), now);
      end else begin
        read_reg(part_reg(p, RegPartStatus), value);
        if (!value[PartApplyPending]) begin
          check(!value[PartApplyRefused] && value[PartEnabled], $sformatf(
                "partition %0d weight apply, status %h", p, value));
          read_reg(part_reg(p, RegSchedule), value);
          active_weight[p] = int'(value[11:8]);
          applying[p] = 1'b0;
          apply_stage = 0;
          applies_done++;
          $display("%s: partition %0d runs at weight %0d from cycle %0d", test_name, p,
                   active_weight[p], cycle - first_doorbell);
        end
      end
    end
  endtask

  // Judge every window once the last step is in
  task automatic report_isolation(input string kind);
    int windows = steps_done - IsolationSpan;
    bit judge = kind != "isolation_fixed";
    int target_met = 0;
    int target_missed = 0;
    int windows_whole = 0;
    logic [31:0] value;

    // Close the trace
    if (trace_file != 0) begin
      $fclose(trace_file);
      trace_file = 0;
    end

    check(windows >= windows_needed && steps_done > isolation_steps, $sformatf(
          "%0d windows measured, %0d needed", windows < 0 ? 0 : windows, windows_needed));
    if (kind == "isolation_weight")
      check(applies_done == 2, $sformatf("%0d of 2 weight applies finished", applies_done));
    if (kind == "isolation_idle") check(idle_done, "idle partition returned");

    // Print one line per window
    print_breakdown_header();
    for (int w = 0; w < windows; w++) begin
      string line;
      longint delivered = 0;
      bit judged_window = 1'b1;
      bit judged_partition[NumPartitions] = '{default: 1'b0};
      for (int p = 0; p < NumPartitions; p++) delivered += used_at[w+IsolationSpan][p] - used_at[w][p];
      line = $sformatf("%s: window %2d from cycle %6d, engines %5.1f%% busy, shares", test_name, w,
                       IsolationWarmup + w * IsolationStep,
                       100.0 * real'(delivered) / (real'(NumEngines) * real'(IsolationWindow)));

      // Judge the window only when every partition is backlogged throughout or not at all
      for (int p = 0; p < NumPartitions; p++) begin
        bit whole = 1'b1;
        bit absent = 1'b1;
        if (!partition_used[p]) continue;
        for (int s = w; s < w + IsolationSpan; s++) begin
          whole &= judged_step[s][p];
          absent &= !touched_step[s][p];
        end
        if (!whole && !absent) judged_window = 1'b0;
      end
      if (judged_window) windows_whole++;
      for (int p = 0; p < NumPartitions; p++) begin
        bit whole = 1'b1;
        real fair = fair_at[w+IsolationSpan][p] - fair_at[w][p];
        real share;
        if (!partition_used[p]) continue;
        for (int s = w; s < w + IsolationSpan; s++) whole &= judged_step[s][p];
        if (!judged_window || !whole || fair <= 0.0) begin
          line = {line, "      -"};
          continue;
        end
        share = real'(used_at[w+IsolationSpan][p] - used_at[w][p]) / fair;
        line = {line, $sformatf(" %6.1f", 100.0 * share)};
        judged_partition[p] = 1'b1;
        windows_judged[p]++;
        if (share < lowest_share[p]) begin
          lowest_share[p]  = share;
          lowest_window[p] = w;
        end
      end
      if (!judged_window) line = {line, "  (not judged)"};
      $display("%s", line);
      print_breakdown(w, judged_partition);
    end
    $display("%s: %0d of %0d windows judged", test_name, windows_whole, windows);

    // Print and judge the lowest share of every partition
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      if (hold_count[p] > 0)
        $display("%s: partition %0d buffer hold %0d cycles on average (read %0d), %0d at most",
                 test_name, p, hold_sum[p] / hold_count[p], read_sum[p] / hold_count[p],
                 hold_max[p]);
      $display("%s: partition %0d weight %2d, lowest share %.1f%% in window %0d of %0d judged",
               test_name, p, active_weight[p], 100.0 * lowest_share[p], lowest_window[p],
               windows_judged[p]);
      if (p == 0) begin
        check(used_at[steps_done-1][0] > used_at[0][0], "partition 0 decoded while measured");
        continue;
      end
      check(windows_judged[p] >= windows_needed, $sformatf(
            "partition %0d judged in %0d windows, %0d needed", p, windows_judged[p],
            windows_needed));
      if (judge) begin
        if (lowest_share[p] * 100.0 >= real'(IsolationTargetPercent)) begin
          target_met++;
        end else begin
          target_missed++;
          $display("[%0t] TARGET MISSED %s: partition %0d got %.1f%% of its weighted share in window %0d, target %0d%%",
                   $time, test_name, p, 100.0 * lowest_share[p], lowest_window[p],
                   IsolationTargetPercent);
        end
      end
    end
    if (judge)
      $display("%s: isolation target met by %0d partitions, missed by %0d", test_name,
               target_met, target_missed);

    // Compare the monitor with the engine-cycle registers
    for (int p = 0; p < NumPartitions; p++) begin
      read_reg(RegEngineCycles + 12'(4 * p), value);
      check(value == read_cycles[p][31:0], $sformatf(
            "ENGINE_CYCLES[%0d] reads %0d, the monitor counted %0d", p, value, read_cycles[p]));
    end
  endtask
