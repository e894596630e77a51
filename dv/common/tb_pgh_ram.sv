// RAM wrapper testbench

module tb_pgh_ram;

  localparam int unsigned Benches = 4;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk;
  logic [Benches-1:0] done;
  int passed[Benches];
  int failed[Benches];
  int total_passed;
  int total_failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pgh_ram_bench #(
      .Name("1p 24x40"),
      .Width(40),
      .Depth(24),
      .SegmentWidth(16),
      .TwoPort(1'b0),
      .Operations(4000),
      .Seed(11)
  ) u_small_1p (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  pgh_ram_bench #(
      .Name("1r1w 32x72"),
      .Width(72),
      .Depth(32),
      .SegmentWidth(64),
      .TwoPort(1'b1),
      .Operations(4000),
      .Seed(23)
  ) u_small_1r1w (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  pgh_ram_bench #(
      .Name("1r1w 74x1024"),
      .Width(1024),
      .Depth(74),
      .SegmentWidth(64),
      .TwoPort(1'b1),
      .Operations(2000),
      .Seed(37)
  ) u_wide_1r1w (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  pgh_ram_bench #(
      .Name("1p 148x256"),
      .Width(256),
      .Depth(148),
      .SegmentWidth(64),
      .TwoPort(1'b0),
      .Operations(2000),
      .Seed(41)
  ) u_wide_1p (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: no finish after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial begin
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int b = 0; b < Benches; b++) begin
      total_passed += passed[b];
      total_failed += failed[b];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "RAM wrapper tests failed");
    $finish;
  end

endmodule
