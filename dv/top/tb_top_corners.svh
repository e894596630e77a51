// Ladder, reset and mixed-traffic corner cases

  localparam int TransferBeats = 1184;
  localparam int PlaneBeat = TransferBeats / 2;
  localparam int CyclesPerIteration = 304;
  localparam int LoadCycles = 200;
  localparam int BchMargin = 60;
  localparam int QuiesceHoldCycles = 2000;
  localparam int ApplyPolls = 40_000;
  localparam int StallCycles = 40_000;

  // Port activity in reset
  int reset_cycles = 0;
  int release_cycles = 0;
  int port_reset_faults = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      release_cycles <= 0;
    end else begin
      reset_cycles <= 0;
      release_cycles <= release_cycles + 1;
    end
  end

  // Skip the first reset cycle, where outputs of never-reset flops may still be random.
  wire in_port_reset = (!rst_n && reset_cycles >= 1) || (rst_n && release_cycles == 0 &&
                                                          reset_cycles >= 1);

  wire port_active = (axi_awvalid === 1'b1) || (axi_wvalid === 1'b1) || (axi_arvalid === 1'b1)
      || (axi_bready === 1'b1) || (axi_rready === 1'b1) || ((|chan_req_valid) === 1'b1)
      || ((|chan_data_ready) === 1'b1) || (apb_pready === 1'b1 && apb_psel && apb_penable)
      || (irq === 1'b1);

  quiet_in_reset :
  assert property (@(posedge clk) in_port_reset |-> !port_active)
  else begin
    port_reset_faults++;
    if (port_reset_faults <= 5)
      $display("[%0t] active in reset: aw %b w %b ar %b b %b r %b req %b data %b pready %b irq %b",
               $time, axi_awvalid, axi_wvalid, axi_arvalid, axi_bready, axi_rready, chan_req_valid,
               chan_data_ready, apb_pready, irq);
  end

  // Channel reads at the ports
  typedef struct {
    int partition;
    int descriptor;
    bit is_soft;
  } port_read_t;

  int address_partition[logic [31:0]];
  int address_descriptor[logic [31:0]];
  port_read_t reads_open_on[NumChannels][$];
  int transfers_done[NumChannels];
  int beats_seen[NumChannels];
  int reads_held[NumPartitions];
  int most_reads_held[NumPartitions];
  int soft_requests[NumPartitions];
  int quota_faults = 0;
  longint read_end[int];
  bit centre_done = 1'b0;
  int soft_read_done = -1;
  bit watch_reads = 1'b0;

  function automatic int quota_of(input int p);
    return int'(partition_words[p][5][20:16]);
  endfunction

  always @(posedge clk) begin
    centre_done <= 1'b0;
    soft_read_done <= -1;
    if (!model_rst_n) begin
      foreach (reads_open_on[c]) begin
        reads_open_on[c].delete();
        transfers_done[c] <= 0;
        beats_seen[c] <= 0;
      end
      foreach (reads_held[p]) reads_held[p] <= 0;
    end else if (rst_n && watch_reads) begin
      for (int c = 0; c < NumChannels; c++) begin
        automatic logic [31:0] word = address_word(c, chan_req[c].address);
        if (chan_req_valid[c] && chan_req_ready[c] && address_partition.exists(word)) begin
          automatic int p = address_partition[word];
          reads_open_on[c].push_back('{p, address_descriptor[word], chan_req[c].kind == ReadSoft});
          reads_held[p]++;
          if (chan_req[c].kind == ReadSoft) soft_requests[p]++;
          if (reads_held[p] > most_reads_held[p]) most_reads_held[p] = reads_held[p];
          if (reads_held[p] > quota_of(p)) begin
            quota_faults++;
            $display("[%0t] partition %0d has %0d reads open, quota %0d", $time, p,
                     reads_held[p], quota_of(p));
          end
        end
        if (chan_data_valid[c] && chan_data_ready[c]) begin
          beats_seen[c] <= chan_data_last[c] ? 0 : beats_seen[c] + 1;
          if (chan_data_last[c] && reads_open_on[c].size() > 0) begin
            automatic port_read_t head = reads_open_on[c][0];
            if (head.is_soft && transfers_done[c] == 0) centre_done <= 1'b1;
            if (!head.is_soft || transfers_done[c] == 2) begin
              void'(reads_open_on[c].pop_front());
              reads_held[head.partition]--;
              transfers_done[c] <= 0;
              read_end[head.descriptor] = cycle;
              if (head.is_soft) soft_read_done <= head.descriptor;
            end else begin
              transfers_done[c] <= transfers_done[c] + 1;
            end
          end
        end
      end
    end
  end

  // Map every NAND address of the vectors to its partition and descriptor
  function automatic void map_addresses();
    address_partition.delete();
    address_descriptor.delete();
    foreach (descriptors[i]) begin
      nand_address_t address;
      address.die = descriptors[i].dword1[26:24];
      address.block = descriptors[i].dword2[11:0];
      address.page = descriptors[i].dword2[25:16];
      address.codeword = descriptors[i].dword1[22:20];
      address_partition[address_word(int'(descriptors[i].dword1[18:16]), address)] =
          descriptors[i].partition;
      address_descriptor[address_word(int'(descriptors[i].dword1[18:16]), address)] = i;
    end
    foreach (most_reads_held[p]) most_reads_held[p] = 0;
    foreach (soft_requests[p]) soft_requests[p] = 0;
    quota_faults = 0;
    watch_reads = 1'b1;
  endfunction

  task automatic check_ports(input bit quotas);
    check(port_reset_faults == 0, $sformatf(
          "%0d cycles with a port active in reset or its first cycle after", port_reset_faults));
    port_reset_faults = 0;
    if (!quotas) return;
    check(quota_faults == 0, $sformatf("%0d reads above a partition's quota", quota_faults));
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p])
        $display("%s: partition %0d held at most %0d reads at the channel ports, quota %0d",
                 test_name, p, most_reads_held[p], quota_of(p));
  endtask

  // Cycles from the end of each descriptor's last read to its first sector write
  longint write_gap[int];
  longint first_write[int];
  bit timing_writes = 1'b0;

  always @(negedge clk)
    if (timing_writes && axi_awvalid && axi_awready)
      foreach (descriptors[i])
        if (descriptors[i].destination == axi_awaddr && !first_write.exists(i))
          first_write[i] = cycle;

  task automatic time_reads();
    bit finished;
    write_gap.delete();
    first_write.delete();
    read_end.delete();
    timing_writes = 1'b1;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    timing_writes = 1'b0;
    finish_checks(finished);
    foreach (first_write[i]) begin
      if (!read_end.exists(i)) continue;
      write_gap[i] = first_write[i] - read_end[i];
      $display("%s: descriptor %0d (step %0d, %0d iterations) writes %0d cycles after its read",
               test_name, i, descriptors[i].step, descriptors[i].iterations, write_gap[i]);
    end
  endtask

  // Reset in a soft sense, a plane transfer, a decode or a BCH pass, then access in the first cycle
  task automatic interrupt_soft(input string phase);
    bit reached = 1'b0;
    logic [31:0] value;
    longint start = cycle;
    longint at = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    while (!reached && cycle - start < longint'(slack_cycles)) begin
      @(negedge clk);
      case (phase)
        "sense_gap": reached = centre_done;
        "plane": begin
          for (int c = 0; c < NumChannels; c++)
            if (reads_open_on[c].size() > 0 && reads_open_on[c][0].is_soft && transfers_done[c] == 1
                && beats_seen[c] == PlaneBeat)
              reached = 1'b1;
        end
        default: begin
          int i = soft_read_done;
          if (at == 0 && i >= 0 && write_gap.exists(i) && descriptors[i].step == SoftStep
              && descriptors[i].status == int'(StatusOk)) begin
            if (phase == "decode")
              at = cycle + longint'(LoadCycles + descriptors[i].iterations * CyclesPerIteration
                                    / 2);
            else at = cycle + write_gap[i] - longint'(BchMargin);
            $display("%s: descriptor %0d read, reset in %0d cycles", test_name, i, at - cycle);
          end
          reached = at != 0 && cycle >= at;
        end
      endcase
    end
    check(reached, $sformatf("reset point %s reached", phase));
    if (reached) begin
      int index = phase == "sense_gap" ? 0 : phase == "plane" ? 1 : phase == "decode" ? 2 : 3;
      u_top.u_top_cover.note_soft_reset(index);
    end
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    traffic(80, 10);
    rst_n <= 1'b1;
    in_sweep = 1'b1;
    u_apb.write_now(part_reg(first_partition(), RegRingProducer), 32'd2);
    read_reg(part_reg(first_partition(), RegRingProducer), value);
    check(value[15:0] == 16'd2, $sformatf("doorbell from the first cycle kept, read %h", value));
    read_reg(RegId, value);
    check(value == BlockId, $sformatf("ID reads %h", value));
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "memory dropped its transactions");
  endtask

  function automatic int first_partition();
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) return p;
    return 0;
  endfunction

  // Reset at each soft-sense point, each time followed by a full run, which the first one times
  task automatic run_soft_resets(input string path);
    string phases[4] = '{"sense_gap", "plane", "decode", "bch"};
    bit ok;
    bit finished;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    map_addresses();
    foreach (phases[k]) begin
      test_name = {"resetsoft_", phases[k]};
      reset_all();
      prepare_memory();
      bring_up(ok);
      if (!ok) return;
      interrupt_soft(phases[k]);
      prepare_memory();
      bring_up(ok);
      if (!ok) return;
      if (k == 0) begin
        time_reads();
        continue;
      end
      for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
      collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
      finish_checks(finished);
    end
  endtask

  // Stall writes while partition 0 holds its slots and partition 6 is in soft sense
  task automatic stall_during_soft();
    logic [31:0] cycles_before;
    logic [31:0] cycles_after;
    int records = 0;
    u_memory.aw_percent = 0;
    read_reg(RegEngineCycles + 12'(4 * 6), cycles_before);
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    repeat (StallCycles) @(posedge clk);
    read_reg(RegEngineCycles + 12'(4 * 6), cycles_after);
    foreach (record_writes[p]) records += record_writes[p];
    check(soft_requests[6] >= 2, $sformatf(
          "partition 6 issued %0d soft senses during the write stall", soft_requests[6]));
    check(cycles_after != cycles_before, "partition 6 decoded during the write stall");
    check(records == 0, $sformatf("%0d records written with AW stalled", records));
    $display("%s: %0d soft senses and %0d engine cycles of partition 6 during the stall",
             test_name, soft_requests[6], cycles_after - cycles_before);
    u_memory.aw_percent = 80;
  endtask

  // Settings applied under traffic and a quiesce with resume
  int post_limit[NumPartitions] = '{default: -1};
  bit mixed_run = 1'b0;
  bit change_done[$];
  bit quiesce_pending = 1'b0;
  int quiesce_at = 0;

  function automatic void plan_changes();
    foreach (post_limit[p]) post_limit[p] = -1;
    change_done.delete();
    foreach (settings_changes[k]) begin
      change_done.push_back(1'b0);
      if (!settings_changes[k].refused)
        post_limit[settings_changes[k].partition] = settings_changes[k].after;
    end
    quiesce_pending = 1'b1;
    quiesce_at = descriptors.size() / 2;
  endfunction

  task automatic apply_change(input int k);
    change_t change = settings_changes[k];
    int p = change.partition;
    logic [31:0] value;
    bit done;
    bit traffic_seen;
    string outcome = change.refused ? "refusal" : "acceptance";
    $display("[%0t] %s: partition %0d applies settings after %0d descriptors (%s expected)",
             $time, test_name, p, change.after, outcome);
    for (int w = 4; w < NumPartitionWords; w++)
      write_reg(part_reg(p, PartitionOffsets[w]), change.words[w]);
    write_reg(part_reg(p, RegPartControl), 32'h3);
    traffic_seen = (u_top.in_flight & ~(NumPartitions'(1) << p)) != '0;
    // Allow for the partition's contexts to climb the whole ladder before the apply is checked
    poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, ApplyPolls, done);
    read_reg(part_reg(p, RegPartStatus), value);
    check(done && value[PartApplyRefused] == change.refused && value[PartEnabled], $sformatf(
          "partition %0d apply under traffic, status %h, refusal expected %0d", p, value,
          change.refused));
    if (!change.refused) partition_words[p][5] = change.words[5];
    if (done && traffic_seen) u_top.u_top_cover.note_apply(value[PartApplyRefused]);
    post_limit[p] = -1;
  endtask

  task automatic quiesce_and_resume();
    bit idle;
    int requests_before = 0;
    int records_before = 0;
    write_reg(RegControl, 32'h1);
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), 20_000, idle);
    check(idle, "STATUS.idle after quiesce under traffic");
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "no AXI transaction open at idle");
    foreach (requests_seen[c]) requests_before += requests_seen[c];
    foreach (record_writes[p]) records_before += record_writes[p];
    repeat (QuiesceHoldCycles) @(posedge clk);
    foreach (requests_seen[c]) requests_before -= requests_seen[c];
    foreach (record_writes[p]) records_before -= record_writes[p];
    check(requests_before == 0 && records_before == 0, $sformatf(
          "quiet while quiesced (%0d channel requests, %0d records)", -requests_before,
          -records_before));
    write_reg(RegControl, 32'h0);
    $display("[%0t] %s: quiesced with every transfer finished, resumed", $time, test_name);
  endtask

  // Called from the collection loop of a mixed run
  task automatic mixed_step(input int total);
    foreach (settings_changes[k]) begin
      int p = settings_changes[k].partition;
      if (change_done[k]) continue;
      if (settings_changes[k].refused ? posted[p] < settings_changes[k].after
          : retired[p] < settings_changes[k].after)
        continue;
      change_done[k] = 1'b1;
      apply_change(k);
    end
    if (quiesce_pending && total >= quiesce_at) begin
      quiesce_pending = 1'b0;
      quiesce_and_resume();
    end
  endtask

  task automatic finish_mixed();
    foreach (change_done[k])
      check(change_done[k], $sformatf("settings change %0d carried out", k));
    check(!quiesce_pending, "quiesce carried out");
  endtask
