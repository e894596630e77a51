// Upset campaign

  import "DPI-C" function int upset_width(input string path, input int word);
  import "DPI-C" function int upset_depth(input string path);
  import "DPI-C" function int upset_flip(input string path, input int word, input int bit_index);
  import "DPI-C" function int upset_flip_pair(input string path, input int word, input int first,
                                              input int second);
  import "DPI-C" function longint upset_signature(input string path, input int word);
  import "DPI-C" function int upset_hold_start(input string path, input int word, input int paired,
                                               input int seed);
  import "DPI-C" function int upset_hold_step(input int id);
  import "DPI-C" function int upset_hold_every_write(input int id);
  import "DPI-C" function int upset_hold_end(input int id);
  import "DPI-C" function int upset_hold_intact(input int id, input int word);
  import "DPI-C" function int upset_hold_watch_reads(input int id);
  import "DPI-C" function int upset_hold_reads(input int id);
  import "DPI-C" function void upset_hold_clear();
  import "DPI-C" function int upset_run_seed();

  // Safety window
  localparam logic [11:0] RegSafeIrqStatus = 12'hC00;
  localparam logic [11:0] RegSafeIrqEnable = 12'hC04;
  localparam logic [11:0] RegFirstError = 12'hC08;
  localparam logic [11:0] RegSources = 12'hC10;
  localparam logic [11:0] RegTmrCountBase = 12'hC40;
  localparam logic [11:0] RegCorrectedBase = 12'hD00;
  localparam logic [11:0] RegUncorrectableBase = 12'hE00;
  localparam int TmrSources = 16;
  localparam int RamSources = 59;
  localparam logic [2:0] SafeTmr = 3'b001;
  localparam logic [2:0] SafeCorrected = 3'b010;
  localparam logic [2:0] SafeUncorrectable = 3'b100;

  // Global and partition fields of the error rules
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam int IrqPartitionError = 8;
  localparam int IrqTableFault = 20;
  localparam int StatusTableFault = 2;
  localparam int StatusEnginesIdleBit = 4;
  localparam int PartInFlight = 4;
  localparam logic [31:0] PartEnableAndClear = 32'h5;
  localparam logic [31:0] ControlScrub = 32'h2;

  // Trial timing
  localparam int UpsetGapCycles = 100;
  localparam int UpsetSettleCycles = 16;
  localparam int UpsetHuntCycles = 128;
  localparam int UpsetHuntDraws = 8;
  localparam int UpsetPlainEvery = 4;
  localparam int UpsetTransitionPercent = 10;
  localparam int UpsetScrubPeriod = 15;
  localparam int WriteBackCycles = 64;
  localparam int WriteBackLimit = 20_000;
  localparam int IdlePolls = 20_000;
  localparam int ClearPolls = 100;
  localparam int RecordWaitCycles = 200_000;
  localparam int SingleSettleCycles = 64;

  // States of a RAM source in the single-bit trials
  localparam int SingleIdle = 0;
  localparam int SingleHeld = 1;
  localparam int SingleWriteBack = 2;
  localparam int SingleSettle = 3;

  // Outcomes of an uncorrectable error, as the target list gives them
  localparam string OutcomeFail = "fail";
  localparam string OutcomeDrop = "drop";
  localparam string OutcomeRelink = "relink";
  localparam string OutcomeTable = "table";
  localparam string HardKind = "g_engine.u_ldpc.u_hard.gen_half.gen_bank.u_ram";

  string upset_registers[$];
  int upset_tmr_sources[$];
  string upset_arrays[$];
  string upset_kinds[$];
  int upset_ram_sources[$];
  string upset_outcomes[$];
  bit upset_scrubbed[$];
  string copy_names[3] = '{"u_copy_a", "u_copy_b", "u_copy_c"};
  bit accept_memory_errors = 1'b0;
  int memory_error_records = 0;
  bit memory_error_seen[int];
  int memory_error_bound = 0;
  logic [31:0] first_error_address;
  int upset_trials_done = 0;
  int transition_trials = 0;
  int copy_trials[3];
  int ram_poll = 8;
  int ram_window = 100_000;
  int plane_window = 400_000;
  int read_window = 400_000;
  bit tmr_running = 1'b0;
  int arrays_counted = 0;
  int arrays_tried = 0;
  int kinds_tried = 0;
  int kinds_counted = 0;
  longint held_since[RamSources];

  // Read the target list written at build time
  task automatic load_upset_targets(input string path, output bit ok);
    int file;
    string line;
    string kind;
    string name;
    string extra;
    string outcome;
    int source;
    int scrubbed;
    upset_registers.delete();
    upset_tmr_sources.delete();
    upset_arrays.delete();
    upset_kinds.delete();
    upset_ram_sources.delete();
    upset_outcomes.delete();
    upset_scrubbed.delete();
    file = $fopen(path, "r");
    ok = file != 0;
    check(ok, $sformatf("upset target list %s", path));
    if (!ok) return;
    while ($fgets(line, file) > 0) begin
      int fields = $sscanf(line, "%s", kind);
      if (kind == "tmr") fields = $sscanf(line, "%s %s %s %d", kind, name, extra, source);
      else fields = $sscanf(line, "%s %s %s %d %s %d", kind, name, extra, source, outcome, scrubbed);
      if (kind == "tmr" && fields == 4 && source >= 0) begin
        upset_registers.push_back(name);
        upset_tmr_sources.push_back(source);
      end else if (kind == "ram" && fields == 6 && source >= 0) begin
        upset_arrays.push_back(name);
        upset_kinds.push_back(extra);
        upset_ram_sources.push_back(source);
        upset_outcomes.push_back(outcome);
        upset_scrubbed.push_back(scrubbed != 0);
      end else begin
        check(1'b0, $sformatf("unparsed target line: %s", line));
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
    check(status[0], $sformatf("%s: SAFE_IRQ_STATUS %b after a flip of %s", label, status,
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

  // Reseed the draws of the trials from the run's seed. The sequencer models seed $urandom at
  // time 0, after +verilator+seed is applied, so this process starts from the same state on
  // every seed. A process keeps a generator of its own, so the models' stream stays as it was.
  task automatic seed_upset_draws();
    int seed = upset_run_seed();
    process::self().srandom(seed);
    $display("[%0t] %s: trials drawn from seed %0d", $time, test_name, seed);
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

  // Wait until the input of the register differs from its copies, so that the flip falls
  // in the cycle in which the register changes
  task automatic hunt_transition(input int register, output bit found);
    string next = {upset_registers[register], ".d_i"};
    string path = copy_path(register, 0);
    found = 1'b0;
    check(upset_width(next, -1) == upset_width(path, -1), $sformatf("%s is reachable", next));
    @(negedge clk);
    for (int k = 0; k < UpsetHuntCycles; k++) begin
      found = upset_signature(next, -1) != upset_signature(path, -1);
      if (found) return;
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
      bit hunt = (trial % UpsetPlainEvery) != UpsetPlainEvery - 1;
      bit transition;
      int counts[TmrSources];
      int moved = 0;
      repeat ($urandom_range(UpsetGapCycles, 1)) @(posedge clk);
      read_tmr_counts(counts);
      foreach (counts[s]) moved += counts[s];
      check(moved == 0, $sformatf("trial %0d: %0d mismatches counted before the flip", trial,
                                  moved));
      check(!descriptors_done(), $sformatf("trial %0d runs under traffic", trial));
      // Draw another register while the drawn one stays still, because many change rarely
      if (hunt) begin
        bit found = 1'b0;
        for (int draw = 0; draw < UpsetHuntDraws && !found; draw++) begin
          if (draw > 0) register = $urandom_range(upset_registers.size() - 1, 0);
          hunt_transition(register, found);
        end
      end else begin
        @(negedge clk);
      end
      flip_copy(register, copy, transition);
      repeat (UpsetSettleCycles) @(posedge clk);
      check_tmr_counts(register, $sformatf("trial %0d", trial));
      upset_trials_done++;
      copy_trials[copy]++;
      if (transition) begin
        transition_trials++;
        u_top.u_top_cover.note_flip_transition(copy);
      end
      if (trial % 20 == 19)
        $display("[%0t] %s: %0d TMR trials, %0d in a transition", $time, test_name, trial + 1,
                 transition_trials);
    end
  endtask

  // Hold errors in a group of arrays, at most one of each RAM source, until every source
  // counts. A scrubbed RAM gets a single error in one word, which the scrubber must find
  // within a pass and write back. Every other array gets an error in every word. A word that
  // a write cleans gets a new error, so that the next read of any held word counts. One
  // process keeps the errors up at every falling edge while the other reads the counters.
  task automatic hold_trial(input int members[$], input bit paired, output int counted);
    logic [11:0] base = paired ? RegUncorrectableBase : RegCorrectedBase;
    logic [11:0] other_base = paired ? RegCorrectedBase : RegUncorrectableBase;
    int ids[$];
    int words[$];
    bit single[$];
    int state[$];
    longint found[$];
    int injected[$];
    int restored[$];
    int counts[RamSources];
    int other_counts[RamSources];
    int tmr_counts[TmrSources];
    bit in_group[RamSources];
    bit holding = 1'b1;
    logic [2:0] status;
    longint start;
    int moved = 0;
    counted = 0;

    // Start holding the errors
    read_safe_status(status);
    check(status[2:1] == '0, $sformatf("SAFE_IRQ_STATUS %b before errors are held", status));
    if (paired) check(irq == 1'b0, "irq_o low before double errors");
    foreach (members[m]) begin
      int array = members[m];
      int depth = upset_depth(upset_arrays[array]);
      bit one = upset_scrubbed[array] && !paired;
      int word = one && depth > 0 ? $urandom_range(depth - 1, 0) : -1;
      int id = upset_hold_start(upset_arrays[array], word, int'(paired), int'($urandom));
      check(depth > 0 && id >= 0, $sformatf("errors held in %s", upset_arrays[array]));
      check(!in_group[upset_ram_sources[array]], $sformatf("one array of source %0d in a group",
                                                           upset_ram_sources[array]));
      in_group[upset_ram_sources[array]] = 1'b1;
      ids.push_back(id);
      words.push_back(word);
      single.push_back(one);
      state.push_back(id >= 0 ? 0 : 2);
      found.push_back(-1);
      injected.push_back(0);
      restored.push_back(0);
    end
    check(!descriptors_done(), $sformatf("%0d arrays get errors under traffic", members.size()));
    start = cycle;

    // State 0 holds errors, 1 waits for the write-back of a scrubbed word, 2 is done
    fork
      while (holding) begin
        @(negedge clk);
        foreach (ids[m]) begin
          if (state[m] == 0) injected[m] += upset_hold_step(ids[m]);
          if (state[m] == 1 && upset_hold_intact(ids[m], words[m]) == 0) begin
            int waited = int'(cycle - found[m]);
            int limit = writeback_limit(members[m]);
            check(waited <= limit, $sformatf(
                  "%s word %0d written back %0d cycles after its error was counted, at most %0d",
                  upset_arrays[members[m]], words[m], waited, limit));
            restored[m] = upset_hold_end(ids[m]);
            state[m] = 2;
          end
          if (state[m] == 1 && cycle - found[m] > longint'(WriteBackLimit)) begin
            check(1'b0, $sformatf("%s word %0d not written back within %0d cycles of its count",
                                  upset_arrays[members[m]], words[m], WriteBackLimit));
            restored[m] = upset_hold_end(ids[m]);
            state[m] = 2;
          end
        end
      end
      begin
        bit waiting = 1'b1;
        while (waiting) begin
          waiting = 1'b0;
          repeat (ram_poll) @(posedge clk);
          foreach (ids[m]) begin
            int count;
            int bound = single[m] ? ScrubPassBound : ram_window;
            if (state[m] != 0) continue;
            read_ram_count(base, upset_ram_sources[members[m]], count);
            if (count > 0) begin
              found[m] = cycle;
              if (single[m]) begin
                state[m] = 1;
              end else begin
                restored[m] = upset_hold_end(ids[m]);
                state[m] = 2;
              end
            end else if (cycle - start > longint'(bound)) begin
              restored[m] = upset_hold_end(ids[m]);
              state[m] = 2;
            end
          end
          foreach (state[m]) if (state[m] != 2) waiting = 1'b1;
        end
        holding = 1'b0;
      end
    join
    upset_hold_clear();
    repeat (ram_poll) @(posedge clk);

    // Only the sources of the group have counted, and only their own kind of error
    read_ram_counts(base, counts);
    read_ram_counts(other_base, other_counts);
    if (!tmr_running) begin
      read_tmr_counts(tmr_counts);
      foreach (tmr_counts[s]) moved += tmr_counts[s];
    end
    read_safe_status(status);
    foreach (counts[r]) if (!in_group[r]) moved += counts[r];
    foreach (other_counts[r]) moved += other_counts[r];
    check(moved == 0, $sformatf("%0d events of sources outside the group or of the other kind",
                                moved));
    foreach (members[m]) begin
      string path = upset_arrays[members[m]];
      int source = upset_ram_sources[members[m]];
      check(counts[source] > 0, $sformatf("%s: source %0d counted no %s error within %0d cycles",
                                          path, source, paired ? "uncorrectable" : "corrected",
                                          single[m] ? ScrubPassBound : ram_window));
      if (counts[source] > 0) counted++;
      $display("[%0t] %s: %s errors in %s (source %0d)%s, %0d put in, counted after %0d cycles (%0d), %0d left unread",
               $time, test_name, paired ? "double" : "single", path, source,
               single[m] ? $sformatf(" word %0d", words[m]) : "", injected[m],
               found[m] < 0 ? -1 : found[m] - start, counts[source], restored[m]);
      if (paired && records_allowed(upset_outcomes[members[m]]))
        memory_error_bound += counts[source];
    end
    if (paired) begin
      logic [31:0] first;
      read_reg(RegFirstError, first);
      read_reg(RegFirstError + 12'h4, first_error_address);
      check(status[2:1] == 2'b10 && irq && first[31] && int'(first[7:0]) ==
            upset_ram_sources[members[0]], $sformatf(
            "SAFE_IRQ_STATUS %b, irq_o %0d, FIRST_ERROR %h after double errors in %s", status,
            irq, first, upset_arrays[members[0]]));
    end else begin
      check(status[2:1] == 2'b01, $sformatf("SAFE_IRQ_STATUS %b after single errors", status));
    end

    // Clear the counts for the next group
    foreach (members[m]) begin
      write_reg(RegCorrectedBase + 12'(4 * upset_ram_sources[members[m]]), '0);
      write_reg(RegUncorrectableBase + 12'(4 * upset_ram_sources[members[m]]), '0);
    end
    write_reg(RegFirstError, '0);
    write_reg(RegSafeIrqStatus, 32'(SafeCorrected | SafeUncorrectable));
  endtask

  // A code table word is written back only in a cycle in which its engine reads no table
  // word, which a running decode never leaves, so it is allowed the longest decode
  function automatic int writeback_limit(input int array);
    return upset_outcomes[array] == OutcomeTable ? WriteBackLimit : WriteBackCycles;
  endfunction

  // Single errors in the arrays of this run's shard. Each array holds an error in one random
  // word, put in again whenever a write cleans it, so that the traffic keeps its pace. Every
  // RAM source takes its arrays one at a time, so that an array that waits for rare traffic
  // holds back only its own source. The arrays of a source go from the last listed to the
  // first, which puts plane 1 of a codeword buffer, written by soft reads only, first.
  // Codeword buffer b is bound only while b others are held, and its plane 1 is written only
  // by soft reads, so an error in a buffer is held past the window until a load of the buffer
  // that reads the plane, commanded after the error was put in, has ended, or until
  // +upset_plane_window cycles have passed. A BCH decoder takes the second slot of its sector
  // buffer only while the first is busy, so an error in a sector buffer is held past the
  // window until a read of the array meets it, or until +upset_read_window cycles have passed.
  task automatic single_trials(input int shards, input int run_seed);
    // Keep the state of each source in dynamic arrays. Verilator unrolls a loop over a
    // fixed array of 59, and the unrolled polls exhaust its memory.
    int queue[][$] = new[RamSources];
    int current[] = new[RamSources];
    int ids[] = new[RamSources];
    int words[] = new[RamSources];
    bit scrubbed_ram[] = new[RamSources];
    int state[] = new[RamSources];
    longint since[] = new[RamSources];
    longint found[] = new[RamSources];
    int injected[] = new[RamSources];
    int restored[] = new[RamSources];
    int rank_skip[] = new[RamSources];
    int plane_buffer[] = new[RamSources];
    int plane[] = new[RamSources];
    int loads_before[] = new[RamSources];
    longint held_for[] = new[RamSources];
    int counts[RamSources];
    int other_counts[RamSources];
    int tmr_counts[TmrSources];
    logic [2:0] status;
    bit holding = 1'b1;
    int moved = 0;

    // Queue the arrays of the shard by source. The shards alternate within each source and
    // start on alternate sources, so that the slow planes are shared out too.
    foreach (upset_arrays[a]) begin
      int source = upset_ram_sources[a];
      if ((queue[source].size() + rank_skip[source] + source) % shards == run_seed % shards)
        queue[source].push_front(a);
      else rank_skip[source]++;
    end
    read_safe_status(status);
    check(status[2:1] == '0, $sformatf("SAFE_IRQ_STATUS %b before single errors", status));
    foreach (queue[r]) begin
      state[r] = SingleIdle;
      current[r] = -1;
      if (queue[r].size() > 0)
        start_single(queue[r].pop_front(), current[r], ids[r], words[r], scrubbed_ram[r],
                     state[r], since[r], found[r], injected[r], plane_buffer[r], plane[r],
                     loads_before[r]);
    end

    // One process keeps the errors up at every falling edge, the other reads the counters
    fork
      while (holding) begin
        @(negedge clk);
        foreach (state[r]) begin
          if (state[r] == SingleHeld) injected[r] += upset_hold_step(ids[r]);
          if (state[r] == SingleWriteBack && upset_hold_intact(ids[r], words[r]) == 0) begin
            int waited = int'(cycle - found[r]);
            int limit = writeback_limit(current[r]);
            check(waited <= limit, $sformatf(
                  "%s word %0d written back %0d cycles after its error was counted, at most %0d",
                  upset_arrays[current[r]], words[r], waited, limit));
            restored[r] = upset_hold_end(ids[r]);
            state[r] = SingleSettle;
            since[r] = cycle;
          end
          if (state[r] == SingleWriteBack && cycle - found[r] > longint'(WriteBackLimit)) begin
            check(1'b0, $sformatf("%s word %0d not written back within %0d cycles of its count",
                                  upset_arrays[current[r]], words[r], WriteBackLimit));
            restored[r] = upset_hold_end(ids[r]);
            state[r] = SingleSettle;
            since[r] = cycle;
          end
        end
      end
      begin
        bit waiting = 1'b1;
        while (waiting) begin
          waiting = 1'b0;
          repeat (ram_poll) @(posedge clk);
          foreach (state[r]) begin
            int count;
            int bound = scrubbed_ram[r] ? ScrubPassBound : ram_window;

            // Wait for the count of a held error
            if (state[r] == SingleHeld) begin
              read_ram_count(RegCorrectedBase, r, count);
              if (count > 0) begin
                found[r] = cycle;
                check(!descriptors_done(), $sformatf("%s counted under traffic",
                                                     upset_arrays[current[r]]));
                if (scrubbed_ram[r]) begin
                  state[r] = SingleWriteBack;
                end else begin
                  restored[r] = upset_hold_end(ids[r]);
                  state[r] = SingleSettle;
                  since[r] = cycle;
                end
              end else if (cycle - since[r] > longint'(bound) && !waits_for_load(
                           plane_buffer[r], plane[r], loads_before[r], cycle - since[r])
                           && !waits_for_read(current[r], ids[r], cycle - since[r])) begin
                held_for[r] = cycle - since[r];
                restored[r] = upset_hold_end(ids[r]);
                state[r] = SingleSettle;
                since[r] = cycle;
              end
            end

            // Judge the array once reads in flight have passed, then take the next one
            if (state[r] == SingleSettle && cycle - since[r] >= longint'(SingleSettleCycles)) begin
              read_ram_count(RegCorrectedBase, r, count);
              check_known(count > 0, single_issue(current[r]), $sformatf(
                          "%s: source %0d counted no corrected error within %0d cycles%s%s",
                          upset_arrays[current[r]], r, held_for[r] > 0 ? held_for[r] : bound,
                          loads_text(plane_buffer[r], plane[r], loads_before[r]),
                          reads_text(current[r], ids[r])));
              if (count > 0) arrays_counted++;
              $display("[%0t] %s: single error in %s word %0d (source %0d), %0d put in, %s%s%s",
                       $time, test_name, upset_arrays[current[r]], words[r], r, injected[r],
                       $sformatf("counted after %0d cycles (%0d), %0d removed afterwards",
                                 found[r] < 0 ? -1 : found[r] - held_since[r], count,
                                 restored[r]), loads_text(plane_buffer[r], plane[r],
                                                          loads_before[r]),
                       reads_text(current[r], ids[r]));
              write_reg(RegCorrectedBase + 12'(4 * r), '0);
              state[r] = SingleIdle;
              restored[r] = 0;
              held_for[r] = 0;
              if (queue[r].size() > 0)
                start_single(queue[r].pop_front(), current[r], ids[r], words[r], scrubbed_ram[r],
                             state[r], since[r], found[r], injected[r], plane_buffer[r],
                             plane[r], loads_before[r]);
            end
            if (state[r] != SingleIdle) waiting = 1'b1;
          end
        end
        holding = 1'b0;
      end
    join
    upset_hold_clear();
    repeat (ram_poll) @(posedge clk);

    // Every count was cleared after its array, so any count now came from no held error
    read_ram_counts(RegCorrectedBase, counts);
    read_ram_counts(RegUncorrectableBase, other_counts);
    if (!tmr_running) begin
      read_tmr_counts(tmr_counts);
      foreach (tmr_counts[s]) moved += tmr_counts[s];
    end
    foreach (counts[r]) moved += counts[r] + other_counts[r];
    check(moved == 0, $sformatf("%0d events after every array was judged, or of the other kind",
                                moved));
    read_safe_status(status);
    check(status[2:1] == 2'b01, $sformatf("SAFE_IRQ_STATUS %b after single errors", status));
    write_reg(RegFirstError, '0);
    write_reg(RegSafeIrqStatus, 32'(SafeCorrected | SafeUncorrectable));
  endtask

  // Codeword buffer and plane of an array, or -1
  function automatic int buffer_of(input int array, output int plane);
    for (int buffer = 0; buffer < NumBuffers; buffer++)
      for (plane = 0; plane < 2; plane++)
        if (contains(upset_arrays[array], $sformatf(".g_buffer[%0d].g_plane[%0d].", buffer,
                                                    plane)))
          return buffer;
    plane = -1;
    return -1;
  endfunction

  // Loads of a buffer that read a plane, soft ones only for plane 1, commanded so far
  function automatic int loads_commanded(input int buffer, input int plane);
    return plane == 1 ? u_top.u_invariant_checker.soft_loads_commanded[buffer]
        : u_top.u_invariant_checker.loads_commanded[buffer];
  endfunction

  // Of those, the ones ended after a count taken at the start of a trial. Loads of one buffer
  // end in command order, so these were commanded after the count.
  function automatic int loads_since(input int buffer, input int plane, input int commanded);
    return (plane == 1 ? u_top.u_invariant_checker.soft_loads_ended[buffer]
        : u_top.u_invariant_checker.loads_ended[buffer]) - commanded;
  endfunction

  // Whether an error in a codeword buffer stays held after its window
  function automatic bit waits_for_load(input int buffer, input int plane, input int commanded,
                                        input longint held);
    return buffer >= 0 && loads_since(buffer, plane, commanded) <= 0
        && held <= longint'(plane_window);
  endfunction

  // Whether an array is the sector buffer of a BCH decoder
  function automatic bit sector_buffer(input int array);
    return contains(upset_arrays[array], ".u_bch.u_buffer.");
  endfunction

  // Whether an error in a sector buffer stays held after its window
  function automatic bit waits_for_read(input int array, input int id, input longint held);
    return sector_buffer(array) && upset_hold_reads(id) == 0 && held <= longint'(read_window);
  endfunction

  function automatic string reads_text(input int array, input int id);
    if (!sector_buffer(array)) return "";
    return $sformatf(", %0d reads met the error", upset_hold_reads(id));
  endfunction

  function automatic string loads_text(input int buffer, input int plane, input int commanded);
    int ended;
    string kind = "";
    if (buffer < 0) return "";
    ended = loads_since(buffer, plane, commanded);
    if (plane == 1) kind = "soft ";
    return $sformatf(", %0d %sloads of buffer %0d commanded and %0d ended since it was put in",
                     loads_commanded(buffer, plane) - commanded, kind, buffer,
                     ended < 0 ? 0 : ended);
  endfunction

  // Start holding a single error in the next array of a source
  task automatic start_single(input int next, output int array, output int id, output int word,
                              output bit one, output int state, output longint since,
                              output longint found, output int injected, output int buffer,
                              output int plane, output int loads_before);
    int depth = upset_depth(upset_arrays[next]);
    array = next;
    one = upset_scrubbed[array];
    word = depth > 0 ? $urandom_range(depth - 1, 0) : 0;
    id = upset_hold_start(upset_arrays[array], word, 0, int'($urandom));
    check(depth > 0 && id >= 0, $sformatf("errors held in %s", upset_arrays[array]));

    // A decode rewrites its words with unchanged values, so only a scrubbed word keeps a
    // value that looks corrected
    if (!one && id >= 0) void'(upset_hold_every_write(id));

    // Watch the reads of a sector buffer, whose second slot only a busy decoder takes
    if (id >= 0 && sector_buffer(array))
      check(upset_hold_watch_reads(id) == 0, $sformatf("reads of %s watched", upset_arrays[array]));
    check(!descriptors_done(), $sformatf("%s gets errors under traffic", upset_arrays[array]));
    state = id >= 0 ? SingleHeld : SingleSettle;
    since = cycle;
    held_since[upset_ram_sources[array]] = cycle;
    found = -1;
    injected = 0;
    arrays_tried++;

    // Take the loads commanded so far, so that only a later one counts as a read
    buffer = buffer_of(array, plane);
    loads_before = buffer >= 0 ? loads_commanded(buffer, plane) : 0;
  endtask

  task automatic ram_trials(input int shards, input int run_seed, input bit singles,
                            input bit doubles);
    write_reg(RegScrubPeriod, 32'(UpsetScrubPeriod));
    if (singles) begin
      $display("[%0t] %s: codeword buffer errors held up to %0d cycles for a load of their plane",
               $time, test_name, plane_window);
      $display("[%0t] %s: sector buffer errors held up to %0d cycles for a read", $time,
               test_name, read_window);
      single_trials(shards, run_seed);
      $display("[%0t] %s: single errors counted in %0d of %0d arrays", $time, test_name,
               arrays_counted, arrays_tried);
    end
    if (doubles) double_trials(shards, run_seed);
  endtask

  // Report the loads of every buffer over the run
  function automatic void show_buffer_loads();
    string every = "";
    string soft_text = "";
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      every = {every, $sformatf(" %0d", u_top.u_invariant_checker.loads_ended[buffer])};
      soft_text = {soft_text, $sformatf(" %0d", u_top.u_invariant_checker.soft_loads_ended[buffer])};
    end
    $display("[%0t] %s: loads by buffer 0 to %0d:%s", $time, test_name, NumBuffers - 1, every);
    $display("[%0t] %s: soft loads by buffer 0 to %0d:%s", $time, test_name, NumBuffers - 1,
             soft_text);
  endfunction

  // Publish nothing more, so that the run ends once the published descriptors complete
  task automatic end_traffic();
    int left = 0;
    check(!descriptors_done(), "traffic runs until the last trial ends");
    for (int p = 0; p < NumPartitions; p++) begin
      left += order[p].size() - posted[p];
      while (order[p].size() > posted[p]) void'(order[p].pop_back());
    end
    $display("[%0t] %s: trials done, %0d descriptors left unpublished", $time, test_name, left);
  endtask

  // Known issue of a single-bit trial, by array
  function automatic string single_issue(input int array);
    string path = upset_arrays[array];

    // Codeword buffers 8 to 15, which the upset traffic binds only while the pool is nearly full
    for (int buffer = 8; buffer < 16; buffer++)
      if (contains(path, $sformatf(".g_buffer[%0d].", buffer))) return "upper_buffers";

    if (contains(path, ".g_plane[1].")) return "buffer_plane1";
    return "";
  endfunction

  // Whether the comma-separated list of +upset_kinds names a kind
  function automatic bit names_kind(input string kinds, input string kind);
    return contains({",", kinds, ","}, {",", kind, ","});
  endfunction

  // Full traffic with the register and RAM trials beside it
  task automatic run_upset(input int reset_register, output bit finished);
    int trials = 100;
    int shards = 1;
    int run_seed = 0;
    string kinds = "all";
    bit registers;
    bit singles;
    bit doubles;
    logic [31:0] value;
    if (!$value$plusargs("upset_trials=%d", trials)) trials = 100;
    if (!$value$plusargs("upset_kinds=%s", kinds)) kinds = "all";
    if (!$value$plusargs("upset_shards=%d", shards)) shards = 1;
    if (!$value$plusargs("upset_poll=%d", ram_poll)) ram_poll = 8;
    if (!$value$plusargs("upset_window=%d", ram_window)) ram_window = 100_000;
    if (!$value$plusargs("upset_plane_window=%d", plane_window)) plane_window = 400_000;
    if (!$value$plusargs("upset_read_window=%d", read_window)) read_window = 400_000;
    void'($sscanf(test_name, "upset%d", run_seed));
    registers = kinds == "all" || names_kind(kinds, "registers");
    singles = kinds == "all" || kinds == "arrays" || names_kind(kinds, "singles");
    doubles = kinds == "all" || kinds == "arrays" || names_kind(kinds, "doubles");
    check(registers || singles || doubles, $sformatf(
          "upset_kinds=%s names registers, singles, doubles, arrays or all", kinds));
    $display("[%0t] %s: %s trials", $time, test_name, kinds);

    // Check the source count and the flip made right after reset
    read_reg(RegSources, value);
    check(value[7:0] == 8'(TmrSources) && value[15:8] == 8'(RamSources), $sformatf(
          "SOURCES %h, expected %0d TMR and %0d RAM sources", value, TmrSources, RamSources));
    check_tmr_counts(reset_register, "flip after reset");
    write_reg(RegSafeIrqEnable, 32'(SafeUncorrectable));
    write_reg(RegIrqEnable, 32'(1 << IrqTableFault) | 32'(8'hFF << IrqPartitionError));
    write_reg(RegControl, ControlScrub);
    if (!singles) foreach (post_limit[p]) post_limit[p] = 0;

    // Run the trials beside the traffic, and end the traffic with them
    fork
      collect("upset", longint'(slack_cycles), descriptors.size(), finished);
      begin
        fork
          if (registers) begin
            tmr_running = 1'b1;
            tmr_trials(trials);
            tmr_running = 1'b0;
            $display("[%0t] %s: %0d TMR trials, copies a, b and c flipped %0d, %0d and %0d times, %0d in a transition (%0d%%)",
                     $time, test_name, upset_trials_done, copy_trials[0], copy_trials[1],
                     copy_trials[2], transition_trials, transition_trials * 100 / trials);
            check(transition_trials * 100 >= trials * UpsetTransitionPercent, $sformatf(
                  "%0d of %0d flips met a transition, at least %0d%% wanted", transition_trials,
                  trials, UpsetTransitionPercent));
            foreach (copy_trials[c])
              check(copy_trials[c] > 0, $sformatf("%s flipped at least once", copy_names[c]));
          end
          if (singles || doubles) ram_trials(shards, run_seed, singles, doubles);
        join
        end_traffic();
      end
    join
    if (singles || doubles) begin
      $display("[%0t] %s: single errors counted in %0d of %0d arrays, double errors counted in %0d of %0d kinds",
               $time, test_name, arrays_counted, arrays_tried, kinds_counted, kinds_tried);
      check(memory_error_records <= memory_error_bound, $sformatf(
            "%0d records with status memory error for %0d uncorrectable errors in kinds that allow them",
            memory_error_records, memory_error_bound));
    end
    $display("[%0t] %s: %0d records with a memory error", $time, test_name,
             memory_error_records);
    show_buffer_loads();
  endtask
