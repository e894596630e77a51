// FIFO bench

module pgh_fifo_bench #(
    parameter string Name = "fifo",
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 4,
    parameter bit Voted = 1'b0,
    parameter int unsigned VotedBits = 0,
    parameter int unsigned Seed = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned VotedWidth = Voted ? Width : VotedBits;

  typedef logic [Width-1:0] data_t;

  logic rst_n;
  logic push_valid;
  logic push_ready;
  data_t push_data;
  logic pop_valid;
  logic pop_ready;
  data_t pop_data;
  logic [CountWidth-1:0] count;
  data_t queue[$];
  int errors;
  int pushed;
  int popped;
  int full_cycles;
  bit last_push;
  logic mismatch;
  int mismatch_cycles;
  int upsets;
  int upset_copy = -1;
  int upset_bit;
  int upset_entry = -1;
  int entry_upsets;
  event entry_upset;

  pgh_fifo #(
      .Width(Width),
      .Depth(Depth),
      .Voted(Voted),
      .VotedBits(VotedBits)
  ) u_dut (
      .clk_i,
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count),
      .tmr_mismatch_o(mismatch)
  );

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("[%s] error at %0t: %s", Name, $time, message);
    end
  endfunction

  function automatic void finish_test(input string test);
    if (errors == 0) begin
      passed_o++;
      $display("[%s] %s: pass", Name, test);
    end else begin
      failed_o++;
      $display("[%s] %s: FAIL (%0d errors)", Name, test, errors);
    end
    errors = 0;
  endfunction

  function automatic data_t random_data();
    logic [63:0] bits;
    bits = {$urandom(), $urandom()};
    return data_t'(bits);
  endfunction

  // One cycle of traffic, push and pop chances in percent
  task automatic cycle(input int push_chance, input int pop_chance);
    bit push;
    bit pop;
    @(negedge clk_i);
    if (upset_copy >= 0) begin
      upset(upset_copy, upset_bit);
      #1;
      check(mismatch, $sformatf("no mismatch after an upset of copy %0d bit %0d", upset_copy,
                                upset_bit));
      upset_copy = -1;
      upset_entry = -1;
    end
    check(count == CountWidth'(queue.size()), $sformatf(
          "count %0d, expected %0d", count, queue.size()));
    check(pop_valid == (queue.size() != 0), "pop_valid disagrees with the queue");
    if (!push_valid || last_push) begin
      push_valid = ($urandom_range(99) < push_chance);
      push_data  = random_data();
    end
    pop_ready = ($urandom_range(99) < pop_chance);
    #1;
    push = push_valid && push_ready;
    pop = pop_valid && pop_ready;
    last_push = push;
    if (queue.size() == Depth) full_cycles++;
    if (pop) begin
      check(queue.size() != 0, "pop from an empty FIFO");
      if (queue.size() != 0) begin
        check(pop_data == queue[0], $sformatf("pop %h, expected %h", pop_data, queue[0]));
        void'(queue.pop_front());
      end
      popped++;
    end
    if (push) begin
      queue.push_back(push_data);
      pushed++;
    end
    @(posedge clk_i);
  endtask

  task automatic traffic(input int cycles, input int push_chance, input int pop_chance,
                         input string test);
    pushed = 0;
    popped = 0;
    full_cycles = 0;
    for (int n = 0; n < cycles; n++) cycle(push_chance, pop_chance);
    $display("[%s] %s: %0d pushed, %0d popped, %0d cycles full", Name, test, pushed, popped,
             full_cycles);
    check(pushed > cycles / 10 && popped > cycles / 10, "too little traffic");
  endtask

  // Count the cycles in which mismatch is seen at the clock edge
  initial begin
    mismatch_cycles = 0;
    forever begin
      @(posedge clk_i);
      if (mismatch === 1'b1) mismatch_cycles++;
    end
  end

  // Invert one bit of one entry copy, from the entry's own scope
  if (VotedWidth > 0) begin : gen_entry_upsets
    for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
      always @(entry_upset) begin
        if (upset_entry == entry) begin
          case (upset_copy)
            0: u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_a.copy_q[upset_bit] =
                !u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_a.copy_q[upset_bit];
            1: u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_b.copy_q[upset_bit] =
                !u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_b.copy_q[upset_bit];
            default: u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_c.copy_q[upset_bit] =
                !u_dut.gen_voted.gen_entry[entry].u_entry.u_copy_c.copy_q[upset_bit];
          endcase
        end
      end
    end
  end

  // Invert one bit of one pointer or entry copy
  function automatic void upset(input int copy, input int bit_index);
    if (upset_entry >= 0) begin
      ->entry_upset;
      entry_upsets++;
      upsets++;
      return;
    end
    case (copy)
      0: u_dut.u_pointers.u_copy_a.copy_q[bit_index] = !u_dut.u_pointers.u_copy_a.copy_q[bit_index];
      1: u_dut.u_pointers.u_copy_b.copy_q[bit_index] = !u_dut.u_pointers.u_copy_b.copy_q[bit_index];
      default:
      u_dut.u_pointers.u_copy_c.copy_q[bit_index] = !u_dut.u_pointers.u_copy_c.copy_q[bit_index];
    endcase
    upsets++;
  endfunction

  // Upset pointer copies under traffic, at most one per cycle
  task automatic traffic_upsets(input int cycles);
    int mismatch_before;
    int pointer_bits;
    pointer_bits = $bits(u_dut.pointers_q);
    mismatch_before = mismatch_cycles;
    upsets = 0;
    entry_upsets = 0;
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(3) == 0) begin
        upset_copy = $urandom_range(2);
        if (VotedWidth > 0 && $urandom_range(1) == 1) begin
          upset_entry = $urandom_range(Depth - 1);
          upset_bit = $urandom_range(VotedWidth - 1);
        end else begin
          upset_bit = $urandom_range(pointer_bits - 1);
        end
      end
      cycle(60, 60);
    end
    check(mismatch_cycles - mismatch_before == upsets, $sformatf(
          "%0d mismatch cycles for %0d upsets", mismatch_cycles - mismatch_before, upsets));
    check(VotedWidth == 0 || entry_upsets > 100, $sformatf("only %0d entry upsets", entry_upsets));
    $display("[%s] copy upsets: %0d in %0d cycles, %0d of them in entries", Name, upsets, cycles,
             entry_upsets);
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    errors = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    last_push = 1'b0;
    void'($urandom(Seed));
    repeat (2) @(posedge clk_i);
    #1;
    check(!push_ready && !pop_valid && count == '0, "ports open in reset");
    @(negedge clk_i);
    rst_n = 1'b1;
    finish_test("closed in reset");

    // Random traffic with backpressure on both sides
    traffic(4000, 50, 50, "balanced");
    finish_test("random push and pop, balanced");
    traffic(4000, 80, 30, "backpressure");
    check(full_cycles > 100, "never filled");
    finish_test("random push and pop, consumer slow");
    traffic(4000, 30, 80, "starved");
    finish_test("random push and pop, producer slow");

    // Reset during traffic, then push and pop from the first cycle after it
    traffic(200, 70, 40, "before reset");
    @(negedge clk_i);
    rst_n = 1'b0;
    #1;
    check(!push_ready && !pop_valid && count == '0, "ports open in reset");
    queue.delete();
    last_push  = 1'b0;
    push_valid = 1'b1;
    push_data  = random_data();
    @(negedge clk_i);
    rst_n = 1'b1;
    #1;
    check(!push_ready, "push accepted in the first cycle after reset");
    @(posedge clk_i);
    traffic(2000, 60, 60, "after reset");
    finish_test("reset in mid-traffic, push waiting in the first cycle after reset");

    // Pointer upsets under traffic leave the order intact
    traffic_upsets(2000);
    finish_test(VotedWidth > 0 ? "pointer and entry upsets voted out and reported once each" :
                        "pointer upsets voted out and reported once each");

    // Drain
    while (queue.size() != 0) cycle(0, 100);
    cycle(0, 100);
    check(count == '0 && !pop_valid, "not empty after drain");
    finish_test("drain");
    done_o = 1'b1;
  end

endmodule
