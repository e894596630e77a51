// FIFO testbench

module tb_pgh_fifo;

  localparam int unsigned Benches = 6;
  localparam int unsigned WatchdogCycles = 200_000;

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

  pgh_fifo_bench #(
      .Name ("fifo 16x4"),
      .Width(16),
      .Depth(4),
      .Seed (3)
  ) u_depth4 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  pgh_fifo_bench #(
      .Name ("fifo 8x1"),
      .Width(8),
      .Depth(1),
      .Seed (5)
  ) u_depth1 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  pgh_fifo_bench #(
      .Name ("fifo 33x5"),
      .Width(33),
      .Depth(5),
      .Seed (7)
  ) u_depth5 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  pgh_fifo_bench #(
      .Name ("fifo 33x5 voted"),
      .Width(33),
      .Depth(5),
      .Voted(1'b1),
      .Seed (9)
  ) u_voted (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  pgh_fifo_bench #(
      .Name     ("fifo 33x5, top 3 voted"),
      .Width    (33),
      .Depth    (5),
      .VotedBits(3),
      .Seed     (11)
  ) u_top_voted (
      .clk_i   (clk),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  pgh_fifo_bench #(
      .Name     ("fifo 17x2, top 1 voted"),
      .Width    (17),
      .Depth    (2),
      .VotedBits(1),
      .Seed     (13)
  ) u_last_voted (
      .clk_i   (clk),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

  initial begin
    // Sum a cycle after the last bench ends, because its last count lands with its done flag
    wait (&done);
    @(posedge clk);
    total_passed = 0;
    total_failed = 0;
    for (int b = 0; b < Benches; b++) begin
      total_passed += passed[b];
      total_failed += failed[b];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "FIFO tests failed");
    $finish;
  end

endmodule
