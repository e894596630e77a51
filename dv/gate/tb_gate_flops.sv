// Cell flop chains under Verilator

`timescale 1ns / 1ps

module tb_gate_flops;

  localparam int unsigned Stages = 4;
  localparam int unsigned Lanes = 16;
  localparam int unsigned Cycles = 500;

  logic clk;
  logic rst_n = 1'b0;
  logic [Lanes-1:0] data;
  logic [Stages:0][Lanes-1:0] plain;
  logic [Stages:0][Lanes-1:0] inverted;
  logic [Stages-1:0][Lanes-1:0] plain_expected;
  logic [Stages-1:0][Lanes-1:0] inverted_expected;
  logic [Stages-1:0][Lanes-1:0] inverted_d;
  logic [Stages-1:0][Lanes-1:0] unused_q_n;
  int passed = 0;
  int failed = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign plain[0] = data;
  assign inverted[0] = data;

  // Chain each flop straight behind the last, and behind an inverter
  for (genvar stage = 0; stage < Stages; stage++) begin : gen_stage
    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      sg13g2_dfrbpq_1 u_plain (
          .Q      (plain[stage+1][lane]),
          .CLK    (clk),
          .D      (plain[stage][lane]),
          .RESET_B(rst_n)
      );

      sg13g2_inv_1 u_inverter (
          .Y(inverted_d[stage][lane]),
          .A(inverted[stage][lane])
      );

      sg13g2_dfrbp_1 u_inverted (
          .Q      (inverted[stage+1][lane]),
          .Q_N    (unused_q_n[stage][lane]),
          .CLK    (clk),
          .D      (inverted_d[stage][lane]),
          .RESET_B(rst_n)
      );
    end
  end

  // Model the chains with plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_expected <= '0;
      inverted_expected <= '0;
    end else begin
      plain_expected <= {plain_expected[Stages-2:0], data};
      inverted_expected <= ~{inverted_expected[Stages-2:0], data};
    end
  end

  initial begin
    data = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    $display("gate flops: %0d stages of %0d lanes for %0d cycles", Stages, Lanes, Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (plain[Stages:1] === plain_expected && inverted[Stages:1] === inverted_expected) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10) begin
          $display("FAIL cycle %0d: plain %h, expected %h, inverted %h, expected %h", cycle,
                   plain[Stages:1], plain_expected, inverted[Stages:1], inverted_expected);
        end
      end
      data = Lanes'($urandom);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
