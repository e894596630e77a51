// Register upsets during traffic

localparam int unsigned UpsetPeriod = 37;
localparam int unsigned NumUpsetTargets = 4;

bit upset_enable;
int unsigned upset_cycle;
int unsigned upset_count;
int unsigned upset_missed;
int unsigned upset_spurious;

// Invert one copy of one register
task automatic invert_copy(input int unsigned target);
  case (target)
    0: dut.u_queues.u_stage.u_copy_b.copy_q = ~dut.u_queues.u_stage.u_copy_b.copy_q;
    1: dut.u_queues.u_command.u_copy_b.copy_q = ~dut.u_queues.u_command.u_copy_b.copy_q;
    2: dut.u_queues.u_lost_read.u_copy_b.copy_q = ~dut.u_queues.u_lost_read.u_copy_b.copy_q;
    default: dut.u_admit.u_admission.u_copy_b.copy_q = ~dut.u_admit.u_admission.u_copy_b.copy_q;
  endcase
endtask

// Upset a copy every few cycles and check that the vote hides it
// The mismatch output must be low in every other cycle, and the traffic checks see only voted
// outputs, so a wrong command, error report or admission fails the test.
always @(posedge clk) begin
  #3;
  if (upset_enable && rst_n && models_enabled) begin
    if (tmr_mismatch) upset_spurious++;
    upset_cycle++;
    if (upset_cycle % UpsetPeriod == 0) begin
      invert_copy((upset_cycle / UpsetPeriod) % NumUpsetTargets);
      #1;
      if (!tmr_mismatch) upset_missed++;
      upset_count++;
    end
  end
end

task automatic clear_upsets();
  upset_cycle = 0;
  upset_count = 0;
  upset_missed = 0;
  upset_spurious = 0;
endtask

// Check the upsets of one test
task automatic check_upsets();
  $display("  %0d register copies inverted, %0d without a mismatch, %0d stray mismatch cycles",
           upset_count, upset_missed, upset_spurious);
  if (upset_count == 0) fail("no register copy was inverted");
  if (upset_missed != 0) fail("an inverted copy did not raise the mismatch output");
  if (upset_spurious != 0) fail("mismatch output raised without an upset");
endtask
