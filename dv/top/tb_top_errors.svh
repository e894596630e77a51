// Partition error states and quiesce at a full completion ring

  localparam int IrqApplyFinished = 21;
  localparam int FailedRecord = 1;
  localparam int FailedFetch = 2;
  localparam int ErrorPolls = 5_000;
  localparam int ErrorHoldCycles = 20_000;
  localparam int ErrorSliceCycles = 1_000;
  localparam int RecordReadyPolls = 10_000;
  localparam int QuiesceQuietPolls = 500;
  localparam int QuiesceIdlePolls = 20_000;
  localparam int FetchPickCycles = 16;

  // Partition with the most descriptors, which the failure is put on
  function automatic int busiest_partition();
    int best = -1;
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p] && (best < 0 || order[p].size() > order[best].size())) best = p;
    return best;
  endfunction

  function automatic bit others_done(input int failed_partition);
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p] && p != failed_partition && retired[p] < order[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  // Every apply of the bring-up sets IRQ_STATUS[21], and no record or error bit is set yet
  task automatic check_bring_up_interrupts(input string issue);
    logic [31:0] value;
    read_reg(RegIrqStatus, value);
    check_known(value[IrqApplyFinished] && value[15:0] == '0, issue, $sformatf(
                "IRQ_STATUS %h after the applies of the bring-up", value));
    check_known(irq == 1'b0, issue, "irq_o low while IRQ_ENABLE is clear");
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    read_reg(RegIrqStatus, value);
    check_known(value == '0, issue, $sformatf("IRQ_STATUS %h after writing ones", value));
  endtask

  // Clear the error while enabled, again if a fetch was still outstanding
  task automatic clear_partition_error(input int p, input string issue);
    logic [31:0] value;
    bit cleared = 1'b0;
    for (int attempt = 0; attempt < ClearTries && !cleared; attempt++) begin
      write_reg(part_reg(p, RegPartControl), PartEnableAndClear);
      poll(part_reg(p, RegPartStatus), 32'(1 << PartError), 32'h0, ClearPolls, cleared);
    end
    read_reg(part_reg(p, RegPartStatus), value);
    check_known(cleared && value[PartEnabled], issue, $sformatf(
                "partition %0d status %h after writing 0x5", p, value));
    write_reg(RegIrqStatus, 32'(1 << (IrqPartitionError + p)));
    read_reg(RegIrqStatus, value);
    check_known(!value[IrqPartitionError+p] && irq == 1'b0, issue, $sformatf(
                "IRQ_STATUS %h and irq_o %0d after the error bit is cleared", value, irq));
  endtask

  // Check the error state of one partition and its interrupt
  task automatic check_error_state(input int p, input string issue);
    logic [31:0] value;
    read_reg(RegIrqStatus, value);
    check_known(value[IrqPartitionError+p] && value[23:16] == '0, issue, $sformatf(
                "IRQ_STATUS %h names partition %0d in its error state", value, p));
    for (int q = 0; q < NumPartitions; q++)
      if (partition_used[q] && q != p)
        check_known(value[IrqPartitionError+q] == 1'b0 && value[q] == (retired[q] > 0), issue,
                    $sformatf("IRQ_STATUS %h for partition %0d beside the failed one", value, q));
    check_known(irq == 1'b1, issue, "irq_o high for the enabled error bit");
    check_known(others_done(p), issue, $sformatf(
                "every other partition completed beside partition %0d", p));
  endtask

  // A record write of one partition fails once. The partition stops retiring until its
  // error is cleared, and then writes the same record again at the same index.
  task automatic run_record_error(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    int p;
    int target;
    int writes_at_error;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    reset_all();
    prepare_memory();
    p = busiest_partition();
    u_memory.fail_writes(cpl_base(p) + address_t'(CompletionBytes * FailedRecord), CompletionBytes);
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    check_bring_up_interrupts("record_error");
    write_reg(RegIrqEnable, 32'(1 << (IrqPartitionError + p)));
    $display("[%0t] %s: record %0d of partition %0d fails once", $time, test_name, FailedRecord, p);

    // Run until the others are done and the failed partition waits at its failed record
    target = descriptors.size() - order[p].size() + FailedRecord;
    collect(test_name, longint'(slack_cycles), target, finished);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartError), 32'(1 << PartError), ErrorPolls, ok);
    check_known(ok, "record_error", $sformatf(
                "partition %0d in its error state after a failed record write", p));
    check_error_state(p, "record_error");
    read_reg(RegIrqStatus, value);
    check_known(value[p], "record_error", $sformatf(
                "IRQ_STATUS %h has the record bit of partition %0d", value, p));

    // Hold the error, in which the partition must write no record
    writes_at_error = record_writes[p];
    repeat (ErrorHoldCycles) @(posedge clk);
    read_reg(part_reg(p, RegCplProducer), value);
    check_known(value[15:0] == 16'(FailedRecord) && retired[p] == FailedRecord, "record_error",
                $sformatf("partition %0d CPL_PRODUCER %0d and %0d records in its error state", p,
                          value[15:0], retired[p]));
    check_known(writes_at_error == FailedRecord + 1 && record_writes[p] == writes_at_error,
                "record_error", $sformatf(
                "partition %0d: %0d record writes at the error and %0d after holding it", p,
                writes_at_error, record_writes[p]));

    // Let the write pass, clear the error and finish
    u_memory.pass_last_write_error();
    clear_partition_error(p, "record_error");
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    check_known(record_writes[p] == order[p].size() + 1, "record_error", $sformatf(
                "partition %0d: %0d record writes for %0d descriptors and one failed write", p,
                record_writes[p], order[p].size()));
    record_writes[p]--;
    finish_checks(finished);
    write_reg(RegIrqEnable, 32'd0);
  endtask

  // A descriptor fetch of one partition fails. The partition stops fetching and admitting,
  // keeps RING_CONSUMER at the failed descriptor and retires the contexts it admitted
  // before the error. After the clear it fetches the failed descriptor again.
  task automatic run_fetch_error(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    bit failed_state = 1'b0;
    int p;
    int retired_at_error;
    int admitted_at_error = 0;
    int fetches_at_error = 0;
    int last_read = -1;
    int late_reads = 0;
    longint start;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    reset_all();
    prepare_memory();
    map_addresses();
    descriptor_read.delete();
    p = busiest_partition();
    u_memory.fail_reads(ring_base(p) + address_t'(DescriptorBytes * FailedFetch), DescriptorBytes);
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    check_bring_up_interrupts("fetch_error");
    write_reg(RegIrqEnable, 32'(1 << (IrqPartitionError + p)));
    $display("[%0t] %s: the fetch of descriptor %0d of partition %0d fails", $time, test_name,
             FailedFetch, p);

    // Hold the AXI writes until the error state, so that the contexts admitted before the
    // failed fetch are still waiting to retire when it arrives. Then run until the others
    // are done.
    u_memory.aw_percent = 0;
    start = cycle;
    while (!(failed_state && others_done(p)) && cycle - start < longint'(slack_cycles)) begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
      if (value[PartError] && !failed_state) begin
        // Allow for a fetch picked in the cycle of the error response
        repeat (FetchPickCycles) @(posedge clk);
        fetches_at_error = fetches[p];
        admitted_at_error = u_top.u_invariant_checker.admitted_total_q[p];
        retired_at_error = record_writes[p];
        read_reg(part_reg(p, RegPartStatus), value);
        $display("[%0t] %s: partition %0d in its error state with %0d admitted and %0d records",
                 $time, test_name, p, admitted_at_error, retired_at_error);
        check_known(value[PartInFlight] && admitted_at_error > 0 && retired_at_error == 0,
                    "fetch_error_retire", $sformatf(
                    "partition %0d status %h with %0d admitted contexts waiting to retire at its error",
                    p, value, admitted_at_error));
        u_memory.aw_percent = 80;
        failed_state = 1'b1;
      end
    end
    check_known(failed_state, "fetch_error", $sformatf(
                "partition %0d in its error state after a failed fetch", p));
    check_error_state(p, "fetch_error");
    read_reg(part_reg(p, RegRingConsumer), value);
    check_known(value[15:0] == 16'(FailedFetch), "fetch_error", $sformatf(
                "partition %0d RING_CONSUMER %0d at the failed fetch of %0d", p, value[15:0],
                FailedFetch));

    // Hold the error, in which the admitted contexts retire and nothing is fetched
    collect(test_name, longint'(ErrorHoldCycles), descriptors.size(), finished);
    start = cycle;
    do begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
    end while (value[PartInFlight] && cycle - start < longint'(slack_cycles));
    read_reg(part_reg(p, RegRingConsumer), value);
    check_known(value[15:0] == 16'(FailedFetch) && fetches[p] == fetches_at_error, "fetch_error",
                $sformatf("partition %0d RING_CONSUMER %0d and %0d fetches in its error state", p,
                          value[15:0], fetches[p] - fetches_at_error));
    for (int k = 0; k < order[p].size(); k++) begin
      if (!descriptor_read.exists(order[p][k])) continue;
      if (k >= FailedFetch) late_reads++;
      else last_read = k;
    end
    check_known(late_reads == 0, "fetch_error", $sformatf(
                "partition %0d read %0d descriptors at or past the failed fetch", p, late_reads));
    read_reg(part_reg(p, RegPartStatus), value);
    check_known(!value[PartInFlight] && value[PartError], "fetch_error", $sformatf(
                "partition %0d status %h: admitted contexts finished in its error state", p,
                value));
    check_known(retired[p] > last_read && retired[p] <= FailedFetch
                && record_writes[p] == retired[p], "fetch_error", $sformatf(
                "partition %0d retired %0d records in its error state, last read descriptor %0d",
                p, retired[p], last_read));
    check_known(retired[p] == admitted_at_error
                && u_top.u_invariant_checker.admitted_total_q[p] == admitted_at_error,
                "fetch_error_retire", $sformatf(
                "partition %0d retired %0d of the %0d contexts admitted by its error, %0d admitted since",
                p, retired[p], admitted_at_error,
                u_top.u_invariant_checker.admitted_total_q[p] - admitted_at_error));
    $display("[%0t] %s: partition %0d wrote %0d records before its error was seen and %0d in all",
             $time, test_name, p, retired_at_error, retired[p]);

    // Let the fetch pass, clear the error and finish
    u_memory.pass_last_read_error();
    clear_partition_error(p, "fetch_error");
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    write_reg(RegIrqEnable, 32'd0);
  endtask

  // Whether the sector of a descriptor is in memory
  function automatic bit sector_written(input int i);
    if (!descriptors[i].has_sector) return 1'b0;
    for (int m = 0; m < SectorBeats; m++)
      if (u_memory.read_line(descriptors[i].destination + address_t'(16 * m)) !=
          descriptors[i].sector[m])
        return 1'b0;
    return 1'b1;
  endfunction

  // Quiesce while a finished record waits for space in a full completion ring. STATUS.idle
  // must stay clear until the records are consumed and written.
  task automatic run_quiesce_full(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    bit ready = 1'b0;
    bit idle_seen = 1'b0;
    int p = -1;
    int target;
    int waiting;
    longint start;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    reset_all();
    prepare_memory();
    map_addresses();
    for (int q = 0; q < NumPartitions; q++)
      if (p < 0 && partition_used[q] && order[q].size() > (1 << cpl_log2(q))) p = q;
    check(p >= 0, "a partition with more descriptors than records in its ring");
    if (p < 0) return;
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;

    // Fill the ring and let every read of the partition finish
    hold_consumer[p] = 1'b1;
    target = descriptors.size() - order[p].size() + (1 << cpl_log2(p));
    collect(test_name, longint'(slack_cycles), target, finished);
    waiting = order[p][1 << cpl_log2(p)];
    for (int polls = 0; polls < RecordReadyPolls && !ready; polls++) begin
      ready = sector_written(waiting);
      for (int k = 0; k < order[p].size(); k++) if (!read_end.exists(order[p][k])) ready = 1'b0;
      if (!ready) repeat (PollCycles) @(posedge clk);
    end
    check_known(ready, "quiesce_full_ring", $sformatf(
                "partition %0d: every read done and the sector of record %0d written", p,
                1 << cpl_log2(p)));

    // Quiesce, and idle must stay clear while the record waits
    write_reg(RegControl, 32'h1);
    for (int polls = 0; polls < QuiesceQuietPolls; polls++) begin
      read_reg(RegStatus, value);
      idle_seen |= value[StatusIdle];
      repeat (PollCycles) @(posedge clk);
    end
    check_known(!idle_seen, "quiesce_full_ring", $sformatf(
                "STATUS.idle clear while partition %0d has a record waiting at its full ring", p));
    read_reg(part_reg(p, RegCplProducer), value);
    check_known(value[15:0] == 16'(1 << cpl_log2(p)) && record_writes[p] == (1 << cpl_log2(p)),
                "quiesce_full_ring", $sformatf(
                "partition %0d CPL_PRODUCER %0d and %0d record writes at the full ring", p,
                value[15:0], record_writes[p]));

    // Consume, so that the waiting records are written while quiesced, then idle
    hold_consumer[p] = 1'b0;
    write_reg(part_reg(p, RegCplConsumer), 32'(retired[p]));
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), QuiesceIdlePolls, ok);
    check_known(ok, "quiesce_full_ring", "STATUS.idle once the waiting records are written");
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "no AXI transaction open at idle");
    write_reg(RegControl, 32'h0);
    finish_checks(finished);
    watch_reads = 1'b0;
  endtask
