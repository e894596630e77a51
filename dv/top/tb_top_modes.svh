// Partition settings changed under traffic

  localparam int ModePartition = 0;
  localparam int ModeFirstBatch = 5;
  localparam int ModeFirstApply = 2;
  localparam int ModeSecondBatch = 10;
  localparam int ModeSecondApply = 7;
  localparam logic [NumEngines-1:0] ModeNarrowMask = 4'b0010;
  localparam int ModeNarrowWeight = 9;
  localparam int ModeNarrowQuota = 2;
  localparam int RaisePartition = NumPartitions - 1;
  localparam int RaiseReserve = 7;
  localparam int RaiseQuota = 8;
  localparam int RefusedReserve = 10;
  localparam int RefusedQuota = 12;
  localparam int RingPartition = 1;
  localparam int RingBatch = 3;
  localparam logic [31:0] RingMoved = 32'h0000_8000;
  localparam logic [31:0] MovedRegion = 32'h0000_0840;
  localparam logic [31:0] PoisonWord = 32'h0BAD_0BAD;
  localparam int DrainSlices = 200;
  localparam int PausePartition = 2;
  localparam int PauseWeight = 3;
  localparam int PauseFirstBatch = 4;
  localparam int PauseSecondBatch = 8;

  function automatic logic [31:0] schedule_word(input logic [NumEngines-1:0] mask, input int weight,
                                                input int quota, input int reserve);
    return 32'(mask) | (32'(weight) << 8) | (32'(quota) << 16) | (32'(reserve) << 24);
  endfunction

  // Apply of one partition under traffic, followed from the apply write to the copy
  bit apply_armed = 1'b0;
  bit apply_copied = 1'b0;
  int apply_partition = 0;
  partition_config_t apply_before;
  logic [31:0] apply_schedule;
  int apply_admissions = 0;
  bit apply_admission_seen = 1'b0;
  int apply_open_at_copy = -1;
  int apply_split_copies = 0;
  longint apply_copy_cycle = 0;
  int loads_before[NumEngines];
  int loads_after[NumEngines];
  int loads_outside = 0;
  int claims_after = 0;
  int claims_over = 0;
  int most_claimed_after = 0;

  function automatic bit schedule_matches(input partition_config_t active,
                                          input logic [31:0] schedule);
    return active.engine_mask == schedule[3:0] && active.weight == schedule[11:8]
        && active.quota == schedule[20:16] && active.reserve == schedule[28:24];
  endfunction

  function automatic bit schedule_moved(input partition_config_t active,
                                        input partition_config_t previous);
    return active.engine_mask != previous.engine_mask || active.weight != previous.weight
        || active.quota != previous.quota || active.reserve != previous.reserve;
  endfunction

  always @(posedge clk) begin
    if (rst_n && apply_armed) begin
      automatic int p = apply_partition;
      automatic partition_config_t active = u_top.config_active[p];

      // Admission stays paused until the copy, which takes every field in one cycle. An
      // admission counts only once the next edge still shows the old settings, because the
      // copy itself is seen one edge late.
      if (!apply_copied && schedule_moved(active, apply_before)) begin
        apply_copied = 1'b1;
        apply_copy_cycle = cycle;
        apply_open_at_copy = u_top.u_invariant_checker.admitted_q[p].size();
        if (!schedule_matches(active, apply_schedule)) apply_split_copies++;
      end
      if (!apply_copied && apply_admission_seen) apply_admissions++;
      apply_admission_seen = !apply_copied && u_top.descriptor_valid[p] && u_top.descriptor_ready[p];

      // Loads and claims of the partition against the applied mask and quota
      if (u_top.load_valid && u_top.load_ready && int'(u_top.load.job.partition) == p) begin
        if (apply_copied) begin
          loads_after[int'(u_top.load.engine)]++;
          if (!apply_schedule[int'(u_top.load.engine)]) loads_outside++;
        end else begin
          loads_before[int'(u_top.load.engine)]++;
        end
      end
      if (apply_copied && u_top.claim_valid && int'(u_top.claim_partition) == p) begin
        automatic int claimed = u_top.u_invariant_checker.claimed_q[p];
        claims_after++;
        if (claimed >= int'(apply_schedule[20:16])) claims_over++;
        if (claimed + 1 > most_claimed_after) most_claimed_after = claimed + 1;
      end
    end
  end

  function automatic void arm_apply(input int p, input logic [31:0] schedule);
    apply_partition = p;
    apply_before = u_top.config_active[p];
    apply_schedule = schedule;
    apply_admissions = 0;
    apply_admission_seen = 1'b0;
    apply_open_at_copy = -1;
    apply_split_copies = 0;
    apply_copied = 1'b0;
    foreach (loads_after[e]) loads_after[e] = 0;
    loads_outside = 0;
    claims_after = 0;
    claims_over = 0;
    most_claimed_after = 0;
  endfunction

  // Whether the partition has published descriptors without a record
  function automatic bit more_to_come(input int p);
    return retired[p] < order[p].size() && (post_limit[p] < 0 || retired[p] < post_limit[p]);
  endfunction

  function automatic int records_of_others(input int p);
    int total = 0;
    for (int q = 0; q < NumPartitions; q++) if (partition_used[q] && q != p) total += record_writes[q];
    return total;
  endfunction

  // Write a new SCHEDULE and apply it while the partition has contexts in flight, then ring
  // the doorbell up to the next limit. The apply must wait for the contexts, pause admission
  // alone and copy the settings in one cycle.
  task automatic apply_schedule_in_flight(input int p, input logic [31:0] schedule,
                                          input string when, input int next_limit);
    logic [31:0] value;
    bit done;
    bit finished;
    int others_before;
    longint start;
    while (more_to_come(p)) begin
      read_reg(part_reg(p, RegPartStatus), value);
      if (value[PartInFlight]) break;
      collect(test_name, longint'(PollCycles), descriptors.size(), finished);
    end
    check(value[PartInFlight], $sformatf("partition %0d has contexts in flight %s, status %h", p,
                                         when, value));
    write_reg(part_reg(p, RegSchedule), schedule);
    write_reg(part_reg(p, RegPartControl), 32'h3);
    arm_apply(p, schedule);
    apply_armed = 1'b1;
    others_before = records_of_others(p);
    post_limit[p] = next_limit;
    post(p);
    read_reg(part_reg(p, RegPartStatus), value);
    $display("[%0t] %s: partition %0d applies SCHEDULE %h %s with %0d records written, status %h",
             $time, test_name, p, schedule, when, retired[p], value);
    check_known(value[PartApplyPending], "mode_mask", $sformatf(
                "partition %0d apply pending while contexts are in flight, status %h", p, value));

    // Keep the rings moving while the apply waits
    start = cycle;
    done = 1'b0;
    while (!done && cycle - start < longint'(slack_cycles)) begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
      done = !value[PartApplyPending];
    end
    check(done && !value[PartApplyRefused] && value[PartEnabled], $sformatf(
          "partition %0d apply %s finished and accepted, status %h", p, when, value));
    $display("[%0t] %s: copy in cycle %0d with %0d contexts open, %0d admissions while pending, %0d records of others meanwhile",
             $time, test_name, apply_copy_cycle, apply_open_at_copy, apply_admissions,
             records_of_others(p) - others_before);
    check_known(apply_copied && apply_split_copies == 0, "mode_mask", $sformatf(
                "partition %0d SCHEDULE %h copied in one cycle", p, schedule));
    check_known(apply_open_at_copy == 0, "mode_mask", $sformatf(
                "partition %0d copied its settings with %0d contexts in flight", p,
                apply_open_at_copy));
    check_known(apply_admissions == 0, "mode_mask", $sformatf(
                "partition %0d admitted %0d descriptors while its apply was pending", p,
                apply_admissions));
    check_known(records_of_others(p) > others_before || others_done(p), "mode_mask", $sformatf(
                "other partitions wrote records while partition %0d waited for its apply", p));
    partition_words[p][5] = schedule;
  endtask

  // Narrow the engine mask, raise the weight and lower the quota of a busy partition, then
  // widen them again, each time with contexts in flight and the others streaming
  task automatic run_mode_mask(input string path);
    logic [31:0] narrow;
    logic [31:0] wide;
    bit ok;
    bit finished;
    int engines_before = 0;
    int p = ModePartition;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    wide = partition_words[p][5];
    narrow = schedule_word(ModeNarrowMask, ModeNarrowWeight, ModeNarrowQuota, 1);
    foreach (loads_before[e]) loads_before[e] = 0;
    arm_apply(p, wide);
    apply_armed = 1'b1;
    post_limit[p] = ModeFirstBatch;
    for (int q = 0; q < NumPartitions; q++) if (partition_used[q]) post(q);

    // Narrow while the first records are out
    while (retired[p] < ModeFirstApply && !finished)
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
    foreach (loads_before[e]) if (loads_before[e] > 0) engines_before++;
    apply_schedule_in_flight(p, narrow, "narrowed", ModeSecondBatch);
    while (retired[p] < ModeSecondApply && retired[p] < order[p].size())
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
    $display("%s: partition %0d loads on engines %0d %0d %0d %0d after the narrowing, %0d claims, at most %0d counted, quota %0d",
             test_name, p, loads_after[0], loads_after[1], loads_after[2], loads_after[3],
             claims_after, most_claimed_after, ModeNarrowQuota);
    check(engines_before > 1, $sformatf("partition %0d loaded %0d engines before the narrowing", p,
                                        engines_before));
    check(loads_after[1] > 0 && claims_after > 0, $sformatf(
          "partition %0d loaded and claimed after the narrowing (%0d loads, %0d claims)", p,
          loads_after[1], claims_after));
    check_known(loads_outside == 0, "mode_mask", $sformatf(
                "partition %0d: %0d loads outside the narrowed mask %b", p, loads_outside,
                ModeNarrowMask));
    check_known(claims_over == 0, "mode_mask", $sformatf(
                "partition %0d: %0d reads issued at the lowered quota of %0d", p, claims_over,
                ModeNarrowQuota));

    // Widen again with the rest of the ring posted, so that the apply meets contexts in flight
    // however fast the second batch has drained
    post_limit[p] = -1;
    post(p);
    apply_schedule_in_flight(p, wide, "widened", -1);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    apply_armed = 1'b0;
    finish_checks(finished);
  endtask

  // Reserve raised while the pool is full, followed from the apply to its effect
  bit raise_watch = 1'b0;
  bit raise_pending = 1'b0;
  int old_reserve[NumPartitions];
  int new_reserve[NumPartitions];
  int new_quota[NumPartitions];
  int raise_bind_faults = 0;
  int raise_issue_faults = 0;
  int raise_wait_faults = 0;
  int raise_binds = 0;
  int raise_free_cycles = 0;
  int raise_claims = 0;
  longint raise_effect_cycle = 0;
  int raise_wait_run[NumChannels];

  function automatic int lack_of(input int reserves[NumPartitions], input int held[NumPartitions],
                                 input int skip);
    int total = 0;
    for (int q = 0; q < NumPartitions; q++)
      if (q != skip && reserves[q] > held[q]) total += reserves[q] - held[q];
    return total;
  endfunction

  always @(negedge clk) begin
    if (rst_n && raise_watch && watch_reads) begin
      automatic int held[NumPartitions];
      automatic int free = NumBuffers;
      foreach (held[q]) begin
        held[q] = held_by(q);
        free -= held[q];
      end

      // The raise waits until the free buffers cover every partition's lack
      if (raise_pending && free >= lack_of(new_reserve, held, -1)) begin
        raise_pending = 1'b0;
        raise_effect_cycle = cycle;
        $display("[%0t] %s: raised reserve in effect with %0d buffers free", $time, test_name, free);
      end

      // Until then only a partition below its previous reserve takes a buffer
      if (raise_pending && free > 0) raise_free_cycles++;
      if (raise_pending && u_top.bind_valid) begin
        automatic int q = int'(u_top.bind_partition);
        raise_binds++;
        if (held[q] >= old_reserve[q]) begin
          raise_bind_faults++;
          if (raise_bind_faults <= 5)
            $display("[%0t] partition %0d takes a buffer holding %0d at reserve %0d while a raise waits with %0d free",
                     $time, q, held[q], old_reserve[q], free);
        end
      end

      // Once in effect, a partition issues only below 16 less the reserves of the others
      if (!raise_pending && u_top.claim_valid) begin
        automatic int q = int'(u_top.claim_partition);
        automatic int others = 0;
        for (int r = 0; r < NumPartitions; r++) if (r != q) others += new_reserve[r];
        raise_claims++;
        if (u_top.u_invariant_checker.claimed_q[q] >= NumBuffers - others
            || u_top.u_invariant_checker.claimed_q[q] >= new_quota[q]) begin
          raise_issue_faults++;
          if (raise_issue_faults <= 5)
            $display("[%0t] partition %0d issues with %0d claimed, bound %0d by the reserves of others",
                     $time, q, u_top.u_invariant_checker.claimed_q[q], NumBuffers - others);
        end
      end

      // A first beat that may take a buffer binds within the slack
      for (int c = 0; c < NumChannels; c++) begin
        automatic bit waiting = chan_data_valid[c] && !chan_data_ready[c]
            && reads_open_on[c].size() > 0 && beats_seen[c] == 0 && transfers_done[c] == 0;
        automatic int q;
        automatic bit may_bind;
        if (!waiting) begin
          raise_wait_run[c] = 0;
          continue;
        end
        q = reads_open_on[c][0].partition;
        if (raise_pending)
          may_bind = held[q] < old_reserve[q] && free > lack_of(old_reserve, held, q);
        else may_bind = free > lack_of(new_reserve, held, q);
        raise_wait_run[c] = may_bind ? raise_wait_run[c] + 1 : 0;
        if (raise_wait_run[c] == BindSlack + 1) begin
          raise_wait_faults++;
          $display("[%0t] channel %0d holds the first beat of partition %0d for %0d cycles with %0d buffers free (raise %s)",
                   $time, c, q, raise_wait_run[c], free, raise_pending ? "waiting" : "in effect");
        end
      end
    end
  end

  task automatic apply_idle_schedule(input int p, input logic [31:0] schedule, input bit refuse);
    logic [31:0] value;
    bit done;
    write_reg(part_reg(p, RegSchedule), schedule);
    write_reg(part_reg(p, RegPartControl), 32'h3);
    poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, ErrorPolls, done);
    read_reg(part_reg(p, RegPartStatus), value);
    $display("[%0t] %s: partition %0d applies SCHEDULE %h, status %h", $time, test_name, p,
             schedule, value);
    check_known(done && value[PartApplyRefused] == refuse && value[PartEnabled], "mode_reserve",
                $sformatf("partition %0d SCHEDULE %h %s, status %h", p, schedule,
                          refuse ? "refused" : "accepted", value));
  endtask

  // Raise the reserve of an idle partition while every buffer is held. Binds of partitions
  // at their reserve wait until the free buffers cover the new reserve, and the issue bound
  // follows the new reserves from then on.
  task automatic run_mode_reserve(input string path);
    bit ok;
    bit finished;
    int free;
    int held[NumPartitions];
    int channel;
    int p = RaisePartition;
    longint start;
    logic [31:0] raised;
    fill_pool(path, ok, p);
    if (!ok) return;
    wait_for_waiting("mode_reserve", channel);
    foreach (old_reserve[q]) old_reserve[q] = reserve_of(q);

    // Wait until the free buffers are only those kept for the idle partition's reserve
    start = cycle;
    do begin
      repeat (PollCycles) @(posedge clk);
      free = NumBuffers;
      foreach (held[q]) begin
        held[q] = held_by(q);
        free -= held[q];
      end
    end while (free > lack_of(old_reserve, held, -1) && cycle - start < longint'(PoolFillCycles));
    check(free == lack_of(old_reserve, held, -1), $sformatf(
          "every buffer held but those kept for reserves before the raise (%0d free)", free));
    check_pool();

    // Refuse a reserve that the others leave no room for, then raise within it
    apply_idle_schedule(p, schedule_word(4'hF, 1, RefusedQuota, RefusedReserve), 1'b1);
    foreach (new_reserve[q]) begin
      new_reserve[q] = reserve_of(q);
      new_quota[q] = partition_used[q] ? quota_of(q) : 0;
      raise_wait_run[q] = 0;
    end
    raised = schedule_word(4'hF, 1, RaiseQuota, RaiseReserve);
    new_reserve[p] = RaiseReserve;
    new_quota[p] = RaiseQuota;
    raise_pending = 1'b1;
    raise_watch = 1'b1;
    apply_idle_schedule(p, raised, 1'b0);
    partition_words[p][5] = raised;
    @(negedge clk);
    check(raise_pending, "the raise waits for free buffers after its apply");

    // Publish the idle partition, let the records out and finish
    hold_ring[p] = 1'b0;
    post(p);
    repeat (PoolHoldCycles) @(posedge clk);
    u_memory.aw_percent = 100;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    raise_watch = 1'b0;
    $display("%s: raise in effect at cycle %0d, %0d binds and %0d cycles with a free buffer before it, %0d claims after",
             test_name, raise_effect_cycle, raise_binds, raise_free_cycles, raise_claims);
    check(!raise_pending && raise_free_cycles > 0 && raise_claims > 0, $sformatf(
          "the raise took effect after %0d cycles with a free buffer, %0d claims judged after",
          raise_free_cycles, raise_claims));
    check_known(raise_bind_faults == 0, "mode_reserve", $sformatf(
                "%0d buffers given at the reserve while the raise waited", raise_bind_faults));
    check_known(raise_issue_faults == 0, "mode_reserve", $sformatf(
                "%0d reads issued past the bound of the raised reserves", raise_issue_faults));
    check_known(raise_wait_faults == 0, "mode_reserve", $sformatf(
                "%0d first beats held while their partition could take a buffer",
                raise_wait_faults));
    watch_reads = 1'b0;
  endtask

  // A completion ring that was moved away must not be written again
  task automatic check_poison(input int p, input address_t base);
    logic [31:0] value = u_memory.read_word(base);
    check_known(value == PoisonWord, "mode_rings", $sformatf(
                "partition %0d old completion ring at %h reads %h after the move", p, base, value));
  endtask

  // Disable a partition with contexts in flight, let it drain, move its rings and apply a
  // region while disabled, ring the doorbell, then enable it again
  task automatic ring_gap(input int p, input int gap, input int admitted);
    logic [31:0] value;
    logic [31:0] bases[2];
    logic [11:0] offsets[2];
    logic [31:0] region;
    bit ok;
    bit finished;
    int seen;
    int others_before = records_of_others(p);
    offsets = '{RegRingBase, RegCplBase};

    // Give the others their next batch, so that they stream through the gap
    for (int q = 0; q < NumPartitions; q++) if (q != p) post_limit[q] = admitted + RingBatch;
    write_reg(part_reg(p, RegPartControl), 32'h0);
    read_reg(part_reg(p, RegPartStatus), value);
    $display("[%0t] %s: gap %0d, partition %0d disabled with %0d admitted and %0d records, status %h",
             $time, test_name, gap, p, admitted, retired[p], value);
    check(!value[PartEnabled], $sformatf("partition %0d disabled in gap %0d, status %h", p, gap,
                                         value));
    check(value[PartInFlight], $sformatf("partition %0d has contexts in flight at the disable of gap %0d",
                                         p, gap));

    // Drain what was admitted
    ok = 1'b0;
    for (int slice = 0; slice < DrainSlices && !ok; slice++) begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
      ok = !value[PartInFlight] && retired[p] == admitted;
    end
    check_known(ok, "mode_rings", $sformatf(
                "partition %0d drained %0d of %0d admitted in gap %0d, status %h", p, retired[p],
                admitted, gap, value));
    read_reg(part_reg(p, RegRingConsumer), value);
    check_known(value[15:0] == 16'(admitted), "mode_rings", $sformatf(
                "partition %0d RING_CONSUMER %0d after the drain, %0d admitted", p, value[15:0],
                admitted));

    // Move both rings and leave poison in the old ones
    bases = '{ring_base(p) ^ RingMoved, cpl_base(p) ^ RingMoved};
    if (gap > 0) check_poison(p, bases[1]);
    for (int i = 0; i < ring_entries(p); i++) begin
      address_t entry = ring_base(p) + address_t'(DescriptorBytes * i);
      u_memory.write_word(entry, 32'h0000_0010);
      u_memory.write_word(entry + 4, 32'h000F_BAD0);
    end
    for (int w = 0; w < 4; w++) u_memory.write_word(cpl_base(p) + address_t'(4 * w), PoisonWord);

    // Mark the new record slot with the phase of the pass before the next record
    u_memory.write_word(bases[1], {((retired[p] >> cpl_log2(p)) & 1) == 0 ? 1'b0 : 1'b1,
                                   PoisonWord[30:0]});
    foreach (offsets[k]) begin
      write_reg(part_reg(p, offsets[k]), bases[k]);
      read_reg(part_reg(p, offsets[k]), value);
      check_known(value == bases[k], "mode_rings", $sformatf(
                  "partition %0d base at %h moved to %h in gap %0d, reads %h", p, offsets[k],
                  bases[k], gap, value));
      partition_words[p][k == 0 ? 0 : 2] = bases[k];
    end
    u_memory.allow_writes(cpl_base(p), CompletionBytes << cpl_log2(p));
    read_reg(part_reg(p, RegCplProducer), value);
    check_known(value[15:0] == 16'(retired[p]), "mode_rings", $sformatf(
                "partition %0d CPL_PRODUCER %0d after the move, %0d records", p, value[15:0],
                retired[p]));

    // Apply a free region in the second gap and the old one in the third
    if (gap > 0) begin
      region = gap == 1 ? MovedRegion : partition_words[p][4];
      write_reg(part_reg(p, RegRegion), region);
      write_reg(part_reg(p, RegPartControl), 32'h2);
      poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, ErrorPolls, ok);
      read_reg(part_reg(p, RegPartStatus), value);
      check_known(ok && !value[PartApplyRefused], "mode_rings", $sformatf(
                  "partition %0d applies region %h while disabled in gap %0d, status %h", p,
                  region, gap, value));
    end

    // Ring the doorbell while disabled, which must fetch nothing
    post_limit[p] = admitted + RingBatch;
    post(p);
    repeat (SettleCycles) @(posedge clk);
    read_reg(part_reg(p, RegRingConsumer), value);
    seen = u_top.u_invariant_checker.admitted_total_q[p];
    check_known(value[15:0] == 16'(admitted) && seen == admitted, "mode_rings", $sformatf(
                "partition %0d fetched to %0d and admitted %0d of %0d while disabled", p,
                value[15:0], seen, admitted));
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check_known(value[PartEnabled] && !value[PartApplyRefused], "mode_rings", $sformatf(
                "partition %0d enabled again after gap %0d, status %h", p, gap, value));
    $display("[%0t] %s: gap %0d ends with %0d records of the others written in it", $time,
             test_name, gap, records_of_others(p) - others_before);
    check_known(records_of_others(p) > others_before, "mode_rings", $sformatf(
                "other partitions wrote records during gap %0d of partition %0d", gap, p));
  endtask

  // One-record completion ring and two-entry descriptor ring of one partition, disabled and
  // enabled again between batches while the others stream
  task automatic run_mode_rings(input string path);
    bit ok;
    bit finished;
    int p = RingPartition;
    int gap = 0;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    partition_words[p][1] = 32'd1;
    partition_words[p][3] = 32'd0;
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    foreach (post_limit[q]) post_limit[q] = RingBatch;
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    for (int q = 0; q < NumPartitions; q++) if (partition_used[q]) post(q);

    // Disable once each batch is admitted, while its last context is in flight
    for (int admitted = RingBatch; admitted < order[p].size(); admitted += RingBatch) begin
      longint start = cycle;
      while (u_top.u_invariant_checker.admitted_total_q[p] < admitted
             && cycle - start < longint'(slack_cycles))
        collect(test_name, longint'(PollCycles), descriptors.size(), finished);
      check(u_top.u_invariant_checker.admitted_total_q[p] == admitted, $sformatf(
            "partition %0d admitted %0d of a batch ending at %0d", p,
            u_top.u_invariant_checker.admitted_total_q[p], admitted));
      ring_gap(p, gap, admitted);
      gap++;
    end
    foreach (post_limit[q]) post_limit[q] = -1;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);

    // Check that the ring left in the last gap keeps its marker
    check_poison(p, cpl_base(p) ^ RingMoved);
    watch_reads = 1'b0;
  endtask

  // Wait for the apply of a partition to finish while the rings keep moving, and check the
  // copy that the monitor saw
  task automatic finish_apply(input int p, input string when, output logic [31:0] status);
    bit done = 1'b0;
    bit finished;
    longint start = cycle;
    while (!done && cycle - start < longint'(slack_cycles)) begin
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), status);
      done = !status[PartApplyPending];
    end
    $display("[%0t] %s: apply %s copied in cycle %0d with %0d contexts open, %0d admissions while pending, status %h",
             $time, test_name, when, apply_copy_cycle, apply_open_at_copy, apply_admissions,
             status);
    check_known(done && !status[PartApplyRefused] && apply_copied && apply_split_copies == 0,
                "mode_pause", $sformatf("partition %0d apply %s finished, accepted and copied, status %h",
                                        p, when, status));
    check_known(apply_open_at_copy == 0 && apply_admissions == 0, "mode_pause", $sformatf(
                "partition %0d apply %s copied with %0d contexts open after %0d admissions", p,
                when, apply_open_at_copy, apply_admissions));
  endtask

  // Hold the rings for a while and check that the partition fetches and admits nothing
  task automatic check_no_admission(input int p, input int fetched, input int admitted,
                                    input string when);
    logic [31:0] value;
    bit finished;
    for (int slice = 0; slice < 2 * SettleCycles / ErrorSliceCycles; slice++)
      collect(test_name, longint'(ErrorSliceCycles), descriptors.size(), finished);
    read_reg(part_reg(p, RegRingConsumer), value);
    check_known(value[15:0] == 16'(fetched) && u_top.u_invariant_checker.admitted_total_q[p] ==
                admitted, "mode_pause", $sformatf(
                "partition %0d fetched to %0d of %0d and admitted %0d of %0d %s", p, value[15:0],
                fetched, u_top.u_invariant_checker.admitted_total_q[p], admitted, when));
  endtask

  // An apply that is still pending when the partition is disabled, and another when the
  // block is quiesced. Admission stays stopped after the first until the enable, and the
  // second finishes once the quiesce ends.
  task automatic run_mode_pause(input string path);
    logic [31:0] value;
    logic [31:0] first;
    logic [31:0] heavier;
    logic [31:0] fetched;
    bit ok;
    bit finished;
    int admitted;
    int p = PausePartition;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(100, 0);
    reset_all();
    prepare_memory();
    map_addresses();
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    first = partition_words[p][5];
    heavier = schedule_word(4'hF, PauseWeight, int'(first[20:16]), int'(first[28:24]));
    post_limit[p] = PauseFirstBatch;
    for (int q = 0; q < NumPartitions; q++) if (partition_used[q]) post(q);

    // Apply with contexts in flight, then disable and ring the doorbell while it waits
    do begin
      collect(test_name, longint'(PollCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
    end while (!(retired[p] >= 1 && value[PartInFlight]) && more_to_come(p));
    write_reg(part_reg(p, RegSchedule), heavier);
    write_reg(part_reg(p, RegPartControl), 32'h3);
    arm_apply(p, heavier);
    apply_armed = 1'b1;
    write_reg(part_reg(p, RegPartControl), 32'h0);
    read_reg(part_reg(p, RegPartStatus), value);
    admitted = u_top.u_invariant_checker.admitted_total_q[p];
    read_reg(part_reg(p, RegRingConsumer), fetched);
    $display("[%0t] %s: partition %0d disabled with its apply pending, %0d admitted, %0d records, status %h",
             $time, test_name, p, admitted, retired[p], value);
    check(value[PartApplyPending] && value[PartInFlight] && !value[PartEnabled], $sformatf(
          "partition %0d disabled with its apply pending and contexts in flight, status %h", p,
          value));
    post_limit[p] = PauseSecondBatch;
    post(p);
    finish_apply(p, "under the disable", value);
    check_known(!value[PartEnabled], "mode_pause", $sformatf(
                "partition %0d stays disabled after its apply, status %h", p, value));
    check_no_admission(p, int'(fetched[15:0]), admitted, "after the apply while disabled");
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check_known(value[PartEnabled] && !value[PartApplyRefused], "mode_pause", $sformatf(
                "partition %0d enabled after the apply, status %h", p, value));

    // Apply again with contexts in flight, then quiesce and ring the doorbell while it waits
    do begin
      collect(test_name, longint'(PollCycles), descriptors.size(), finished);
      read_reg(part_reg(p, RegPartStatus), value);
    end while (!(retired[p] > admitted && value[PartInFlight]) && more_to_come(p));
    write_reg(part_reg(p, RegSchedule), first);
    write_reg(part_reg(p, RegPartControl), 32'h3);
    arm_apply(p, first);
    write_reg(RegControl, 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    admitted = u_top.u_invariant_checker.admitted_total_q[p];
    read_reg(part_reg(p, RegRingConsumer), fetched);
    $display("[%0t] %s: block quiesced with the apply of partition %0d pending, %0d admitted, %0d records, status %h",
             $time, test_name, p, admitted, retired[p], value);
    check(value[PartApplyPending] && value[PartInFlight], $sformatf(
          "partition %0d quiesced with its apply pending and contexts in flight, status %h", p,
          value));
    post_limit[p] = -1;
    post(p);

    // Contexts parked by the quiesce keep the apply pending until the quiesce ends
    check_no_admission(p, int'(fetched[15:0]), admitted, "while quiesced");
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), QuiesceIdlePolls, ok);
    check_known(ok, "mode_pause", "STATUS.idle with an apply pending under the quiesce");
    read_reg(part_reg(p, RegPartStatus), value);
    $display("[%0t] %s: idle under the quiesce with %0d records of partition %0d, status %h",
             $time, test_name, retired[p], p, value);
    write_reg(RegControl, 32'h0);
    finish_apply(p, "across the quiesce", value);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    apply_armed = 1'b0;
    finish_checks(finished);
  endtask

  task automatic run_modes(input string name, input string path);
    case (name)
      "modemask": run_mode_mask(path);
      "modereserve": run_mode_reserve(path);
      "moderings": run_mode_rings(path);
      "modepause": run_mode_pause(path);
      default: check(1'b0, $sformatf("no settings test %s", name));
    endcase
  endtask
