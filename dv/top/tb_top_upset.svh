// Upset campaign

  import "DPI-C" function int upset_width(input string path, input int word);
  import "DPI-C" function int upset_depth(input string path);
  import "DPI-C" function int upset_flip(input string path, input int word, input int bit_index);
  import "DPI-C" function int upset_flip_pair(input string path, input int word, input int first,
                                              input int second);
  import "DPI-C" function longint upset_signature(input string path, input int word);

  // Event counters and interrupts
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegTmrCount = 12'h020;
  localparam logic [11:0] RegEccCorrected = 12'h024;
  localparam logic [11:0] RegEccUncorrectable = 12'h028;
  localparam int IrqEccCorrected = 17;
  localparam int IrqEccUncorrectable = 18;
  localparam int IrqTmrMismatch = 19;
  localparam int IrqTableFault = 20;
  localparam int StatusTableFault = 2;
  localparam logic [31:0] ControlScrub = 32'h2;

  // Trial timing
  localparam int UpsetGapCycles = 150;
  localparam int UpsetSettleCycles = 16;
  localparam int UpsetHuntCycles = 64;
  localparam int UpsetHuntEvery = 3;
  localparam int UpsetTransitionPercent = 10;
  localparam int DoubleSegmentBits = 2;
  localparam int RamRounds = 8;
  localparam string PrefetchKind = "u_regs.u_fetch.u_ram";
  localparam string TableKind = "g_engine.u_ldpc.u_issue.u_table";

  // Wrappers whose TMR state has no mismatch output yet
  localparam int UncountedOwnerCount = 1;
  localparam string UncountedOwners[UncountedOwnerCount] = '{"pgh_ram_sweep"};

  string upset_registers[$];
  string upset_owners[$];
  string upset_arrays[$];
  string upset_kinds[$];
  string copy_names[3] = '{"u_copy_a", "u_copy_b", "u_copy_c"};
  bit accept_memory_errors = 1'b0;
  int memory_error_records = 0;
  int known_issues = 0;
  int upset_trials_done = 0;
  int transition_trials = 0;
  int copy_trials[3];
  int ram_poll = 64;
  int ram_window = 20_000;

  function automatic bit uncounted_owner(input string owner);
    foreach (UncountedOwners[k]) if (owner == UncountedOwners[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Read the target list written at build time
  task automatic load_upset_targets(input string path, output bit ok);
    int file;
    string line;
    string kind;
    string name;
    string extra;
    upset_registers.delete();
    upset_owners.delete();
    upset_arrays.delete();
    upset_kinds.delete();
    file = $fopen(path, "r");
    ok = file != 0;
    check(ok, $sformatf("upset target list %s", path));
    if (!ok) return;
    while ($fgets(line, file) > 0) begin
      int fields = $sscanf(line, "%s %s %s", kind, name, extra);
      if (fields < 3) continue;
      if (kind == "tmr") begin
        upset_registers.push_back(name);
        upset_owners.push_back(extra);
      end else if (kind == "ram") begin
        upset_arrays.push_back(name);
        upset_kinds.push_back(extra);
      end
    end
    $fclose(file);
    ok = upset_registers.size() > 0 && upset_arrays.size() > 0;
    check(ok, $sformatf("%0d TMR registers and %0d RAM arrays listed", upset_registers.size(),
                        upset_arrays.size()));
    $display("[%0t] %s: %0d TMR registers and %0d RAM arrays in the elaborated top", $time,
             test_name, upset_registers.size(), upset_arrays.size());
  endtask

  task automatic read_counters(output int tmr, output int corrected, output int uncorrectable);
    logic [31:0] value;
    read_reg(RegTmrCount, value);
    tmr = int'(value[15:0]);
    read_reg(RegEccCorrected, value);
    corrected = int'(value[15:0]);
    read_reg(RegEccUncorrectable, value);
    uncorrectable = int'(value[15:0]);
  endtask

  task automatic clear_counters();
    write_reg(RegTmrCount, '0);
    write_reg(RegEccCorrected, '0);
    write_reg(RegEccUncorrectable, '0);
    write_reg(RegIrqStatus, 32'((1 << IrqEccCorrected) | (1 << IrqEccUncorrectable)
                                | (1 << IrqTmrMismatch)));
  endtask

  function automatic string copy_path(input int register, input int copy);
    return {upset_registers[register], ".", copy_names[copy], ".copy_q"};
  endfunction

  function automatic bit copies_agree(input int register);
    longint first = upset_signature(copy_path(register, 0), -1);
    return first >= 0 && upset_signature(copy_path(register, 1), -1) == first
        && upset_signature(copy_path(register, 2), -1) == first;
  endfunction

  // Flip one bit of one copy at a falling edge and follow it over the next rising edge
  task automatic flip_copy(input int register, input int copy, output bit transition);
    string target = copy_path(register, copy);
    string other = copy_path(register, (copy + 1) % 3);
    int width = upset_width(target, -1);
    int bit_index;
    longint previous;
    transition = 1'b0;
    check(width > 0, $sformatf("%s is reachable", target));
    if (width <= 0) return;
    bit_index = $urandom_range(width - 1, 0);
    previous = upset_signature(other, -1);
    check(copies_agree(register), $sformatf("%s copies agree before the flip",
                                            upset_registers[register]));
    check(upset_flip(target, -1, bit_index) == 0, $sformatf("flip of %s[%0d]", target, bit_index));
    check(upset_signature(target, -1) != previous, $sformatf("%s[%0d] differs after the flip",
                                                           target, bit_index));
    @(posedge clk);
    @(negedge clk);
    transition = upset_signature(other, -1) != previous;
    check(copies_agree(register), $sformatf(
          "%s copies agree after the edge that follows a flip of %s bit %0d",
          upset_registers[register], copy_names[copy], bit_index));
  endtask

  // Check that one flip raised the TMR count alone
  task automatic check_tmr_counts(input int register, input string label);
    int tmr;
    int corrected;
    int uncorrectable;
    logic [31:0] status;
    bit uncounted = uncounted_owner(upset_owners[register]);
    repeat (UpsetSettleCycles) @(posedge clk);
    read_counters(tmr, corrected, uncorrectable);
    read_reg(RegIrqStatus, status);
    check(corrected == 0 && uncorrectable == 0, $sformatf(
          "%s: ECC counts %0d and %0d after a flip of %s", label, corrected, uncorrectable,
          upset_registers[register]));
    if (uncounted && tmr == 0 && !status[IrqTmrMismatch]) begin
      known_issues++;
      $display("[%0t] KNOWN %s: flip of %s (in %s) is not counted", $time, label,
               upset_registers[register], upset_owners[register]);
    end else begin
      check(tmr == 1 && status[IrqTmrMismatch], $sformatf(
            "%s: TMR count %0d, interrupt %0d after a flip of %s (in %s), expected 1 and 1",
            label, tmr, status[IrqTmrMismatch], upset_registers[register],
            upset_owners[register]));
    end
    clear_counters();
  endtask

  // Release reset and flip a copy in the first cycle after the synchronized reset ends
  task automatic reset_with_upset(output int register, output int copy);
    bit transition;
    reset_all();
    register = $urandom_range(upset_registers.size() - 1, 0);
    copy = $urandom_range(2, 0);
    @(posedge clk);
    @(negedge clk);
    flip_copy(register, copy, transition);
    $display("[%0t] %s: flip of %s %s in the first cycle after reset%s", $time, test_name,
             upset_registers[register], copy_names[copy], transition ? ", in a transition" : "");
  endtask

  // Wait for the register to change in two cycles in a row, so that the flip is likely to
  // meet a third change, and settle for a single change at the end of the wait
  task automatic hunt_transition(input int register);
    string path = copy_path(register, 0);
    longint last = upset_signature(path, -1);
    bit changed = 1'b0;
    @(negedge clk);
    for (int k = 0; k < UpsetHuntCycles; k++) begin
      longint now = upset_signature(path, -1);
      if (now != last && changed) return;
      changed = now != last;
      last = now;
      if (changed && k >= UpsetHuntCycles / 2) return;
      @(negedge clk);
    end
  endtask

  task automatic tmr_trials(input int count);
    for (int trial = 0; trial < count; trial++) begin
      int register = $urandom_range(upset_registers.size() - 1, 0);
      int copy = trial % 3;
      bit hunt = (trial % UpsetHuntEvery) == 0;
      bit transition;
      int tmr;
      int corrected;
      int uncorrectable;
      repeat ($urandom_range(UpsetGapCycles, 1)) @(posedge clk);
      read_counters(tmr, corrected, uncorrectable);
      check(tmr == 0 && corrected == 0 && uncorrectable == 0, $sformatf(
            "trial %0d: counts %0d %0d %0d before the flip", trial, tmr, corrected,
            uncorrectable));
      check(!descriptors_done(), $sformatf("trial %0d runs under traffic", trial));
      if (hunt) hunt_transition(register);
      else @(negedge clk);
      flip_copy(register, copy, transition);
      check_tmr_counts(register, $sformatf("trial %0d", trial));
      upset_trials_done++;
      copy_trials[copy]++;
      if (transition) transition_trials++;
      if (trial % 20 == 19)
        $display("[%0t] %s: %0d TMR trials, %0d in a transition, %0d known issues", $time,
                 test_name, trial + 1, transition_trials, known_issues);
    end
  endtask

  function automatic bit descriptors_done();
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p] && retired[p] < order[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  // Keep an error in every word until a read counts one
  task automatic ram_trial(input int array, input bit paired, output bit counted);
    string path = upset_arrays[array];
    int depth = upset_depth(path);
    int width = upset_width(path, 0);
    longint flipped[];
    int flipped_bit[];
    int tmr;
    int corrected;
    int uncorrectable;
    int injected = 0;
    int restored = 0;
    longint start;
    counted = 1'b0;
    check(depth > 0 && width > DoubleSegmentBits, $sformatf("%s is reachable", path));
    if (depth <= 0 || width <= DoubleSegmentBits) return;
    flipped = new[depth];
    flipped_bit = new[depth];
    foreach (flipped[word]) flipped[word] = -1;
    check(!descriptors_done(), $sformatf("errors in %s are put in under traffic", path));

    // Put an error again into every word that a write or a write-back has cleaned
    start = cycle;
    while (!counted && cycle - start < longint'(ram_window)) begin
      for (int round = 0; round < RamRounds; round++) begin
        @(negedge clk);
        for (int word = 0; word < depth; word++) begin
          int status;
          if (upset_signature(path, word) == flipped[word]) continue;
          flipped_bit[word] = $urandom_range(width - 1, 0);
          if (paired) status = upset_flip_pair(path, word, 0, 1);
          else status = upset_flip(path, word, flipped_bit[word]);
          check(status == 0, $sformatf("flip in %s word %0d", path, word));
          flipped[word] = upset_signature(path, word);
          injected++;
        end
        repeat (ram_poll / RamRounds) @(posedge clk);
      end
      read_counters(tmr, corrected, uncorrectable);
      counted = paired ? uncorrectable > 0 : corrected > 0;
    end

    // Remove the errors that no access has met, so that the next trial counts its own
    @(negedge clk);
    for (int word = 0; word < depth; word++) begin
      if (upset_signature(path, word) != flipped[word]) continue;
      if (paired) void'(upset_flip_pair(path, word, 0, 1));
      else void'(upset_flip(path, word, flipped_bit[word]));
      restored++;
    end
    repeat (ram_poll) @(posedge clk);
    read_counters(tmr, corrected, uncorrectable);
    check(tmr == 0, $sformatf("%s: TMR count %0d after memory errors", path, tmr));
    if (paired) begin
      logic [31:0] status;
      read_reg(RegIrqStatus, status);
      check(counted && status[IrqEccUncorrectable] && irq, $sformatf(
            "%s: double errors counted %0d times, interrupt status %0d, irq_o %0d", path,
            uncorrectable, status[IrqEccUncorrectable], irq));
    end else begin
      check(counted && uncorrectable == 0, $sformatf(
            "%s: single errors counted %0d times as corrected, %0d as uncorrectable", path,
            corrected, uncorrectable));
    end
    $display("[%0t] %s: %s errors in %s, %0d put in over %0d cycles, %0d corrected, %0d uncorrectable, %0d left unread",
             $time, test_name, paired ? "double" : "single", path, injected, cycle - start,
             corrected, uncorrectable, restored);
    clear_counters();
  endtask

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

  // One double error trial per RAM kind, on a random instance of it
  task automatic double_trials(input int shards, input int run_seed);
    string kinds[$];
    foreach (upset_kinds[a]) begin
      bit seen = 1'b0;
      foreach (kinds[k]) if (kinds[k] == upset_kinds[a]) seen = 1'b1;
      if (!seen) kinds.push_back(upset_kinds[a]);
    end
    accept_memory_errors = 1'b1;
    foreach (kinds[k]) begin
      int members[$];
      int array;
      bit counted;
      if (k % shards != run_seed % shards) continue;
      foreach (upset_kinds[a]) if (upset_kinds[a] == kinds[k]) members.push_back(a);
      array = members[$urandom_range(members.size() - 1, 0)];
      if (kinds[k] == PrefetchKind) begin
        $display("[%0t] %s: SKIPPED double errors in %s, the testbench does not re-post dropped descriptors",
                 $time, test_name, upset_arrays[array]);
        continue;
      end
      ram_trial(array, 1'b1, counted);
      if (kinds[k] == TableKind) reload_table();
    end
  endtask

  // Load the table again after a table fault
  task automatic reload_table();
    logic [31:0] value;
    bit ok;
    read_reg(RegStatus, value);
    check(value[StatusTableFault] && !value[StatusTableLoaded], $sformatf(
          "STATUS %h after double errors in the code table", value));
    read_reg(RegIrqStatus, value);
    check(value[IrqTableFault], "table fault interrupt");
    write_reg(RegIrqStatus, 32'(1 << IrqTableFault));
    load_table(ok);
  endtask

  // Full traffic with every kind of trial beside it
  task automatic run_upset(input int reset_register, output bit finished);
    int trials = 100;
    int tmr;
    int corrected;
    int uncorrectable;
    logic [31:0] status;
    int shards = 1;
    int run_seed = 0;
    if (!$value$plusargs("upset_trials=%d", trials)) trials = 100;
    if (!$value$plusargs("upset_shards=%d", shards)) shards = 1;
    if (!$value$plusargs("upset_poll=%d", ram_poll)) ram_poll = 64;
    if (!$value$plusargs("upset_window=%d", ram_window)) ram_window = 20_000;
    void'($sscanf(test_name, "upset%d", run_seed));

    // Check the flip made right after reset
    read_counters(tmr, corrected, uncorrectable);
    read_reg(RegIrqStatus, status);
    if (uncounted_owner(upset_owners[reset_register]) && tmr == 0) begin
      known_issues++;
      $display("[%0t] KNOWN reset flip of %s (in %s) is not counted", $time,
               upset_registers[reset_register], upset_owners[reset_register]);
    end else begin
      check(tmr == 1 && status[IrqTmrMismatch], $sformatf(
            "TMR count %0d, interrupt %0d after the flip in the first cycle after reset", tmr,
            status[IrqTmrMismatch]));
    end
    check(corrected == 0 && uncorrectable == 0, "no ECC event after reset");
    clear_counters();
    write_reg(RegIrqEnable, 32'((1 << IrqEccCorrected) | (1 << IrqEccUncorrectable)
                                | (1 << IrqTmrMismatch) | (1 << IrqTableFault)));
    write_reg(RegControl, ControlScrub);

    fork
      collect(longint'(slack_cycles), descriptors.size(), finished);
      begin
        bit counted;
        tmr_trials(trials);
        $display("[%0t] %s: %0d TMR trials, copies %0d %0d %0d, %0d in a transition", $time,
                 test_name, upset_trials_done, copy_trials[0], copy_trials[1], copy_trials[2],
                 transition_trials);
        check(transition_trials * 100 >= trials * UpsetTransitionPercent, $sformatf(
              "%0d of %0d flips met a transition, at least %0d%% wanted", transition_trials,
              trials, UpsetTransitionPercent));
        foreach (upset_arrays[a]) if (a % shards == run_seed % shards) ram_trial(a, 1'b0, counted);
        double_trials(shards, run_seed);
      end
    join
    $display("[%0t] %s: %0d records with a memory error, %0d known issues", $time, test_name,
             memory_error_records, known_issues);
  endtask
