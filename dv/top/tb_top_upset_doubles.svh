// Upset campaign, double errors

  localparam int AdmissionSource = 57;
  localparam int FinishSource = 58;
  localparam int FirstBchSource = 55;
  localparam int LastBchSource = 56;
  localparam int DoubleAhead = 2;
  localparam int DoubleFeedCycles = 32;
  localparam int DoubleProbeCycles = 20_000;
  localparam int DoubleProbeEvery = 64;
  localparam int DoubleProbeWords = 16;
  localparam int DoubleDrainCycles = 300_000;
  localparam int ClearTries = 4;
  localparam int DoubleSettleCycles = 500;
  localparam string EngineLabels[7] = '{"input", "table", "app", "summary", "sign", "queue",
                                        "hard"};

  int double_source = -1;
  string double_outcome = "";
  string double_label = "";
  int double_records = 0;
  bit double_feeding = 1'b0;
  bit double_running = 1'b0;

  // Short name of a RAM source, used in messages and known issue names
  function automatic string source_label(input int source);
    if (source == 0) return "prefetch";
    if (source == 1) return "descriptor";
    if (source == 2) return "link";
    if (source < 11) return "merge";
    if (source < 27) return "buffer";
    if (source < 55) return EngineLabels[(source - 27) % 7];
    if (source < 57) return "bch";
    if (source == AdmissionSource) return "admission";
    return "finish";
  endfunction

  function automatic string double_issue();
    return double_source < 0 ? "" : {"double_", double_label};
  endfunction

  function automatic bit records_allowed(input string outcome);
    return outcome == OutcomeFail || outcome == OutcomeTable;
  endfunction

  // Index that follows a name such as gen_bank[ in a path, or -1
  function automatic int path_index(input string path, input string name);
    for (int i = 0; i + name.len() < path.len(); i++)
      if (path.substr(i, i + name.len() - 1) == name) begin
        int value = 0;
        for (int j = i + name.len(); j < path.len() && path[j] != "]"; j++)
          value = 10 * value + int'(path[j] - "0");
        return value;
      end
    return -1;
  endfunction

  // Bank of an array as FIRST_ERROR_ADDRESS gives it
  function automatic int array_bank(input string path);
    int half = path_index(path, "gen_half[");
    int bank = path_index(path, "gen_bank[");
    int plane = path_index(path, "g_plane[");
    if (half >= 0) return 2 * half + bank;
    if (bank >= 0) return bank;
    if (plane >= 0) return plane;
    return 0;
  endfunction

  // Lines of a destination that still hold the fill pattern, and lines unequal to the model
  function automatic void sector_lines(input expected_t item, output int filled,
                                       output int differ);
    filled = 0;
    differ = 0;
    for (int m = 0; m < SectorBeats; m++) begin
      logic [AxiDataWidth-1:0] line = u_memory.read_line(item.destination + address_t'(16 * m));
      if (line == {AxiStrbWidth{FillByte}}) filled++;
      if (!item.has_sector || line != item.sector[m]) differ++;
    end
  endfunction

  // Accept a memory error record during a double error trial, with the fields and the
  // sector that the rule of the failed RAM allows
  task automatic memory_error_record(input int p, input int index, input address_t address,
                                     output bit handled);
    expected_t item = descriptors[order[p][index]];
    logic [31:0] dword[4];
    logic [15:0] tag = item.dword1[15:0];
    address_t destination = item.destination;
    string label = double_source < 0 ? "earlier" : double_label;
    int filled;
    int differ;
    bit sector_ok;
    for (int w = 0; w < 4; w++) dword[w] = u_memory.read_word(address + address_t'(4 * w));
    handled = (accept_memory_errors || records_allowed(double_outcome))
        && int'(dword[0][19:16]) == int'(StatusMemoryError);
    if (!handled) return;
    memory_error_records++;
    memory_error_seen[order[p][index]] = 1'b1;
    double_records++;
    $display("[%0t] %s: partition %0d record %0d (tag %h) has status memory error", $time,
             test_name, p, index, item.dword1[15:0]);

    // Compare the fields
    if (double_source == AdmissionSource) begin
      tag = '0;
      destination = '0;
    end
    check_known(dword[0][15:0] == tag && dword[0][29:24] == '0 && dword[1] == '0
                && dword[2] == destination && dword[3] == '0, double_issue(), $sformatf(
                "partition %0d record %0d with memory error after %s errors: %h %h %h %h, expected tag %h and destination %h",
                p, index, label, dword[0], dword[1], dword[2], dword[3], tag, destination));
    check(dword[0][31] == (((index >> cpl_log2(p)) & 1) == 0), $sformatf(
          "partition %0d record %0d phase", p, index));

    // Check the sector against the late cases of the rule
    if (item.status == int'(StatusBusError)) return;
    sector_lines(item, filled, differ);
    sector_ok = filled == SectorBeats;
    if (double_source == AdmissionSource || double_source == FinishSource)
      sector_ok |= differ == 0;
    if (double_source >= FirstBchSource && double_source <= LastBchSource)
      sector_ok |= filled == 0;
    check_known(sector_ok, double_issue(), $sformatf(
                "partition %0d record %0d (tag %h) with memory error after %s errors: %0d of %0d lines written, %0d unequal to the model",
                p, index, item.dword1[15:0], label, SectorBeats - filled, SectorBeats,
                differ));
  endtask

  // Keep a few descriptors of every partition published while a trial waits for its count
  task automatic feed_doubles();
    while (double_running) begin
      if (double_feeding)
        for (int p = 0; p < NumPartitions; p++)
          if (partition_used[p] && post_limit[p] < retired[p] + DoubleAhead)
            post_limit[p] = retired[p] + DoubleAhead;
      repeat (DoubleFeedCycles) @(posedge clk);
    end
  endtask

  // Stop publishing at the descriptors published so far
  function automatic void freeze_feed();
    double_feeding = 1'b0;
    for (int p = 0; p < NumPartitions; p++) post_limit[p] = posted[p];
  endfunction

  function automatic longint array_signature(input string path, input int depth);
    longint hash = 0;
    for (int k = 0; k < DoubleProbeWords; k++)
      hash = hash * 31 + upset_signature(path, k * depth / DoubleProbeWords);
    return hash;
  endfunction

  // Draw a member that traffic writes now, so that its reads follow while the errors are
  // held. A member that no write reaches within the probe is drawn only when none is written.
  task automatic draw_active(input int members[$], output int array);
    longint last[$];
    int depths[$];
    int active[$];
    int written;
    longint start = cycle;
    foreach (members[m]) begin
      depths.push_back(upset_depth(upset_arrays[members[m]]));
      last.push_back(array_signature(upset_arrays[members[m]], depths[m]));
    end
    while (members.size() > 1 && active.size() == 0 && cycle - start < DoubleProbeCycles) begin
      repeat (DoubleProbeEvery) @(posedge clk);
      foreach (members[m]) begin
        longint now = array_signature(upset_arrays[members[m]], depths[m]);
        if (now != last[m]) active.push_back(members[m]);
        last[m] = now;
      end
    end
    written = active.size();
    if (written == 0) active = members;
    array = active[$urandom_range(active.size() - 1, 0)];
    $display("[%0t] %s: %0d of %0d members written within %0d cycles, drew %s", $time,
             test_name, written, members.size(), cycle - start, upset_arrays[array]);
  endtask

  // Descriptors that a partition publishes before its feed stops, counting those that a
  // failed partition publishes again after its error is cleared
  function automatic int published_target(input int p);
    int target = posted[p];
    if (post_limit[p] > target) target = post_limit[p];
    return target < order[p].size() ? target : order[p].size();
  endfunction

  // Wait until every published descriptor has its record
  task automatic drain_doubles(input string path, output bit drained);
    longint start = cycle;
    drained = 1'b0;
    while (!drained && cycle - start < longint'(DoubleDrainCycles)) begin
      drained = 1'b1;
      for (int p = 0; p < NumPartitions; p++)
        if (partition_used[p] && retired[p] < published_target(p)) drained = 1'b0;
      if (!drained) repeat (PollCycles) @(posedge clk);
    end
    check(drained, $sformatf("every published descriptor completed within %0d cycles after double errors in %s",
                             DoubleDrainCycles, path));
    if (!drained)
      for (int p = 0; p < NumPartitions; p++)
        if (partition_used[p])
          $display("  partition %0d: %0d of %0d published descriptors completed", p, retired[p],
                   published_target(p));
  endtask

  // Check the first error address of a trial against the array that failed
  task automatic check_first_address(input int array);
    int depth = upset_depth(upset_arrays[array]);
    int bank = array_bank(upset_arrays[array]);
    check(int'(first_error_address[15:0]) < depth && int'(first_error_address[23:16]) == bank,
          $sformatf("FIRST_ERROR_ADDRESS %h after double errors in %s (bank %0d, %0d words)",
                    first_error_address, upset_arrays[array], bank, depth));
  endtask

  // Check that no source has counted while the trial drained, except the failed one
  task automatic check_drained_counts(input int array);
    int counts[RamSources];
    int other_counts[RamSources];
    logic [2:0] status;
    int moved = 0;
    int source = upset_ram_sources[array];
    read_ram_counts(RegUncorrectableBase, counts);
    read_ram_counts(RegCorrectedBase, other_counts);
    foreach (counts[r]) if (r != source) moved += counts[r];
    foreach (other_counts[r]) moved += other_counts[r];
    check_known(moved == 0, double_issue(), $sformatf(
                "%0d events of other sources after double errors in %s", moved,
                upset_arrays[array]));
    if (counts[source] > 0) begin
      $display("[%0t] %s: %s counted %0d more uncorrectable errors while the trial drained",
               $time, test_name, upset_arrays[array], counts[source]);
      if (records_allowed(double_outcome)) memory_error_bound += counts[source];
    end
    clear_ram_counts(source);
    read_safe_status(status);
    check(status[2:1] == '0, $sformatf("SAFE_IRQ_STATUS %b cleared after double errors in %s", status,
                                  upset_arrays[array]));
  endtask

  // Wait for the engines to stop, then load the table again after a table fault
  task automatic reload_table();
    logic [31:0] value;
    int errors;
    bit idle;
    bit ok;
    read_reg(RegStatus, value);
    check_known(value[StatusTableFault] && !value[StatusTableLoaded], double_issue(), $sformatf(
                "STATUS %h after double errors in the code table", value));
    read_reg(RegIrqStatus, value);
    check_known(value[IrqTableFault], double_issue(), "table fault interrupt");
    write_reg(RegIrqStatus, 32'(1 << IrqTableFault));
    poll(RegStatus, 32'(1 << StatusEnginesIdleBit), 32'(1 << StatusEnginesIdleBit), IdlePolls, idle);
    check_known(idle, double_issue(), "STATUS.engines_idle after a table fault");
    errors = u_apb.errors;
    load_table(ok);
    check_known(u_apb.errors == errors, double_issue(), $sformatf(
                "%0d table writes answered with PSLVERR while the engines were idle",
                u_apb.errors - errors));
    read_reg(RegStatus, value);
    check_known(!value[StatusTableFault] && value[StatusTableLoaded], double_issue(),
                $sformatf("STATUS %h after the table reload", value));
    $display("[%0t] %s: code table loaded again after its fault", $time, test_name);
  endtask

  // Clear the error of every failed partition and publish its dropped descriptors again
  task automatic republish_dropped(output int partitions);
    logic [31:0] interrupts;
    partitions = 0;
    read_reg(RegIrqStatus, interrupts);
    for (int p = 0; p < NumPartitions; p++) begin
      logic [31:0] value;
      logic [31:0] produced;
      logic [31:0] fetched;
      int consumer;
      int first;
      int last;
      int moved[$];
      bit idle;
      longint start;
      if (!partition_used[p]) continue;
      read_reg(part_reg(p, RegPartStatus), value);
      if (!value[PartError]) continue;
      partitions++;
      hold_ring[p] = 1'b1;
      check_known(interrupts[IrqPartitionError+p], double_issue(), $sformatf(
                  "IRQ_STATUS %h names partition %0d in its error state", interrupts, p));

      // Wait for the contexts ahead of the failure to retire
      read_reg(part_reg(p, RegRingConsumer), fetched);
      poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, IdlePolls, idle);
      check_known(idle, double_issue(), $sformatf(
                  "partition %0d has no context in flight after its error", p));
      read_reg(part_reg(p, RegCplProducer), produced);
      start = cycle;
      while (retired[p] < int'(produced[15:0]) && cycle - start < longint'(RecordWaitCycles))
        repeat (PollCycles) @(posedge clk);
      read_reg(part_reg(p, RegRingConsumer), value);
      check_known(value[15:0] == fetched[15:0], double_issue(), $sformatf(
                  "partition %0d RING_CONSUMER %0d kept after its error, read %0d first", p,
                  value[15:0], fetched[15:0]));
      consumer = int'(value[15:0]) - ring_skip[p];
      first = retired[p];
      last = consumer;
      check_known(first == int'(produced[15:0]) && last > first && last <= posted[p],
                  double_issue(), $sformatf(
                  "partition %0d: records %0d, CPL_PRODUCER %0d, fetched %0d, published %0d", p,
                  retired[p], produced[15:0], consumer, posted[p]));
      if (last <= first || last > posted[p]) last = first;

      // Move the dropped descriptors behind the published ones, which keep their entries
      for (int i = first; i < last; i++) moved.push_back(order[p][i]);
      for (int i = first; i < last; i++) order[p].delete(first);
      foreach (moved[i]) order[p].insert(posted[p] - moved.size() + i, moved[i]);
      ring_skip[p] += moved.size();
      posted[p] -= moved.size();
      $display("[%0t] %s: partition %0d dropped %0d descriptors from %0d, published again", $time,
               test_name, p, moved.size(), first);

      // Clear the error, again if a fetch was outstanding
      idle = 1'b0;
      for (int attempt = 0; attempt < ClearTries && !idle; attempt++) begin
        write_reg(part_reg(p, RegPartControl), PartEnableAndClear);
        poll(part_reg(p, RegPartStatus), 32'(1 << PartError), 32'h0, ClearPolls, idle);
      end
      write_reg(RegIrqStatus, 32'(1 << (IrqPartitionError + p)));
      read_reg(part_reg(p, RegPartStatus), value);
      check_known(idle && value[PartEnabled], double_issue(), $sformatf(
                  "partition %0d status %h after its error was cleared", p, value));
      hold_ring[p] = 1'b0;
    end
  endtask

  // One double error trial per RAM kind, on a member that traffic writes at the time. Kinds
  // whose rule allows no memory error record go first. Scrubbing is off, so that only
  // functional reads find the errors. Each trial publishes a few descriptors per partition
  // until its source counts, then stops publishing until every published descriptor has its
  // record, so that each record is judged by the rule of one trial.
  task automatic double_trials(input int shards, input int run_seed);
    string kinds[$];
    int firsts[$];
    write_reg(RegControl, '0);
    for (int pass = 0; pass < 2; pass++)
      foreach (upset_kinds[a]) begin
        bit seen = 1'b0;
        if (records_allowed(upset_outcomes[a]) != (pass == 1)) continue;
        foreach (kinds[k]) if (kinds[k] == upset_kinds[a]) seen = 1'b1;
        if (seen) continue;
        kinds.push_back(upset_kinds[a]);
        firsts.push_back(a);
      end

    // Start the paced traffic
    double_running = 1'b1;
    freeze_feed();
    fork
      feed_doubles();
    join_none

    foreach (kinds[k]) begin
      int members[$];
      int array;
      int group[$];
      int counted;
      int partitions;
      bit drained;
      logic [31:0] value;
      string outcome = upset_outcomes[firsts[k]];
      if (k % shards != run_seed % shards) continue;
      foreach (upset_kinds[a]) if (upset_kinds[a] == kinds[k]) members.push_back(a);

      // Draw the member and hold its errors until it counts
      double_feeding = 1'b1;
      draw_active(members, array);
      double_source = upset_ram_sources[array];
      double_outcome = outcome;
      double_label = source_label(double_source);
      double_records = 0;
      kinds_tried++;
      group.delete();
      group.push_back(array);
      hold_trial(group, 1'b1, counted);
      freeze_feed();
      if (counted > 0) begin
        kinds_counted++;
        check_first_address(array);
      end

      // Recover as the rule says, then let every published descriptor complete
      if (outcome == OutcomeDrop) begin
        republish_dropped(partitions);
        check_known(partitions > 0, double_issue(), $sformatf(
                    "a partition in its error state after double errors in %s",
                    upset_arrays[array]));
      end
      if (outcome == OutcomeTable && counted > 0) reload_table();
      drain_doubles(upset_arrays[array], drained);
      repeat (DoubleSettleCycles) @(posedge clk);
      check_drained_counts(array);
      read_reg(RegIrqStatus, value);
      check(value[IrqTableFault] == 1'b0 && value[IrqPartitionError+:NumPartitions] == '0 && !irq,
            $sformatf("IRQ_STATUS %h and irq_o %0d after double errors in %s were handled",
                      value, irq, upset_arrays[array]));
      if (records_allowed(outcome) && counted > 0)
        check_known(double_records > 0, double_issue(), $sformatf(
                    "a record with status memory error after double errors in %s",
                    upset_arrays[array]));
      else
        check(double_records == 0, $sformatf(
              "%0d records with status memory error after double errors in %s",
              double_records, upset_arrays[array]));
      $display("[%0t] %s: double errors in %s (%s) handled, %0d records with status memory error",
               $time, test_name, upset_arrays[array], double_label, double_records);
      double_source = -1;
      double_outcome = "";
    end

    // Let the rest of the traffic run
    double_running = 1'b0;
    double_feeding = 1'b0;
    foreach (post_limit[p]) post_limit[p] = -1;
  endtask
