// TMR netlist upset testbench

`timescale 1ns / 1ps

module tb_pgh_tmr_netlist;

  localparam int unsigned NumRegisters = 4;
  localparam int unsigned NumCopies = 3;
  localparam int unsigned Control = 0;
  localparam int unsigned Pointer = 1;
  localparam int unsigned Settings = 2;
  localparam int unsigned Flag = 3;
  localparam int unsigned LengthWidth = 4;
  localparam int unsigned PointerDepth = 24;
  localparam int unsigned PointerWidth = 5;
  localparam int unsigned SettingsWidth = 12;
  localparam int unsigned ControlWidth = 2 + LengthWidth + 1;
  localparam int unsigned MaxWidth = 16;
  localparam int unsigned SweepRounds = 2;
  localparam int unsigned CampaignCycles = 4000;
  localparam int unsigned WatchdogCycles = 100_000;

  // Control register fields: phase, remaining, error
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseRun = 2'd1;
  localparam logic [1:0] PhaseDrain = 2'd2;
  localparam logic [1:0] PhaseDone = 2'd3;
  localparam logic [ControlWidth-1:0] ControlReset = {PhaseIdle, {LengthWidth{1'b1}}, 1'b0};

  logic clk;
  logic rst_n;
  logic start;
  logic [LengthWidth-1:0] length;
  logic step;
  logic abort;
  logic load;
  logic [PointerWidth-1:0] pointer_in;
  logic write;
  logic [SettingsWidth-1:0] settings_in;
  logic [1:0] phase;
  logic [LengthWidth-1:0] remaining;
  logic error;
  logic [PointerWidth-1:0] pointer;
  logic [SettingsWidth-1:0] settings;
  logic flag;
  logic [NumRegisters-1:0] mismatch;

  logic [MaxWidth-1:0] model_q[NumRegisters];
  logic [MaxWidth-1:0] model_d[NumRegisters];
  int seed;
  int passed;
  int failed;
  int errors;
  int flips[NumRegisters];
  int pulses[NumRegisters];
  int flips_changing[NumRegisters][NumCopies];
  int flips_held[NumRegisters][NumCopies];
  int flips_bit_changing[NumRegisters];

  pgh_tmr_netlist u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .start_i    (start),
      .length_i   (length),
      .step_i     (step),
      .abort_i    (abort),
      .load_i     (load),
      .pointer_i  (pointer_in),
      .write_i    (write),
      .settings_i (settings_in),
      .phase_o    (phase),
      .remaining_o(remaining),
      .error_o    (error),
      .pointer_o  (pointer),
      .settings_o (settings),
      .flag_o     (flag),
      .mismatch_o (mismatch)
  );

  `include "flops.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: no finish after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "TMR netlist tests timed out");
  end

  // Count the edges at which each mismatch output is high
  initial begin
    for (int r = 0; r < NumRegisters; r++) pulses[r] = 0;
    forever begin
      @(posedge clk);
      for (int r = 0; r < NumRegisters; r++) begin
        if (mismatch[r] === 1'b1) pulses[r]++;
      end
    end
  end

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("error at %0t: %s", $time, message);
    end
  endfunction

  function automatic void finish_test(input string test);
    if (errors == 0) begin
      passed++;
      $display("%s: pass", test);
    end else begin
      failed++;
      $display("%s: FAIL (%0d errors)", test, errors);
    end
    errors = 0;
  endfunction

  function automatic int model_width(input int register);
    case (register)
      Control:  return ControlWidth;
      Pointer:  return PointerWidth;
      Settings: return SettingsWidth;
      default:  return 1;
    endcase
  endfunction

  function automatic logic [MaxWidth-1:0] width_mask(input int register);
    return (MaxWidth'(1) << model_width(register)) - 1'b1;
  endfunction

  // Read the voted outputs as register values
  function automatic logic [MaxWidth-1:0] voted(input int register);
    case (register)
      Control:  return MaxWidth'({phase, remaining, error});
      Pointer:  return MaxWidth'(pointer);
      Settings: return MaxWidth'(settings);
      default:  return MaxWidth'(flag);
    endcase
  endfunction

  // Read one copy bit by bit from its flops
  function automatic logic [MaxWidth-1:0] copy_value(input int register, input int copy);
    logic [MaxWidth-1:0] value;
    value = '0;
    for (int position = 0; position < model_width(register); position++) begin
      value[position] = flop_value(register, copy, position);
    end
    return value;
  endfunction

  // Compute the next value of every register from the inputs
  function automatic void model_next();
    logic [1:0] next_phase;
    logic [LengthWidth-1:0] next_remaining;
    logic next_error;
    logic [PointerWidth-1:0] next_pointer;

    {next_phase, next_remaining, next_error} = model_q[Control][ControlWidth-1:0];
    case (next_phase)
      PhaseIdle: begin
        if (start) begin
          next_phase = PhaseRun;
          next_remaining = length;
          next_error = 1'b0;
        end
      end
      PhaseRun: begin
        if (abort) begin
          next_phase = PhaseDrain;
          next_error = 1'b1;
        end else if (step && next_remaining == 0) begin
          next_phase = PhaseDrain;
        end else if (step) begin
          next_remaining = next_remaining - 1'b1;
        end
      end
      PhaseDrain: begin
        if (step) next_phase = PhaseDone;
      end
      default: next_phase = PhaseIdle;
    endcase
    model_d[Control] = MaxWidth'({next_phase, next_remaining, next_error});

    next_pointer = model_q[Pointer][PointerWidth-1:0];
    if (load) begin
      next_pointer = pointer_in;
    end else if (step) begin
      next_pointer = (next_pointer == PointerWidth'(PointerDepth - 1)) ? '0 : next_pointer + 1'b1;
    end
    model_d[Pointer] = MaxWidth'(next_pointer);

    model_d[Settings] = write ? MaxWidth'(settings_in) : model_q[Settings];
    model_d[Flag] = MaxWidth'(step && model_q[Control][ControlWidth-1-:2] == PhaseRun);
  endfunction

  function automatic int random_below(input int limit);
    return int'({$random(seed)} % limit);
  endfunction

  // Drive random inputs, biased so that every register changes often
  task automatic drive_inputs();
    start = random_below(4) == 0;
    length = LengthWidth'($random(seed));
    step = random_below(2) == 0;
    abort = random_below(16) == 0;
    load = random_below(8) == 0;
    pointer_in = PointerWidth'($random(seed));
    write = random_below(4) == 0;
    settings_in = SettingsWidth'($random(seed));
  endtask

  // Hold every register, apart from the control phase leaving Done
  task automatic quiet_inputs();
    start = 1'b0;
    length = '0;
    step = 1'b0;
    abort = 1'b0;
    load = 1'b0;
    pointer_in = '0;
    write = 1'b0;
    settings_in = '0;
  endtask

  // Compare outputs and every copy with the model
  function automatic void check_state(input string when);
    for (int r = 0; r < NumRegisters; r++) begin
      check(voted(r) === model_q[r], $sformatf(
            "%s: register %0d voted %h, expected %h", when, r, voted(r), model_q[r]));
      for (int copy = 0; copy < NumCopies; copy++) begin
        check(copy_value(r, copy) === model_q[r], $sformatf(
              "%s: register %0d copy %0d holds %h, expected %h",
              when,
              r,
              copy,
              copy_value(
                  r, copy
              ),
              model_q[r]
              ));
      end
    end
    check(mismatch === '0, $sformatf("%s: mismatch %b without an upset", when, mismatch));
  endfunction

  // Clock one cycle of random input, inverting the chosen bits of one copy mid-cycle
  task automatic cycle(input int register, input int copy, input logic [MaxWidth-1:0] bits);
    logic [MaxWidth-1:0] expected_copy;
    @(negedge clk);
    check_state("before the cycle");
    drive_inputs();
    #1;
    model_next();

    if (bits != '0) begin
      for (int position = 0; position < model_width(register); position++) begin
        if (bits[position]) flip_flop(register, copy, position);
      end
      flips[register]++;
      if (model_d[register] != model_q[register]) flips_changing[register][copy]++;
      else flips_held[register][copy]++;
      if (((model_d[register] ^ model_q[register]) & bits) != '0) flips_bit_changing[register]++;
      #1;
      expected_copy = model_q[register] ^ bits;
      check(copy_value(register, copy) === expected_copy, $sformatf(
            "register %0d copy %0d holds %h after the upset, expected %h",
            register,
            copy,
            copy_value(
                register, copy
            ),
            expected_copy
            ));
      for (int r = 0; r < NumRegisters; r++) begin
        check(voted(r) === model_q[r], $sformatf(
              "register %0d voted %h after an upset of register %0d copy %0d, expected %h",
              r,
              voted(
                  r
              ),
              register,
              copy,
              model_q[r]
              ));
      end
      check(mismatch === NumRegisters'(1) << register, $sformatf(
            "mismatch %b after an upset of register %0d copy %0d", mismatch, register, copy));
    end

    @(posedge clk);
    #1;
    for (int r = 0; r < NumRegisters; r++) model_q[r] = model_d[r];
    check_state("after the refresh");
  endtask

  // Check that each upset gave exactly one mismatch pulse on its own register
  function automatic void check_pulses(input string test);
    for (int r = 0; r < NumRegisters; r++) begin
      check(pulses[r] == flips[r], $sformatf(
            "%s: register %0d had %0d upsets and %0d mismatch pulses", test, r, flips[r], pulses[r]
            ));
    end
  endfunction

  function automatic logic [MaxWidth-1:0] bit_at(input int position);
    return MaxWidth'(1) << position;
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    for (int r = 0; r < NumRegisters; r++) begin
      flips[r] = 0;
      flips_bit_changing[r] = 0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        flips_changing[r][copy] = 0;
        flips_held[r][copy] = 0;
      end
    end

    // Match the netlist registers to the model
    for (int r = 0; r < NumRegisters; r++) begin
      check(netlist_width(r) == model_width(r), $sformatf(
            "register %0d is %0d bits in the netlist, %0d in the model",
            r,
            netlist_width(
                r
            ),
            model_width(
                r
            )
            ));
    end
    finish_test("netlist register widths");

    // Reset, with a nonzero value in the control register
    rst_n = 1'b0;
    quiet_inputs();
    model_q[Control] = MaxWidth'(ControlReset);
    model_q[Pointer] = '0;
    model_q[Settings] = '0;
    model_q[Flag] = '0;
    repeat (3) @(posedge clk);
    #1;
    check_state("in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    for (int r = 0; r < NumRegisters; r++) pulses[r] = 0;
    check_state("after reset");
    finish_test("reset values");

    // Random input, no upsets
    for (int n = 0; n < 1000; n++) cycle(0, 0, '0);
    check_pulses("random input without upsets");
    finish_test("random input without upsets");

    // Every flop of every copy in turn
    for (int round = 0; round < SweepRounds; round++) begin
      for (int r = 0; r < NumRegisters; r++) begin
        for (int copy = 0; copy < NumCopies; copy++) begin
          for (int position = 0; position < model_width(r); position++) begin
            cycle(r, copy, bit_at(position));
            cycle(0, 0, '0);
          end
        end
      end
    end
    check_pulses("single-flop sweep");
    $display("single-flop sweep: %0d upsets", flips[0] + flips[1] + flips[2] + flips[3]);
    finish_test("single-flop sweep");

    // Random flops at random cycles
    for (int n = 0; n < CampaignCycles; n++) begin
      int r;
      int copy;
      r = random_below(NumRegisters);
      copy = random_below(NumCopies);
      if (random_below(2) == 0) cycle(r, copy, bit_at(random_below(model_width(r))));
      else cycle(0, 0, '0);
      if ((n + 1) % 1000 == 0) $display("random upsets: %0d of %0d cycles", n + 1, CampaignCycles);
    end
    check_pulses("random upsets");
    finish_test("random upsets");

    // Whole copy inverted
    for (int r = 0; r < NumRegisters; r++) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        for (int n = 0; n < 10; n++) begin
          cycle(r, copy, width_mask(r));
          cycle(0, 0, '0);
        end
      end
    end
    check_pulses("whole-copy upsets");
    finish_test("whole-copy upsets");

    // Upsets in cycles with and without a value change, on each copy
    for (int r = 0; r < NumRegisters; r++) begin
      $display("register %0d: %0d upsets, %0d with the flipped bit changing", r, flips[r],
               flips_bit_changing[r]);
      for (int copy = 0; copy < NumCopies; copy++) begin
        $display("register %0d copy %0d: %0d upsets with a value change, %0d with it held", r,
                 copy, flips_changing[r][copy], flips_held[r][copy]);
        check(flips_changing[r][copy] > 0, $sformatf(
              "register %0d copy %0d never upset in a changing cycle", r, copy));
        check(flips_held[r][copy] > 0, $sformatf(
              "register %0d copy %0d never upset in a held cycle", r, copy));
      end
      check(flips_bit_changing[r] > 0, $sformatf(
            "register %0d never upset in the bit that changes", r));
    end
    finish_test("upset coverage");

    // Reset in mid-traffic
    for (int n = 0; n < 20; n++) cycle(Settings, 1, bit_at(n % SettingsWidth));
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    quiet_inputs();
    #1;
    model_q[Control] = MaxWidth'(ControlReset);
    model_q[Pointer] = '0;
    model_q[Settings] = '0;
    model_q[Flag] = '0;
    check_state("after reset in mid-traffic");
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 20; n++) cycle(Control, n % NumCopies, bit_at(n % ControlWidth));
    check_pulses("reset in mid-traffic");
    finish_test("reset in mid-traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "TMR netlist tests failed");
    $finish;
  end

endmodule
