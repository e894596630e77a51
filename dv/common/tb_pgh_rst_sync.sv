// Reset synchronizer testbench

module tb_pgh_rst_sync;

  localparam int unsigned WatchdogCycles = 10_000;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic mismatch;
  int   passed;
  int   failed;
  int   errors;
  int   edges;
  int   mismatch_cycles;
  int   spurious_resets;

  pgh_rst_sync u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rst_no    (rst_sync_n),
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

  // Count every assertion of the output while the input is released
  always @(negedge rst_sync_n) begin
    if (rst_n) spurious_resets++;
  end

  // Count mismatch cycles as the safety unit samples them
  always @(posedge clk) begin
    if (rst_sync_n && mismatch) mismatch_cycles++;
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

  // Invert one stage of one copy
  function automatic void flip(input int copy, input int stage);
    case (copy)
      0: u_dut.u_sync.u_copy_a.copy_q[stage] = !u_dut.u_sync.u_copy_a.copy_q[stage];
      1: u_dut.u_sync.u_copy_b.copy_q[stage] = !u_dut.u_sync.u_copy_b.copy_q[stage];
      default: u_dut.u_sync.u_copy_c.copy_q[stage] = !u_dut.u_sync.u_copy_c.copy_q[stage];
    endcase
  endfunction

  // Flip a copy at a random phase and expect one mismatch cycle and no reset
  task automatic flip_after_release(input int copy, input int stage);
    int counted = mismatch_cycles;
    string label = $sformatf("copy %0d stage %0d", copy, stage);
    repeat ($urandom_range(5, 1)) @(posedge clk);
    #($urandom_range(8, 1));
    flip(copy, stage);
    #1;
    check(rst_sync_n, {"output asserted by a flip of ", label});
    check(mismatch, {"no mismatch after a flip of ", label});
    repeat (4) @(posedge clk);
    #1;
    counted = mismatch_cycles - counted;
    check(counted == 1, $sformatf("%0d mismatch cycles after a flip of %s", counted, label));
    check(!mismatch, "mismatch held after the flip");
  endtask

  // Release at a random phase and count rising edges until the output follows
  task automatic release_and_count();
    @(posedge clk);
    #($urandom_range(9, 1));
    rst_n = 1'b1;
    edges = 0;
    while (!rst_sync_n && edges < 10) begin
      @(posedge clk);
      edges++;
      #1;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    mismatch_cycles = 0;
    spurious_resets = 0;
    void'($urandom(5));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!rst_sync_n, "output high in reset");
    @(negedge clk);
    release_and_count();
    check(edges == 2, $sformatf("released after %0d edges, expected 2", edges));
    finish_test("release after two edges");

    // Assert at random phases
    for (int n = 0; n < 50; n++) begin
      repeat ($urandom_range(4, 1)) @(posedge clk);
      #($urandom_range(8, 1));
      rst_n = 1'b0;
      #1;
      check(!rst_sync_n, "assertion waited for the clock");
      #($urandom_range(20, 1));
      release_and_count();
      check(edges == 2, $sformatf("released after %0d edges, expected 2", edges));
    end
    finish_test("asynchronous assertion and released deassertion at random phases");

    // A glitch shorter than a cycle still resets
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b0;
    #3;
    rst_n = 1'b1;
    check(!rst_sync_n, "short pulse missed");
    edges = 0;
    while (!rst_sync_n && edges < 10) begin
      @(posedge clk);
      edges++;
      #1;
    end
    check(edges == 2, $sformatf("short pulse released after %0d edges", edges));
    finish_test("short reset pulse");

    // Flip every stage of every copy after release
    spurious_resets = 0;
    mismatch_cycles = 0;
    for (int n = 0; n < 60; n++) begin
      flip_after_release(n % 3, (n / 3) % 2);
    end
    check(spurious_resets == 0, $sformatf("%0d resets from single flips", spurious_resets));
    check(rst_sync_n, "output low after the flips");
    finish_test("single copy flips after release");

    // Flips in reset and in the release cycles must not release early
    for (int n = 0; n < 24; n++) begin
      int copy = n % 3;
      int stage = (n / 3) % 2;
      string label = $sformatf("copy %0d stage %0d", copy, stage);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #2;
      flip(copy, stage);
      #1;
      check(!rst_sync_n, {"released by a flip in reset of ", label});
      @(posedge clk);
      #($urandom_range(8, 1));
      rst_n = 1'b1;
      edges = 0;
      if (n >= 12) begin
        @(posedge clk);
        edges++;
        #($urandom_range(8, 1));
        flip(copy, stage);
      end
      while (!rst_sync_n && edges < 10) begin
        @(posedge clk);
        edges++;
        #1;
      end
      check(edges == 2, $sformatf("released after %0d edges with a flip of %s", edges, label));
    end
    finish_test("single copy flips in reset and during release");

    // No mismatch without a flip
    spurious_resets = 0;
    mismatch_cycles = 0;
    repeat (200) @(posedge clk);
    check(mismatch_cycles == 0, $sformatf("%0d mismatch cycles without a flip", mismatch_cycles));
    check(spurious_resets == 0, "output asserted without a flip");
    finish_test("no mismatch without a flip");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "reset synchronizer tests failed");
    $finish;
  end

endmodule
