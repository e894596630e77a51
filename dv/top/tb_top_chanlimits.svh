// Channel timeout limits, fault counter saturation and merge-plane errors

  localparam logic [11:0] RegChannelFaultBase = 12'hC20;
  localparam int ZeroHoldCycles = 20_000;
  localparam int RestoredTimeout = 4096;
  localparam int RewriteTimeout = 8192;
  localparam int RaisedTimeout = 12_288;
  localparam int LoweredTimeout = 1000;
  localparam int RaiseAfter = 4096;
  localparam int LowerAfter = 3000;
  localparam int TimeoutSlack = 32;
  localparam int AcceptLimit = 100_000;
  localparam int WaitTimeout = 4096;
  localparam int WaitHoldCycles = 3 * WaitTimeout;
  localparam int SaturateFirst = 65_534;
  localparam int SaturateMore = 5;
  localparam int SaturateAfter = 3;
  localparam int FaultCountLimit = 65_535;
  localparam int StrayLimit = 200_000;
  localparam int MergeSourceBase = 3;
  localparam int MergeHoldLimit = 6000;
  localparam int SafeIrqBits = 4;

  longint accepted_at[logic [31:0]];
  longint last_beat_at[NumChannels];
  bit watch_accepts = 1'b0;

  // Accept cycle of every channel request and the last beat taken on each channel
  always @(posedge clk) begin
    if (rst_n && watch_accepts)
      for (int c = 0; c < NumChannels; c++) begin
        if (chan_req_valid[c] && chan_req_ready[c])
          accepted_at[address_word(c, chan_req[c].address)] = cycle;
        if (chan_data_valid[c] && chan_data_ready[c]) last_beat_at[c] = cycle;
      end
  end

  function automatic bit is_channel_limit_test(input string name);
    return name == "chanzero" || name == "chanrewrite" || name == "chanwait"
        || name == "chansaturate" || name == "chanmemerr";
  endfunction

  function automatic logic [31:0] descriptor_word(input int index);
    nand_address_t address;
    address.die = descriptors[index].dword1[26:24];
    address.block = descriptors[index].dword2[11:0];
    address.page = descriptors[index].dword2[25:16];
    address.codeword = descriptors[index].dword1[22:20];
    return address_word(int'(descriptors[index].dword1[18:16]), address);
  endfunction

  // Silent reads of the vectors in descriptor order
  function automatic void list_silent_reads(ref logic [31:0] words[$]);
    words.delete();
    foreach (descriptors[i]) begin
      logic [31:0] word = descriptor_word(i);
      if (fault_kind.exists(word) && fault_kind[word] == FaultSilent) words.push_back(word);
    end
  endfunction

  task automatic set_timeout(input int value);
    write_reg(RegChanTimeout, 32'(value));
    chan_timeout = value;
  endtask

  task automatic read_fault_count(input int c, output int count);
    logic [31:0] value;
    read_reg(RegChannelFaultBase + 12'(4 * c), value);
    count = int'(value[15:0]);
  endtask

  // Poll CHANNEL_FAULT[c] until it reaches a count, and give the cycle of the read that saw it
  task automatic poll_fault(input int c, input int count, input int limit, output longint seen);
    int value;
    longint start = cycle;
    seen = -1;
    do begin
      read_fault_count(c, value);
      if (value >= count) seen = cycle;
    end while (seen < 0 && cycle - start < longint'(limit));
  endtask

  task automatic wait_accept(input logic [31:0] word, output longint at);
    longint start = cycle;
    while (!accepted_at.exists(word) && cycle - start < longint'(AcceptLimit)) @(posedge clk);
    at = accepted_at.exists(word) ? accepted_at[word] : -1;
    check(at >= 0, $sformatf("request of silent read %h accepted within %0d cycles", word,
                             AcceptLimit));
  endtask

  // The timer of a silent read starts at its accept or at the last beat of the read before it,
  // whichever is later, because every beat taken as data clears it
  task automatic wait_quiet(input logic [31:0] word, output longint from);
    int c = int'(word[31:28]);
    wait_accept(word, from);
    if (from < 0) return;
    while (cycle - last_beat_at[c] < longint'(2 * TimeoutSlack)
           && cycle - from < longint'(AcceptLimit))
      @(posedge clk);
    if (last_beat_at[c] > from) from = last_beat_at[c];
    $display("[%0t] %s: channel %0d quiet from cycle %0d, %0d cycles after the accept of silent read %h",
             $time, test_name, c, from, from - accepted_at[word], word);
  endtask

  // Reset, vectors, fault plan and bring-up shared by the cases
  task automatic start_limits(input string path, input int percent, input int gap, output bit ok);
    foreach (last_beat_at[c]) last_beat_at[c] = 0;
    ok = load(path);
    if (!ok) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(percent, gap);
    reset_all();
    prepare_memory();
    end_disable();
    clear_channel_faults();
    foreach (planned_kinds[c]) planned_kinds[c].delete();
    foreach (fault_kind[word]) planned_kinds[int'(word[31:28])].push_back(fault_kind[word]);
    map_fault_descriptors();
    accepted_at.delete();
    watch_accepts = 1'b1;
    bring_up(ok);
    fault_reads_applied = 0;
    fault_overrides = 0;
    fault_reads_followed = 1'b1;
    first_doorbell = 0;
  endtask

  task automatic end_limits();
    fault_reads_followed = 1'b0;
    watch_accepts = 1'b0;
    chan_timeout = int'(ChanTimeoutReset);
    foreach (post_limit[p]) post_limit[p] = -1;
    foreach (stray_alternate[c]) stray_alternate[c] = 1'b0;
  endtask

  // A silent read under a disabled timer, then a limit below its running count
  task automatic zero_plan(input logic [31:0] word);
    logic [31:0] value;
    longint at;
    longint written;
    longint seen;
    int count;
    int c = int'(word[31:28]);
    int index = fault_descriptor[word];
    int p = descriptors[index].partition;
    wait_quiet(word, at);
    if (at < 0) begin
      set_timeout(RestoredTimeout);
      return;
    end
    while (cycle < at + longint'(ZeroHoldCycles)) @(posedge clk);

    // Nothing may time out, and the partition waits at the silent read
    read_fault_count(c, count);
    check(count == 0, $sformatf("CHANNEL_FAULT[%0d] reads %0d %0d cycles into a silent read with CHAN_TIMEOUT 0",
                                c, count, ZeroHoldCycles));
    check(retired[p] == descriptors[index].index, $sformatf(
          "partition %0d completed %0d records while its record %0d waits for a silent read",
          p, retired[p], descriptors[index].index));
    read_reg(RegStatus, value);
    check(!value[StatusIdle], $sformatf("STATUS %h with a silent read outstanding", value));
    $display("[%0t] %s: channel %0d silent for %0d cycles with CHAN_TIMEOUT 0, %0d faults, STATUS %h",
             $time, test_name, c, cycle - at, count, value);

    // The running count is far above the new limit
    set_timeout(RestoredTimeout);
    written = cycle;
    poll_fault(c, 1, 8 * TimeoutSlack, seen);
    check(seen >= 0 && seen - written <= longint'(TimeoutSlack), $sformatf(
          "channel %0d timeout seen %0d cycles after CHAN_TIMEOUT %0d was written under a count of %0d",
          c, seen < 0 ? -1 : seen - written, RestoredTimeout, written - at));
    $display("[%0t] %s: CHAN_TIMEOUT %0d written %0d cycles into the silence, fault counted after %0d",
             $time, test_name, RestoredTimeout, written - at, seen < 0 ? -1 : seen - written);
  endtask

  task automatic run_chanzero(input string path);
    bit ok;
    bit finished;
    logic [31:0] value;
    logic [31:0] silent[$];
    start_limits(path, 80, 10, ok);
    if (!ok) return;
    list_silent_reads(silent);
    check(silent.size() == 1, $sformatf("%0d silent reads in the vectors, 1 expected", silent.size()));
    if (silent.size() != 1) return;
    set_timeout(0);
    read_reg(RegChanTimeout, value);
    check(value == '0, $sformatf("CHAN_TIMEOUT reads %h after a write of 0", value));
    fork
      collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
      zero_plan(silent[0]);
    join
    finish_checks(finished);
    check_channel_faults();
    end_limits();
  endtask

  // Raise the limit while the first silent read counts, lower it under the second
  task automatic rewrite_plan(input logic [31:0] first, input logic [31:0] second);
    longint at;
    longint written;
    longint seen;
    int count;
    int c = int'(first[31:28]);
    wait_quiet(first, at);
    if (at < 0) return;
    while (cycle < at + longint'(RaiseAfter)) @(posedge clk);
    set_timeout(RaisedTimeout);
    $display("[%0t] %s: CHAN_TIMEOUT raised from %0d to %0d at a count of %0d", $time, test_name,
             RewriteTimeout, RaisedTimeout, cycle - at);
    while (cycle < at + longint'(RewriteTimeout + 4 * TimeoutSlack)) @(posedge clk);
    read_fault_count(c, count);
    check(count == 0, $sformatf("channel %0d timed out at the old limit after a raise (%0d faults)",
                                c, count));
    while (cycle < at + longint'(RaisedTimeout - 4 * TimeoutSlack)) @(posedge clk);
    poll_fault(c, 1, 12 * TimeoutSlack, seen);
    check(seen >= 0 && seen - at >= longint'(RaisedTimeout)
          && seen - at <= longint'(RaisedTimeout + 1 + TimeoutSlack), $sformatf(
          "raised timeout seen %0d cycles into the silence, expected %0d to %0d", seen < 0 ? -1 :
          seen - at, RaisedTimeout, RaisedTimeout + 1 + TimeoutSlack));
    $display("[%0t] %s: raised timeout counted %0d cycles into the silence", $time, test_name,
             seen < 0 ? -1 : seen - at);

    // Restore the limit at once, so that no later read comes near the low one
    wait_quiet(second, at);
    if (at < 0) return;
    while (cycle < at + longint'(LowerAfter)) @(posedge clk);
    read_fault_count(c, count);
    check(count == 1, $sformatf("channel %0d has %0d faults before the limit is lowered", c,
                                count));
    set_timeout(LoweredTimeout);
    written = cycle;
    set_timeout(RewriteTimeout);
    poll_fault(c, 2, 8 * TimeoutSlack, seen);
    check(seen >= 0 && seen - written <= longint'(TimeoutSlack), $sformatf(
          "timeout seen %0d cycles after CHAN_TIMEOUT %0d was written under a count of %0d",
          seen < 0 ? -1 : seen - written, LoweredTimeout, written - at));
    $display("[%0t] %s: CHAN_TIMEOUT lowered to %0d at a count of %0d, fault counted after %0d",
             $time, test_name, LoweredTimeout, written - at, seen < 0 ? -1 : seen - written);
  endtask

  task automatic run_chanrewrite(input string path);
    bit ok;
    bit finished;
    logic [31:0] value;
    logic [31:0] silent[$];
    start_limits(path, 80, 10, ok);
    if (!ok) return;
    list_silent_reads(silent);
    check(silent.size() == 2 && silent[0][31:28] == silent[1][31:28], $sformatf(
          "%0d silent reads on one channel in the vectors, 2 expected", silent.size()));
    if (silent.size() != 2) return;
    set_timeout(RewriteTimeout);
    read_reg(RegChanTimeout, value);
    check(value == 32'(RewriteTimeout), $sformatf("CHAN_TIMEOUT reads %0d, written %0d", value,
                                                 RewriteTimeout));
    fork
      collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
      rewrite_plan(silent[0], silent[1]);
    join
    finish_checks(finished);
    check_channel_faults();
    end_limits();
  endtask

  // First beats held at the ready while every buffer is held
  bit watch_waits = 1'b0;
  int ready_low_run[NumChannels];
  int ready_low_longest[NumChannels];
  logic [NumChannels-1:0] ready_low_full;
  int faults_watched = 0;

  always @(negedge clk) begin
    if (rst_n && watch_waits) begin
      automatic int held = 0;
      for (int p = 0; p < NumPartitions; p++) held += held_by(p);
      for (int c = 0; c < NumChannels; c++) begin
        if (chan_data_valid[c] && !chan_data_ready[c]) begin
          ready_low_run[c]++;
          if (ready_low_run[c] > ready_low_longest[c]) ready_low_longest[c] = ready_low_run[c];
          if (held == NumBuffers && ready_low_run[c] >= WaitCycles) ready_low_full[c] = 1'b1;
        end else begin
          ready_low_run[c] = 0;
        end
      end
      while (faults_watched < channel_faults.size()) begin
        $display("[%0t] %s: channel %0d %s fault with %0d of %0d buffers held", $time, test_name,
                 channel_faults[faults_watched].channel,
                 channel_faults[faults_watched].cause == CauseTimeout ? "timeout" : "framing",
                 held, NumBuffers);
        faults_watched++;
      end
    end
  end

  // Reads wait at their first beat for longer than the limit while the writes are stalled. The
  // pool fills as in fullpool, because its traffic is known to hold a first beat on every
  // channel, and a change of the steps before the doorbells changes the traffic.
  task automatic run_chanwait(input string path);
    bit ok;
    bit finished;
    bit all_full = 1'b0;
    int records = 0;
    int count;
    longint start;
    clear_channel_faults();
    foreach (planned_kinds[c]) planned_kinds[c].delete();
    foreach (ready_low_run[c]) begin
      ready_low_run[c] = 0;
      ready_low_longest[c] = 0;
      ready_low_full[c] = 1'b0;
    end
    faults_watched = 0;
    watch_waits = 1'b1;
    fill_pool(path, ok);
    if (!ok) return;
    set_timeout(WaitTimeout);
    map_fault_descriptors();
    fault_reads_applied = 0;
    fault_overrides = 0;
    fault_reads_followed = 1'b1;

    // Fill the pool, then hold the stall for three limits
    start = cycle;
    while (!all_full && cycle - start < longint'(PoolFillCycles)) begin
      repeat (PollCycles) @(posedge clk);
      all_full = &ready_low_full;
    end
    check(all_full, $sformatf("a first beat waited with every buffer held on every channel (%b)",
                              ready_low_full));
    $display("[%0t] %s: every channel holds a first beat with the pool full, stall held %0d cycles more",
             $time, test_name, WaitHoldCycles);
    repeat (WaitHoldCycles) @(posedge clk);
    foreach (record_writes[p]) records += record_writes[p];
    check(records == 0, $sformatf("%0d records written with AW stalled", records));
    for (int c = 0; c < NumChannels; c++) begin
      read_fault_count(c, count);
      check(count == 0 && timeouts_seen[c] == 0, $sformatf(
            "CHANNEL_FAULT[%0d] reads %0d under the stall, channel model %0d timeouts", c, count,
            timeouts_seen[c]));
    end

    // Release the writes and finish against the model
    u_memory.aw_percent = 100;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_pool();
    watch_reads = 1'b0;
    watch_waits = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      $display("%s: channel %0d held a first beat for at most %0d cycles, CHAN_TIMEOUT %0d",
               test_name, c, ready_low_longest[c], WaitTimeout);
      check(ready_low_longest[c] > WaitTimeout, $sformatf(
            "channel %0d held a first beat for %0d cycles, more than CHAN_TIMEOUT %0d expected",
            c, ready_low_longest[c], WaitTimeout));
    end
    check_channel_faults();
    end_limits();
  endtask

  task automatic send_alternating(input int c, input int beats);
    int start_count = dropped_beats[c];
    longint start = cycle;
    stray_alternate[c] = 1'b1;
    stray_beats[c] = beats;
    while (dropped_beats[c] < start_count + beats && cycle - start < longint'(StrayLimit))
      @(posedge clk);
    check(dropped_beats[c] == start_count + beats, $sformatf(
          "channel %0d dropped %0d of %0d stray beats", c, dropped_beats[c] - start_count, beats));
    repeat (IrqSettleCycles) @(posedge clk);
  endtask

  task automatic check_safe_irq(input logic [31:0] expected, input bit level, input string when);
    logic [31:0] value;
    repeat (IrqSettleCycles) @(posedge clk);
    read_reg(RegSafeIrqStatus, value);
    check(value[SafeIrqBits-1:0] == expected[SafeIrqBits-1:0] && irq == level, $sformatf(
          "SAFE_IRQ_STATUS %h and irq_o %0d %s, expected %h and %0d", value, irq, when, expected,
          level));
  endtask

  // Alternating stray beats, each a run of its own, up to and past the counter's limit
  task automatic run_chansaturate(input string path);
    bit ok;
    bit finished;
    int count;
    int c;
    int p;
    start_limits(path, 80, 10, ok);
    if (!ok) return;
    c = int'(descriptors[0].dword1[18:16]);
    p = descriptors[0].partition;
    set_timeout(RewriteTimeout);
    check_safe_irq('0, 1'b0, "after bring-up");
    post_limit[p] = SaturateAfter;
    collect(test_name, longint'(slack_cycles), SaturateAfter, finished);
    check(retired[p] == SaturateAfter, $sformatf("partition %0d completed %0d records before the strays",
                                                 p, retired[p]));
    while (channel_outstanding[c] != 0 || chan_req_valid[c]) @(posedge clk);
    gap_percent[c] = 0;

    // One below the limit, then the interrupt through its enable
    send_alternating(c, SaturateFirst);
    read_fault_count(c, count);
    check(count == SaturateFirst && dropped_runs[c] == SaturateFirst, $sformatf(
          "CHANNEL_FAULT[%0d] reads %0d after %0d alternating stray beats, model %0d runs", c,
          count, SaturateFirst, dropped_runs[c]));
    $display("[%0t] %s: CHANNEL_FAULT[%0d] reads %0d after %0d stray beats", $time, test_name, c,
             count, SaturateFirst);
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b0, "with every enable clear");
    write_reg(RegSafeIrqEnable, 32'((1 << SafeIrqChannelFault) - 1));
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b0, "with only the other enables set");
    write_reg(RegSafeIrqEnable, 32'(1 << SafeIrqChannelFault));
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b1, "with the channel fault enable set");
    write_reg(RegSafeIrqStatus, 32'(1 << SafeIrqChannelFault));
    check_safe_irq('0, 1'b0, "after the clear of bit 3");

    // A timeout and a dropped beat in one cycle take the count from one below the limit
    gap_percent[c] = 10;
    post_limit[p] = SaturateAfter + 1;
    collect(test_name, longint'(slack_cycles), SaturateAfter + 1, finished);
    while (channel_outstanding[c] != 0 || chan_req_valid[c]) @(posedge clk);
    check(timeouts_seen[c] == 1 && timeout_drops[c] == 1, $sformatf(
          "channel %0d model: %0d timeouts, %0d beats dropped in the cycle of a timeout, 1 and 1 expected",
          c, timeouts_seen[c], timeout_drops[c]));
    read_fault_count(c, count);
    check(count == FaultCountLimit, $sformatf(
          "CHANNEL_FAULT[%0d] reads %0d after a timeout and a dropped beat in one cycle from %0d",
          c, count, SaturateFirst));
    $display("[%0t] %s: CHANNEL_FAULT[%0d] reads %0d after a timeout with a beat in its cycle, model %0d",
             $time, test_name, c, count, timeouts_seen[c] + dropped_runs[c]);
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b1, "after the timeout");
    write_reg(RegSafeIrqStatus, 32'(1 << SafeIrqChannelFault));
    check_safe_irq('0, 1'b0, "after the clear of bit 3");
    gap_percent[c] = 0;

    // Past the limit the count holds, and each new fault raises irq_o again
    send_alternating(c, SaturateMore);
    read_fault_count(c, count);
    check(count == FaultCountLimit, $sformatf(
          "CHANNEL_FAULT[%0d] reads %0d after %0d runs, saturating at %0d expected", c, count,
          dropped_runs[c], FaultCountLimit));
    $display("[%0t] %s: CHANNEL_FAULT[%0d] reads %0d after %0d runs", $time, test_name, c, count,
             dropped_runs[c]);
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b1, "after faults past the limit");
    for (int other = 0; other < NumChannels; other++) begin
      if (other == c) continue;
      read_fault_count(other, count);
      check(count == 0, $sformatf("CHANNEL_FAULT[%0d] reads %0d beside the strays", other, count));
    end
    check(stalled_drops[c] == 0, $sformatf(
          "channel %0d held ready low for %0d cycles on a stray beat", c, stalled_drops[c]));
    write_reg(RegSafeIrqEnable, '0);
    check_safe_irq(32'(1 << SafeIrqChannelFault), 1'b0, "after the enable is cleared");
    write_reg(RegSafeIrqStatus, 32'(1 << SafeIrqChannelFault));
    write_reg(RegChannelFaultBase + 12'(4 * c), '0);
    read_fault_count(c, count);
    check(count == 0, $sformatf("CHANNEL_FAULT[%0d] reads %0d after a write", c, count));

    // The rest of the ring reads normally behind the strays
    gap_percent[c] = 10;
    stray_alternate[c] = 1'b0;
    post_limit[p] = -1;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    read_fault_count(c, count);
    check(count == 0, $sformatf("CHANNEL_FAULT[%0d] reads %0d after clean reads", c, count));
    check_safe_irq('0, 1'b0, "after clean reads");
    end_limits();
  endtask

  // Soft reads whose merge plane holds double errors from the end of the low transfer
  bit watch_merge = 1'b0;
  bit merge_target[logic [31:0]];
  logic [RequestTagWidth-1:0] merge_tag[logic [31:0]];
  int merge_lasts[logic [31:0]];

  // Count the transfers of each soft read to corrupt, by its tag
  always @(posedge clk) begin
    if (rst_n && watch_merge) begin
      for (int c = 0; c < NumChannels; c++) begin
        automatic logic [31:0] word = address_word(c, chan_req[c].address);
        if (chan_data_valid[c] && chan_data_ready[c] && chan_data_last[c])
          foreach (merge_lasts[target])
            if (int'(target[31:28]) == c && merge_lasts[target] < 3
                && chan_data_tag[c] == merge_tag[target])
              merge_lasts[target]++;
        if (chan_req_valid[c] && chan_req_ready[c] && chan_req[c].kind == ReadSoft
            && merge_target.exists(word)) begin
          merge_tag[word] = chan_req[c].tag;
          merge_lasts[word] = 0;
        end
      end
    end
  end

  function automatic logic [31:0] merge_ready(ref bit done[logic [31:0]]);
    foreach (merge_lasts[word]) if (merge_lasts[word] >= 2 && !done.exists(word)) return word;
    return '0;
  endfunction

  // Hold double errors in every merge word of the read's channel through its high transfer
  task automatic merge_trials(input int trials, input string array, ref int counts[$]);
    bit done[logic [31:0]];
    for (int trial = 0; trial < trials; trial++) begin
      logic [31:0] word = '0;
      int c;
      int id;
      int left;
      int count;
      int framings;
      longint start = cycle;
      while (word == '0 && cycle - start < longint'(slack_cycles)) begin
        @(negedge clk);
        word = merge_ready(done);
      end
      check(word != '0, $sformatf("soft read %0d of the merge plane cases reached its high transfer",
                                  trial));
      if (word == '0) return;
      done[word] = 1'b1;
      c = int'(word[31:28]);
      framings = framings_seen[c];
      id = upset_hold_start(array, -1, 1, int'($urandom));
      check(id >= 0, $sformatf("errors held in %s", array));
      start = cycle;
      while (merge_lasts[word] < 3 && framings_seen[c] == framings
             && cycle - start < longint'(MergeHoldLimit)) begin
        @(negedge clk);
        if (id >= 0) void'(upset_hold_step(id));
      end
      repeat (PollCycles) @(posedge clk);
      left = id >= 0 ? upset_hold_end(id) : 0;
      upset_hold_clear();
      read_ram_count(RegUncorrectableBase, MergeSourceBase + c, count);
      counts.push_back(count);
      $display("[%0t] %s: merge plane of channel %0d held errors for read %h through %0d transfers, %0d words still in error taken back, ECC_UNCORRECTABLE[%0d] %0d",
               $time, test_name, c, word, merge_lasts[word], left, MergeSourceBase + c, count);
    end
  endtask

  // A merge-plane error alone, and one under a framing fault of the same read
  task automatic run_chanmemerr(input string path, input string targets);
    bit ok;
    bit finished;
    int c = -1;
    int memory_reads = 0;
    int channel_reads = 0;
    int counts[$];
    string array = "";
    logic [31:0] value;
    start_limits(path, 80, 10, ok);
    if (!ok) return;
    load_upset_targets(targets, ok);
    if (!ok) return;

    // The reads to corrupt, by the model's record or their planned soft fault
    merge_target.delete();
    foreach (descriptors[i]) begin
      logic [31:0] word = descriptor_word(i);
      bit memory = descriptors[i].status == int'(StatusMemoryError);
      bit faulted = fault_transfer.exists(word);
      if (!memory && !faulted) continue;
      memory_reads += int'(memory);
      channel_reads += int'(faulted);
      merge_target[word] = 1'b1;
      check(c < 0 || c == int'(word[31:28]), "merge-plane reads on one channel");
      c = int'(word[31:28]);
    end
    check(memory_reads == 1 && channel_reads == 1, $sformatf(
          "%0d reads with a merge error alone and %0d under a fault, 1 and 1 expected",
          memory_reads, channel_reads));
    if (c < 0) return;
    foreach (upset_arrays[k])
      if (upset_ram_sources[k] == MergeSourceBase + c) array = upset_arrays[k];
    check(array != "", $sformatf("merge plane of channel %0d in the target list", c));
    if (array == "") return;
    merge_tag.delete();
    merge_lasts.delete();
    watch_merge = 1'b1;
    fork
      collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
      merge_trials(memory_reads + channel_reads, array, counts);
    join
    watch_merge = 1'b0;
    finish_checks(finished);

    // Each read met an error, and the first one names the merge plane
    check(counts.size() == 2 && counts[0] > 0 && counts[1] > counts[0], $sformatf(
          "ECC_UNCORRECTABLE[%0d] after each read %p, a rise at each expected",
          MergeSourceBase + c, counts));
    read_reg(RegFirstError, value);
    check(value[31] && int'(value[7:0]) == MergeSourceBase + c, $sformatf(
          "FIRST_ERROR %h, source %0d expected", value, MergeSourceBase + c));
    read_reg(RegSafeIrqStatus, value);
    check(value[2] && value[SafeIrqChannelFault], $sformatf(
          "SAFE_IRQ_STATUS %h after a memory error and a framing fault", value));
    check_channel_faults();
    end_limits();
  endtask

  task automatic run_channel_limits(input string name, input string path, input string targets);
    case (name)
      "chanzero": run_chanzero(path);
      "chanrewrite": run_chanrewrite(path);
      "chanwait": run_chanwait(path);
      "chansaturate": run_chansaturate(path);
      default: run_chanmemerr(path, targets);
    endcase
  endtask
