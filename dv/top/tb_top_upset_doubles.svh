// Upset campaign, double errors

  function automatic string double_issue(input string kind, input string outcome);
    if (kind == HardKind) return "hard_rule";
    if (outcome == OutcomeTable) return "table_reload";
    return "";
  endfunction

  function automatic bit records_allowed(input string outcome);
    return outcome == OutcomeFail || outcome == OutcomeTable;
  endfunction

  // Accept a memory error record once double errors are in, with the fields the status allows
  task automatic memory_error_record(input int p, input int index, input address_t address,
                                     output bit handled);
    expected_t item = descriptors[order[p][index]];
    logic [31:0] dword[4];
    address_t start = item.destination & ~address_t'(15);
    for (int w = 0; w < 4; w++) dword[w] = u_memory.read_word(address + address_t'(4 * w));
    handled = accept_memory_errors && int'(dword[0][19:16]) == int'(StatusMemoryError);
    if (!handled) return;
    memory_error_records++;
    $display("[%0t] %s: partition %0d record %0d (tag %h) has status memory error", $time,
             test_name, p, index, item.dword1[15:0]);
    check(dword[0][15:0] == item.dword1[15:0] && dword[0][29:24] == '0 && dword[1] == '0
          && dword[2] == item.destination && dword[3] == '0, $sformatf(
          "partition %0d record %0d with memory error: %h %h %h %h", p, index, dword[0],
          dword[1], dword[2], dword[3]));
    check(dword[0][31] == (((index >> cpl_log2(p)) & 1) == 0), $sformatf(
          "partition %0d record %0d phase", p, index));
    if (item.status != int'(StatusBusError))
      check(u_memory.read_line(start) == {AxiStrbWidth{FillByte}}, $sformatf(
            "partition %0d record %0d wrote a sector with a memory error", p, index));
  endtask

  // Wait for a memory error record of a failed read
  task automatic wait_memory_error(input int records_before, input string path);
    longint start = cycle;
    while (memory_error_records == records_before && !descriptors_done()
           && cycle - start < longint'(RecordWaitCycles))
      repeat (PollCycles) @(posedge clk);
    check(memory_error_records > records_before, $sformatf(
          "a record with status memory error after double errors in %s (%0d cycles)", path,
          cycle - start));
  endtask

  // Wait for the engines to stop, then load the table again after a table fault
  task automatic reload_table();
    logic [31:0] value;
    int errors;
    bit idle;
    bit ok;
    read_reg(RegStatus, value);
    check(value[StatusTableFault] && !value[StatusTableLoaded], $sformatf(
          "STATUS %h after double errors in the code table", value));
    read_reg(RegIrqStatus, value);
    check(value[IrqTableFault], "table fault interrupt");
    write_reg(RegIrqStatus, 32'(1 << IrqTableFault));
    poll(RegStatus, 32'(1 << StatusEnginesIdleBit), 32'(1 << StatusEnginesIdleBit), IdlePolls, idle);
    check(idle, "STATUS.engines_idle after a table fault");
    errors = u_apb.errors;
    load_table(ok);
    check(u_apb.errors == errors, $sformatf(
          "%0d table writes answered with PSLVERR while the engines were idle", u_apb.errors - errors));
  endtask

  // Clear the error of every failed partition and publish its dropped descriptors again
  task automatic republish_dropped(output int partitions);
    partitions = 0;
    for (int p = 0; p < NumPartitions; p++) begin
      logic [31:0] value;
      logic [31:0] produced;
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

      // Wait for the contexts ahead of the failure to retire
      poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, IdlePolls, idle);
      check(idle, $sformatf("partition %0d has no context in flight after its error", p));
      read_reg(part_reg(p, RegCplProducer), produced);
      start = cycle;
      while (retired[p] < int'(produced[15:0]) && cycle - start < longint'(RecordWaitCycles))
        repeat (PollCycles) @(posedge clk);
      read_reg(part_reg(p, RegRingConsumer), value);
      consumer = int'(value[15:0]) - ring_skip[p];
      first = retired[p];
      last = consumer;
      check(first == int'(produced[15:0]) && last > first && last <= posted[p], $sformatf(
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

      write_reg(part_reg(p, RegPartControl), PartEnableAndClear);
      write_reg(RegIrqStatus, 32'(1 << (IrqPartitionError + p)));
      poll(part_reg(p, RegPartStatus), 32'(1 << PartError), 32'h0, ClearPolls, idle);
      read_reg(part_reg(p, RegPartStatus), value);
      check(idle && value[PartEnabled], $sformatf(
            "partition %0d status %h after its error was cleared", p, value));
      hold_ring[p] = 1'b0;
    end
  endtask

  // One double error trial per RAM kind, on a random instance of it. Kinds whose rule allows
  // no memory error record go first. Scrubbing is off, so that only functional reads find
  // the errors and each one must have the effect its rule gives.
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
    foreach (kinds[k]) begin
      int members[$];
      int array;
      int records_before = memory_error_records;
      string outcome = upset_outcomes[firsts[k]];
      int group[$];
      int counted;
      if (k % shards != run_seed % shards) continue;
      foreach (upset_kinds[a]) if (upset_kinds[a] == kinds[k]) members.push_back(a);
      array = members[$urandom_range(members.size() - 1, 0)];
      if (is_known(double_issue(kinds[k], outcome))) begin
        known_failures++;
        $display("[%0t] KNOWN ISSUE %s: %s: no double errors in %s, because its rule does not hold yet",
                 $time, double_issue(kinds[k], outcome), test_name, upset_arrays[array]);
        continue;
      end
      accept_memory_errors |= records_allowed(outcome);
      kinds_tried++;
      group.delete();
      group.push_back(array);
      hold_trial(group, 1'b1, counted);
      if (counted == 0) continue;
      if (outcome == OutcomeDrop) begin
        int partitions;
        republish_dropped(partitions);
        check(partitions > 0, $sformatf("a partition in its error state after double errors in %s",
                                        upset_arrays[array]));
      end
      if (outcome == OutcomeTable) reload_table();
      if (records_allowed(outcome)) wait_memory_error(records_before, upset_arrays[array]);
      if (outcome == OutcomeRelink || outcome == OutcomeDrop)
        check(memory_error_records == records_before, $sformatf(
              "%0d records with status memory error after double errors in %s",
              memory_error_records - records_before, upset_arrays[array]));
      kinds_counted++;
    end
    write_reg(RegControl, ControlScrub);
  endtask
