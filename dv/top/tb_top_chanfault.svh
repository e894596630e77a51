// Channel faults

  localparam logic [11:0] RegChanTimeout = 12'h020;
  localparam logic [11:0] RegChannelFault = 12'hC20;
  localparam int SafeIrqChannelFault = 3;
  // About five senses of the die model, so that no healthy wait comes near it
  localparam int ChanFaultTimeout = 8192;

  bit fault_reads_followed = 1'b0;
  int fault_reads_applied = 0;
  int fault_overrides = 0;
  int fault_descriptor[logic [31:0]];
  int planned_kinds[NumChannels][$];

  // Give each read that a fault ends the model's record of that outcome
  always @(negedge clk) begin
    if (fault_reads_followed) begin
      while (fault_reads_applied < faulted_reads.size()) begin
        apply_fault_read(faulted_reads[fault_reads_applied]);
        fault_reads_applied++;
      end
    end
  end

  // Descriptor of every address, to find the reads that a fault ends
  function automatic void map_fault_descriptors();
    fault_descriptor.delete();
    foreach (descriptors[i]) begin
      nand_address_t address;
      address.die = descriptors[i].dword1[26:24];
      address.block = descriptors[i].dword2[11:0];
      address.page = descriptors[i].dword2[25:16];
      address.codeword = descriptors[i].dword1[22:20];
      fault_descriptor[address_word(int'(descriptors[i].dword1[18:16]), address)] = i;
    end
  endfunction

  // Follow the reads that framing faults end in a run of the usual tests
  function automatic void start_fault_reads();
    clear_channel_faults();
    map_fault_descriptors();
    fault_reads_applied = 0;
    fault_overrides = 0;
    fault_reads_followed = 1'b1;
  endfunction

  task automatic end_fault_reads();
    fault_reads_followed = 1'b0;
    $display("%s: %0d channel faults ended %0d reads", test_name, channel_faults.size(),
             faulted_reads.size());
    check(fault_overrides == faulted_reads.size(), $sformatf(
          "%0d of %0d failed reads matched to a model record", fault_overrides,
          faulted_reads.size()));
  endtask

  task automatic apply_fault_read(input faulted_read_t read);
    int index;
    int key;
    expected_t item;
    if (!fault_descriptor.exists(read.word)) begin
      check(1'b0, $sformatf("channel %0d fault ends a read of word %h that no descriptor names",
                            read.channel, read.word));
      return;
    end
    index = fault_descriptor[read.word];
    key = MaxReadsPerDescriptor * index + read.ordinal;
    item = descriptors[index];
    if (!fault_records.exists(key)) begin
      check(1'b0, $sformatf("no model record for read %0d of partition %0d record %0d",
                            read.ordinal, item.partition, item.index));
      return;
    end
    check(item.index >= retired[item.partition], $sformatf(
          "partition %0d record %0d written before the fault that ends its read",
          item.partition, item.index));
    item.status = fault_records[key].status;
    item.step = fault_records[key].step;
    item.iterations = fault_records[key].iterations;
    item.ldpc = fault_records[key].ldpc;
    item.bch = fault_records[key].bch;
    item.refresh = fault_records[key].refresh;
    item.has_sector = 1'b0;
    descriptors[index] = item;
    fault_overrides++;
    $display("[%0t] %s: channel %0d fault ends partition %0d record %0d at step %0d%s", $time,
             test_name, read.channel, item.partition, item.index, item.step,
             read.presented ? ", its request still presented" : "");
  endtask

  // Send each run of stray beats once its channel has nothing outstanding
  task automatic send_strays();
    foreach (strays[k]) begin
      stray_t stray = strays[k];
      while (retired[stray.partition] < stray.after || channel_outstanding[stray.channel] != 0
             || chan_req_valid[stray.channel])
        @(posedge clk);
      stray_beats[stray.channel] = stray.beats;
      while (stray_beats[stray.channel] != 0) @(posedge clk);
      post_limit[stray.partition] = -1;
    end
  endtask

  function automatic bit is_framing(input int kind);
    return kind == FaultShort || kind == FaultLong || kind == FaultNoLast
        || kind == FaultExtraLast;
  endfunction

  function automatic bit is_timeout(input int kind);
    return kind == FaultStop || kind == FaultStopResume || kind == FaultStopTimeout
        || kind == FaultSilent
        || kind == FaultWrongTag;
  endfunction

  // Counters, interrupt status and the faults each channel saw
  task automatic check_channel_faults();
    logic [31:0] value;
    int faulted = 0;
    for (int c = 0; c < NumChannels; c++) begin
      int framing = 0;
      int timeout = 0;
      int dropped = 0;
      int total = framings_seen[c] + timeouts_seen[c] + dropped_runs[c];
      foreach (planned_kinds[c][k]) begin
        framing += int'(is_framing(planned_kinds[c][k]));
        timeout += int'(is_timeout(planned_kinds[c][k]));
        dropped += int'(planned_kinds[c][k] == FaultStaleTag
                        || planned_kinds[c][k] == FaultStopResume
                        || planned_kinds[c][k] == FaultStopTimeout);
      end
      foreach (strays[k]) dropped += int'(strays[k].channel == c);
      $display("%s: channel %0d: %0d framing faults, %0d timeouts, %0d runs of %0d dropped beats",
               test_name, c, framings_seen[c], timeouts_seen[c], dropped_runs[c],
               dropped_beats[c]);
      check(framings_seen[c] == framing && timeouts_seen[c] == timeout, $sformatf(
            "channel %0d saw %0d framing faults and %0d timeouts, planned %0d and %0d", c,
            framings_seen[c], timeouts_seen[c], framing, timeout));
      if (framing + timeout + dropped == 0)
        check(dropped_runs[c] == 0, $sformatf("channel %0d dropped beats without a fault", c));
      else
        check(dropped_runs[c] >= dropped, $sformatf(
              "channel %0d dropped %0d runs of beats, at least %0d planned", c, dropped_runs[c],
              dropped));
      check(stalled_drops[c] == 0, $sformatf(
            "channel %0d held ready low for %0d cycles on a beat it had to drop", c,
            stalled_drops[c]));
      read_reg(RegChannelFault + 12'(4 * c), value);
      check(value == 32'(total), $sformatf("CHANNEL_FAULT[%0d] reads %0d, model %0d", c, value,
                                           total));
      if (total > 0) faulted++;
    end
    check(fault_kind.size() == 0, $sformatf("%0d planned faults never sent", fault_kind.size()));
    foreach (channel_faults[k])
      check(channel_faults[k].reads > 0, $sformatf(
            "channel %0d fault %0d ends no read", channel_faults[k].channel, k));
    check(fault_overrides == faulted_reads.size(), $sformatf(
          "%0d of %0d failed reads matched to a model record", fault_overrides,
          faulted_reads.size()));

    // Interrupt status, then the clear of both
    read_reg(RegSafeIrqStatus, value);
    check(value[SafeIrqChannelFault] == (faulted > 0), $sformatf(
          "SAFE_IRQ_STATUS %h after faults on %0d channels", value, faulted));
    write_reg(RegSafeIrqStatus, 32'(1 << SafeIrqChannelFault));
    read_reg(RegSafeIrqStatus, value);
    check(!value[SafeIrqChannelFault], $sformatf("SAFE_IRQ_STATUS %h after its clear", value));
    for (int c = 0; c < NumChannels; c++) write_reg(RegChannelFault + 12'(4 * c), 32'h1);
    for (int c = 0; c < NumChannels; c++) begin
      read_reg(RegChannelFault + 12'(4 * c), value);
      check(value == '0, $sformatf("CHANNEL_FAULT[%0d] reads %0d after a write", c, value));
    end
  endtask

  task automatic run_chanfault(input string path);
    bit ok;
    bit finished;
    int total = 0;
    logic [31:0] value;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(80, 10);
    reset_all();
    prepare_memory();
    end_disable();
    clear_channel_faults();

    // Planned faults by channel, and the descriptor of every address
    foreach (planned_kinds[c]) planned_kinds[c].delete();
    foreach (fault_kind[word]) planned_kinds[int'(word[31:28])].push_back(fault_kind[word]);
    map_fault_descriptors();
    bring_up(ok);
    if (!ok) return;

    // Timeout and safety registers before any fault
    write_reg(RegChanTimeout, 32'(ChanFaultTimeout));
    read_reg(RegChanTimeout, value);
    check(value == 32'(ChanFaultTimeout), $sformatf("CHAN_TIMEOUT reads %0d, written %0d", value,
                                                    ChanFaultTimeout));
    chan_timeout = ChanFaultTimeout;
    read_reg(RegSafeIrqStatus, value);
    check(!value[SafeIrqChannelFault], $sformatf("SAFE_IRQ_STATUS %h before any fault", value));
    for (int c = 0; c < NumChannels; c++) begin
      read_reg(RegChannelFault + 12'(4 * c), value);
      check(value == '0, $sformatf("CHANNEL_FAULT[%0d] reads %0d before any fault", c, value));
    end

    // Traffic with the faults of the vector file and the stray beats
    foreach (strays[k]) post_limit[strays[k].partition] = strays[k].after;
    fault_reads_applied = 0;
    fault_overrides = 0;
    fault_reads_followed = 1'b1;
    first_doorbell = 0;
    fork
      send_strays();
    join_none
    collect("chanfault", longint'(slack_cycles), descriptors.size(), finished);
    disable fork;
    foreach (retired[p]) total += retired[p];
    if (!finished)
      $display("[%0t] %s: cycle budget of %0d spent with %0d of %0d descriptors completed", $time,
               test_name, slack_cycles, total, descriptors.size());

    finish_checks(finished);
    check_channel_faults();
    fault_reads_followed = 1'b0;
    chan_timeout = int'(ChanTimeoutReset);
    foreach (post_limit[p]) post_limit[p] = -1;
  endtask
