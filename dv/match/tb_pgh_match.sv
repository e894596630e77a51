// Matcher slot-level testbench

// Stimulus is driven with blocking assignments on the falling clock edge.
/* verilator lint_off BLKSEQ */
module tb_pgh_match;
  import pgh_pkg::*;

  parameter int unsigned Partitions = NumPartitions;
  localparam int unsigned Channels = NumChannels;
  localparam int unsigned Engines = NumEngines;
  localparam int unsigned Period = DecisionPeriod;
  localparam int FirstSample = 10;
  localparam int ResetSlot = 300;
  localparam int ResetPhase = 5;
  localparam int ResetCycles = 3;
  localparam int DrainCycles = 24;
  localparam int ReportInterval = 1000;

  typedef struct {
    int buffer;
    int channel;
    int partition;
    int context_id;
    int step;
  } ready_line_t;

  typedef struct {
    int engine;
    int partition;
    int limit;
    int cycles;
  } usage_line_t;

  typedef struct {
    int slot;
    int channel;
    int engine;
    int buffer;
    int partition;
    int context_id;
    int step;
    int limit;
  } expect_line_t;

  typedef struct {
    int index;
    int engine_free;
    int in_flight;
    ready_line_t readies[$];
    usage_line_t usages[$];
    int rank[Partitions];
  } slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  partition_config_t [Partitions-1:0] settings;
  logic ready_valid;
  logic ready_ready;
  read_verdict_t verdict;
  logic [Partitions-1:0] in_flight;
  logic [Engines-1:0] engine_free;
  logic [Engines-1:0] engine_load_start;
  logic [Engines-1:0] usage_valid;
  engine_usage_t [Engines-1:0] usage;
  logic [Engines-1:0] busy;
  partition_t [Engines-1:0] busy_partition;
  logic load_valid;
  logic load_ready;
  load_command_t load;
  logic [Partitions-1:0][31:0] engine_cycles;
  logic signed [Partitions-1:0][DeficitWidth:0] rank;
  logic decision;
  logic tmr_mismatch;

  int passed;
  int failed;
  int cycle;
  int cycle_limit;
  int decisions;
  int commands_seen;
  expect_line_t expected[$];
  int buffer_channel[NumBuffers][$];
  int start_countdown[Engines];
  longint unsigned reference_cycles[Partitions];
  partition_config_t [Partitions-1:0] pending_settings;
  bit settings_pending;
  int slot_file;

  pgh_match #(
      .Channels  (Channels),
      .Engines   (Engines),
      .Partitions(Partitions)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .config_i(settings),
      .ready_valid_i(ready_valid),
      .ready_ready_o(ready_ready),
      .ready_i(verdict),
      .in_flight_i(in_flight),
      .engine_free_i(engine_free),
      .engine_load_start_i(engine_load_start),
      .usage_valid_i(usage_valid),
      .usage_i(usage),
      .busy_i(busy),
      .busy_partition_i(busy_partition),
      .load_valid_o(load_valid),
      .load_ready_i(load_ready),
      .load_o(load),
      .engine_cycles_o(engine_cycles),
      .rank_o(rank),
      .decision_o(decision),
      .tmr_mismatch_o(tmr_mismatch)
  );

  always #5 clk = ~clk;

  function automatic void fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, message);
  endfunction

  // Count cycles from reset and stop a hung run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= -1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  int total_cycles;
  initial total_cycles = 0;
  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (cycle_limit > 0 && total_cycles > cycle_limit) begin
      $display("FAIL: watchdog expired after %0d cycles", total_cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Count busy engine cycles per partition
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Partitions; p++) reference_cycles[p] = 0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        if (busy[e]) reference_cycles[busy_partition[e]]++;
      end
    end
  end

  // Drive backpressure, busy engines and load starts; check every load command
  always @(negedge clk) begin
    logic ready_next;

    ready_next = load_ready ? 1'($urandom_range(1, 0)) : 1'b1;
    if (!rst_n) ready_next = 1'($urandom_range(1, 0));

    engine_load_start = '0;
    for (int e = 0; e < Engines; e++) begin
      if (start_countdown[e] > 0) begin
        start_countdown[e]--;
        if (start_countdown[e] == 0) engine_load_start[e] = 1'b1;
      end
    end

    if (!rst_n) begin
      if (load_valid) fail("load_valid_o high in reset");
      if (ready_ready) fail("ready_ready_o high in reset");
      if (decision) fail("decision_o high in reset");
    end else begin
      if (decision && !(cycle >= FirstSample + Period - 1 &&
                        (cycle - FirstSample - Period + 1) % Period == 0)) begin
        fail("decision_o out of its slot");
      end
      if (load_valid && ready_next) check_command();
    end

    load_ready = ready_next;
    for (int e = 0; e < Engines; e++) begin
      busy[e] = ($urandom_range(3, 0) != 0);
      busy_partition[e] = partition_t'($urandom_range(Partitions - 1, 0));
    end
  end

  task automatic check_command();
    expect_line_t want;
    string got_text;
    int channel;

    commands_seen++;
    channel = (buffer_channel[load.buffer].size() > 0) ? buffer_channel[load.buffer].pop_front() : -1;
    got_text = $sformatf(
        "engine %0d buffer %0d partition %0d context %0d step %0d limit %0d raw %0d",
        load.engine,
        load.buffer,
        load.job.partition,
        load.job.context_id,
        load.job.step,
        load.job.iteration_limit,
        load.job.raw
    );
    if (expected.size() == 0) begin
      fail({"unexpected load command: ", got_text});
      return;
    end
    want = expected.pop_front();
    if (want.slot > decisions - 1) begin
      fail($sformatf("load command before slot %0d committed: %s", want.slot, got_text));
    end else if (int'(load.engine) != want.engine || int'(load.buffer) != want.buffer ||
                 int'(load.job.partition) != want.partition ||
                 int'(load.job.context_id) != want.context_id ||
                 int'(load.job.step) != want.step ||
                 int'(load.job.iteration_limit) != want.limit ||
                 load.job.raw != (want.step == int'(StepRaw)) ||
                 channel != want.channel) begin
      fail($sformatf(
           "slot %0d: got %s from channel %0d, expected channel %0d engine %0d buffer %0d partition %0d context %0d step %0d limit %0d",
           want.slot,
           got_text,
           channel,
           want.channel,
           want.engine,
           want.buffer,
           want.partition,
           want.context_id,
           want.step,
           want.limit
           ));
    end else begin
      passed++;
    end
    start_countdown[load.engine] = int'($urandom_range(3, 2));
  endtask

  // Invert every bit of one copy of a voted register
  localparam int NumVoted = 9;
  localparam string VotedNames[NumVoted] = '{
      "table",
      "older",
      "deficit",
      "booking",
      "booked",
      "usage cost",
      "control",
      "decision",
      "core state"
  };

  bit flipping;
  bit flipped;
  int flips;
  int flip_cycles[NumVoted];

  task automatic flip_copy(input int register_index, input int copy);
    case (3 * register_index + copy)
      0: dut.u_table.u_copy_a.copy_q = ~dut.u_table.u_copy_a.copy_q;
      1: dut.u_table.u_copy_b.copy_q = ~dut.u_table.u_copy_b.copy_q;
      2: dut.u_table.u_copy_c.copy_q = ~dut.u_table.u_copy_c.copy_q;
      3: dut.u_older.u_copy_a.copy_q = ~dut.u_older.u_copy_a.copy_q;
      4: dut.u_older.u_copy_b.copy_q = ~dut.u_older.u_copy_b.copy_q;
      5: dut.u_older.u_copy_c.copy_q = ~dut.u_older.u_copy_c.copy_q;
      6: dut.u_deficit.u_copy_a.copy_q = ~dut.u_deficit.u_copy_a.copy_q;
      7: dut.u_deficit.u_copy_b.copy_q = ~dut.u_deficit.u_copy_b.copy_q;
      8: dut.u_deficit.u_copy_c.copy_q = ~dut.u_deficit.u_copy_c.copy_q;
      9: dut.u_booking.u_copy_a.copy_q = ~dut.u_booking.u_copy_a.copy_q;
      10: dut.u_booking.u_copy_b.copy_q = ~dut.u_booking.u_copy_b.copy_q;
      11: dut.u_booking.u_copy_c.copy_q = ~dut.u_booking.u_copy_c.copy_q;
      12: dut.u_booked.u_copy_a.copy_q = ~dut.u_booked.u_copy_a.copy_q;
      13: dut.u_booked.u_copy_b.copy_q = ~dut.u_booked.u_copy_b.copy_q;
      14: dut.u_booked.u_copy_c.copy_q = ~dut.u_booked.u_copy_c.copy_q;
      15: dut.u_usage_cost.u_copy_a.copy_q = ~dut.u_usage_cost.u_copy_a.copy_q;
      16: dut.u_usage_cost.u_copy_b.copy_q = ~dut.u_usage_cost.u_copy_b.copy_q;
      17: dut.u_usage_cost.u_copy_c.copy_q = ~dut.u_usage_cost.u_copy_c.copy_q;
      18: dut.u_control.u_copy_a.copy_q = ~dut.u_control.u_copy_a.copy_q;
      19: dut.u_control.u_copy_b.copy_q = ~dut.u_control.u_copy_b.copy_q;
      20: dut.u_control.u_copy_c.copy_q = ~dut.u_control.u_copy_c.copy_q;
      21: dut.u_decision.u_copy_a.copy_q = ~dut.u_decision.u_copy_a.copy_q;
      22: dut.u_decision.u_copy_b.copy_q = ~dut.u_decision.u_copy_b.copy_q;
      23: dut.u_decision.u_copy_c.copy_q = ~dut.u_decision.u_copy_c.copy_q;
      24: dut.u_core.u_state.u_copy_a.copy_q = ~dut.u_core.u_state.u_copy_a.copy_q;
      25: dut.u_core.u_state.u_copy_b.copy_q = ~dut.u_core.u_state.u_copy_b.copy_q;
      26: dut.u_core.u_state.u_copy_c.copy_q = ~dut.u_core.u_state.u_copy_c.copy_q;
      default: $fatal(1, "no voted register %0d copy %0d", register_index, copy);
    endcase
  endtask

  // Invert one copy at every falling edge while flipping is set, in turn over the registers
  // and their copies
  always @(negedge clk) begin
    if (flipping && rst_n) begin
      flip_copy(flips % NumVoted, (flips / NumVoted) % 3);
      flips++;
      flipped = 1'b1;
    end
  end

  // Count decisions, and expect a TMR mismatch in exactly the cycles with an inverted copy
  always @(posedge clk) begin
    if (rst_n && decision) decisions <= decisions + 1;
    if (rst_n && tmr_mismatch && !flipped) fail("TMR mismatch without an injected upset");
    if (rst_n && flipped) begin
      int register_index;
      register_index = (flips - 1) % NumVoted;
      flip_cycles[register_index]++;
      if (!tmr_mismatch) fail({"inverted copy not counted: ", VotedNames[register_index]});
    end
    flipped = 1'b0;
  end

  // Read one slot, applying any settings lines before it
  function automatic bit read_slot(ref slot_t slot);
    string line;
    string kind;
    int fields;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int r[NumPartitions];
    string padded;
    bit in_slot;

    slot.readies.delete();
    slot.usages.delete();
    in_slot = 1'b0;
    while ($fgets(
        line, slot_file
    ) != 0) begin
      fields = $sscanf(line, "%s", kind);
      if (fields != 1 || kind.substr(0, 0) == "#") continue;
      if (kind == "config") begin
        fields = $sscanf(line, "config %d %h %d %d %d", a, b, c, d, e);
        if (fields != 5 || a < 0 || a >= Partitions) begin
          fail({"bad config line: ", line});
          continue;
        end
        pending_settings[a].enable = 1'b1;
        pending_settings[a].engine_mask = engine_mask_t'(b);
        pending_settings[a].weight = 4'(c);
        pending_settings[a].hard_limit = iteration_t'(d);
        pending_settings[a].soft_limit = iteration_t'(e);
        settings_pending = 1'b1;
      end else if (kind == "slot") begin
        fields = $sscanf(line, "slot %d %h %h", a, b, c);
        if (fields != 3) fail({"bad slot line: ", line});
        slot.index = a;
        slot.engine_free = b;
        slot.in_flight = c;
        in_slot = 1'b1;
      end else if (kind == "ready" && in_slot) begin
        fields = $sscanf(line, "ready %d %d %d %d %d", a, b, c, d, e);
        if (fields != 5) fail({"bad ready line: ", line});
        slot.readies.push_back('{buffer: a, channel: b, partition: c, context_id: d, step: e});
      end else if (kind == "usage" && in_slot) begin
        fields = $sscanf(line, "usage %d %d %d %d", a, b, c, d);
        if (fields != 4) fail({"bad usage line: ", line});
        slot.usages.push_back('{engine: a, partition: b, limit: c, cycles: d});
      end else if (kind == "expect" && in_slot) begin
        fields = $sscanf(line, "expect %d %d %d %d %d %d %d", a, b, c, d, e, f, g);
        if (fields != 7) fail({"bad expect line: ", line});
        expected.push_back('{slot: slot.index, channel: a, engine: b, buffer: c, partition: d,
                           context_id: e, step: f, limit: g});
      end else if (kind == "rank" && in_slot) begin
        // Append a word that stops the scan, because Verilator's $sscanf returns -1 when a line
        // with fewer ranks than the format ends
        padded = {line, " end"};
        fields = $sscanf(padded, "rank %d %d %d %d %d %d %d %d", r[0], r[1], r[2], r[3], r[4], r[5],
                         r[6], r[7]);
        if (fields != Partitions) fail({"bad rank line: ", line});
        for (int p = 0; p < Partitions; p++) slot.rank[p] = r[p];
      end else if (kind == "end" && in_slot) begin
        return 1'b1;
      end else begin
        fail({"unparsed line: ", line});
      end
    end
    if (in_slot) fail("slot without end line");
    return 1'b0;
  endfunction

  // Wait for the falling edge inside a given cycle
  task automatic wait_cycle(input int target);
    if (cycle > target) fail($sformatf("testbench late for cycle %0d", target));
    do @(negedge clk); while (cycle < target);
  endtask

  // Hand one slot's verdicts to the matcher before the deadline
  task automatic deliver_readies(ref slot_t slot, input int deadline);
    foreach (slot.readies[n]) begin
      if (n > 0 && $urandom_range(3, 0) == 0) begin
        verdict = '{
            verdict: VerdictRelease,
            buffer: buffer_t'($urandom),
            channel: '0,
            partition: '0,
            context_id: '0,
            step: '0
        };
        ready_valid = 1'b1;
        wait_ready(slot.index, deadline);
      end
      verdict = '{
          verdict: VerdictDecode,
          buffer: buffer_t'(slot.readies[n].buffer),
          channel: channel_t'(slot.readies[n].channel),
          partition: partition_t'(slot.readies[n].partition),
          context_id: context_t'(slot.readies[n].context_id),
          step: step_t'(slot.readies[n].step)
      };
      buffer_channel[slot.readies[n].buffer].push_back(slot.readies[n].channel);
      ready_valid = 1'b1;
      wait_ready(slot.index, deadline);
    end
    ready_valid = 1'b0;
  endtask

  task automatic wait_ready(input int index, input int deadline);
    while (!ready_ready) begin
      if (cycle >= deadline) begin
        fail($sformatf("slot %0d: verdict not taken in time", index));
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Present one slot's usage reports for one cycle
  task automatic drive_usages(ref slot_t slot);
    logic [Engines-1:0] used;
    used = '0;
    foreach (slot.usages[n]) begin
      int port;
      port = slot.usages[n].engine;
      if (port < 0 || port >= Engines || used[port]) begin
        port = -1;
        for (int e = Engines - 1; e >= 0; e--) if (!used[e]) port = e;
      end
      if (port < 0) begin
        fail($sformatf("slot %0d: more usage lines than engines", slot.index));
        continue;
      end
      used[port] = 1'b1;
      usage_valid[port] = 1'b1;
      usage[port] = '{
          partition: partition_t'(slot.usages[n].partition),
          iteration_limit: iteration_t'(slot.usages[n].limit),
          cycles: CycleCountWidth'(slot.usages[n].cycles),
          patrol: 1'b0
      };
    end
  endtask

  task automatic check_rank(input slot_t slot);
    int got[Partitions];
    bit same;
    string text;

    same = 1'b1;
    text = "";
    for (int p = 0; p < Partitions; p++) begin
      got[p] = int'($signed(rank[p]));
      if (got[p] != slot.rank[p]) same = 1'b0;
      text = {text, $sformatf(" %0d/%0d", got[p], slot.rank[p])};
    end
    if (same) begin
      passed++;
    end else begin
      fail($sformatf("slot %0d: rank got/expected%s", slot.index, text));
    end
  endtask

  // Assert reset just after the falling edge so that the edge monitor sees a settled state
  task automatic apply_reset();
    @(negedge clk);
    #1 rst_n = 1'b0;
    ready_valid = 1'b0;
    usage_valid = '0;
    expected.delete();
    for (int e = 0; e < Engines; e++) start_countdown[e] = 0;
    for (int b = 0; b < NumBuffers; b++) buffer_channel[b].delete();
    repeat (ResetCycles) @(negedge clk);
    decisions = 0;
    commands_seen = 0;
    rst_n = 1'b1;
  endtask

  // Run the slots of one file from reset; stop early for a reset in mid-slot
  task automatic run_file(input string path, input int stop_slot, output bit stopped);
    slot_t current;
    slot_t previous;
    int k;
    int sample;
    bit more;

    stopped   = 1'b0;
    slot_file = $fopen(path, "r");
    if (slot_file == 0) begin
      fail({"cannot open ", path});
      return;
    end
    $display("running %s%s", path, (stop_slot > 0) ? $sformatf(" up to slot %0d", stop_slot) : "");

    apply_reset();
    more = read_slot(current);
    if (!more) fail({"no slots in ", path});
    settings = pending_settings;
    settings_pending = 1'b0;

    k = 0;
    while (more) begin
      sample = FirstSample + k * Period;
      if (current.index != k) fail($sformatf("slot %0d found where %0d was due", current.index, k));

      // Deliver verdicts, then usage and free engines in the lead cycle
      deliver_readies(current, sample - 2);
      wait_cycle(sample - 1);
      if (k >= 1 && !decision)
        fail($sformatf("slot %0d: no decision_o in its commit cycle", k - 1));
      if (k >= 2 && expected.size() > 0 && expected[0].slot <= k - 2) begin
        fail($sformatf("slot %0d: load command missing", expected[0].slot));
        while (expected.size() > 0 && expected[0].slot <= k - 2) void'(expected.pop_front());
      end
      drive_usages(current);
      engine_free = Engines'(current.engine_free);
      in_flight   = Partitions'(current.in_flight);

      // Check the previous slot's ranks in the sample cycle
      wait_cycle(sample);
      usage_valid = '0;
      if (settings_pending) begin
        settings = pending_settings;
        settings_pending = 1'b0;
      end
      if (k >= 1) check_rank(previous);
      if (k % ReportInterval == 0 && k > 0) begin
        $display("slot %0d, %0d commands, %0d passed, %0d failed", k, commands_seen, passed,
                 failed);
      end

      previous = current;
      if (k + 1 == stop_slot) begin
        wait_cycle(sample + ResetPhase);
        $display("reset in phase %0d of slot %0d", ResetPhase, k);
        stopped = 1'b1;
        $fclose(slot_file);
        return;
      end
      more = read_slot(current);
      k++;
    end

    // Check the last slot and keep the matcher from granting past the file
    sample = FirstSample + k * Period;
    wait_cycle(sample - 1);
    if (!decision) fail($sformatf("slot %0d: no decision_o in its commit cycle", k - 1));
    engine_free = '0;
    in_flight   = '0;
    wait_cycle(sample);
    check_rank(previous);
    wait_cycle(sample + DrainCycles);
    if (expected.size() > 0) fail($sformatf("%0d load commands missing", expected.size()));
    $display("%s: %0d slots, %0d commands", path, k, commands_seen);
    $fclose(slot_file);
  endtask

  initial begin
    string slots_path;
    string asymmetric_path;
    string rules_path;
    bit stopped;

    passed = 0;
    failed = 0;
    decisions = 0;
    commands_seen = 0;
    cycle_limit = 0;
    settings = '0;
    pending_settings = '0;
    settings_pending = 1'b0;
    flipping = 1'b0;
    flipped = 1'b0;
    flips = 0;
    flip_cycles = '{default: 0};
    ready_valid = 1'b0;
    verdict = '0;
    in_flight = '0;
    engine_free = '0;
    usage_valid = '0;
    usage = '0;
    load_ready = 1'b0;
    engine_load_start = '0;
    busy = '0;
    busy_partition = '0;
    for (int e = 0; e < Engines; e++) start_countdown[e] = 0;
    void'($urandom(32'd20240611));

    if (!$value$plusargs("slots=%s", slots_path)) $fatal(1, "missing +slots=<file>");
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 4_000_000;

    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);

    // Run part of the file, reset in mid-slot, then run it whole from reset
    run_file(slots_path, ResetSlot, stopped);
    if (!stopped) fail("slot file ended before the mid-slot reset");
    run_file(slots_path, 0, stopped);

    // Check the engine-cycle counters
    for (int p = 0; p < Partitions; p++) begin
      if (engine_cycles[p] != 32'(reference_cycles[p])) begin
        fail($sformatf(
             "partition %0d: %0d engine cycles counted, %0d driven",
             p,
             engine_cycles[p],
             reference_cycles[p]
             ));
      end else begin
        passed++;
      end
    end

    // Run the asymmetric-mask file with one copy of a voted register inverted in every cycle,
    // which must change no load and no rank
    if ($value$plusargs("asymmetric=%s", asymmetric_path)) begin
      $display("inverting one copy of a voted register in every cycle");
      flipping = 1'b1;
      run_file(asymmetric_path, 0, stopped);
      flipping = 1'b0;
      @(negedge clk);
      for (int r = 0; r < NumVoted; r++) begin
        if (flip_cycles[r] > 0) begin
          passed++;
        end else begin
          fail($sformatf("no upset of the %s register was injected", VotedNames[r]));
        end
      end
      $display("%0d upsets injected", flips);
    end

    // Run the deficit-rule file with its weight changes
    if ($value$plusargs("rules=%s", rules_path)) begin
      run_file(rules_path, 0, stopped);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "slot test failed");
    $finish;
  end

endmodule
