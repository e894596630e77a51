// Ladder event stage testbench

module tb_ladder_events;

  import pgh_pkg::*;
  import pgh_ladder_pkg::*;

  localparam int WatchdogCycles = 20_000;
  localparam nand_address_t PatrolAddress = '{
      die: 3'd5,
      block: 12'd1234,
      page: 10'd77,
      codeword: 3'd6
  };
  localparam partition_t RefreshPartition = partition_t'(2);
  localparam context_t RefreshContext = context_t'(NumHostContexts) + context_t'(RefreshPartition);
  localparam context_t HighPatrol = context_t'(NumHostContexts) + context_t'(5);
  localparam context_t LowPatrol = context_t'(NumHostContexts) + context_t'(1);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  // Assert reset one time step in, so that flops from any initial state see an edge
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  // Sources and sinks
  partition_config_t [NumPartitions-1:0] config_settings = '0;
  context_entry_t [NumContexts-1:0] entry = '0;
  logic [NumBch-1:0] bch_valid = '0;
  logic [NumBch-1:0] bch_ready;
  bch_result_t [NumBch-1:0] bch = '0;
  logic booking_valid = 1'b0;
  context_t booking_context = '0;
  logic descriptor_error = 1'b0;
  logic descriptor_read;
  context_t descriptor_read_address;
  logic write_valid;
  context_t write_context;
  context_entry_t write_entry;
  logic append_valid;
  queue_t append_queue;
  context_t append_context;
  logic finish_valid;
  slot_finish_t finish;
  logic refresh_valid;
  refresh_request_t refresh;
  logic booked;
  logic result_valid;
  patrol_result_t result;
  logic busy;
  logic tmr_mismatch;

  pgh_ladder_events dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .config_i                  (config_settings),
      .entry_i                   (entry),
      .error_valid_i             (1'b0),
      .error_ready_o             (),
      .error_context_i           ('0),
      .stranded_valid_i          (1'b0),
      .stranded_context_i        ('0),
      .read_done_valid_i         (1'b0),
      .read_done_ready_o         (),
      .read_done_i               ('0),
      .decode_valid_i            ('0),
      .decode_ready_o            (),
      .decode_i                  ('0),
      .bch_valid_i               (bch_valid),
      .bch_ready_o               (bch_ready),
      .bch_i                     (bch),
      .admission_valid_i         (1'b0),
      .admission_ready_o         (),
      .admission_i               ('0),
      .booking_valid_i           (booking_valid),
      .booking_context_i         (booking_context),
      .append_block_i            (1'b0),
      .write_valid_o             (write_valid),
      .write_context_o           (write_context),
      .write_entry_o             (write_entry),
      .append_valid_o            (append_valid),
      .append_queue_o            (append_queue),
      .append_context_o          (append_context),
      .descriptor_write_o        (),
      .descriptor_write_address_o(),
      .descriptor_write_data_o   (),
      .descriptor_busy_i         (1'b0),
      .descriptor_read_o         (descriptor_read),
      .descriptor_read_address_o (descriptor_read_address),
      .descriptor_error_i        (descriptor_error),
      .descriptor_data_i         (PatrolAddress),
      .ready_valid_o             (),
      .ready_ready_i             (1'b1),
      .ready_o                   (),
      .release_valid_o           (),
      .release_buffer_o          (),
      .open_valid_o              (),
      .open_ready_i              (1'b1),
      .open_o                    (),
      .finish_valid_o            (finish_valid),
      .finish_ready_i            (1'b1),
      .finish_o                  (finish),
      .refresh_valid_o           (refresh_valid),
      .refresh_ready_i           (1'b1),
      .refresh_o                 (refresh),
      .booked_o                  (booked),
      .refund_valid_o            (),
      .refund_partition_o        (),
      .refund_step_o             (),
      .patrol_result_valid_o     (result_valid),
      .patrol_result_o           (result),
      .busy_o                    (busy),
      .tmr_mismatch_o            (tmr_mismatch)
  );

  // Run a second stage on the same inputs as the reference for upsets
  pgh_ladder_events shadow (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .config_i                  (config_settings),
      .entry_i                   (entry),
      .error_valid_i             (1'b0),
      .error_ready_o             (),
      .error_context_i           ('0),
      .stranded_valid_i          (1'b0),
      .stranded_context_i        ('0),
      .read_done_valid_i         (1'b0),
      .read_done_ready_o         (),
      .read_done_i               ('0),
      .decode_valid_i            ('0),
      .decode_ready_o            (),
      .decode_i                  ('0),
      .bch_valid_i               (bch_valid),
      .bch_ready_o               (),
      .bch_i                     (bch),
      .admission_valid_i         (1'b0),
      .admission_ready_o         (),
      .admission_i               ('0),
      .booking_valid_i           (booking_valid),
      .booking_context_i         (booking_context),
      .append_block_i            (1'b0),
      .write_valid_o             (),
      .write_context_o           (),
      .write_entry_o             (),
      .append_valid_o            (),
      .append_queue_o            (),
      .append_context_o          (),
      .descriptor_write_o        (),
      .descriptor_write_address_o(),
      .descriptor_write_data_o   (),
      .descriptor_busy_i         (1'b0),
      .descriptor_read_o         (),
      .descriptor_read_address_o (),
      .descriptor_error_i        (descriptor_error),
      .descriptor_data_i         (PatrolAddress),
      .ready_valid_o             (),
      .ready_ready_i             (1'b1),
      .ready_o                   (),
      .release_valid_o           (),
      .release_buffer_o          (),
      .open_valid_o              (),
      .open_ready_i              (1'b1),
      .open_o                    (),
      .finish_valid_o            (),
      .finish_ready_i            (1'b1),
      .finish_o                  (),
      .refresh_valid_o           (),
      .refresh_ready_i           (1'b1),
      .refresh_o                 (),
      .booked_o                  (),
      .refund_valid_o            (),
      .refund_partition_o        (),
      .refund_step_o             (),
      .patrol_result_valid_o     (),
      .patrol_result_o           (),
      .busy_o                    (),
      .tmr_mismatch_o            ()
  );

  logic outputs_differ;
  assign outputs_differ = {
      dut.error_ready_o,
      dut.read_done_ready_o,
      dut.decode_ready_o,
      dut.bch_ready_o,
      dut.admission_ready_o,
      dut.write_valid_o,
      dut.write_context_o,
      dut.write_entry_o,
      dut.append_valid_o,
      dut.append_queue_o,
      dut.append_context_o,
      dut.descriptor_write_o,
      dut.descriptor_write_address_o,
      dut.descriptor_write_data_o,
      dut.descriptor_read_o,
      dut.descriptor_read_address_o,
      dut.ready_valid_o,
      dut.ready_o,
      dut.release_valid_o,
      dut.release_buffer_o,
      dut.open_valid_o,
      dut.open_o,
      dut.finish_valid_o,
      dut.finish_o,
      dut.refresh_valid_o,
      dut.refresh_o,
      dut.booked_o,
      dut.refund_valid_o,
      dut.refund_partition_o,
      dut.refund_step_o,
      dut.patrol_result_valid_o,
      dut.patrol_result_o,
      dut.busy_o
  } != {
      shadow.error_ready_o,
      shadow.read_done_ready_o,
      shadow.decode_ready_o,
      shadow.bch_ready_o,
      shadow.admission_ready_o,
      shadow.write_valid_o,
      shadow.write_context_o,
      shadow.write_entry_o,
      shadow.append_valid_o,
      shadow.append_queue_o,
      shadow.append_context_o,
      shadow.descriptor_write_o,
      shadow.descriptor_write_address_o,
      shadow.descriptor_write_data_o,
      shadow.descriptor_read_o,
      shadow.descriptor_read_address_o,
      shadow.ready_valid_o,
      shadow.ready_o,
      shadow.release_valid_o,
      shadow.release_buffer_o,
      shadow.open_valid_o,
      shadow.open_o,
      shadow.finish_valid_o,
      shadow.finish_o,
      shadow.refresh_valid_o,
      shadow.refresh_o,
      shadow.booked_o,
      shadow.refund_valid_o,
      shadow.refund_partition_o,
      shadow.refund_step_o,
      shadow.patrol_result_valid_o,
      shadow.patrol_result_o,
      shadow.busy_o
  };

  int mismatch_cycles;
  int differ_cycles;

  always @(posedge clk) begin
    if (rst_n && tmr_mismatch) mismatch_cycles <= mismatch_cycles + 1;
    if (rst_n && outputs_differ) differ_cycles <= differ_cycles + 1;
  end

  // Keep the context table and the descriptor RAM timing of the ladder
  bit break_descriptor = 1'b0;

  always @(posedge clk) begin
    if (write_valid) entry[write_context] <= write_entry;
    descriptor_error <= descriptor_read && break_descriptor;
  end

  // Record what the stage hands out
  patrol_result_t results[$];
  slot_finish_t finishes[$];
  refresh_request_t refreshes[$];
  context_t appends[$];
  context_t bookings[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (result_valid) results.push_back(result);
      if (finish_valid) finishes.push_back(finish);
      if (refresh_valid) refreshes.push_back(refresh);
      if (append_valid) appends.push_back(append_context);
      if (booked) bookings.push_back(write_context);
    end
  end

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[cycle %0d] FAIL %s", cycle, text);
    end
  endtask

  task automatic clear_records();
    results.delete();
    finishes.delete();
    refreshes.delete();
    appends.delete();
    bookings.delete();
  endtask

  task automatic settle();
    repeat (8) @(posedge clk);
    #1;
  endtask

  // Offer a BCH result for a patrol context that has reached its refresh step
  task automatic run_patrol_refresh(input bit broken);
    cpl_status_e expected;
    string word;

    word = broken ? "unreadable" : "intact";
    $display("case patrol refresh, descriptor word %s", word);
    clear_records();
    break_descriptor = broken;
    config_settings[RefreshPartition].refresh_step = step_t'(1);
    entry[RefreshContext] = '{
        state: ContextChecking,
        step: step_t'(1),
        partition: RefreshPartition,
        channel: channel_t'(3),
        iterations: iteration_t'(4),
        corrected: CorrectedWidth'(17)
    };
    bch[0] = '{
        context_id: RefreshContext,
        step: step_t'(1),
        status: BchCorrected,
        corrected: '0
    };
    bch_valid[0] = 1'b1;
    while (!bch_ready[0]) begin
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    bch_valid[0] = 1'b0;
    settle();

    // Expect a memory error in the finish and the patrol result after a lost descriptor word
    expected = broken ? StatusMemoryError : StatusOk;
    check(finishes.size() == 1 && finishes[0].status == expected, $sformatf(
          "%0d finishes, status %s, expected one with %s",
          finishes.size(),
          finishes.size() > 0 ? finishes[0].status.name() : "none",
          expected.name()
          ));
    check(results.size() == 1, $sformatf("%0d patrol results, expected 1", results.size()));
    if (results.size() == 1) begin
      check(
          results[0].status == expected && results[0].partition == RefreshPartition &&
            results[0].step == step_t'(1) && results[0].corrected == CorrectedWidth'(17),
          $sformatf(
          "patrol result status %s partition %0d step %0d corrected %0d, expected %s 2 1 17",
          results[0].status.name(),
          results[0].partition,
          results[0].step,
          results[0].corrected,
          expected.name()
          ));
    end
    check(refreshes.size() == (broken ? 0 : 1), $sformatf(
          "%0d refresh requests, expected %0d", refreshes.size(), broken ? 0 : 1));
    if (!broken && refreshes.size() == 1) begin
      check(
          refreshes[0].address == PatrolAddress && refreshes[0].reason_step &&
            refreshes[0].partition == RefreshPartition,
          "refresh request names the patrol block");
    end
    entry[RefreshContext].state = ContextFree;
    config_settings[RefreshPartition].refresh_step = '0;
    break_descriptor = 1'b0;
  endtask

  // Move the booking offer to another parked patrol step between the pick and its use
  task automatic run_booking_switch();
    $display("case booking offer moves to a lower partition");
    clear_records();
    for (int p = 1; p <= 5; p += 4) begin
      entry[context_t'(NumHostContexts)+context_t'(p)] = '{
          state: ContextParked,
          step: '0,
          partition: partition_t'(p),
          channel: channel_t'(p),
          iterations: '0,
          corrected: '0
      };
    end

    // Offer the high partition for one cycle, then the low one, as a grant arriving late does
    booking_valid   = 1'b1;
    booking_context = HighPatrol;
    @(posedge clk);
    #1;
    booking_context = LowPatrol;
    for (int k = 0; k < 20; k++) begin
      if (booking_valid && entry[booking_context].state != ContextParked) begin
        booking_context = (entry[LowPatrol].state == ContextParked) ? LowPatrol : HighPatrol;
        booking_valid   = entry[booking_context].state == ContextParked;
      end
      @(posedge clk);
      #1;
    end
    booking_valid = 1'b0;
    settle();
    check(bookings.size() == 2 && bookings[0] == LowPatrol && bookings[1] == HighPatrol, $sformatf(
          "bookings taken for %p, expected %0d then %0d", bookings, LowPatrol, HighPatrol));
    check(
        appends.size() == 2 && entry[LowPatrol].state == ContextQueued &&
              entry[HighPatrol].state == ContextQueued,
        $sformatf(
        "%0d appends, states %s and %s, expected both queued once",
        appends.size(),
        entry[LowPatrol].state.name(),
        entry[HighPatrol].state.name()
        ));
    entry[LowPatrol].state  = ContextFree;
    entry[HighPatrol].state = ContextFree;
  endtask

  // Invert every bit of one copy of a voted register
  localparam int NumVoted = 10;
  localparam string VotedNames[NumVoted] = '{
      "flags",
      "pick",
      "ready",
      "release",
      "open",
      "finish",
      "held finish",
      "refresh",
      "pending",
      "arbiter pointer"
  };

  task automatic flip_copy(input int register_index, input int copy);
    case (3 * register_index + copy)
      0: dut.u_flags.u_copy_a.copy_q = ~dut.u_flags.u_copy_a.copy_q;
      1: dut.u_flags.u_copy_b.copy_q = ~dut.u_flags.u_copy_b.copy_q;
      2: dut.u_flags.u_copy_c.copy_q = ~dut.u_flags.u_copy_c.copy_q;
      3: dut.u_pick.u_copy_a.copy_q = ~dut.u_pick.u_copy_a.copy_q;
      4: dut.u_pick.u_copy_b.copy_q = ~dut.u_pick.u_copy_b.copy_q;
      5: dut.u_pick.u_copy_c.copy_q = ~dut.u_pick.u_copy_c.copy_q;
      6: dut.u_ready.u_copy_a.copy_q = ~dut.u_ready.u_copy_a.copy_q;
      7: dut.u_ready.u_copy_b.copy_q = ~dut.u_ready.u_copy_b.copy_q;
      8: dut.u_ready.u_copy_c.copy_q = ~dut.u_ready.u_copy_c.copy_q;
      9: dut.u_release.u_copy_a.copy_q = ~dut.u_release.u_copy_a.copy_q;
      10: dut.u_release.u_copy_b.copy_q = ~dut.u_release.u_copy_b.copy_q;
      11: dut.u_release.u_copy_c.copy_q = ~dut.u_release.u_copy_c.copy_q;
      12: dut.u_open.u_copy_a.copy_q = ~dut.u_open.u_copy_a.copy_q;
      13: dut.u_open.u_copy_b.copy_q = ~dut.u_open.u_copy_b.copy_q;
      14: dut.u_open.u_copy_c.copy_q = ~dut.u_open.u_copy_c.copy_q;
      15: dut.u_finish.u_copy_a.copy_q = ~dut.u_finish.u_copy_a.copy_q;
      16: dut.u_finish.u_copy_b.copy_q = ~dut.u_finish.u_copy_b.copy_q;
      17: dut.u_finish.u_copy_c.copy_q = ~dut.u_finish.u_copy_c.copy_q;
      18: dut.u_held_finish.u_copy_a.copy_q = ~dut.u_held_finish.u_copy_a.copy_q;
      19: dut.u_held_finish.u_copy_b.copy_q = ~dut.u_held_finish.u_copy_b.copy_q;
      20: dut.u_held_finish.u_copy_c.copy_q = ~dut.u_held_finish.u_copy_c.copy_q;
      21: dut.u_refresh.u_copy_a.copy_q = ~dut.u_refresh.u_copy_a.copy_q;
      22: dut.u_refresh.u_copy_b.copy_q = ~dut.u_refresh.u_copy_b.copy_q;
      23: dut.u_refresh.u_copy_c.copy_q = ~dut.u_refresh.u_copy_c.copy_q;
      24: dut.u_pending.u_copy_a.copy_q = ~dut.u_pending.u_copy_a.copy_q;
      25: dut.u_pending.u_copy_b.copy_q = ~dut.u_pending.u_copy_b.copy_q;
      26: dut.u_pending.u_copy_c.copy_q = ~dut.u_pending.u_copy_c.copy_q;
      27: dut.u_arbiter.u_pointer.u_copy_a.copy_q = ~dut.u_arbiter.u_pointer.u_copy_a.copy_q;
      28: dut.u_arbiter.u_pointer.u_copy_b.copy_q = ~dut.u_arbiter.u_pointer.u_copy_b.copy_q;
      29: dut.u_arbiter.u_pointer.u_copy_c.copy_q = ~dut.u_arbiter.u_pointer.u_copy_c.copy_q;
      default: $fatal(1, "no voted register %0d copy %0d", register_index, copy);
    endcase
  endtask

  // Run the cases with one copy of a register inverted at every falling edge
  task automatic run_upsets(input int register_index);
    int flips;
    int mismatch_before;
    int differ_before;
    bit running;

    $display("case upsets of the %s register", VotedNames[register_index]);
    flips = 0;
    mismatch_before = mismatch_cycles;
    differ_before = differ_cycles;
    running = 1'b1;
    fork
      begin
        run_patrol_refresh(1'b0);
        run_patrol_refresh(1'b1);
        run_booking_switch();
        running = 1'b0;
      end
      begin
        while (running) begin
          @(negedge clk);
          if (running) begin
            flip_copy(register_index, flips % 3);
            flips++;
          end
        end
      end
    join
    check(mismatch_cycles - mismatch_before == flips && differ_cycles == differ_before, $sformatf(
          "%s register: %0d flips, %0d mismatch cycles, %0d cycles with other outputs",
          VotedNames[register_index],
          flips,
          mismatch_cycles - mismatch_before,
          differ_cycles - differ_before
          ));

    // Expect exactly one mismatch cycle from a lone upset
    mismatch_before = mismatch_cycles;
    @(negedge clk);
    flip_copy(register_index, 1);
    #1;
    check(tmr_mismatch && !outputs_differ, $sformatf(
          "%s register: lone upset gave mismatch %0d, other outputs %0d",
          VotedNames[register_index],
          tmr_mismatch,
          outputs_differ
          ));
    settle();
    check(mismatch_cycles - mismatch_before == 1 && differ_cycles == differ_before, $sformatf(
          "%s register: lone upset gave %0d mismatch cycles, expected 1",
          VotedNames[register_index],
          mismatch_cycles - mismatch_before
          ));
  endtask

  initial begin
    int mismatch_start;
    int differ_start;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    mismatch_start = mismatch_cycles;
    differ_start   = differ_cycles;

    run_patrol_refresh(1'b0);
    run_patrol_refresh(1'b1);
    run_booking_switch();
    check(mismatch_cycles == mismatch_start && differ_cycles == differ_start,
          "no TMR mismatch and no difference from the reference without upsets");

    for (int r = 0; r < NumVoted; r++) run_upsets(r);

    check(!tmr_mismatch && !busy, "stage idle without a TMR mismatch");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "ladder event stage test failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
