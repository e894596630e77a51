// Region shrink and growth under traffic

  localparam int ShrinkPartition = 0;
  localparam int NeighbourPartition = 1;
  localparam int ShrinkFirst = 6;
  localparam int ShrunkContexts = 3;
  localparam int ShrinkSecond = 10;
  localparam int NeighbourFirst = 4;
  localparam int NeighbourSecond = 8;

  // Context ring of every partition as the interface specification places it. An apply of a
  // drained partition keeps the ring position, or starts again at the first context of the
  // region when the new region no longer reaches the position.
  bit watch_region = 1'b0;
  int region_base_model[NumPartitions];
  int region_size_model[NumPartitions];
  int region_tail[NumPartitions];
  int region_head[NumPartitions];
  int region_count[NumPartitions];
  int region_first[NumPartitions];
  int region_kept[NumPartitions];
  int region_restarts[NumPartitions];
  int region_admissions = 0;
  int region_retirements = 0;
  int region_faults = 0;

  function automatic void region_fault(input string text);
    region_faults++;
    if (region_faults <= 5) $display("[%0t] %s: %s", $time, test_name, text);
  endfunction

  function automatic void region_clear();
    foreach (region_tail[p]) begin
      region_base_model[p] = 0;
      region_size_model[p] = 0;
      region_tail[p] = 0;
      region_head[p] = 0;
      region_count[p] = 0;
      region_first[p] = -1;
      region_kept[p] = 0;
      region_restarts[p] = 0;
    end
    region_admissions = 0;
    region_retirements = 0;
    region_faults = 0;
  endfunction

  function automatic int region_owner(input int context_id);
    for (int p = 0; p < NumPartitions; p++)
      if (region_count[p] > 0 && context_id >= region_base_model[p]
          && context_id < region_base_model[p] + region_size_model[p])
        return p;
    return -1;
  endfunction

`ifndef PGH_GATE_LEVEL
  // Sample on the falling edge the applies and the handshakes of the coming edge
  always @(negedge clk) begin
    if (watch_region && rst_n) begin
      for (int p = 0; p < NumPartitions; p++) begin
        automatic int base = int'(u_top.config_active[p].region_base);
        automatic int size = int'(u_top.config_active[p].region_size);
        if (base == region_base_model[p] && size == region_size_model[p]) continue;
        if (region_count[p] != 0)
          region_fault($sformatf("partition %0d took region %0d+%0d with %0d contexts in flight",
                                 p, base, size, region_count[p]));
        region_base_model[p] = base;
        region_size_model[p] = size;
        region_first[p] = -1;
        if (region_tail[p] >= size) begin
          if (region_tail[p] != 0) region_restarts[p]++;
          region_tail[p] = 0;
          region_head[p] = 0;
        end
        region_kept[p] = region_tail[p];
      end

      // Follow every host admission into its ring
      if (u_top.u_ladder.admission_valid && u_top.u_ladder.admission_ready
          && !u_top.u_ladder.admission.patrol) begin
        automatic int p = int'(u_top.u_ladder.admission.partition);
        automatic int context_id = int'(u_top.u_ladder.admission.context_id);
        automatic int expected = region_base_model[p] + region_tail[p];
        region_admissions++;
        if (context_id != expected)
          region_fault($sformatf("partition %0d admitted into context %0d, expected %0d", p,
                                 context_id, expected));
        if (region_first[p] < 0) region_first[p] = context_id;
        region_tail[p] = region_tail[p] + 1 == region_size_model[p] ? 0 : region_tail[p] + 1;
        region_count[p]++;
      end

      // Follow every host retirement out of its ring
      if (u_top.retire_valid && int'(u_top.retire_context) < NumHostContexts) begin
        automatic int context_id = int'(u_top.retire_context);
        automatic int p = region_owner(context_id);
        region_retirements++;
        if (p < 0) begin
          region_fault($sformatf("context %0d retired outside every ring in use", context_id));
        end else begin
          if (context_id != region_base_model[p] + region_head[p])
            region_fault($sformatf("partition %0d retired context %0d, expected %0d", p,
                                   context_id, region_base_model[p] + region_head[p]));
          region_head[p] = region_head[p] + 1 == region_size_model[p] ? 0 : region_head[p] + 1;
          region_count[p]--;
        end
      end
    end
  end
`endif

  // Collect records until one partition has completed a number of descriptors
  task automatic collect_partition(input int p, input int count);
    longint start = cycle;
    bit finished;
    while (retired[p] < count && cycle - start < longint'(slack_cycles))
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
    check(retired[p] >= count, $sformatf("partition %0d completed %0d of %0d descriptors", p,
                                         retired[p], count));
  endtask

  // Write a region and the apply, with enable as given, and wait for the outcome
  task automatic apply_region(input int p, input int base, input int size, input bit enable);
    logic [31:0] value;
    bit done;
    $display("[%0t] %s: partition %0d applies region %0d+%0d at ring position %0d", $time,
             test_name, p, base, size, region_tail[p]);
    write_reg(part_reg(p, RegRegion), 32'(base) | (32'(size) << 8));
    write_reg(part_reg(p, RegPartControl), enable ? 32'h3 : 32'h2);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, ApplyPolls, done);
    read_reg(part_reg(p, RegPartStatus), value);
    check(done && !value[PartApplyRefused] && value[PartEnabled] == enable, $sformatf(
          "partition %0d applies region %0d+%0d, status %h", p, base, size, value));
  endtask

  // Shrink the region of partition 0 below its ring position once it is disabled and drained,
  // then grow it with an apply that waits for the drain, while partition 1 streams in the
  // region right after it
  task automatic run_region_shrink(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    int p = ShrinkPartition;
    int base;
    int size;
    longint start;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end

    // Bring up with both partitions held to their first batch
    traffic(80, 10);
    reset_all();
    region_clear();
    watch_region = 1'b1;
    prepare_memory();
    map_addresses();
    base = int'(partition_words[p][4][6:0]);
    size = int'(partition_words[p][4][14:8]);
    check(int'(partition_words[NeighbourPartition][4][6:0]) == base + size && size > ShrinkFirst
          && order[p].size() > ShrinkSecond, $sformatf(
          "partition %0d region %0d+%0d lies right before partition %0d, %0d descriptors", p,
          base, size, NeighbourPartition, order[p].size()));
    post_limit[p] = ShrinkFirst;
    post_limit[NeighbourPartition] = NeighbourFirst;
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    collect_partition(p, ShrinkFirst);
    check(region_tail[p] == ShrinkFirst % size, $sformatf(
          "partition %0d ring at position %0d after %0d descriptors", p, region_tail[p],
          ShrinkFirst));

    // Disable, drain and shrink while the neighbour streams
    post_limit[NeighbourPartition] = NeighbourSecond;
    post(NeighbourPartition);
    write_reg(part_reg(p, RegPartControl), 32'h0);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, ErrorPolls, ok);
    check(ok, $sformatf("partition %0d drained after enable was cleared", p));
    apply_region(p, base, ShrunkContexts, 1'b0);
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check(value[PartEnabled], $sformatf("partition %0d enabled again, status %h", p, value));
    post_limit[p] = ShrinkSecond;
    start = cycle;
    while (u_top.u_invariant_checker.admitted_total_q[p] < ShrinkSecond
           && retired[p] < ShrinkSecond && cycle - start < longint'(slack_cycles))
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
    check(region_first[p] == base, $sformatf(
          "partition %0d admitted first into context %0d after the shrink, expected %0d", p,
          region_first[p], base));

    // Grow with contexts still in flight, so that the apply waits for them
    post_limit[NeighbourPartition] = -1;
    post(NeighbourPartition);
    $display("[%0t] %s: partition %0d has %0d contexts in flight at the growth", $time, test_name,
             p, ShrinkSecond - retired[p]);
    apply_region(p, base, size, 1'b1);
    check(region_kept[p] == (ShrinkSecond - ShrinkFirst) % ShrunkContexts, $sformatf(
          "partition %0d kept ring position %0d at the growth, expected %0d", p, region_kept[p],
          (ShrinkSecond - ShrinkFirst) % ShrunkContexts));
    post_limit[p] = -1;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    check(region_first[p] == base + region_kept[p], $sformatf(
          "partition %0d admitted first into context %0d after the growth, expected %0d", p,
          region_first[p], base + region_kept[p]));
    finish_checks(finished);

    // Check the rings against the rule of the specification
    $display("%s: %0d host admissions and %0d retirements followed, %0d restarts of partition %0d",
             test_name, region_admissions, region_retirements, region_restarts[p], p);
    check(region_faults == 0, $sformatf("%0d admissions or retirements off their ring",
                                        region_faults));
    check(region_restarts[p] == 1, $sformatf("partition %0d ring restarted %0d times", p,
                                             region_restarts[p]));
    foreach (region_count[q])
      check(region_count[q] == 0, $sformatf("partition %0d ends with %0d contexts", q,
                                            region_count[q]));
    watch_region = 1'b0;
    watch_reads = 1'b0;
    foreach (post_limit[q]) post_limit[q] = -1;
  endtask
