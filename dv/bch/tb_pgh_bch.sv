// BCH decoder testbench

module tb_pgh_bch;

  import pgh_pkg::*;
  import bch_cases_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned TargetCycles = 697;
  localparam int unsigned InitCycles = 2 * SectorBeats;
  localparam int unsigned ThroughputSectors = 8;

  typedef struct {
    int case_number;
    int status;
    int count;
    unload_header_t header;
    int beats_seen;
    bit late_error;
    bit bad;
  } expected_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  unload_header_t in_header;
  logic in_first;
  logic in_last;
  logic [UnloadWidth-1:0] in_data;
  logic in_error;
  logic sector_valid;
  logic sector_ready;
  context_t sector_context;
  logic sector_last;
  logic [AxiDataWidth-1:0] sector_data;
  logic result_valid;
  logic result_ready;
  bch_result_t result;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  ram_event_t [NumBchRams-1:0] ram_event;
  logic tmr_mismatch;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int gap_percent = 0;
  int stall_percent = 0;
  int result_stall_percent = 0;
  bit abort_drive = 1'b0;
  expected_t pending[$];
  longint result_cycles[$];
  int corrected_events = 0;
  int uncorrectable_events = 0;
  int mismatch_cycles = 0;

  pgh_bch dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .in_valid_i         (in_valid),
      .in_ready_o         (in_ready),
      .in_header_i        (in_header),
      .in_first_i         (in_first),
      .in_last_i          (in_last),
      .in_data_i          (in_data),
      .in_error_i         (in_error),
      .sector_valid_o     (sector_valid),
      .sector_ready_i     (sector_ready),
      .sector_context_o   (sector_context),
      .sector_last_o      (sector_last),
      .sector_data_o      (sector_data),
      .result_valid_o     (result_valid),
      .result_ready_i     (result_ready),
      .result_o           (result),
      .ram_event_o        (ram_event),
      .tmr_mismatch_o     (tmr_mismatch)
  );

  // Merge the memory events
  always_comb begin
    ecc_corrected = 1'b0;
    ecc_uncorrectable = 1'b0;
    for (int unsigned ram = 0; ram < NumBchRams; ram++) begin
      ecc_corrected |= ram_event[ram].corrected;
      ecc_uncorrectable |= ram_event[ram].uncorrectable;
    end
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Randomize the ready inputs
  always @(negedge clk) begin
    sector_ready <= ($urandom_range(99) >= stall_percent);
    result_ready <= ($urandom_range(99) >= result_stall_percent);
  end

  // Count solver results above the correction radius
  int wide_locators = 0;
  always @(posedge clk) begin
    if (rst_n && dut.solver_done && int'(dut.degree) > int'(BchT)) begin
      wide_locators++;
    end
  end

  // Check sector beats against the oldest pending case
  always @(posedge clk) begin
    if (rst_n && sector_valid && sector_ready) begin
      if (pending.size() == 0) begin
        $display("ERROR: sector beat with no case pending");
        failed++;
      end else begin
        bch_case_t expected_case;
        expected_case = cases[pending[0].case_number];
        if (!(pending[0].status inside {0, 2}) && !pending[0].late_error
            || pending[0].beats_seen >= SectorBeats) begin
          $display("ERROR: case %0d: unexpected sector beat %0d", expected_case.index,
                   pending[0].beats_seen);
          pending[0].bad = 1'b1;
        end else if (sector_data !== expected_case.sector[pending[0].beats_seen]
                         && !(pending[0].late_error && sector_last) ||
                     sector_context !== pending[0].header.context_id ||
                     sector_last !== (pending[0].beats_seen == SectorBeats - 1)) begin
          if (!pending[0].bad) begin
            $display("ERROR: case %0d beat %0d: got %h last %0d, expected %h", expected_case.index,
                     pending[0].beats_seen, sector_data, sector_last,
                     expected_case.sector[pending[0].beats_seen]);
          end
          pending[0].bad = 1'b1;
        end
        pending[0].beats_seen++;
      end
    end
  end

  // Results that matched the model, by corrected count and failure
  covergroup cp_bch_result with function sample (int corrected, bit decode_failed);
    option.per_instance = 1;
    corrected_bits: coverpoint corrected iff (!decode_failed) {bins count[] = {[0 : 8]};}
    failure: coverpoint decode_failed {bins nine_or_more = {1};}
  endgroup

  cp_bch_result bch_result_cover = new();

  // Check each result and retire its case
  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      result_cycles.push_back(cycle);
      if (pending.size() == 0) begin
        $display("ERROR: result with no case pending");
        failed++;
      end else begin
        expected_t expected;
        expected = pending.pop_front();
        if (result.status !== bch_status_e'(expected.status) ||
            result.corrected !== BchCountWidth'(expected.count) ||
            result.context_id !== expected.header.context_id ||
            result.step !== expected.header.step) begin
          $display("ERROR: case %0d: result status %0d count %0d context %0d, expected %0d %0d %0d",
                   cases[expected.case_number].index, result.status, result.corrected,
                   result.context_id, expected.status, expected.count, expected.header.context_id);
          expected.bad = 1'b1;
        end
        if (expected.beats_seen != ((expected.status inside {0, 2} || expected.late_error) ?
                                    SectorBeats : 0)) begin
          $display("ERROR: case %0d: %0d sector beats before the result",
                   cases[expected.case_number].index, expected.beats_seen);
          expected.bad = 1'b1;
        end
        if (expected.bad) begin
          failed++;
        end else begin
          passed++;
          if (!cases[expected.case_number].raw && !expected.late_error &&
              result.status inside {BchCorrected, BchFailed})
            bch_result_cover.sample(int'(result.corrected), result.status == BchFailed);
        end
        $display("  case %0d: status %0d, %0d corrected, %s", cases[expected.case_number].index,
                 result.status, result.corrected, expected.bad ? "FAIL" : "ok");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      corrected_events <= corrected_events + int'(ecc_corrected);
      uncorrectable_events <= uncorrectable_events + int'(ecc_uncorrectable);
      mismatch_cycles <= mismatch_cycles + int'(tmr_mismatch);
    end
  end

  // Send one codeword with random gaps
  task automatic send_case(input int case_number, input int status_override = -1,
                           input int error_beat = -1, input bit late_error = 1'b0);
    expected_t expected;
    bch_case_t this_case;
    bit accepted;
    this_case = cases[case_number];
    expected.case_number = case_number;
    expected.status = (status_override >= 0) ? status_override : this_case.status;
    expected.count = (status_override >= 0) ? 0 : this_case.count;
    expected.header.context_id = context_t'(this_case.context_id);
    expected.header.partition = partition_t'($urandom);
    expected.header.step = step_t'($urandom_range(9));
    expected.header.raw = this_case.raw;
    expected.beats_seen = 0;
    expected.late_error = late_error;
    expected.bad = 1'b0;
    for (int beat = 0; beat < UnloadBeats; beat++) begin
      while (gap_percent > 0 && $urandom_range(
          99
      ) < gap_percent) begin
        in_valid = 1'b0;
        @(negedge clk);
        if (abort_drive) return;
      end
      in_valid  = 1'b1;
      in_header = expected.header;
      in_first  = beat == 0;
      in_last   = beat == UnloadBeats - 1;
      in_data   = this_case.beats[beat];
      in_error  = beat == error_beat;
      // Sample the ready between edges, where it is settled
      accepted  = 1'b0;
      while (!accepted && !abort_drive) begin
        #1;
        accepted = in_ready;
        @(negedge clk);
      end
      if (beat == 0 && !abort_drive) begin
        pending.push_back(expected);
      end
      if (abort_drive) break;
    end
    in_valid = 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (pending.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (pending.size() != 0) begin
      $display("ERROR: %0d cases still pending after %0d cycles", pending.size(), limit);
      failed += pending.size();
      pending.delete();
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Drive a sector from the first cycle after reset and time the ready
  task automatic send_after_reset(input int case_number);
    int wait_cycles = 0;
    fork
      send_case(case_number);
      begin
        #1;
        while (!(in_valid && in_ready)) begin
          @(negedge clk);
          #1;
          wait_cycles++;
        end
      end
    join_any
    if (wait_cycles < InitCycles) begin
      $display("ERROR: input ready after %0d cycles, before the buffer was cleared", wait_cycles);
      failed++;
    end else begin
      $display("  input ready after %0d cycles", wait_cycles);
      passed++;
    end
    wait fork;
  endtask

  // Name one macro column of the sector buffer. One row of macros holds every word.
`ifdef PGH_SRAM_MACROS
`define BUFFER_COLUMN(column) \
  dut.u_buffer.u_array.gen_macros.gen_row_tiles[0].gen_column_tiles[column].gen_512x32.u_macro \
      .u_core.words_q
`define BUFFER_HOLD dut.u_buffer.u_array.gen_macros.gen_hold
`endif

  // Flip one stored bit of a sector buffer word
  task automatic flip_buffer_bit(input int word, input int bit_index);
`ifdef PGH_SRAM_MACROS
    // Flip a held write of the word too, because it reaches the macros one cycle later
    if (`BUFFER_HOLD.pending_write_q && int'(`BUFFER_HOLD.pending_address_q) == word) begin
      `BUFFER_HOLD.pending_data_q[bit_index] ^= 1'b1;
    end
    case (bit_index / 32)
      0: `BUFFER_COLUMN(0)[word][bit_index%32] ^= 1'b1;
      1: `BUFFER_COLUMN(1)[word][bit_index%32] ^= 1'b1;
      2: `BUFFER_COLUMN(2)[word][bit_index%32] ^= 1'b1;
      3: `BUFFER_COLUMN(3)[word][bit_index%32] ^= 1'b1;
      4: `BUFFER_COLUMN(4)[word][bit_index%32] ^= 1'b1;
      default: $fatal(1, "sector buffer has no stored bit %0d", bit_index);
    endcase
`else
    dut.u_buffer.u_array.words_q[word][bit_index] ^= 1'b1;
`endif
  endtask

  // Find a case by outcome
  function automatic int find_case(input int status, input int min_count, input int max_count);
    foreach (cases[c]) begin
      if (cases[c].status == status && cases[c].count >= min_count &&
          cases[c].count <= max_count && !cases[c].raw) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int find_raw_case();
    foreach (cases[c]) begin
      if (cases[c].raw) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Measure steady cycles per sector for one case sent back to back
  task automatic measure(input string label, input int case_number);
    longint span;
    if (case_number < 0) begin
      $display("ERROR: no case for the %s throughput run", label);
      failed++;
      return;
    end
    result_cycles.delete();
    for (int n = 0; n < ThroughputSectors; n++) begin
      send_case(case_number);
    end
    wait_idle(ThroughputSectors * 2000);
    if (result_cycles.size() != ThroughputSectors) begin
      $display("ERROR: %s throughput run returned %0d results", label, result_cycles.size());
      failed++;
      return;
    end
    span = (result_cycles[ThroughputSectors-1] - result_cycles[1]) / (ThroughputSectors - 2);
    $display("  %s: %0d cycles per sector (target %0d)", label, span, TargetCycles);
    if (span <= TargetCycles) begin
      passed++;
    end else begin
      $display("ERROR: %s throughput misses the target", label);
      failed++;
    end
  endtask

  initial begin
    string path;
    int load_errors;
    int error_case;
    int mismatch_before;
    int clean_case;
    int flagged_cases[4];
    int expected_wide;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_header = '0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_data = '0;
    in_error = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      path = "bch_cases.txt";
    end
    load_errors = load_cases(path);
    $display("Loaded %0d cases from %s", cases.size(), path);
    if (load_errors != 0) begin
      $display("%0d passed, %0d failed", passed, load_errors);
      $fatal(1, "bad case file");
    end

    // Reset and hold a sector at the port from the first cycle
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("Phase 1: sector at the port from the first cycle after reset");
    send_after_reset(0);
    wait_idle(5000);

    $display("Phase 2: every case with input gaps and output backpressure");
    gap_percent = 30;
    stall_percent = 40;
    result_stall_percent = 50;
    wide_locators = 0;
    foreach (cases[c]) begin
      send_case(c);
    end
    wait_idle(cases.size() * 3000);
    expected_wide = 0;
    foreach (cases[c]) begin
      if (cases[c].degree > int'(BchT)) expected_wide++;
    end
    $display("  %0d locators above degree %0d, %0d expected", wide_locators, BchT, expected_wide);
    if (expected_wide > 0 && wide_locators == expected_wide) begin
      passed++;
    end else begin
      $display("ERROR: %0d locators above degree %0d, expected %0d", wide_locators, BchT,
               expected_wide);
      failed++;
    end

    $display("Phase 3: every case back to back");
    gap_percent = 0;
    stall_percent = 0;
    result_stall_percent = 0;
    foreach (cases[c]) begin
      send_case(c);
    end
    wait_idle(cases.size() * 2000);

    $display("Phase 4: throughput");
    error_case = find_case(0, BchT, BchT);
    if (error_case < 0) error_case = find_case(0, 1, BchT);
    clean_case = find_case(0, 0, 0);
    measure("with errors", error_case);
    measure("without errors", clean_case);

    $display("Phase 5: reset in mid-sector, then a sector at once");
    gap_percent   = 10;
    stall_percent = 20;
    fork
      send_case(error_case);
      begin
        repeat (150) @(posedge clk);
        abort_drive = 1'b1;
        apply_reset();
      end
    join
    abort_drive = 1'b0;
    send_after_reset(error_case);
    wait_idle(5000);

    $display("Phase 6: reset while a sector streams out");
    send_case(clean_case);
    while (!(sector_valid && sector_ready)) @(posedge clk);
    repeat (20) @(posedge clk);
    apply_reset();
    foreach (cases[c]) begin
      send_case(c);
    end
    wait_idle(cases.size() * 3000);

    $display("Phase 7: buffer ECC errors");
    gap_percent   = 0;
    stall_percent = 0;
    apply_reset();
    fork
      send_case(error_case, int'(BchMemoryError));
      begin
        while (!(in_valid && in_ready && in_last)) @(posedge clk);
        @(negedge clk);
        flip_buffer_bit(5, 0);
        flip_buffer_bit(5, 9);
      end
    join
    wait_idle(5000);
    if (uncorrectable_events == 0) begin
      $display("ERROR: no uncorrectable ECC event reported");
      failed++;
    end
    // The failed sector freed slot 0, so the next one lands there again
    fork
      send_case(error_case);
      begin
        while (!(in_valid && in_ready && in_last)) @(posedge clk);
        @(negedge clk);
        flip_buffer_bit(7, 3);
      end
    join
    wait_idle(5000);
    if (corrected_events == 0) begin
      $display("ERROR: no corrected ECC event reported");
      failed++;
    end else begin
      passed++;
    end
    if (mismatch_cycles != 0) begin
      $display("ERROR: TMR mismatch without an upset");
      failed++;
    end

    $display("Phase 8: input beats flagged with a memory error");
    gap_percent = 20;
    stall_percent = 30;
    result_stall_percent = 30;
    flagged_cases = '{clean_case, error_case, find_case(1, 0, UnloadBeats), find_raw_case()};
    foreach (flagged_cases[n]) begin
      if (flagged_cases[n] < 0) begin
        $display("ERROR: no case of kind %0d for the flagged input", n);
        failed++;
        continue;
      end
      send_case(flagged_cases[n], int'(BchMemoryError), (n % 2 == 0) ? 0 : UnloadBeats - 1);
      send_case(flagged_cases[n]);
    end
    wait_idle(8 * 3000);
    gap_percent = 0;
    stall_percent = 0;
    result_stall_percent = 0;

    $display("Phase 9: upset of one TMR copy during the search");
    fork
      send_case(error_case);
      begin
        while (!dut.u_chien.busy_o) @(posedge clk);
        repeat (100) @(negedge clk);
        dut.u_chien.u_control.u_copy_b.copy_q = ~dut.u_chien.u_control.u_copy_b.copy_q;
      end
    join
    wait_idle(5000);
    if (mismatch_cycles != 1) begin
      $display("ERROR: upset raised %0d mismatch cycles, expected 1", mismatch_cycles);
      failed++;
    end else begin
      $display("  mismatch reported for one cycle");
      passed++;
    end

    // A double-bit error in the last word after the whole-sector check has passed. The whole
    // sector streams, its last beat carries the error, and the result says memory error.
    $display("Phase 10: buffer error in the last word once the sector streams");
    apply_reset();
    fork
      send_case(error_case, int'(BchMemoryError), -1, 1'b1);
      begin
        int last_word;
        while (!(sector_valid && sector_ready)) @(posedge clk);
        @(negedge clk);
        last_word = SectorBeats - 1 + (dut.u_output.control_q.slot ? SectorBeats : 0);
        flip_buffer_bit(last_word, 0);
        flip_buffer_bit(last_word, 1);
      end
    join
    wait_idle(5000);

    $display("Phase 11: upset of one copy of the error lists, the word mask and the last flags");
    mismatch_before = mismatch_cycles;
    fork
      send_case(error_case);
      begin
        while (!dut.u_chien.busy_o) @(posedge clk);
        repeat (100) @(negedge clk);
        dut.u_chien.u_errors.u_copy_b.copy_q = ~dut.u_chien.u_errors.u_copy_b.copy_q;
        while (!(sector_valid && sector_ready)) @(posedge clk);
        @(negedge clk);
        dut.u_output.u_errors.u_copy_b.copy_q = ~dut.u_output.u_errors.u_copy_b.copy_q;
        @(negedge clk);
        dut.u_output.u_mask.u_copy_b.copy_q = ~dut.u_output.u_mask.u_copy_b.copy_q;
        @(negedge clk);
        dut.u_output.u_skid.gen_voted.gen_entry[0].u_entry.u_copy_b.copy_q =
            ~dut.u_output.u_skid.gen_voted.gen_entry[0].u_entry.u_copy_b.copy_q;
        @(negedge clk);
        dut.u_output.u_skid.gen_voted.gen_entry[1].u_entry.u_copy_c.copy_q =
            ~dut.u_output.u_skid.gen_voted.gen_entry[1].u_entry.u_copy_c.copy_q;
      end
    join
    wait_idle(5000);
    if (mismatch_cycles - mismatch_before != 5) begin
      $display("ERROR: five upsets raised %0d mismatch cycles, expected 5",
               mismatch_cycles - mismatch_before);
      failed++;
    end else begin
      $display("  mismatch reported for five cycles");
      passed++;
    end

    // The syndromes have taken the even beat before it is written with its pair, so only the
    // vote keeps an upset there out of the sector
    $display("Phase 12: upset of one copy of the even beat before the buffer write");
    mismatch_before = mismatch_cycles;
    fork
      send_case(error_case);
      begin
        repeat (40) @(negedge clk);
        while (!dut.u_syndrome.write_request_o) @(negedge clk);
        dut.u_syndrome.u_even_data.u_copy_b.copy_q = ~dut.u_syndrome.u_even_data.u_copy_b.copy_q;
      end
    join
    wait_idle(5000);
    if (mismatch_cycles - mismatch_before != 1) begin
      $display("ERROR: upset of the even beat raised %0d mismatch cycles, expected 1",
               mismatch_cycles - mismatch_before);
      failed++;
    end else begin
      $display("  mismatch reported for one cycle");
      passed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "BCH decoder test failed");
    end
    $finish;
  end

endmodule
