// Ladder arbiter testbench

module tb_ladder_arbiter;

  import pgh_pkg::*;

  // Same width as the event stage's arbiter, which is not a power of two
  localparam int unsigned Width = 3 + NumEngines + NumBch + 2;
  localparam int unsigned IndexWidth = $clog2(Width);
  localparam int unsigned RandomCycles = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [Width-1:0] request = '0;
  logic valid;
  logic [IndexWidth-1:0] index;
  logic mismatch;
  int mismatch_cycles;
  int passed = 0;
  int failed = 0;

  // Assert reset one time step in, so that flops from any initial state see an edge
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  pgh_ladder_arbiter #(
      .Width(Width)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .request_i     (request),
      .advance_i     (valid),
      .valid_o       (valid),
      .index_o       (index),
      .tmr_mismatch_o(mismatch)
  );

  always @(posedge clk) if (rst_n && mismatch) mismatch_cycles <= mismatch_cycles + 1;

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", text);
    end
  endtask

  // Find the first request at or after a pointer
  function automatic int first_from(input int pointer, input logic [Width-1:0] requests);
    for (int offset = 0; offset < Width; offset++) begin
      int candidate = (pointer + offset) % Width;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  initial begin
    int pointer;
    int waiting[Width];
    int longest;
    int quiet_cycles;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Compare random request patterns with the reference
    $display("random requests, %0d cycles", RandomCycles);
    pointer = 0;
    longest = 0;
    quiet_cycles = mismatch_cycles;
    for (int r = 0; r < Width; r++) waiting[r] = 0;
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      int expected;
      request = Width'($urandom) & Width'($urandom);
      #1;
      expected = first_from(pointer, request);
      check(valid == (expected >= 0) && (expected < 0 || int'(index) == expected), $sformatf(
            "cycle %0d requests %b pointer %0d: valid %0d index %0d, expected %0d",
            cycle,
            request,
            pointer,
            valid,
            index,
            expected
            ));
      for (int r = 0; r < Width; r++) begin
        if (request[r] && !(valid && int'(index) == r)) waiting[r]++;
        else waiting[r] = 0;
        if (waiting[r] > longest) longest = waiting[r];
      end
      if (expected >= 0) pointer = (expected + 1) % Width;
      @(posedge clk);
      #1;
    end
    $display("longest wait of a held request: %0d grants", longest);
    check(longest < Width, $sformatf("a held request waited %0d grants", longest));
    check(mismatch_cycles == quiet_cycles, $sformatf(
          "%0d mismatch cycles without an upset", mismatch_cycles - quiet_cycles));

    // Flip each bit of each pointer copy in turn under random requests
    $display("upsets of one pointer copy");
    for (int copy = 0; copy < 3; copy++) begin
      for (int bit_index = 0; bit_index < IndexWidth; bit_index++) begin
        int expected;
        int cycles_before;

        cycles_before = mismatch_cycles;
        request = Width'($urandom) | Width'(1);
        case (copy)
          0: dut.u_pointer.u_copy_a.copy_q[bit_index] = !dut.u_pointer.u_copy_a.copy_q[bit_index];
          1: dut.u_pointer.u_copy_b.copy_q[bit_index] = !dut.u_pointer.u_copy_b.copy_q[bit_index];
          default:
          dut.u_pointer.u_copy_c.copy_q[bit_index] = !dut.u_pointer.u_copy_c.copy_q[bit_index];
        endcase
        #1;
        expected = first_from(pointer, request);
        check(valid && int'(index) == expected && mismatch, $sformatf(
              "copy %0d bit %0d flipped, pointer %0d: index %0d mismatch %0d, expected %0d 1",
              copy,
              bit_index,
              pointer,
              index,
              mismatch,
              expected
              ));
        pointer = (expected + 1) % Width;
        @(posedge clk);
        #1;
        check(!mismatch && mismatch_cycles == cycles_before + 1, $sformatf(
              "copy %0d bit %0d flipped: %0d mismatch cycles, expected 1",
              copy,
              bit_index,
              mismatch_cycles - cycles_before
              ));
      end
    end
    $display("%0d single upsets voted out", 3 * IndexWidth);

    // Place two pointer copies outside the request range as two upsets would, then offer one
    // request
    for (int upset = Width; upset < 2 ** IndexWidth; upset++) begin
      for (int lone = 0; lone < Width; lone++) begin
        request = '0;
        @(posedge clk);
        #1;
        dut.u_pointer.u_copy_a.copy_q = IndexWidth'(upset);
        dut.u_pointer.u_copy_b.copy_q = IndexWidth'(upset);
        request = Width'(1) << lone;
        #1;
        check(valid && int'(index) == lone, $sformatf(
              "pointer %0d, lone request %0d: valid %0d index %0d", upset, lone, valid, index));
      end
      $display("pointer %0d checked with every lone request", upset);
    end
    request = '0;

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "ladder arbiter test failed");
    $finish;
  end

endmodule
