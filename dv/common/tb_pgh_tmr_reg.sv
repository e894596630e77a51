// TMR register testbench

module tb_pgh_tmr_reg;

  localparam int unsigned Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'hA5;
  localparam int unsigned WatchdogCycles = 20_000;

  logic clk;
  logic rst_n;
  logic [Width-1:0] d;
  logic [Width-1:0] q;
  logic mismatch;
  logic [Width-1:0] expected;
  int passed;
  int failed;
  int errors;
  int mismatch_cycles;

  pgh_tmr_reg #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (d),
      .q_o       (q),
      .mismatch_o(mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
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

  // Invert the chosen bits of one copy
  function automatic void upset(input int copy, input logic [Width-1:0] bits);
    case (copy)
      0: u_dut.u_copy_a.copy_q = u_dut.u_copy_a.copy_q ^ bits;
      1: u_dut.u_copy_b.copy_q = u_dut.u_copy_b.copy_q ^ bits;
      default: u_dut.u_copy_c.copy_q = u_dut.u_copy_c.copy_q ^ bits;
    endcase
  endfunction

  // Clock one cycle with new input, optionally upsetting one copy mid-cycle
  task automatic cycle(input logic [Width-1:0] next, input int copy, input logic [Width-1:0] bits);
    @(negedge clk);
    check(q == expected, $sformatf("q %h, expected %h", q, expected));
    check(!mismatch, "mismatch without an upset");
    d = next;
    if (bits != '0) begin
      #1;
      upset(copy, bits);
      #1;
      check(q == expected, $sformatf("q %h changed to after upset, expected %h", q, expected));
      check(mismatch, "no mismatch after an upset");
    end
    @(posedge clk);
    #1;
    expected = next;
    check(q == expected, $sformatf("q %h after the edge, expected %h", q, expected));
  endtask

  // Count the cycles out of reset in which mismatch is seen at the clock edge
  // Skip the reset cycles, because the copies start from random state and reset starts low,
  // so they keep that state until the first edge.
  initial begin
    mismatch_cycles = 0;
    forever begin
      @(posedge clk);
      if (mismatch && rst_n) mismatch_cycles++;
    end
  end

  initial begin
    int mismatch_before;
    passed = 0;
    failed = 0;
    errors = 0;
    rst_n = 1'b0;
    d = '0;
    expected = ResetValue;
    repeat (3) @(posedge clk);
    #1;
    check(q == ResetValue && !mismatch, "reset value");
    @(negedge clk);
    rst_n = 1'b1;
    d = ResetValue;
    finish_test("reset value");

    // Random input, no upsets
    for (int n = 0; n < 500; n++) cycle(Width'($urandom()), 0, '0);
    check(mismatch_cycles == 0, "mismatch without upsets");
    finish_test("random input without upsets");

    // One bit of each copy in turn, with the input held and with it changing
    for (int copy = 0; copy < 3; copy++) begin
      for (int b = 0; b < Width; b++) begin
        mismatch_before = mismatch_cycles;
        cycle(expected, copy, Width'(1) << b);
        cycle(expected, 0, '0);
        check(mismatch_cycles == mismatch_before + 1, $sformatf(
              "copy %0d bit %0d: %0d mismatch cycles", copy, b, mismatch_cycles - mismatch_before));
        mismatch_before = mismatch_cycles;
        cycle(expected ^ (Width'(1) << b), copy, Width'(1) << b);
        cycle(Width'($urandom()), 0, '0);
        check(mismatch_cycles == mismatch_before + 1, $sformatf(
              "copy %0d bit %0d with input change: %0d mismatch cycles",
              copy,
              b,
              mismatch_cycles - mismatch_before
              ));
      end
    end
    finish_test("single-bit upsets of each copy, input held and changing");

    // Whole copy inverted while the input changes
    for (int copy = 0; copy < 3; copy++) begin
      for (int n = 0; n < 20; n++) begin
        mismatch_before = mismatch_cycles;
        cycle(Width'($urandom()), copy, '1);
        cycle(Width'($urandom()), 0, '0);
        check(mismatch_cycles == mismatch_before + 1, "multi-bit upset not seen exactly once");
      end
    end
    finish_test("multi-bit upsets of one copy");

    // Reset in mid-traffic, input taken in the first cycle after it
    for (int n = 0; n < 20; n++) cycle(Width'($urandom()), 0, '0);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    check(q == ResetValue && !mismatch, "reset did not restore the reset value");
    repeat (2) @(posedge clk);
    expected = ResetValue;
    @(negedge clk);
    rst_n = 1'b1;
    d = 8'h3C;
    @(posedge clk);
    #1;
    check(q == 8'h3C, "input in the first cycle after reset lost");
    expected = 8'h3C;
    for (int n = 0; n < 20; n++) cycle(Width'($urandom()), n % 3, (n % 2 == 1) ? '0 : 8'h10);
    finish_test("reset in mid-traffic, input in the first cycle after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "TMR register tests failed");
    $finish;
  end

endmodule
