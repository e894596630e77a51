// Channel request rule, engine cycles, host refresh requests, enable under traffic and
// quiesce before a request is presented

  localparam logic [11:0] RegScrubIrqEnable = 12'h804;
  localparam int ScrubIrqQueued = 0;
  localparam int ScrubIrqDropped = 1;
  localparam int IrqSettleCycles = 4;
  localparam int DisableSettlePolls = 40_000;
  localparam int DisableHoldCycles = 20_000;

  // Live requests of each channel, oldest first, with their tags and the transfers each owes
  typedef struct {
    logic [RequestTagWidth-1:0] tag;
    int transfers_owed;
    bit final_started;
  } live_request_t;

  live_request_t live_requests[NumChannels][$];
  int beat_index[NumChannels];
  bit presented_failed[NumChannels];
  longint last_accept[NumChannels];
  int faults_followed = 0;
  int request_faults = 0;
  int overlapped_requests = 0;

  // Descriptor fetches presented and channel reads of each partition, and the descriptors read
  int fetches[NumPartitions];
  bit fetch_waiting = 1'b0;
  int partition_reads[NumPartitions];
  bit descriptor_read[int];

  // Retire the reads of every channel fault the channel models took in an earlier cycle
  function automatic void follow_channel_faults();
    if (channel_faults.size() < faults_followed) faults_followed = 0;
    while (faults_followed < channel_faults.size() && channel_faults[faults_followed].at < $time)
    begin
      channel_fault_t fault = channel_faults[faults_followed];
      int c = fault.channel;
      live_requests[c].delete();
      beat_index[c] = 0;

      // A request presented at the fault is accepted later and stays failed
      foreach (faulted_reads[k])
        if (faulted_reads[k].fault == faults_followed && faulted_reads[k].presented
            && last_accept[c] != fault.at)
          presented_failed[c] = 1'b1;
      faults_followed++;
    end
  endfunction

  always @(posedge clk) begin
    if (!model_rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        live_requests[c].delete();
        beat_index[c] = 0;
        presented_failed[c] = 1'b0;
        last_accept[c] = -1;
      end
      faults_followed = 0;
    end else if (rst_n) begin
      follow_channel_faults();
      for (int c = 0; c < NumChannels; c++) begin
        automatic bit taken = 1'b0;
        automatic live_request_t accepted;

        // Check a new request against the live reads of earlier cycles
        if (chan_req_valid[c] && chan_req_ready[c]) begin
          last_accept[c] = $time;
          if (presented_failed[c]) begin
            presented_failed[c] = 1'b0;
          end else begin
            automatic bit early = live_requests[c].size() >= MaxOutstandingReads;
            foreach (live_requests[c][k]) early |= !live_requests[c][k].final_started;
            if (live_requests[c].size() > 0) overlapped_requests++;
            if (early) begin
              request_faults++;
              if (request_faults <= 5)
                $display("[%0t] channel %0d request with %0d live, final transfer started %p",
                         $time, c, live_requests[c].size(), live_requests[c]);
            end
            accepted = '{tag: chan_req[c].tag,
                         transfers_owed: chan_req[c].kind == ReadSoft ? 3 : 1,
                         final_started: 1'b0};
            taken = 1'b1;
          end
          if (address_partition.exists(address_word(c, chan_req[c].address))) begin
            partition_reads[address_partition[address_word(c, chan_req[c].address)]]++;
            descriptor_read[address_descriptor[address_word(c, chan_req[c].address)]] = 1'b1;
          end
        end

        // Follow the beats of the oldest live read, dropping those of other tags
        if (chan_data_valid[c] && chan_data_ready[c] && live_requests[c].size() > 0
            && chan_data_tag[c] == live_requests[c][0].tag) begin
          if (beat_index[c] == 0 && live_requests[c][0].transfers_owed == 1)
            live_requests[c][0].final_started = 1'b1;
          beat_index[c]++;
          if (chan_data_last[c] || beat_index[c] == int'(BeatsPerCodeword)) begin
            beat_index[c] = 0;
            live_requests[c][0].transfers_owed--;
            if (live_requests[c][0].transfers_owed == 0) void'(live_requests[c].pop_front());
          end
        end

        if (taken) live_requests[c].push_back(accepted);
      end

      // Count an address when it is first presented, not when it is taken
      if (axi_arvalid && !fetch_waiting && int'(axi_arid) < NumPartitions) fetches[axi_arid]++;
      fetch_waiting = axi_arvalid && !axi_arready;
    end
  end

  task automatic check_channel_requests();
    check_known(request_faults == 0, "channel_requests", $sformatf(
          "%0d channel requests before the final transfer of a live one began, or beyond two",
          request_faults));
    request_faults = 0;
  endtask

  // Test names whose run decodes every descriptor of the vectors once from a single reset
  function automatic bit decodes_once(input string name);
    string names[] = '{"smoke", "random1", "random2", "random3", "quota", "dead", "erased",
                       "stall", "stallsoft", "ringfull", "nine", "erasedretry", "mix1", "mix2",
                       "mix3", "recorderror", "fetcherror", "quiescefull", "throughput8",
                       "throughput1", "quiescegap", "chanrewrite", "chansaturate"};
    foreach (names[k]) if (names[k] == name) return 1'b1;
    return 1'b0;
  endfunction

  // Compare ENGINE_CYCLES with the model's count of the partition's decodes
  task automatic check_engine_cycles();
    logic [31:0] value;
    if (!decodes_once(test_name)) return;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      read_reg(RegEngineCycles + 12'(4 * p), value);
      check(engine_given[p], $sformatf("vector file gives the engine cycles of partition %0d", p));
      check_known(value == engine_expected[p][31:0], "engine_cycles", $sformatf(
                  "partition %0d ENGINE_CYCLES %0d, model %0d", p, value, engine_expected[p]));
    end
  endtask

  // Take every refresh request of the host reads off the queue, then raise irq_o with it
  task automatic check_host_refresh();
    logic [31:0] value;
    logic [31:0] head;
    logic [31:0] block;
    refresh_t expected[$] = host_refresh;
    int count;
    read_reg(RegScrubIrqStatus, value);
    check_known(value[ScrubIrqQueued] == (expected.size() > 0) && !value[ScrubIrqDropped],
                "host_refresh", $sformatf(
                "SCRUB_IRQ_STATUS %h with %0d blocks to refresh", value, expected.size()));
    read_reg(RegRefreshCount, value);
    count = int'(value[4:0]);
    check_known(count == expected.size(), "host_refresh", $sformatf(
                "REFRESH_COUNT %0d, model %0d", count, expected.size()));
    for (int n = 0; n < count; n++) begin
      int found = -1;
      read_reg(RegRefreshHead0, head);
      read_reg(RegRefreshHead1, block);
      foreach (expected[k])
        if (found < 0 && head[2:0] == 3'(expected[k].partition) && head[6:4] == 3'(expected[k].channel)
            && head[10:8] == 3'(expected[k].die) && block[11:0] == 12'(expected[k].block))
          found = k;
      check_known(head[31] && found >= 0, "host_refresh", $sformatf(
                  "refresh request %h block %0d is one of the model's", head, block[11:0]));
      if (found >= 0) begin
        check_known(int'(head[18:16]) == expected[found].reasons, "host_refresh", $sformatf(
                    "refresh request of partition %0d block %0d reasons %b, model %b",
                    head[2:0], block[11:0], head[18:16], 3'(expected[found].reasons)));
        expected.delete(found);
      end
      write_reg(RegRefreshPop, 32'd0);
    end
    foreach (expected[k])
      check_known(1'b0, "host_refresh", $sformatf(
                  "no refresh request of partition %0d channel %0d die %0d block %0d",
                  expected[k].partition, expected[k].channel, expected[k].die,
                  expected[k].block));
    read_reg(RegRefreshDropped, value);
    check_known(value[15:0] == '0, "host_refresh", $sformatf("REFRESH_DROPPED %0d", value[15:0]));

    // The queued bit raises irq_o only while its enable bit is set
    read_reg(RegScrubIrqStatus, value);
    if (!value[ScrubIrqQueued]) return;
    repeat (IrqSettleCycles) @(posedge clk);
    check_known(irq == 1'b0, "scrub_irq", "irq_o low with SCRUB_IRQ_ENABLE clear");
    write_reg(RegScrubIrqEnable, 32'(1 << ScrubIrqQueued));
    repeat (IrqSettleCycles) @(posedge clk);
    check_known(irq == 1'b1, "scrub_irq", "irq_o high for SCRUB_IRQ_STATUS[0] with its enable");
    write_reg(RegScrubIrqEnable, 32'(1 << ScrubIrqDropped));
    repeat (IrqSettleCycles) @(posedge clk);
    check_known(irq == 1'b0, "scrub_irq", "irq_o low with only another scrub enable bit set");
    write_reg(RegScrubIrqEnable, 32'(1 << ScrubIrqQueued));
    write_reg(RegScrubIrqStatus, 32'(1 << ScrubIrqQueued));
    repeat (IrqSettleCycles) @(posedge clk);
    read_reg(RegScrubIrqStatus, value);
    check_known(!value[ScrubIrqQueued] && irq == 1'b0, "scrub_irq", $sformatf(
                "SCRUB_IRQ_STATUS %h and irq_o %0d after the queued bit is cleared", value, irq));
    write_reg(RegScrubIrqEnable, 32'd0);
  endtask

  // Clear enable of the busiest partition once a quarter of the descriptors completed
  bit disable_pending = 1'b0;
  int disable_partition = -1;

  // Publish only the first half of the partition's ring, so that the rest is published
  // just before its enable is cleared. Published at once, every descriptor of the partition
  // fits the prefetch queue and the quota, and all are fetched long before the clear.
  // Publish every ring from a process of its own. Called from inside collect, post would be
  // expanded again for each partition at every collect call site.
  bit publish_request = 1'b0;

  initial begin
    forever begin
      wait (publish_request);
      for (int q = 0; q < NumPartitions; q++) if (partition_used[q]) post(q);
      publish_request = 1'b0;
    end
  end

  // Every other partition keeps back its descriptors from the last one that the model
  // completes at step 0 until the hold starts, so that it owes records during the hold.
  bit disable_held[NumPartitions];

  function automatic void plan_disable();
    disable_pending = 1'b1;
    disable_partition = busiest_partition();
    post_limit[disable_partition] = order[disable_partition].size() / 2;
    for (int q = 0; q < NumPartitions; q++) begin
      int last = -1;
      disable_held[q] = 1'b0;
      if (q == disable_partition || !partition_used[q]) continue;
      foreach (order[q][k]) if (descriptors[order[q][k]].step == 0) last = k;
      if (last < 0) continue;
      post_limit[q] = last;
      disable_held[q] = 1'b1;
    end
  endfunction

  // Let the other partitions publish what they kept back
  function automatic void release_held();
    foreach (disable_held[q]) begin
      if (disable_held[q]) post_limit[q] = -1;
      disable_held[q] = 1'b0;
    end
  endfunction

  function automatic void end_disable();
    disable_pending = 1'b0;
    if (disable_partition >= 0) post_limit[disable_partition] = -1;
    release_held();
    u_memory.held_read_ids = '0;
    disable_partition = -1;
  endfunction

  task automatic rules_step(input int total, output longint spent);
    longint start = cycle;
    spent = 0;
    if (disable_pending && total >= descriptors.size() / 4) begin
      disable_pending = 1'b0;
      disable_under_traffic(disable_partition);
      spent = cycle - start;
    end
  endtask

  // Step at which the model completes a record of the partition, by default its next one,
  // -1 past its last
  function automatic int next_record_step(input int q, input int index = -1);
    int record = index < 0 ? record_writes[q] : index;
    if (record >= order[q].size()) return -1;
    return descriptors[order[q][record]].step;
  endfunction

  // Print the progress of every partition, to judge whether the others could go on
  task automatic show_partitions(input string moment);
    for (int q = 0; q < NumPartitions; q++) begin
      if (!partition_used[q] || order[q].size() == 0) continue;
      $display("[%0t] %s: %s, partition %0d: %0d of %0d records, %0d admitted, %0d reads, %s %0d",
               $time, test_name, moment, q, record_writes[q], order[q].size(),
               u_top.u_invariant_checker.admitted_total_q[q], partition_reads[q],
               "next record at model step", next_record_step(q));
    end
  endtask

  // Admission and fetching stop, admitted contexts finish, other partitions go on
  task automatic disable_under_traffic(input int p);
    logic [31:0] value;
    logic [31:0] consumer;
    int admitted;
    int records;
    int reads;
    int fetched;
    int held_fetches;
    int due_from[NumPartitions];
    int due_records[NumPartitions];
    int due = 0;
    string stalled = "";
    bit ok;

    // Publish the rest of the ring and clear enable right after the doorbell. The memory
    // holds the partition's descriptor fetches from before the doorbell until after the
    // clear, so that the new descriptors are still unfetched at the clear whatever the
    // fetch latency. A fetch presented before the clear cannot be withdrawn and goes
    // through at the release.
    u_memory.held_read_ids[p] = 1'b1;
    post_limit[p] = -1;
    post(p);
    write_reg(part_reg(p, RegPartControl), 32'h0);
    repeat (PollCycles) @(posedge clk);
    read_reg(part_reg(p, RegRingConsumer), value);
    held_fetches = fetches[p];
    u_memory.held_read_ids[p] = 1'b0;
    $display("[%0t] %s: partition %0d fetches released at RING_CONSUMER %0d, address waiting %0d",
             $time, test_name, p, value[15:0], axi_arvalid && axi_arid == AxiIdWidth'(p));
    admitted = u_top.u_invariant_checker.admitted_total_q[p];
    $display("[%0t] %s: partition %0d disabled with %0d of %0d records written, %0d admitted, %0d %s",
             $time, test_name, p, record_writes[p], order[p].size(), admitted, posted[p],
             "published");
    show_partitions("disabled");
    read_reg(part_reg(p, RegPartStatus), value);
    check(!value[PartEnabled], $sformatf("partition %0d disabled, status %h", p, value));

    // Let admitted contexts finish
    poll(part_reg(p, RegPartStatus), 32'(1 << PartInFlight), 32'h0, DisableSettlePolls, ok);
    read_reg(part_reg(p, RegPartStatus), value);
    check_known(ok, "disable_traffic", $sformatf(
                "partition %0d has no context in flight after disable, status %h", p, value));
    read_reg(part_reg(p, RegRingConsumer), consumer);
    records = record_writes[p];
    reads = partition_reads[p];
    fetched = fetches[p];
    $display("[%0t] %s: partition %0d settled with %0d records, RING_CONSUMER %0d", $time,
             test_name, p, records, consumer[15:0]);
    check_known(int'(consumer[15:0]) < posted[p], "disable_unfetched", $sformatf(
          "partition %0d has published descriptors left to fetch when disabled (%s %0d, %0d %s)",
          p, "RING_CONSUMER", consumer[15:0], posted[p], "published"));
    check_known(fetches[p] == held_fetches, "disable_unfetched", $sformatf(
          "partition %0d presented no fetch address once its fetches were released (%0d %s)", p,
          fetches[p] - held_fetches, "presented"));
    check(records == admitted, $sformatf(
          "partition %0d retired the %0d contexts admitted before the clear (%0d records)", p,
          admitted, records));

    // Publish what the other partitions kept back. A partition owes its next records before
    // the hold ends while the model completes each of them at step 0, one hard read and
    // decode. A later step may take longer, and records retire in ring order behind it.
    release_held();
    foreach (due_records[q]) begin
      due_from[q] = record_writes[q];
      due_records[q] = record_writes[q];
      if (q == p || !partition_used[q]) continue;
      while (due_records[q] < order[q].size() && next_record_step(q, due_records[q]) == 0)
        due_records[q]++;
      if (due_records[q] > due_from[q]) due++;
    end
    publish_request = 1'b1;
    wait (!publish_request);
    show_partitions("hold starts");

    // Hold, in which nothing of the partition moves
    repeat (DisableHoldCycles) @(posedge clk);
    read_reg(part_reg(p, RegRingConsumer), value);
    check_known(value == consumer && fetches[p] == fetched, "disable_traffic", $sformatf(
                "partition %0d fetched nothing while disabled (RING_CONSUMER %0d to %0d, %0d fetches)",
                p, consumer[15:0], value[15:0], fetches[p] - fetched));
    check_known(partition_reads[p] == reads && record_writes[p] == records
                && u_top.u_invariant_checker.admitted_total_q[p] == admitted, "disable_traffic",
                $sformatf(
                "partition %0d admitted nothing while disabled (%0d admitted, %0d reads, %0d %s)",
                p, u_top.u_invariant_checker.admitted_total_q[p] - admitted,
                partition_reads[p] - reads, record_writes[p] - records, "records"));
    show_partitions("hold ends");
    foreach (due_records[q])
      if (record_writes[q] < due_records[q])
        stalled = {stalled, $sformatf(", partition %0d wrote %0d of %0d", q,
                                      record_writes[q] - due_from[q], due_records[q] - due_from[q])};
    $display("[%0t] %s: %0d other partitions owed records during the hold of partition %0d",
             $time, test_name, due, p);
    check_known(due > 0, "disable_due", $sformatf(
                "other partitions owed records during the hold of partition %0d", p));
    check_known(stalled.len() == 0, "disable_due", $sformatf(
                "other partitions wrote their records due during the hold of partition %0d%s",
                p, stalled));

    // Enable again, and the run finishes as usual
    write_reg(part_reg(p, RegPartControl), 32'h1);
    read_reg(part_reg(p, RegPartStatus), value);
    check(value[PartEnabled], $sformatf("partition %0d enabled again, status %h", p, value));
  endtask

  // Reads issued by the ladder and not yet presented at their channel port
  localparam int GapIssueSlack = 2;
  localparam int GapSliceCycles = 1_000;
  localparam int GapAttempts = 32;

  bit watch_gap = 1'b0;
  int gap_issued[NumPartitions];
  int gap_presented[NumPartitions];
  int gap_run = 0;
  int longest_issue_wait = 0;
  logic [NumChannels-1:0] request_held = '0;

  // Count the claim of each issue, less the claims returned for unreadable descriptor
  // words, and the first cycle in which each request is presented
  always @(negedge clk) begin
    if (!rst_n || !watch_gap) begin
      foreach (gap_issued[p]) begin
        gap_issued[p] = 0;
        gap_presented[p] = 0;
      end
      gap_run = 0;
      longest_issue_wait = 0;
      request_held = '0;
    end else begin
      automatic int waiting = 0;
      if (u_top.claim_valid) gap_issued[int'(u_top.claim_partition)]++;
      if (u_top.cancel_valid) gap_issued[int'(u_top.cancel_partition)]--;
      for (int c = 0; c < NumChannels; c++) begin
        automatic logic [31:0] word = address_word(c, chan_req[c].address);
        if (chan_req_valid[c] && !request_held[c] && address_partition.exists(word))
          gap_presented[address_partition[word]]++;
        request_held[c] = chan_req_valid[c] && !chan_req_ready[c];
      end
      foreach (gap_issued[p]) waiting += gap_issued[p] - gap_presented[p];
      gap_run = waiting > 0 ? gap_run + 1 : 0;
      if (gap_run > longest_issue_wait) longest_issue_wait = gap_run;
    end
  end

  function automatic int sum_of(input int counts[NumPartitions]);
    int total = 0;
    foreach (counts[p]) total += counts[p];
    return total;
  endfunction

  // Set quiesce while a read issued by the ladder waits to be presented at its channel port.
  // The read still sends its request, STATUS.idle waits for its transfer and decode, and once
  // quiesce is cleared every descriptor completes without a reset.
  task automatic run_quiesce_gap(input string path);
    logic [31:0] value;
    bit ok;
    bit finished;
    bit idle = 1'b0;
    int issued = 0;
    int presented = 0;
    int waiting = 0;
    int attempt = 0;
    longint start;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    reset_all();
    prepare_memory();
    map_addresses();
    bring_up(ok);
    if (!ok) return;
    first_doorbell = 0;
    watch_gap = 1'b1;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);

    // Quiesce as soon as a read is issued, because a read reaches its port within a few
    // cycles (6 at most in a run of these vectors). The specification gives no latency for
    // the quiesce, so a read issued within two cycles after the write counts as issued
    // before it. Resume and try again if the read went out before the quiesce.
    while (waiting == 0 && attempt < GapAttempts) begin
      attempt++;
      start = cycle;
      while (gap_run == 0 && cycle - start < longint'(slack_cycles)) @(posedge clk);
      if (gap_run == 0) break;
      write_reg(RegControl, 32'h1);
      presented = sum_of(gap_presented);
      repeat (GapIssueSlack) @(posedge clk);
      issued = sum_of(gap_issued);
      waiting = issued - presented;
      $display("[%0t] %s: quiesce %0d set with %0d reads issued, %0d presented", $time,
               test_name, attempt, issued, presented);
      if (waiting == 0) write_reg(RegControl, 32'h0);
    end
    check(waiting > 0, $sformatf(
          "quiesce set while an issued read waited to be presented, in %0d attempts (longest wait %0d cycles)",
          attempt, longest_issue_wait));
    if (waiting == 0) begin
      watch_gap = 1'b0;
      return;
    end

    // Consume records until idle, then check that the waiting reads went out and finished
    start = cycle;
    while (!idle && cycle - start < longint'(slack_cycles)) begin
      collect(test_name, longint'(GapSliceCycles), descriptors.size(), finished);
      read_reg(RegStatus, value);
      idle = value[StatusIdle];
    end
    check(idle, "STATUS.idle once the reads issued before the quiesce finish");
    $display("[%0t] %s: idle with %0d reads issued and %0d presented, %0d of %0d descriptors completed",
             $time, test_name, sum_of(gap_issued), sum_of(gap_presented),
             descriptors.size() - open_count(), descriptors.size());
    check(sum_of(gap_presented) - presented == waiting, $sformatf(
          "%0d requests presented while quiesced for the %0d reads waiting at the quiesce",
          sum_of(gap_presented) - presented, waiting));
    check(sum_of(gap_issued) == issued, $sformatf("%0d reads issued while quiesced",
                                                  sum_of(gap_issued) - issued));
    for (int c = 0; c < NumChannels; c++)
      check(channel_outstanding[c] == 0 && !chan_req_valid[c], $sformatf(
            "channel %0d has no request open at idle", c));
    check(u_top.u_invariant_checker.buffers_held() == 0, $sformatf(
          "%0d buffers held at idle, with a transfer or decode not finished",
          u_top.u_invariant_checker.buffers_held()));
    check(open_count() > 0, "descriptors left to complete after the quiesce");

    // Resume without a reset and finish every descriptor
    write_reg(RegControl, 32'h0);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    watch_gap = 1'b0;
    watch_reads = 1'b0;
  endtask
