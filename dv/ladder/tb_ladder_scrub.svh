// Directed context RAM tests

// Find a name in a comma-separated list of known issues
function automatic bit is_listed(input string list, input string name);
  string padded = {",", list, ","};
  string key = {",", name, ","};
  for (int i = 0; i + key.len() <= padded.len(); i++)
    if (padded.substr(i, i + key.len() - 1) == key) return 1'b1;
  return 1'b0;
endfunction

// Append to a queue while the scrubber holds the tail's link word
task automatic run_scrub_race(input int unsigned variant);
  int unsigned t;
  int unsigned first;
  context_t tail;
  bit timed_out;
  bit reached;
  int unsigned errors_before;
  errors_before = errors;
  t = num_tests;
  for (int unsigned k = 0; k < num_tests; k++) begin
    if (test_name[k] == "scrub_race") t = k;
  end
  if (t == num_tests || test_count[t] != 3) begin
    $display("test scrub_race_%0d: ERROR no scrub_race test of three descriptors", variant);
    failed++;
    return;
  end
  $display("test scrub_race_%0d: append %s the scrubber's capture of the tail link", variant,
           (variant == 0) ? "in the cycle of" : "one cycle after");
  first = test_first[t];
  active_first = first;
  active_last = first + 3;
  for (int unsigned k = first; k < first + 3; k++) begin
    case_progress[k] = 0;
    case_finished[k] = 1'b0;
    case_refresh_seen[k] = 1'b0;
    case_lost[k] = 1'b0;
  end
  finished_count = 0;
  refresh_count = 0;
  hold_active = 1'b0;
  pace_retire = 1'b0;
  apply_reset(t);
  #2;
  scrub_enable  = 1'b1;
  reserve_block = '1;
  for (int unsigned p = 0; p < NumPartitions; p++) host_list[p].delete();
  host_list[case_header[first].partition].push_back(first);
  host_list[case_header[first].partition].push_back(first + 1);
  drive_sources();
  models_enabled = 1'b1;

  // Queue two reads that cannot issue
  repeat (400) @(posedge clk);
  #2;
  if (open_list[case_header[first].partition].size() != 0 ||
        ring_list[case_header[first].partition].size() != 2) begin
    fail("the first two descriptors were not admitted");
  end
  tail = context_t'(ring_list[case_header[first].partition][1]);
  $display("  queue holds contexts %0d and %0d, flipping one bit of link word %0d",
           ring_list[case_header[first].partition][0], tail, tail);
  dut.u_queues.u_link_ram.u_array.words_q[tail][0] =
        ~dut.u_queues.u_link_ram.u_array.words_q[tail][0];

  // Wait for the scrubber to read the tail word
  reached = 1'b0;
  for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !reached; wait_cycles++) begin
    @(posedge clk);
    #2;
    reached = dut.u_queues.u_link_ram.u_sweep.state_q.scrub_read &&
          dut.u_queues.u_link_ram.u_sweep.state_q.address == tail;
  end
  if (!reached) fail("the scrubber never read the tail link word");
  if (variant == 1) begin
    @(posedge clk);
    #2;
    if (!dut.u_queues.u_link_ram.u_sweep.state_q.writeback) begin
      fail("the scrubber holds no write-back, so the race was not reached");
    end
  end

  // Append the third read in this cycle
  host_list[case_header[first].partition].push_back(first + 2);
  descriptor_valid[case_header[first].partition] = 1'b1;
  descriptor[case_header[first].partition] = case_header[first+2].descriptor;
  @(posedge clk);
  #2;
  if (ring_list[case_header[first].partition].size() != 3) begin
    fail("the third descriptor was not admitted in the race cycle");
  end
  repeat (20) @(posedge clk);
  #2;
  reserve_block = '0;

  wait_done(t, first, timed_out);
  if (timed_out) fail("watchdog expired, the appended read never issued");
  check_end(t);
  $display("  %0d finishes, %0d errors", finished_count, errors - errors_before);
  scrub_enable = 1'b0;
  if (errors == errors_before) passed++;
  else failed++;
endtask

// Break a descriptor word and a link word of a waiting queue
task automatic run_ram_errors();
  int unsigned t;
  int unsigned first;
  context_t broken_descriptor;
  context_t broken_link;
  bit timed_out;
  int unsigned errors_before;
  errors_before = errors;
  t = num_tests;
  for (int unsigned k = 0; k < num_tests; k++) begin
    if (test_name[k] == "ram_errors") t = k;
  end
  if (t == num_tests || test_count[t] != 6) begin
    $display("test ram_errors: ERROR no ram_errors test of six descriptors");
    failed++;
    return;
  end
  $display("test ram_errors: double-bit errors in a descriptor word and a queue link word");
  first = test_first[t];
  active_first = first;
  active_last = first + 6;
  for (int unsigned k = first; k < first + 6; k++) begin
    case_progress[k] = 0;
    case_finished[k] = 1'b0;
    case_refresh_seen[k] = 1'b0;
    case_lost[k] = 1'b0;
  end
  finished_count = 0;
  refresh_count = 0;
  hold_active = 1'b0;
  pace_retire = 1'b0;
  apply_reset(t);
  reserve_block = '1;
  load_test(t, 1'b0);
  drive_sources();
  models_enabled = 1'b1;

  // Queue every read, then break two words
  repeat (400) @(posedge clk);
  #2;
  if (ring_list[case_header[first].partition].size() != 6) fail("descriptors not admitted");
  broken_descriptor = context_t'(ring_list[case_header[first].partition][1]);
  broken_link = context_t'(ring_list[case_header[first].partition][2]);
  $display("  breaking descriptor word %0d and link word %0d", broken_descriptor, broken_link);
  dut.u_descriptor_ram.u_array.words_q[broken_descriptor][1:0] =
        ~dut.u_descriptor_ram.u_array.words_q[broken_descriptor][1:0];
  dut.u_queues.u_link_ram.u_array.words_q[broken_link][1:0] =
        ~dut.u_queues.u_link_ram.u_array.words_q[broken_link][1:0];
  reserve_block = '0;

  wait_done(t, first, timed_out);
  if (timed_out) fail("watchdog expired after the RAM errors");
  check_end(t);
  $display("  %0d finishes, %0d errors", finished_count, errors - errors_before);
  if (errors == errors_before) passed++;
  else failed++;
endtask

// Break a descriptor word between the decode and the refresh read
task automatic run_refresh_error(input string known_issues);
  int unsigned t;
  int unsigned first;
  context_t broken;
  bit timed_out;
  bit reached;
  int unsigned errors_before;
  errors_before = errors;
  t = num_tests;
  for (int unsigned k = 0; k < num_tests; k++) begin
    if (test_name[k] == "refresh_error") t = k;
  end
  if (t == num_tests || test_count[t] != 1) begin
    $display("test refresh_error: ERROR no refresh_error test of one descriptor");
    failed++;
    return;
  end
  $display("test refresh_error: double-bit error in a descriptor word before its refresh read");
  first = test_first[t];
  active_first = first;
  active_last = first + 1;
  case_progress[first] = 0;
  case_finished[first] = 1'b0;
  case_refresh_seen[first] = 1'b0;
  case_lost[first] = 1'b0;
  finished_count = 0;
  refresh_count = 0;
  hold_active = 1'b0;
  pace_retire = 1'b0;
  apply_reset(t);
  load_test(t, 1'b0);
  drive_sources();
  models_enabled = 1'b1;

  // Wait for the decode of step 1 to converge
  reached = 1'b0;
  broken = '0;
  for (int unsigned wait_cycles = 0; wait_cycles < 50000 && !reached; wait_cycles++) begin
    @(posedge clk);
    #2;
    for (int unsigned i = 0; i < NumContexts; i++) begin
      if (context_case[i] == first && dut.entry_q[i].state == pgh_ladder_pkg::ContextChecking &&
          dut.entry_q[i].step == step_t'(1)) begin
        reached = 1'b1;
        broken  = context_t'(i);
      end
    end
  end
  if (!reached) begin
    fail("the decode of step 1 never converged");
    failed++;
    return;
  end

  // Flip two bits of its descriptor word while the BCH result is pending
  $display("  context %0d waits for its BCH result at step 1, breaking its descriptor word",
           broken);
  dut.u_descriptor_ram.u_array.words_q[broken][1:0] =
        ~dut.u_descriptor_ram.u_array.words_q[broken][1:0];

  wait_done(t, first, timed_out);
  if (timed_out) fail("watchdog expired after the descriptor word error");
  check_end(t);
  $display("  %0d finishes, %0d refresh requests, %0d errors", finished_count, refresh_count,
           errors - errors_before);
  if (errors == errors_before) begin
    passed++;
  end else if (is_listed(known_issues, "refresh_error")) begin
    known++;
    $display("KNOWN ISSUE refresh_error: the record of a failed refresh read keeps its sector");
  end else begin
    failed++;
  end
endtask
