// Buffer pool, soft reads at the quota and transfers that wait for a buffer

  localparam int WaitCycles = 64;
  localparam int BindSlack = 32;
  localparam int PoolFillCycles = 60_000;
  localparam int PoolHoldCycles = 5_000;
  localparam logic [11:0] RegRingBase = 12'h00;
  localparam logic [11:0] RegCplBase = 12'h10;
  localparam logic [11:0] RegRegion = 12'h28;
  localparam logic [31:0] MovedBase = 32'h8000;

  // Reads counted from their issue at the channel port, and the transfers that wait
  bit watch_pool = 1'b0;
  int pool_issued[NumPartitions];
  int pool_bound[NumPartitions];
  int most_claimed[NumPartitions];
  int most_held = 0;
  int claim_faults = 0;
  int hold_faults = 0;
  int wait_run[NumChannels];
  int free_run[NumChannels];
  int longest_wait[NumChannels];
  int waiting_partition[NumChannels];
  logic [NumChannels-1:0] waited_full;
  int soft_binds[NumPartitions];
  int soft_binds_at_quota[NumPartitions];

  function automatic int reserve_of(input int p);
    return partition_used[p] ? int'(partition_words[p][5][28:24]) : 0;
  endfunction

  function automatic int held_by(input int p);
    return u_top.u_invariant_checker.held_q[p];
  endfunction

  function automatic void pool_clear();
    foreach (pool_issued[p]) begin
      pool_issued[p] = 0;
      pool_bound[p] = 0;
      most_claimed[p] = 0;
      soft_binds[p] = 0;
      soft_binds_at_quota[p] = 0;
    end
    foreach (wait_run[c]) begin
      wait_run[c] = 0;
      free_run[c] = 0;
      longest_wait[c] = 0;
      waiting_partition[c] = -1;
    end
    waited_full = '0;
    most_held = 0;
    claim_faults = 0;
    hold_faults = 0;
    watch_pool = 1'b1;
  endfunction

  // Sample on the falling edge, where every count covers the rising edges before it and the
  // handshakes seen are those of the next rising edge
  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (pool_issued[p]) begin
        pool_issued[p] = 0;
        pool_bound[p] = 0;
      end
      foreach (wait_run[c]) begin
        wait_run[c] = 0;
        free_run[c] = 0;
        waiting_partition[c] = -1;
      end
    end else if (watch_pool && watch_reads) begin
      int held_total;
      int claimed[NumPartitions];
      held_total = 0;

      // Reads issued less buffers released, which the quota bounds
      for (int p = 0; p < NumPartitions; p++) begin
        held_total += held_by(p);
        claimed[p] = pool_issued[p] - (pool_bound[p] - held_by(p));
        if (claimed[p] > most_claimed[p]) most_claimed[p] = claimed[p];
        if (partition_used[p] && claimed[p] > quota_of(p)) begin
          claim_faults++;
          if (claim_faults <= 5)
            $display("[%0t] partition %0d has %0d reads counted from issue, quota %0d", $time, p,
                     claimed[p], quota_of(p));
        end
      end
      if (held_total > most_held) most_held = held_total;

      // Count the handshakes of the coming edge
      if (u_top.bind_valid) pool_bound[int'(u_top.bind_partition)]++;
      for (int c = 0; c < NumChannels; c++) begin
        automatic logic [31:0] word = address_word(c, chan_req[c].address);
        automatic bit offered;
        automatic int p;
        automatic int others = 0;
        if (chan_req_valid[c] && chan_req_ready[c] && address_partition.exists(word))
          pool_issued[address_partition[word]]++;

        // Follow the first beat of each read, where it binds its buffer
        offered = chan_data_valid[c] && reads_open_on[c].size() > 0 && beats_seen[c] == 0
            && transfers_done[c] == 0;
        if (!offered) begin
          wait_run[c] = 0;
          free_run[c] = 0;
          waiting_partition[c] = -1;
          continue;
        end
        p = reads_open_on[c][0].partition;
        if (chan_data_ready[c]) begin
          if (reads_open_on[c][0].is_soft) begin
            soft_binds[p]++;
            if (claimed[p] == quota_of(p)) soft_binds_at_quota[p]++;
          end
          wait_run[c] = 0;
          free_run[c] = 0;
          waiting_partition[c] = -1;
          continue;
        end

        // A waiting transfer is allowed only while no buffer may be taken for its partition
        wait_run[c]++;
        waiting_partition[c] = p;
        if (wait_run[c] > longest_wait[c]) longest_wait[c] = wait_run[c];
        if (wait_run[c] >= WaitCycles && held_total == NumBuffers) waited_full[c] = 1'b1;
        for (int q = 0; q < NumPartitions; q++)
          if (q != p && reserve_of(q) > held_by(q)) others += reserve_of(q) - held_by(q);
        free_run[c] = (NumBuffers - held_total > others) ? free_run[c] + 1 : 0;
        if (free_run[c] == BindSlack + 1) begin
          hold_faults++;
          $display("[%0t] channel %0d holds the first beat of partition %0d for %0d cycles with %0d buffers free and %0d kept for the reserves of others",
                   $time, c, p, free_run[c], NumBuffers - held_total, others);
        end
      end
    end
  end

  task automatic check_pool();
    check(claim_faults == 0, $sformatf("%0d cycles with more reads counted from issue than the quota",
                                       claim_faults));
    check(hold_faults == 0, $sformatf(
          "%0d reads held at their first beat while a buffer could be bound", hold_faults));
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p])
        $display("%s: partition %0d counted at most %0d reads from issue, quota %0d, %0d soft reads bound, %0d of them at the quota",
                 test_name, p, most_claimed[p], quota_of(p), soft_binds[p], soft_binds_at_quota[p]);
    for (int c = 0; c < NumChannels; c++)
      $display("%s: channel %0d held a first beat for at most %0d cycles", test_name, c,
               longest_wait[c]);
    $display("%s: at most %0d of %0d buffers held", test_name, most_held, NumBuffers);
    watch_pool = 1'b0;
  endtask

  // Load the pool vectors, stall the record writes and publish every descriptor, except
  // those of an idle partition if one is named
  task automatic fill_pool(input string path, output bit ok, input int idle_partition = -1);
    ok = load(path);
    if (!ok) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    pool_clear();
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    u_memory.aw_percent = 0;
    if (idle_partition >= 0) hold_ring[idle_partition] = 1'b1;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
  endtask

  // Wait until a read has waited for a buffer at its first beat, and name its channel
  task automatic wait_for_waiting(input string issue, output int channel);
    longint start = cycle;
    channel = -1;
    while (channel < 0 && cycle - start < longint'(PoolFillCycles)) begin
      @(posedge clk);
      foreach (wait_run[c]) if (channel < 0 && wait_run[c] >= WaitCycles) channel = c;
    end
    check_known(channel >= 0, issue, $sformatf(
                "a read waited %0d cycles for a buffer at its first beat within %0d cycles", WaitCycles,
                PoolFillCycles));
    if (channel >= 0)
      $display("[%0t] %s: channel %0d holds the first beat of partition %0d, %0d buffers held",
               $time, test_name, channel, waiting_partition[channel], most_held);
  endtask

  // Every buffer held while a read waits for one on every channel, then drain
  task automatic run_full_pool(input string path);
    bit ok;
    bit finished;
    bit all_waited = 1'b0;
    int records = 0;
    longint start;
    fill_pool(path, ok);
    if (!ok) return;
    start = cycle;
    while (!all_waited && cycle - start < longint'(PoolFillCycles)) begin
      repeat (PollCycles) @(posedge clk);
      all_waited = &waited_full;
    end
    $display("[%0t] %s: %0d buffers held at most, channels %b waited with every buffer held",
             $time, test_name, most_held, waited_full);
    check_known(most_held == NumBuffers, "full_pool", $sformatf(
                "every buffer held during the write stall (at most %0d)", most_held));
    check_known(all_waited, "full_pool", $sformatf(
                "a read waited for a buffer with every buffer held on every channel (%b)",
                waited_full));

    // Hold the stall a little longer, then let every record out
    repeat (PoolHoldCycles) @(posedge clk);
    foreach (record_writes[p]) records += record_writes[p];
    check(records == 0, $sformatf("%0d records written with AW stalled", records));
    u_memory.aw_percent = 100;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
  endtask

  // Soft reads of a partition at its quota of two, beside a partition on every engine
  task automatic run_soft_quota(input string path);
    bit ok;
    bit finished;
    int soft_reads[NumPartitions];
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    pool_clear();
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);

    // Every descriptor that reaches the soft step in the model senses once at it
    foreach (soft_reads[p]) soft_reads[p] = 0;
    foreach (descriptors[i]) if (descriptors[i].step >= SoftStep) soft_reads[descriptors[i].partition]++;
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p])
        check(soft_binds[p] == soft_reads[p], $sformatf(
              "partition %0d: %0d soft reads bound, the model reads %0d at the soft step", p,
              soft_binds[p], soft_reads[p]));
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p] && soft_reads[p] > 0)
        check_known(soft_binds_at_quota[p] > 0, "soft_quota", $sformatf(
                    "partition %0d took the buffer of a soft read at its quota of %0d", p,
                    quota_of(p)));
    check_pool();
    watch_reads = 1'b0;
  endtask

  // Reset block and models while a read waits for a buffer, then run again
  task automatic run_wait_reset(input string path);
    bit ok;
    bit finished;
    int channel;
    fill_pool(path, ok);
    if (!ok) return;
    wait_for_waiting("wait_reset", channel);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    traffic(100, 0);
    rst_n <= 1'b1;
    in_sweep = 1'b1;

    // The reset dropped every context, so publish every descriptor again
    prepare_memory();
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
  endtask

  // Quiesce while a read waits for a buffer. It must bind and finish before STATUS.idle.
  task automatic run_wait_quiesce(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    bit idle = 1'b0;
    bit idle_seen = 1'b0;
    int channel;
    int requests = 0;
    int requests_after = 0;
    longint start;
    fill_pool(path, ok);
    if (!ok) return;
    wait_for_waiting("wait_quiesce", channel);
    write_reg(RegControl, 32'h1);
    repeat (PollCycles) @(posedge clk);
    foreach (requests_seen[c]) requests += requests_seen[c];

    // Idle stays clear while the transfer waits behind the stalled writes
    for (int polls = 0; polls < QuiesceQuietPolls; polls++) begin
      read_reg(RegStatus, value);
      idle_seen |= value[StatusIdle];
    end
    check_known(!idle_seen, "wait_quiesce", "STATUS.idle clear while a transfer waits for a buffer");

    // Let the writes go and check every record written until idle
    u_memory.aw_percent = 100;
    start = cycle;
    while (!idle && cycle - start < longint'(slack_cycles)) begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(RegStatus, value);
      idle = value[StatusIdle];
    end
    check_known(idle, "wait_quiesce", "STATUS.idle once the waiting transfer and its decodes finish");
    foreach (requests_seen[c]) requests_after += requests_seen[c];
    check_known(requests_after == requests, "wait_quiesce", $sformatf(
                "%0d channel requests issued while quiesced", requests_after - requests));
    if (channel >= 0)
      check_known(channel_outstanding[channel] == 0, "wait_quiesce", $sformatf(
                  "channel %0d finished the waiting transfer before idle", channel));
    $display("[%0t] %s: idle with %0d of %0d descriptors completed", $time, test_name,
             descriptors.size() - open_count(), descriptors.size());

    // Reset the block alone and publish every descriptor again
    quiesce_and_reset();
    prepare_memory();
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
  endtask

  function automatic int open_count();
    int total = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) total += order[p].size() - retired[p];
    return total;
  endfunction

  // Apply an overlapping region from an idle partition and move the ring bases of a
  // disabled partition, first while it has contexts in flight and then once they drained.
  // Both are refused while contexts are in flight, and the settings are put back each time.
  task automatic check_disabled_rules(input int p, input int idle, input bit drained);
    logic [31:0] value;
    logic [11:0] bases[2];
    logic [31:0] kept[2];
    logic [31:0] region[2];
    string moment;
    bit done;
    bases = '{RegRingBase, RegCplBase};
    kept = '{ring_base(p), cpl_base(p)};
    region = '{partition_words[p][4], partition_words[idle][4]};
    moment = drained ? "drained" : "in flight";
    read_reg(part_reg(p, RegPartStatus), value);
    check(!value[PartEnabled] && value[PartInFlight] == !drained, $sformatf(
          "partition %0d disabled with contexts %s, status %h", p, moment, value));

    // Apply the disabled partition's region, then the idle partition's own again
    foreach (region[k]) begin
      write_reg(part_reg(idle, RegRegion), region[k]);
      write_reg(part_reg(idle, RegPartControl), 32'h3);
      poll(part_reg(idle, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, ErrorPolls, done);
      read_reg(part_reg(idle, RegPartStatus), value);
      if (k == 0)
        check_known(done && value[PartApplyRefused] == !drained, "apply_in_flight", $sformatf(
                    "partition %0d region %h over partition %0d with contexts %s, status %h",
                    idle, region[k], p, moment, value));
      else
        check(done && !value[PartApplyRefused] && value[PartEnabled], $sformatf(
              "partition %0d applies its own region %h again, status %h", idle, region[k], value));
    end

    // Move each ring base and put it back
    foreach (bases[k]) begin
      write_reg(part_reg(p, bases[k]), kept[k] + MovedBase);
      read_reg(part_reg(p, bases[k]), value);
      check_known(value == (drained ? kept[k] + MovedBase : kept[k]), "ring_in_flight", $sformatf(
                  "partition %0d base at %h written with contexts %s reads %h", p, bases[k],
                  moment, value));
      write_reg(part_reg(p, bases[k]), kept[k]);
      read_reg(part_reg(p, bases[k]), value);
      check(value == kept[k], $sformatf("partition %0d base at %h put back, reads %h", p,
                                        bases[k], value));
    end
  endtask

  // Clear enable of the partition whose read waits for a buffer. Its admitted descriptors
  // finish, it admits no more until enabled again, and then every descriptor completes.
  // The last partition publishes nothing until the rules of a disabled partition with
  // contexts in flight are checked, so that its applies need not wait for the stall.
  task automatic run_wait_disable(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    int channel;
    int p = 0;
    int idle = NumPartitions - 1;
    int admitted;
    int target;
    fill_pool(path, ok, idle);
    if (!ok) return;
    wait_for_waiting("wait_disable", channel);
    if (channel >= 0) p = waiting_partition[channel];
    write_reg(part_reg(p, RegPartControl), 32'h0);
    repeat (PollCycles) @(posedge clk);
    admitted = u_top.u_invariant_checker.admitted_total_q[p];
    $display("[%0t] %s: partition %0d disabled with %0d of %0d descriptors admitted", $time,
             test_name, p, admitted, order[p].size());
    check(admitted < order[p].size(), $sformatf(
          "partition %0d has descriptors left to admit when disabled", p));
    check_disabled_rules(p, idle, 1'b0);
    hold_ring[idle] = 1'b0;
    post(idle);

    // The others finish and the disabled partition finishes what it admitted
    u_memory.aw_percent = 100;
    target = descriptors.size() - order[p].size() + admitted;
    collect(test_name, longint'(slack_cycles), target, finished);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, ErrorPolls, ok);
    check_known(ok, "wait_disable", $sformatf(
                "partition %0d has no context in flight after enable is cleared", p));
    collect(test_name, longint'(ErrorHoldCycles), descriptors.size(), finished);
    check_known(retired[p] == admitted && record_writes[p] == admitted, "wait_disable", $sformatf(
                "partition %0d wrote %0d records (%0d writes) for the %0d descriptors it admitted",
                p, retired[p], record_writes[p], admitted));
    check_known(u_top.u_invariant_checker.admitted_total_q[p] == admitted, "wait_disable",
                $sformatf("partition %0d admitted %0d descriptors while disabled", p,
                          u_top.u_invariant_checker.admitted_total_q[p] - admitted));
    check_known(others_done(p), "wait_disable", $sformatf(
                "every other partition completed beside disabled partition %0d", p));
    if (channel >= 0)
      check_known(channel_outstanding[channel] == 0, "wait_disable", $sformatf(
                  "channel %0d finished the waiting transfer of the disabled partition", channel));

    check_disabled_rules(p, idle, 1'b1);

    // Enable again and finish
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check(value[PartEnabled], $sformatf("partition %0d enabled again, status %h", p, value));
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
  endtask

  // Apply the settings of one partition with the region given, and enable it if asked
  task automatic apply_with_region(input int p, input logic [31:0] region, input bit enable,
                                   output bit ok);
    logic [31:0] value;
    bit done;
    for (int w = 0; w < NumPartitionWords; w++)
      write_reg(part_reg(p, PartitionOffsets[w]),
                PartitionOffsets[w] == RegRegion ? region : partition_words[p][w]);
    write_reg(part_reg(p, RegPartControl), 32'h2);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, 500, done);
    read_reg(part_reg(p, RegPartStatus), value);
    check(done && !value[PartApplyRefused], $sformatf(
          "partition %0d applies region %h, status %h", p, region, value));
    ok = done && !value[PartApplyRefused];
    if (!enable) return;
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check(value[PartEnabled], $sformatf("partition %0d enabled, status %h", p, value));
    ok &= value[PartEnabled];
  endtask

  // Write enable and check the outcome at PSLVERR, PART_CONTROL and PART_STATUS. A refused
  // enable leaves the write without effect and sets apply_refused.
  task automatic try_enable(input int p, input bit accept, input string issue, input string when);
    logic [31:0] control;
    logic [31:0] status;
    bit error;
    write_reg(part_reg(p, RegPartControl), 32'h1);
    error = u_apb.last_error;
    read_reg(part_reg(p, RegPartControl), control);
    read_reg(part_reg(p, RegPartStatus), status);
    $display("[%0t] %s: enable of partition %0d %s: PSLVERR %0d, PART_CONTROL %h, PART_STATUS %h",
             $time, test_name, p, when, error, control, status);
    check(!error, $sformatf("partition %0d enable %s answered without PSLVERR", p, when));
    if (accept)
      check_known(control[0] && status[PartEnabled], issue, $sformatf(
                  "partition %0d enable %s accepted, PART_CONTROL %h, PART_STATUS %h", p, when,
                  control, status));
    else
      check_known(!control[0] && !status[PartEnabled] && status[PartApplyRefused], issue,
                  $sformatf("partition %0d enable %s refused, PART_CONTROL %h, PART_STATUS %h", p,
                            when, control, status));
  endtask

  // Enable a partition whose active region overlaps that of a disabled partition with
  // contexts in flight, and one whose region overlaps none. Partition 7 takes the region of
  // partition 0 before anything is enabled, and partition 6 is applied but left disabled.
  // Both publish nothing until their enables, and the record writes stay stalled until the
  // refused enable has been checked.
  task automatic run_enable_overlap(input string path);
    logic [31:0] value;
    bit ok;
    bit step_ok;
    bit finished;
    int p = 0;
    int overlapping = NumPartitions - 1;
    int separate = NumPartitions - 2;
    int admitted;
    int target;
    int bring_up_order[$];
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end

    // Bring up with the overlapping region applied first
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    pool_clear();
    wait_init(ok);
    if (!ok) return;
    load_table(ok);
    if (!ok) return;
    bring_up_order.push_back(overlapping);
    for (int q = 0; q < NumPartitions; q++) if (q != overlapping) bring_up_order.push_back(q);
    foreach (bring_up_order[k]) begin
      automatic int q = bring_up_order[k];
      if (!partition_used[q]) continue;
      apply_with_region(q, q == overlapping ? partition_words[p][4] : partition_words[q][4],
                        q != overlapping && q != separate, step_ok);
      ok &= step_ok;
    end
    if (!ok) return;

    // Stall the record writes and publish the rings of the enabled partitions
    first_doorbell = 0;
    u_memory.aw_percent = 0;
    hold_ring[overlapping] = 1'b1;
    hold_ring[separate] = 1'b1;
    for (int q = 0; q < NumPartitions; q++) if (partition_used[q]) post(q);

    // Disable partition 0 once it shows a context in flight
    poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'(1 << PartInFlight), ErrorPolls, ok);
    check(ok, $sformatf("partition %0d shows a context in flight under the write stall", p));
    if (!ok) return;
    write_reg(part_reg(p, RegPartControl), 32'h0);
    repeat (PollCycles) @(posedge clk);
    admitted = u_top.u_invariant_checker.admitted_total_q[p];
    read_reg(part_reg(p, RegPartStatus), value);
    $display("[%0t] %s: partition %0d disabled with %0d of %0d descriptors admitted, status %h",
             $time, test_name, p, admitted, order[p].size(), value);
    check(!value[PartEnabled] && value[PartInFlight] && admitted < order[p].size(), $sformatf(
          "partition %0d disabled with contexts in flight and descriptors left, status %h", p,
          value));

    // Check that the overlapping enable is refused and its doorbell fetches nothing
    try_enable(overlapping, 1'b0, "enable_in_flight", "over contexts in flight");
    hold_ring[overlapping] = 1'b0;
    post(overlapping);
    repeat (SettleCycles) @(posedge clk);
    read_reg(part_reg(overlapping, RegRingConsumer), value);
    check_known(value[15:0] == 16'd0 && u_top.u_invariant_checker.admitted_total_q[overlapping] == 0,
                "enable_in_flight", $sformatf(
                "partition %0d fetched %0d and admitted %0d descriptors after its refused enable",
                overlapping, value[15:0], u_top.u_invariant_checker.admitted_total_q[overlapping]));

    // Enable a region that overlaps none while contexts are in flight
    read_reg(part_reg(p, RegPartStatus), value);
    check(value[PartInFlight], $sformatf("partition %0d still has contexts in flight, status %h",
                                         p, value));
    try_enable(separate, 1'b1, "", "beside contexts in flight");
    read_reg(part_reg(separate, RegPartStatus), value);
    check(!value[PartApplyRefused], $sformatf(
          "partition %0d apply_refused clear after its accepted enable, status %h", separate, value));
    hold_ring[separate] = 1'b0;
    post(separate);

    // Let the records out until partition 0 has drained what it admitted
    u_memory.aw_percent = 100;
    target = descriptors.size() - order[p].size() + admitted - order[overlapping].size();
    collect(test_name, longint'(slack_cycles), target, finished);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, ErrorPolls, ok);
    check(ok, $sformatf("partition %0d drained after enable was cleared", p));
    check(retired[p] == admitted, $sformatf(
          "partition %0d retired %0d of the %0d descriptors it admitted", p, retired[p], admitted));
    check(u_top.u_invariant_checker.admitted_total_q[overlapping] == 0, $sformatf(
          "partition %0d admitted nothing before its enable was accepted", overlapping));

    // Enable the overlapping partition again once partition 0 has drained, then try partition 0
    try_enable(overlapping, 1'b1, "", "after the drain");
    try_enable(p, 1'b0, "", "over an enabled partition");
    target = descriptors.size() - order[p].size() + admitted;
    collect(test_name, longint'(slack_cycles), target, finished);
    check(retired[overlapping] == order[overlapping].size() && retired[separate] ==
          order[separate].size(), $sformatf(
          "partitions %0d and %0d completed %0d of %0d and %0d of %0d", overlapping, separate,
          retired[overlapping], order[overlapping].size(), retired[separate],
          order[separate].size()));

    // Disable the overlapping partition, let it drain and finish partition 0
    write_reg(part_reg(overlapping, RegPartControl), 32'h0);
    poll(part_reg(overlapping, RegPartStatus), 32'(1 << PartInFlight), 32'h0, ErrorPolls, ok);
    check(ok, $sformatf("partition %0d drained after enable was cleared", overlapping));
    try_enable(p, 1'b1, "", "after the overlapping partition drained");
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
  endtask
