// Reset synchronizer testbench

module tb_pgh_rst_sync;

  localparam int unsigned WatchdogCycles = 10_000;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int   passed;
  int   failed;
  int   errors;
  int   edges;

  pgh_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "reset synchronizer tests failed");
    $finish;
  end

endmodule
