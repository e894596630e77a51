// Upset campaign

  import "DPI-C" function int upset_width(input string path, input int word);
  import "DPI-C" function int upset_depth(input string path);
  import "DPI-C" function int upset_flip(input string path, input int word, input int bit_index);
  import "DPI-C" function int upset_flip_pair(input string path, input int word, input int first,
                                              input int second);
  import "DPI-C" function longint upset_signature(input string path, input int word);

  // Safety window
  localparam logic [11:0] RegSafeIrqStatus = 12'hC00;
  localparam logic [11:0] RegSafeIrqEnable = 12'hC04;
  localparam logic [11:0] RegFirstError = 12'hC08;
  localparam logic [11:0] RegSources = 12'hC10;
  localparam logic [11:0] RegTmrCountBase = 12'hC40;
  localparam logic [11:0] RegCorrectedBase = 12'hD00;
  localparam logic [11:0] RegUncorrectableBase = 12'hE00;
  localparam int TmrSources = 15;
  localparam int RamSources = 59;
  localparam logic [2:0] SafeTmr = 3'b001;
  localparam logic [2:0] SafeCorrected = 3'b010;
  localparam logic [2:0] SafeUncorrectable = 3'b100;

  // Global registers of the table fault
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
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

  // RAM kinds with their own rule for double errors
  localparam string PrefetchKind = "u_regs.u_fetch.u_ram";
  localparam string LinkKind = "u_ladder.u_queues.u_link_ram";
  localparam string HardKind = "g_engine.u_ldpc.u_hard.gen_half.gen_bank.u_ram";
  localparam string TableKind = "g_engine.u_ldpc.u_issue.u_table";

  string upset_registers[$];
  int upset_tmr_sources[$];
  string upset_arrays[$];
  string upset_kinds[$];
  int upset_ram_sources[$];
  string copy_names[3] = '{"u_copy_a", "u_copy_b", "u_copy_c"};
  bit accept_memory_errors = 1'b0;
  int memory_error_records = 0;
  int upset_trials_done = 0;
  int transition_trials = 0;
  int copy_trials[3];
  int ram_poll = 64;
  int ram_window = 20_000;

  // Read the target list written at build time
  task automatic load_upset_targets(input string path, output bit ok);
    int file;
    string line;
    string kind;
    string name;
    string extra;
    int source;
    upset_registers.delete();
    upset_tmr_sources.delete();
    upset_arrays.delete();
    upset_kinds.delete();
    upset_ram_sources.delete();
    file = $fopen(path, "r");
    ok = file != 0;
    check(ok, $sformatf("upset target list %s", path));
    if (!ok) return;
    while ($fgets(line, file) > 0) begin
      int fields = $sscanf(line, "%s %s %s %d", kind, name, extra, source);
      check(fields == 4 && source >= 0, $sformatf("target line with a source: %s", line));
      if (fields < 4) continue;
      if (kind == "tmr") begin
        upset_registers.push_back(name);
        upset_tmr_sources.push_back(source);
      end else if (kind == "ram") begin
        upset_arrays.push_back(name);
        upset_kinds.push_back(extra);
        upset_ram_sources.push_back(source);
      end
    end
    $fclose(file);
    ok = upset_registers.size() > 0 && upset_arrays.size() > 0;
    check(ok, $sformatf("%0d TMR registers and %0d RAM arrays listed", upset_registers.size(),
                        upset_arrays.size()));
    $display("[%0t] %s: %0d TMR registers and %0d RAM arrays in the elaborated top", $time,
             test_name, upset_registers.size(), upset_arrays.size());
  endtask

  task automatic read_tmr_counts(output int counts[TmrSources]);
    logic [31:0] value;
    for (int s = 0; s < TmrSources; s++) begin
      read_reg(RegTmrCountBase + 12'(4 * s), value);
      counts[s] = int'(value[15:0]);
    end
  endtask

  task automatic read_ram_counts(input logic [11:0] base, output int counts[RamSources]);
    logic [31:0] value;
    for (int r = 0; r < RamSources; r++) begin
      read_reg(base + 12'(4 * r), value);
      counts[r] = int'(value[15:0]);
    end
  endtask

  task automatic read_ram_count(input logic [11:0] base, input int source, output int count);
    logic [31:0] value;
    read_reg(base + 12'(4 * source), value);
    count = int'(value[15:0]);
  endtask

  task automatic read_safe_status(output logic [2:0] status);
    logic [31:0] value;
    read_reg(RegSafeIrqStatus, value);
    status = value[2:0];
  endtask

  task automatic clear_tmr_counts();
    for (int s = 0; s < TmrSources; s++) write_reg(RegTmrCountBase + 12'(4 * s), '0);
    write_reg(RegSafeIrqStatus, 32'(SafeTmr));
  endtask

  task automatic clear_ram_counts(input int source);
    write_reg(RegCorrectedBase + 12'(4 * source), '0);
    write_reg(RegUncorrectableBase + 12'(4 * source), '0);
    write_reg(RegFirstError, '0);
    write_reg(RegSafeIrqStatus, 32'(SafeCorrected | SafeUncorrectable));
  endtask

  // Check that exactly one TMR source counted one mismatch
  task automatic check_tmr_counts(input int register, input string label);
    int counts[TmrSources];
    logic [2:0] status;
    int source = upset_tmr_sources[register];
    read_tmr_counts(counts);
    read_safe_status(status);
    for (int s = 0; s < TmrSources; s++)
      check(counts[s] == (s == source ? 1 : 0), $sformatf(
            "%s: TMR_COUNT[%0d] is %0d after a flip of %s (source %0d)", label, s, counts[s],
            upset_registers[register], source));
    check(status == SafeTmr, $sformatf("%s: SAFE_IRQ_STATUS %b after a flip of %s", label, status,
                                       upset_registers[register]));
    clear_tmr_counts();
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
  // meet a third change, and settle for a single change late in the wait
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

  function automatic bit descriptors_done();
    for (int p = 0; p < NumPartitions; p++)
      if (partition_used[p] && retired[p] < order[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  task automatic tmr_trials(input int count);
    for (int trial = 0; trial < count; trial++) begin
      int register = $urandom_range(upset_registers.size() - 1, 0);
      int copy = trial % 3;
      bit hunt = (trial % UpsetHuntEvery) == 0;
      bit transition;
      int counts[TmrSources];
      int moved = 0;
      repeat ($urandom_range(UpsetGapCycles, 1)) @(posedge clk);
      read_tmr_counts(counts);
      foreach (counts[s]) moved += counts[s];
      check(moved == 0, $sformatf("trial %0d: %0d mismatches counted before the flip", trial,
                                  moved));
      check(!descriptors_done(), $sformatf("trial %0d runs under traffic", trial));
      if (hunt) hunt_transition(register);
      else @(negedge clk);
      flip_copy(register, copy, transition);
      repeat (UpsetSettleCycles) @(posedge clk);
      check_tmr_counts(register, $sformatf("trial %0d", trial));
      upset_trials_done++;
      copy_trials[copy]++;
      if (transition) transition_trials++;
      if (trial % 20 == 19)
        $display("[%0t] %s: %0d TMR trials, %0d in a transition", $time, test_name, trial + 1,
                 transition_trials);
    end
  endtask

  // Keep an error in every word of one array until its source counts one
  task automatic ram_trial(input int array, input bit paired);
    string path = upset_arrays[array];
    int source = upset_ram_sources[array];
    logic [11:0] base = paired ? RegUncorrectableBase : RegCorrectedBase;
    int depth = upset_depth(path);
    int width = upset_width(path, 0);
    longint flipped[];
    int flipped_bit[];
    int count = 0;
    int other_count;
    int counts[RamSources];
    int tmr_counts[TmrSources];
    int injected = 0;
    int restored = 0;
    int moved = 0;
    logic [2:0] status;
    longint start;
    check(depth > 0 && width > DoubleSegmentBits, $sformatf("%s is reachable", path));
    if (depth <= 0 || width <= DoubleSegmentBits) return;
    flipped = new[depth];
    flipped_bit = new[depth];
    foreach (flipped[word]) flipped[word] = -1;
    check(!descriptors_done(), $sformatf("errors in %s are put in under traffic", path));
    read_safe_status(status);
    check(status == '0, $sformatf("SAFE_IRQ_STATUS %b before errors in %s", status, path));

    // Put an error again into every word that a write or a write-back has cleaned
    start = cycle;
    while (count == 0 && cycle - start < longint'(ram_window)) begin
      for (int round = 0; round < RamRounds; round++) begin
        @(negedge clk);
        for (int word = 0; word < depth; word++) begin
          int result;
          if (upset_signature(path, word) == flipped[word]) continue;
          flipped_bit[word] = $urandom_range(width - 1, 0);
          if (paired) result = upset_flip_pair(path, word, 0, 1);
          else result = upset_flip(path, word, flipped_bit[word]);
          check(result == 0, $sformatf("flip in %s word %0d", path, word));
          flipped[word] = upset_signature(path, word);
          injected++;
        end
        repeat (ram_poll / RamRounds) @(posedge clk);
      end
      read_ram_count(base, source, count);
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

    // Only this source has counted, and only its own kind of error
    read_ram_counts(base, counts);
    read_ram_count(paired ? RegCorrectedBase : RegUncorrectableBase, source, other_count);
    read_tmr_counts(tmr_counts);
    read_safe_status(status);
    foreach (counts[r]) if (r != source) moved += counts[r];
    foreach (tmr_counts[s]) moved += tmr_counts[s];
    check(counts[source] > 0 && moved == 0, $sformatf(
          "%s: source %0d counted %0d %s errors, other sources %0d events", path, source,
          counts[source], paired ? "uncorrectable" : "corrected", moved));
    if (paired) begin
      logic [31:0] first;
      read_reg(RegFirstError, first);
      check(status == SafeUncorrectable && irq && first[31] && int'(first[7:0]) == source,
            $sformatf("%s: SAFE_IRQ_STATUS %b, irq_o %0d, FIRST_ERROR %h, expected source %0d",
                      path, status, irq, first, source));
    end else begin
      check(other_count == 0 && status == SafeCorrected, $sformatf(
            "%s: %0d uncorrectable beside single errors, SAFE_IRQ_STATUS %b", path, other_count,
            status));
    end
    $display("[%0t] %s: %s errors in %s (source %0d), %0d put in over %0d cycles, %0d counted, %0d left unread",
             $time, test_name, paired ? "double" : "single", path, source, injected,
             cycle - start, counts[source], restored);
    clear_ram_counts(source);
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

  // One double error trial per RAM kind, on a random instance of it. The link RAM goes
  // first, because its rule allows no memory error record.
  task automatic double_trials(input int shards, input int run_seed);
    string kinds[$];
    kinds.push_back(LinkKind);
    foreach (upset_kinds[a]) begin
      bit seen = 1'b0;
      foreach (kinds[k]) if (kinds[k] == upset_kinds[a]) seen = 1'b1;
      if (!seen) kinds.push_back(upset_kinds[a]);
    end
    foreach (kinds[k]) begin
      int members[$];
      int array;
      if (k % shards != run_seed % shards) continue;
      foreach (upset_kinds[a]) if (upset_kinds[a] == kinds[k]) members.push_back(a);
      array = members[$urandom_range(members.size() - 1, 0)];
      if (kinds[k] == PrefetchKind) begin
        $display("[%0t] %s: SKIPPED double errors in %s, the testbench does not publish dropped descriptors again",
                 $time, test_name, upset_arrays[array]);
        continue;
      end
      if (kinds[k] == HardKind) begin
        $display("[%0t] %s: SKIPPED double errors in %s, the testbench cannot predict the BCH counts they cause",
                 $time, test_name, upset_arrays[array]);
        continue;
      end
      accept_memory_errors = kinds[k] != LinkKind;
      ram_trial(array, 1'b1);
      if (kinds[k] == TableKind) reload_table();
    end
  endtask

  // Full traffic with every kind of trial beside it
  task automatic run_upset(input int reset_register, output bit finished);
    int trials = 100;
    int shards = 1;
    int run_seed = 0;
    string kinds = "all";
    bit registers;
    bit arrays;
    logic [31:0] value;
    if (!$value$plusargs("upset_trials=%d", trials)) trials = 100;
    if (!$value$plusargs("upset_kinds=%s", kinds)) kinds = "all";
    if (!$value$plusargs("upset_shards=%d", shards)) shards = 1;
    if (!$value$plusargs("upset_poll=%d", ram_poll)) ram_poll = 64;
    if (!$value$plusargs("upset_window=%d", ram_window)) ram_window = 20_000;
    void'($sscanf(test_name, "upset%d", run_seed));
    registers = kinds == "all" || kinds == "registers";
    arrays = kinds == "all" || kinds == "arrays";
    check(registers || arrays, $sformatf("upset_kinds=%s names registers, arrays or all", kinds));
    $display("[%0t] %s: %s trials", $time, test_name, kinds);

    // Check the source count and the flip made right after reset
    read_reg(RegSources, value);
    check(value[7:0] == 8'(TmrSources) && value[15:8] == 8'(RamSources), $sformatf(
          "SOURCES %h, expected %0d TMR and %0d RAM sources", value, TmrSources, RamSources));
    check_tmr_counts(reset_register, "flip after reset");
    write_reg(RegSafeIrqEnable, 32'(SafeTmr | SafeCorrected | SafeUncorrectable));
    write_reg(RegIrqEnable, 32'(1 << IrqTableFault));
    write_reg(RegControl, ControlScrub);

    fork
      collect("upset", longint'(slack_cycles), descriptors.size(), finished);
      begin
        if (registers) begin
          tmr_trials(trials);
          $display("[%0t] %s: %0d TMR trials, copies %0d %0d %0d, %0d in a transition", $time,
                   test_name, upset_trials_done, copy_trials[0], copy_trials[1], copy_trials[2],
                   transition_trials);
          check(transition_trials * 100 >= trials * UpsetTransitionPercent, $sformatf(
                "%0d of %0d flips met a transition, at least %0d%% wanted", transition_trials,
                trials, UpsetTransitionPercent));
        end
        if (arrays) begin
          foreach (upset_arrays[a]) if (a % shards == run_seed % shards) ram_trial(a, 1'b0);
          double_trials(shards, run_seed);
        end
      end
    join
    $display("[%0t] %s: %0d records with a memory error", $time, test_name,
             memory_error_records);
  endtask
