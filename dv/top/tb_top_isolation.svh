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
  localparam longint IdleStart = 100_000;
  localparam longint IdleEnd = 250_000;
  localparam longint WeightChangeAt = 150_000;
  localparam int SwapFirst = 4;
  localparam int SwapSecond = 5;

  // Measurement state
  bit measuring = 1'b0;
  int isolation_steps;
  int steps_done;
  longint next_boundary;
  longint used_cycles[NumPartitions];
  bit seen_on[NumPartitions];
  bit seen_off[NumPartitions];
  bit weight_changed[NumPartitions];
  bit ring_held[NumPartitions];
  bit applying[NumPartitions];
  int active_weight[NumPartitions];
  longint used_at[IsolationMaxSteps+1][NumPartitions];
  bit on_step[IsolationMaxSteps][NumPartitions];
  bit off_step[IsolationMaxSteps][NumPartitions];
  bit changed_step[IsolationMaxSteps][NumPartitions];
  int weight_step[IsolationMaxSteps][NumPartitions];
  real lowest_share[NumPartitions];
  int lowest_window[NumPartitions];
  int windows_judged[NumPartitions];
  int windows_total;

  // Scenario progress
  int applies_done;
  bit idle_done;
  bit trimmed;

  // Buffer hold from reservation to release
  longint reserved_at[NumBuffers];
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

  // Count engine cycles and note the backlog every cycle, and take a snapshot at every
  // step boundary. The backlog is the in-flight flag that the matcher samples.
  always @(posedge clk) begin
    int busy[NumPartitions];
    if (!rst_n) begin
      foreach (used_cycles[p]) used_cycles[p] = 0;
    end else begin
      foreach (busy[p]) busy[p] = 0;
      for (int e = 0; e < NumEngines; e++)
        if (u_top.engine_busy[e]) busy[int'(u_top.engine_partition[e])]++;
      for (int p = 0; p < NumPartitions; p++) begin
        used_cycles[p] += longint'(busy[p]);
        if (u_top.in_flight[p]) seen_on[p] = 1'b1;
        else seen_off[p] = 1'b1;
        if (applying[p]) weight_changed[p] = 1'b1;
      end
      if (measuring && cycle == next_boundary) take_snapshot();
    end
  end

  function automatic void take_snapshot();
    for (int p = 0; p < NumPartitions; p++) begin
      used_at[steps_done][p] = used_cycles[p];
      if (steps_done > 0) begin
        on_step[steps_done-1][p] = seen_on[p] && !seen_off[p];
        off_step[steps_done-1][p] = seen_off[p] && !seen_on[p];
        changed_step[steps_done-1][p] = weight_changed[p];
      end
      if (steps_done < isolation_steps) weight_step[steps_done][p] = active_weight[p];
      seen_on[p] = 1'b0;
      seen_off[p] = 1'b0;
      weight_changed[p] = applying[p];
    end
    steps_done++;
    next_boundary += longint'(IsolationStep);
    if (steps_done > isolation_steps) measuring = 1'b0;
  endfunction

  // Follow every buffer from reservation through its verdict to its release
  always @(posedge clk) begin
    int p;
    longint hold;
    if (rst_n) begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (u_top.u_llr.release_mask[b]) begin
          p = int'(buffer_owner[b]);
          if (measuring && ready_at[b] != 0) begin
            hold = cycle - reserved_at[b];
            hold_sum[p] += hold;
            read_sum[p] += ready_at[b] - reserved_at[b];
            hold_count[p]++;
            if (hold > hold_max[p]) hold_max[p] = hold;
          end
          ready_at[b] = 0;
        end
      end
      if (u_top.ready_valid && u_top.ready_ready) ready_at[int'(u_top.ready.buffer)] = cycle;
      if (u_top.reserve_valid) begin
        reserved_at[int'(u_top.reserve_buffer)] = cycle;
        buffer_owner[int'(u_top.reserve_buffer)] = u_top.reserve_partition;
        ready_at[int'(u_top.reserve_buffer)] = 0;
      end
    end
  end

  // Start measuring after the warm-up with every ring full
  task automatic start_isolation(input string kind);
    int windows = IsolationMinWindows;
    void'($value$plusargs("windows=%d", windows));
    if (kind == "isolation_idle") windows += 22;
    if (kind == "isolation_weight") windows += 30;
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
    windows_total = 0;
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

    // Swap two weights with their quotas. The partition that lowers its reserve drains
    // first, so the other apply is checked against the lowered reserve.
    if (kind == "isolation_weight" && now >= WeightChangeAt) begin
      if (applies_done == 0 && !applying[SwapFirst] && !applying[SwapSecond]) begin
        logic [31:0] first = partition_words[SwapFirst][5];
        logic [31:0] second = partition_words[SwapSecond][5];
        first[28:8] = partition_words[SwapSecond][5][28:8];
        second[28:8] = partition_words[SwapFirst][5][28:8];
        write_reg(part_reg(SwapFirst, RegSchedule), first);
        write_reg(part_reg(SwapSecond, RegSchedule), second);
        applying[SwapFirst] = 1'b1;
        applying[SwapSecond] = 1'b1;
        write_reg(part_reg(SwapFirst, RegPartControl), 32'h3);
        write_reg(part_reg(SwapSecond, RegPartControl), 32'h3);
        $display("%s: partitions %0d and %0d apply swapped weights at cycle %0d", test_name,
                 SwapFirst, SwapSecond, now);
      end
      foreach (applying[p]) begin
        if (!applying[p]) continue;
        read_reg(part_reg(p, RegPartStatus), value);
        if (value[PartApplyPending]) continue;
        check(!value[PartApplyRefused] && value[PartEnabled], $sformatf(
              "partition %0d weight apply, status %h", p, value));
        read_reg(part_reg(p, RegSchedule), value);
        active_weight[p] = int'(value[11:8]);
        applying[p] = 1'b0;
        applies_done++;
        $display("%s: partition %0d runs at weight %0d from cycle %0d", test_name, p,
                 active_weight[p], cycle - first_doorbell);
      end
    end
  endtask

  // Judge every window once the last step is in
  task automatic report_isolation(input string kind);
    int windows = steps_done - IsolationSpan;
    bit judge = kind != "isolation_fixed";
    logic [31:0] value;
    check(steps_done > isolation_steps, $sformatf(
          "%0d of %0d windows measured", windows < 0 ? 0 : windows,
          isolation_steps - IsolationSpan + 1));
    if (kind == "isolation_weight")
      check(applies_done == 2, $sformatf("%0d of 2 weight applies finished", applies_done));
    if (kind == "isolation_idle") check(idle_done, "idle partition returned");

    // Judge a window only when every partition is backlogged throughout or not at all and
    // keeps its weight
    for (int w = 0; w < windows; w++) begin
      string line;
      longint delivered = 0;
      int weights = 0;
      bit judged = 1'b1;
      bit member[NumPartitions];
      for (int p = 0; p < NumPartitions; p++) begin
        bit on = 1'b1;
        bit off = 1'b1;
        delivered += used_at[w+IsolationSpan][p] - used_at[w][p];
        for (int s = w; s < w + IsolationSpan; s++) begin
          on &= on_step[s][p] && weight_step[s][p] == weight_step[w][p] && !changed_step[s][p];
          off &= off_step[s][p];
        end
        member[p] = partition_used[p] && on;
        if (member[p]) weights += weight_step[w][p];
        if (partition_used[p] && !on && !off) judged = 1'b0;
      end
      line = $sformatf("%s: window %2d from cycle %6d, engines %5.1f%% busy, %s", test_name, w,
                       IsolationWarmup + w * IsolationStep,
                       100.0 * real'(delivered) / (real'(NumEngines) * real'(IsolationWindow)),
                       judged ? "shares" : "not judged");
      for (int p = 0; p < NumPartitions; p++) begin
        real share;
        if (!partition_used[p]) continue;
        if (!member[p] || delivered == 0) begin
          line = {line, "      -"};
          continue;
        end
        share = real'(used_at[w+IsolationSpan][p] - used_at[w][p]) /
            (real'(weight_step[w][p]) / real'(weights) * real'(delivered));
        line = {line, $sformatf(" %6.1f", 100.0 * share)};
        if (p == 0 || !judged) continue;
        windows_judged[p]++;
        if (share < lowest_share[p]) begin
          lowest_share[p]  = share;
          lowest_window[p] = w;
        end
      end
      if (judged) windows_total++;
      $display("%s", line);
    end

    check(windows_total >= IsolationMinWindows, $sformatf(
          "%0d windows judged, %0d needed", windows_total, IsolationMinWindows));

    // Print and judge the lowest share of every partition
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      if (hold_count[p] > 0)
        $display("%s: partition %0d buffer hold %0d cycles on average (%0d to the verdict), %0d at most",
                 test_name, p, hold_sum[p] / hold_count[p], read_sum[p] / hold_count[p],
                 hold_max[p]);
      if (p == 0) begin
        check(used_at[steps_done-1][0] > used_at[0][0], "partition 0 decoded while measured");
        continue;
      end
      $display("%s: partition %0d weight %2d, lowest share %.1f%% in window %0d of %0d judged",
               test_name, p, active_weight[p], 100.0 * lowest_share[p], lowest_window[p],
               windows_judged[p]);
      check(windows_judged[p] > 0, $sformatf("partition %0d judged in no window", p));
      if (judge)
        check(lowest_share[p] * 100.0 >= real'(IsolationTargetPercent), $sformatf(
              "partition %0d got %.1f%% of its weighted share in window %0d, target %0d%%", p,
              100.0 * lowest_share[p], lowest_window[p], IsolationTargetPercent));
    end

    // Compare the monitor with the engine-cycle registers
    for (int p = 0; p < NumPartitions; p++) begin
      read_reg(RegEngineCycles + 12'(4 * p), value);
      check(value == used_cycles[p][31:0], $sformatf(
            "ENGINE_CYCLES[%0d] reads %0d, the monitor counted %0d", p, value, used_cycles[p]));
    end
  endtask
