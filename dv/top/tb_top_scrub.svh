// Patrol budget, refresh requests and SRAM scrub passes under full playback

localparam int ScrubWindowCycles = 65536;
localparam int ScrubPeriod = 15;
localparam int ScrubPassBound = 131_072;
localparam int PatrolWaitCycles = 600_000;
localparam int PatrolMinReads = 2;
localparam int ScrubMinWindows = 2;
localparam int QuiesceTries = 20_000;
localparam int SectorUserBits = 16384;
localparam logic [11:0] RegScrubIrqStatus = 12'h800;
localparam logic [11:0] RegScrubPeriod = 12'h808;
localparam logic [11:0] RegScrubLimit = 12'h80C;
localparam logic [11:0] RegRefreshCount = 12'h810;
localparam logic [11:0] RegRefreshHead0 = 12'h814;
localparam logic [11:0] RegRefreshHead1 = 12'h818;
localparam logic [11:0] RegRefreshPop = 12'h81C;
localparam logic [11:0] RegRefreshDropped = 12'h820;
localparam logic [11:0] RegRamSources = 12'h824;
localparam logic [11:0] RegRamLate = 12'h830;
localparam logic [11:0] RegPatrolCounters = 12'h840;
localparam logic [11:0] RegRamPasses = 12'hA00;
localparam logic [11:0] PatrolOffsets[4] = '{12'h58, 12'h5C, 12'h60, 12'h68};
localparam int PatrolReads = 0;
localparam int PatrolCorrected = 1;
localparam int PatrolRetried = 2;
localparam int PatrolUncorrectable = 3;
localparam int PatrolErrors = 4;
localparam int PatrolPasses = 7;

// Patrol settings and the model's walk of every region
bit patrol_used[NumPartitions];
logic [31:0] patrol_words[NumPartitions][4];
int patrol_length[NumPartitions];
bit patrol_refreshes[NumPartitions];
int walk_status[NumPartitions][$];
int walk_step[NumPartitions][$];
int walk_ldpc[NumPartitions][$];
int walk_first_read[NumPartitions][$];
int walk_reads[NumPartitions][$];
int read_kind[NumPartitions][$];
int read_offset[NumPartitions][$];
int read_words[NumPartitions][$];
int read_cost[NumPartitions][$];
int patrol_owner[logic [31:0]];
int patrol_position[logic [31:0]];
logic [31:0] refresh_keys[$];
int refresh_reasons[$];
int refresh_requests[$];
bit scrubbed[int];

// Patrol engine cycles per budget window, from the engines' usage reports
bit scrub_watch = 1'b0;
int scrub_windows;
longint patrol_window[NumPartitions];
longint patrol_total[NumPartitions];
longint patrol_peak[NumPartitions];
longint last_rollover;
longint rollovers[$];
longint reset_cycle;

// Patrol reads at the channel ports, costed by the model
int port_reads_at[logic [31:0]];
int port_finished[NumPartitions];
int port_mismatches[NumPartitions];
longint port_window[NumPartitions];
longint port_total[NumPartitions];
longint port_cost[NumPartitions];
longint port_peak[NumPartitions];

// Completion records at the AXI port, and traffic at the ports in each progress bin
localparam int ScrubBinCycles = 8192;
longint record_cycles[$];
int bin_records;
int bin_host_reads;
int bin_patrol_reads;
int bin_beats;

// Scrub passes of every RAM
longint last_pass[int];
longint longest_gap[int];
longint scrub_start;

function automatic logic [31:0] refresh_key(input int p, input int channel, input int die,
                                            input int block);
  return (32'(p) << 24) | (32'(channel) << 20) | (32'(die) << 16) | 32'(block);
endfunction

function automatic string key_text(input logic [31:0] key);
  return $sformatf("partition %0d channel %0d die %0d block %0d", key[31:24], key[23:20],
                   key[19:16], key[15:0]);
endfunction

function automatic longint patrol_budget(input int p);
  return longint'(patrol_words[p][2][19:0]);
endfunction

function automatic logic [11:0] patrol_counter(input int p, input int k);
  return RegPatrolCounters + 12'(32 * p + 4 * k);
endfunction

// Booked cost of the partition's dearest step
function automatic longint dearest_step(input int p);
  int limit = int'(partition_words[p][6][5:0]);
  if (partition_words[p][7][16] && int'(partition_words[p][6][13:8]) > limit)
    limit = int'(partition_words[p][6][13:8]);
  return longint'((limit + 1) * CostPerIteration + CostFill);
endfunction

function automatic bit in_record_ring(input address_t address);
  for (int p = 0; p < NumPartitions; p++) begin
    if (partition_used[p] && address >= cpl_base(p)
        && address < cpl_base(p) + address_t'(CompletionBytes << cpl_log2(p)))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Read one walk line: the codeword's outcome, then each of its channel reads
function automatic bit load_walk(input int fd);
  int p;
  int index;
  int channel;
  int fields[9];
  int count;
  nand_address_t address;
  if ($fscanf(fd, "%d %d", p, index) != 2 || p < 0 || p >= NumPartitions
      || index != walk_status[p].size())
    return 1'b0;
  address = scan_address(fd, channel);
  if ($fscanf(fd, "%d %d %d %d %d", fields[0], fields[1], fields[2], fields[3], count) != 5)
    return 1'b0;
  walk_status[p].push_back(fields[0]);
  walk_step[p].push_back(fields[1]);
  walk_ldpc[p].push_back(fields[2]);
  walk_first_read[p].push_back(read_kind[p].size());
  walk_reads[p].push_back(count);
  if (fields[3] != 0) patrol_refreshes[p] = 1'b1;
  patrol_owner[address_word(channel, address)] = p;
  patrol_position[address_word(channel, address)] = index;
  for (int r = 0; r < count; r++) begin
    if ($fscanf(fd, "%d %d %d %d", fields[4], fields[5], fields[6], fields[7]) != 4)
      return 1'b0;
    read_kind[p].push_back(fields[4]);
    read_offset[p].push_back(fields[5]);
    read_words[p].push_back(fields[6]);
    read_cost[p].push_back(fields[7]);
  end
  return count > 0;
endfunction

// Read the patrol settings, walks, expected queue and scrubbed RAMs that follow the end line
function automatic bit load_patrol(input string path);
  int fd;
  string keyword;
  bit after_end = 1'b0;
  bit ok = 1'b1;
  int p;
  int values[6];
  foreach (patrol_used[q]) begin
    patrol_used[q] = 1'b0;
    patrol_refreshes[q] = 1'b0;
    walk_status[q].delete();
    walk_step[q].delete();
    walk_ldpc[q].delete();
    walk_first_read[q].delete();
    walk_reads[q].delete();
    read_kind[q].delete();
    read_offset[q].delete();
    read_words[q].delete();
    read_cost[q].delete();
  end
  patrol_owner.delete();
  patrol_position.delete();
  refresh_keys.delete();
  refresh_reasons.delete();
  refresh_requests.delete();
  scrubbed.delete();
  fd = $fopen(path, "r");
  if (fd == 0) return 1'b0;
  while ($fscanf(fd, "%s", keyword) == 1) begin
    if (keyword == "end") begin
      after_end = 1'b1;
      continue;
    end
    if (!after_end) continue;
    case (keyword)
      "patrol": begin
        // Read the partition first, because the other targets are indexed by it
        void'($fscanf(fd, "%d", p));
        if ($fscanf(fd, "%h %h %h %h %d", patrol_words[p][0], patrol_words[p][1],
                    patrol_words[p][2], patrol_words[p][3], patrol_length[p]) != 5)
          ok = 1'b0;
        patrol_used[p] = 1'b1;
      end
      "walk": ok &= load_walk(fd);
      "refresh": begin
        if ($fscanf(fd, "%d %d %d %d %d %d", values[0], values[1], values[2], values[3],
                    values[4], values[5]) != 6)
          ok = 1'b0;
        refresh_keys.push_back(refresh_key(values[0], values[1], values[2], values[3]));
        refresh_reasons.push_back(values[4]);
        refresh_requests.push_back(values[5]);
      end
      "scrubbed": begin
        if ($fscanf(fd, "%d", values[0]) != 1) ok = 1'b0;
        scrubbed[values[0]] = 1'b1;
      end
      default: ok = 1'b0;
    endcase
  end
  $fclose(fd);
  for (int q = 0; q < NumPartitions; q++)
    if (patrol_used[q] && walk_status[q].size() != patrol_length[q]) ok = 1'b0;
  return ok && scrubbed.size() > 0;
endfunction

// Write the patrol settings before the apply, and allow reads of every patrol codeword
task automatic scrub_prepare(input string path);
  bit ok;
  ok = load_patrol(path);
  check(ok, $sformatf("patrol section of %s", path));
  for (int p = 0; p < NumPartitions; p++) begin
    if (!patrol_used[p]) continue;
    for (int w = 0; w < 4; w++) write_reg(part_reg(p, PatrolOffsets[w]), patrol_words[p][w]);
  end
  foreach (patrol_owner[word]) known_address[word] = 1'b1;
  write_reg(RegScrubPeriod, 32'(ScrubPeriod));
  write_reg(RegScrubLimit, 32'(ScrubPassBound));
  write_reg(RegControl, 32'h2);
  for (int p = 0; p < NumPartitions; p++) begin
    patrol_window[p] = 0;
    patrol_total[p] = 0;
    patrol_peak[p] = 0;
    port_finished[p] = 0;
    port_mismatches[p] = 0;
    port_window[p] = 0;
    port_total[p] = 0;
    port_cost[p] = 0;
    port_peak[p] = 0;
  end
  port_reads_at.delete();
  record_cycles.delete();
  bin_records = 0;
  bin_host_reads = 0;
  bin_patrol_reads = 0;
  bin_beats = 0;
  rollovers.delete();
  last_pass.delete();
  longest_gap.delete();
  scrub_windows = 0;
  last_rollover = 0;
  scrub_start = cycle;
  scrub_watch = 1'b1;
endtask

// Cost a patrol read at its channel port with the model's step for that codeword
function automatic void count_patrol_read(input int c);
  logic [31:0] word = address_word(c, chan_req[c].address);
  int p;
  int index;
  int step;
  int read;
  if (!patrol_owner.exists(word)) return;
  p = patrol_owner[word];
  index = patrol_position[word];
  step = port_reads_at.exists(word) ? port_reads_at[word] : 0;
  port_reads_at[word] = step + 1;
  step = step % walk_reads[p][index];
  read = walk_first_read[p][index] + step;
  // A codeword whose last read has left finishes before idle, and a parked one does not
  if (step == walk_reads[p][index] - 1) port_finished[p]++;
  if (int'(chan_req[c].kind) != read_kind[p][read]
      || int'(chan_req[c].offset) != read_offset[p][read]) begin
    port_mismatches[p]++;
    $display("[%0t] %s: partition %0d patrol read %0d of codeword %0d is kind %0d offset %0d, model %0d %0d",
             $time, test_name, p, step, index, chan_req[c].kind, chan_req[c].offset,
             read_kind[p][read], read_offset[p][read]);
  end
  port_window[p] += longint'(read_words[p][read]);
  port_total[p] += longint'(read_words[p][read]);
  port_cost[p] += longint'(read_cost[p][read]);
  $display("[%0t] %s: partition %0d patrol read on channel %0d, codeword %0d step %0d, %0d table words",
           $time, test_name, p, c, index, step, read_words[p][read]);
endfunction

// Check both counts of one partition when a budget window closes
task automatic close_patrol_window(input int p);
  longint budget = patrol_budget(p);
  longint limit = 2 * budget + dearest_step(p);
  check(patrol_window[p] <= limit, $sformatf(
        "partition %0d patrol used %0d engine cycles in window %0d, limit %0d",
        p, patrol_window[p], scrub_windows, limit));
  check(patrol_total[p] <= longint'(scrub_windows + 1) * budget, $sformatf(
        "partition %0d patrol used %0d engine cycles in %0d windows, budget %0d each",
        p, patrol_total[p], scrub_windows + 1, budget));
  check(port_window[p] <= limit, $sformatf(
        "partition %0d patrol reads at the ports decode %0d table words in window %0d, limit %0d",
        p, port_window[p], scrub_windows, limit));
  check(port_total[p] <= longint'(scrub_windows + 1) * budget, $sformatf(
        "partition %0d patrol reads at the ports decode %0d table words in %0d windows, budget %0d each",
        p, port_total[p], scrub_windows + 1, budget));
  if (patrol_window[p] > patrol_peak[p]) patrol_peak[p] = patrol_window[p];
  if (port_window[p] > port_peak[p]) port_peak[p] = port_window[p];
  patrol_window[p] = 0;
  port_window[p] = 0;
endtask

// Watch usage reports, channel and AXI ports and RAM events, and close each window
always @(posedge clk) begin
  if (!rst_n) reset_cycle = cycle;
  if (scrub_watch && rst_n) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (u_top.usage_valid[e] && u_top.usage[e].patrol) begin
        patrol_window[u_top.usage[e].partition] += longint'(u_top.usage[e].cycles);
        patrol_total[u_top.usage[e].partition] += longint'(u_top.usage[e].cycles);
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_req_valid[c] && chan_req_ready[c]) begin
        if (patrol_owner.exists(address_word(c, chan_req[c].address))) bin_patrol_reads++;
        else bin_host_reads++;
        count_patrol_read(c);
      end
      if (chan_data_valid[c] && chan_data_ready[c]) bin_beats++;
    end
    if (axi_awvalid && axi_awready && in_record_ring(axi_awaddr)) begin
      record_cycles.push_back(cycle);
      bin_records++;
    end
    if ((cycle - scrub_start) % ScrubBinCycles == ScrubBinCycles - 1) begin
      $display("[%0t] %s: %0d records, %0d host and %0d patrol channel reads, %0d channel beats in %0d cycles",
               $time, test_name, bin_records, bin_host_reads, bin_patrol_reads, bin_beats,
               ScrubBinCycles);
      bin_records = 0;
      bin_host_reads = 0;
      bin_patrol_reads = 0;
      bin_beats = 0;
    end
    for (int r = 0; r < NumRamEvents; r++) begin
      if (u_top.ram_events[r].scrub_pass) begin
        longint previous;
        previous = last_pass.exists(r) ? last_pass[r] : scrub_start;
        if (!longest_gap.exists(r) || cycle - previous > longest_gap[r])
          longest_gap[r] = cycle - previous;
        last_pass[r] = cycle;
      end
    end
    for (int p = 0; p < NumPartitions; p++) begin
      if (u_top.patrol_valid[p] && u_top.patrol_ready[p])
        $display("[%0t] %s: partition %0d patrol read admitted, channel %0d %p", $time,
                 test_name, p, u_top.patrol_channel[p], u_top.patrol_address[p]);
    end
    if (u_top.patrol_take_valid)
      $display("[%0t] %s: partition %0d patrol step queued on its booking of %0d engine cycles",
               $time, test_name, u_top.patrol_take_partition,
               u_top.patrol_cost[u_top.patrol_take_partition]);
    if (u_top.patrol_result_valid)
      $display("[%0t] %s: partition %0d patrol codeword finished, status %0d step %0d", $time,
               test_name, u_top.patrol_result.partition, u_top.patrol_result.status,
               u_top.patrol_result.step);
`ifndef PGH_GATE_LEVEL
    if (u_top.u_scrub.window_q == '1) begin
`else
    if (1'b0) begin
`endif
      // The windows run from reset, give or take the cycle in which the count starts
      if (last_rollover != 0)
        check(cycle - last_rollover == ScrubWindowCycles, $sformatf(
              "budget window of %0d cycles", cycle - last_rollover));
      else
        check((cycle - reset_cycle + 2) % ScrubWindowCycles <= 4, $sformatf(
              "first budget window ends %0d cycles after reset", cycle - reset_cycle));
      last_rollover = cycle;
      rollovers.push_back(cycle);
      $display("[%0t] %s: budget window %0d closed, %0d records, patrol engine cycles %p, table words at the ports %p",
               $time, test_name, scrub_windows, record_cycles.size(), patrol_window, port_window);
      for (int p = 0; p < NumPartitions; p++) if (patrol_used[p]) close_patrol_window(p);
      scrub_windows++;
    end
  end
end

// Host throughput in every budget window between the first and the last completion, first in
// records and then in sector data. Only the second is judged, and a window below the target
// there prints a TARGET MISSED line and counts in the closing target line, not in the passed
// and failed counts.
task automatic judge_windows();
  longint first;
  longint last;
  longint bounds[$];
  int ok_sectors = 0;
  real lowest;
  int met;
  int missed;
  foreach (descriptors[i]) if (descriptors[i].status == int'(StatusOk)) ok_sectors++;
  check(ok_sectors == descriptors.size() && record_cycles.size() == descriptors.size(),
        $sformatf("%0d records at the port for %0d descriptors, %0d of them OK",
                  record_cycles.size(), descriptors.size(), ok_sectors));
  if (record_cycles.size() < 2) return;
  first = record_cycles[0];
  last = record_cycles[$];
  bounds.push_back(first);
  foreach (rollovers[k]) if (rollovers[k] > first && rollovers[k] < last) bounds.push_back(rollovers[k]);
  bounds.push_back(last);
  for (int k = 0; k + 1 < bounds.size(); k++) begin
    int records = 0;
    foreach (record_cycles[i])
      if (record_cycles[i] > bounds[k] && record_cycles[i] <= bounds[k+1]) records++;
    $display("%s: window %0d from the first record, cycles %0d to %0d, %0d records, %.1f corrected user bits per cycle",
             test_name, k, bounds[k], bounds[k+1], records,
             real'(records) * real'(SectorUserBits) / real'(bounds[k+1] - bounds[k]));
  end
  windows_by_sector_data(1'b1, met, missed, lowest);
  $display("%s: lowest window in sector data %.1f corrected user bits per cycle (target %0d)",
           test_name, lowest, TargetBitsPerCycle);
  $display("%s: throughput target met by %0d windows, missed by %0d", test_name, met, missed);
endtask

// Expected value of a patrol result counter after a number of finished codewords
function automatic longint walk_sum(input int p, input int finished, input int k);
  longint sum = 0;
  for (int n = 0; n < finished; n++) begin
    int index = n % patrol_length[p];
    case (k)
      PatrolCorrected: sum += walk_status[p][index] == int'(StatusOk) ? walk_ldpc[p][index] : 0;
      PatrolRetried:
      sum += (walk_status[p][index] == int'(StatusOk)
              || walk_status[p][index] == int'(StatusUncorrectable)) && walk_step[p][index] > 0;
      PatrolUncorrectable: sum += walk_status[p][index] == int'(StatusUncorrectable);
      PatrolErrors:
      sum += walk_status[p][index] == int'(StatusChannelError)
          || walk_status[p][index] == int'(StatusMemoryError);
      default: sum += 0;
    endcase
  end
  return sum;
endfunction

// Engine cycles of the decodes read at the ports: at least the table words they read, and
// at most the booked cost of a decode stopped where each one stopped
task automatic check_patrol_counts(input int p);
  logic [31:0] value;
  int finished;
  read_reg(patrol_counter(p, PatrolReads), value);
  finished = int'(value);
  check(finished == port_finished[p] && port_mismatches[p] == 0, $sformatf(
        "partition %0d PATROL_READS %0d, %0d codewords with their last read at the ports, %0d reads unlike the model",
        p, finished, port_finished[p], port_mismatches[p]));
  for (int k = PatrolCorrected; k <= PatrolErrors; k++) begin
    read_reg(patrol_counter(p, k), value);
    check(longint'(value) == walk_sum(p, finished, k), $sformatf(
          "partition %0d patrol counter %0d reads %0d after %0d codewords, model %0d",
          p, k, value, finished, walk_sum(p, finished, k)));
  end
  read_reg(patrol_counter(p, PatrolPasses), value);
  check(int'(value[15:0]) == finished / patrol_length[p], $sformatf(
        "partition %0d PATROL_PASSES %0d after %0d codewords of a %0d-codeword region",
        p, value[15:0], finished, patrol_length[p]));
  check(patrol_total[p] >= port_total[p] && patrol_total[p] <= port_cost[p], $sformatf(
        "partition %0d usage reports give %0d patrol engine cycles, ports and model %0d to %0d",
        p, patrol_total[p], port_total[p], port_cost[p]));
  $display("%s: partition %0d patrolled %0d codewords in %0d passes, %0d engine cycles reported, %0d to %0d from the ports",
           test_name, p, finished, finished / patrol_length[p], patrol_total[p], port_total[p],
           port_cost[p]);
  $display("%s: partition %0d used at most %0d patrol engine cycles and %0d table words at the ports in one window",
           test_name, p, patrol_peak[p], port_peak[p]);
endtask

// Drain the queue and compare it entry by entry with the model's queue
task automatic check_refresh_queue();
  logic [31:0] value;
  logic [31:0] head0;
  logic [31:0] head1;
  int drained = 0;
  bit seen[logic [31:0]];
  read_reg(RegRefreshDropped, value);
  check(value == 0, $sformatf("%0d refresh requests dropped", value));
  read_reg(RegRefreshCount, value);
  check(int'(value[4:0]) == refresh_keys.size(), $sformatf(
        "REFRESH_COUNT %0d, model %0d", value[4:0], refresh_keys.size()));
  while (drained < RefreshDepth + 1) begin
    logic [31:0] key;
    read_reg(RegRefreshCount, value);
    if (value[4:0] == 0) break;
    read_reg(RegRefreshHead0, head0);
    read_reg(RegRefreshHead1, head1);
    write_reg(RegRefreshPop, 32'h0);
    key = refresh_key(int'(head0[2:0]), int'(head0[6:4]), int'(head0[10:8]), int'(head1[11:0]));
    check(head0[31] && !seen.exists(key), $sformatf(
          "refresh entry %0d for %s valid %0d, queued once", drained, key_text(key), head0[31]));
    seen[key] = 1'b1;
    if (drained < refresh_keys.size()) begin
      check(key == refresh_keys[drained] && int'(head0[18:16]) == refresh_reasons[drained],
            $sformatf("refresh entry %0d for %s reasons %0d, model %s reasons %0d", drained,
                      key_text(key), head0[18:16], key_text(refresh_keys[drained]),
                      refresh_reasons[drained]));
      $display("%s: refresh entry %0d for %s, reasons %0d merged from %0d requests", test_name,
               drained, key_text(key), head0[18:16], refresh_requests[drained]);
    end else begin
      check(1'b0, $sformatf("refresh entry %0d for %s reasons %0d beyond the model's %0d",
                            drained, key_text(key), head0[18:16], refresh_keys.size()));
    end
    drained++;
  end
  check(drained == refresh_keys.size(), $sformatf(
        "%0d refresh entries drained, model %0d", drained, refresh_keys.size()));
endtask

// Every RAM that the specification lists as scrubbed passes within the bound, and no other
task automatic check_scrub_passes();
  logic [31:0] value;
  int sources;
  read_reg(RegRamSources, value);
  sources = int'(value[7:0]);
  check(sources == NumRamEvents, $sformatf("RAM_SOURCES %0d", sources));
  for (int k = 0; k < 4; k++) begin
    read_reg(RegRamLate + 12'(4 * k), value);
    check(value == 0, $sformatf("RAM_LATE%0d %h", k, value));
  end
  foreach (scrubbed[r])
    check(r < sources, $sformatf("scrubbed RAM instance %0d beyond RAM_SOURCES", r));
  for (int r = 0; r < sources; r++) begin
    longint gap;
    read_reg(RegRamPasses + 12'(4 * r), value);
    if (!scrubbed.exists(r)) begin
      check(value[15:0] == 0 && !last_pass.exists(r), $sformatf(
            "RAM instance %0d, not listed as scrubbed, reports %0d passes", r, value[15:0]));
      continue;
    end
    gap = last_pass.exists(r) ? longest_gap[r] : cycle - scrub_start;
    if (last_pass.exists(r) && cycle - last_pass[r] > gap) gap = cycle - last_pass[r];
    check(value[15:0] != 0 && gap <= ScrubPassBound, $sformatf(
          "RAM instance %0d: %0d scrub passes, longest gap %0d cycles, bound %0d",
          r, value[15:0], gap, ScrubPassBound));
  end
  $display("%s: %0d RAM instances listed as scrubbed, each passed within %0d cycles",
           test_name, scrubbed.size(), ScrubPassBound);
endtask

// Wait for patrol progress and every refreshing region's pass, quiesce, then check
task automatic scrub_finish();
  logic [31:0] value;
  longint start = cycle;
  bit done = 1'b0;
  bit idle;
  judge_windows();
  while (!done && cycle - start < PatrolWaitCycles) begin
    done = scrub_windows >= ScrubMinWindows;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!patrol_used[p]) continue;
      read_reg(patrol_counter(p, PatrolReads), value);
      if (value < 32'(PatrolMinReads)) done = 1'b0;
      if (patrol_refreshes[p] && value < 32'(patrol_length[p])) done = 1'b0;
    end
    if (!done) repeat (2000) @(posedge clk);
  end
  check(done, $sformatf(
        "%0d patrol reads in every partition, a pass of every refreshing region and %0d budget windows",
        PatrolMinReads, ScrubMinWindows));

  // Hold further reads, so that no refresh request arrives while the queue is drained
  write_reg(RegControl, 32'h3);
  poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), QuiesceTries, idle);
  check(idle, "STATUS.idle after quiesce with patrol on");
  for (int p = 0; p < NumPartitions; p++) if (patrol_used[p]) check_patrol_counts(p);
  check_refresh_queue();
  check_scrub_passes();
  scrub_watch = 1'b0;
endtask
