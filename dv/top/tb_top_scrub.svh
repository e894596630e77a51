// Patrol budget, refresh requests and SRAM scrub passes under full playback

localparam int ScrubWindowCycles = 65536;
localparam int ScrubPeriod = 15;
localparam int ScrubPassBound = 131_072;
localparam int PatrolWaitCycles = 600_000;
localparam int PatrolMinReads = 2;
localparam int ScrubMinWindows = 2;
localparam int QuiesceTries = 20_000;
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
localparam logic [11:0] RegRamPasses = 12'hA00;
localparam logic [11:0] PatrolOffsets[4] = '{12'h58, 12'h5C, 12'h60, 12'h68};
localparam int PatrolReads = 0;
localparam int PatrolPasses = 7;

bit patrol_used[NumPartitions];
logic [31:0] patrol_words[NumPartitions][4];
int patrol_length[NumPartitions];
int refresh_expected[logic [31:0]];
logic [31:0] walk_key[NumPartitions][$];
int walk_reasons[NumPartitions][$];

// Patrol engine cycles per budget window, from the engines' usage reports
bit scrub_watch = 1'b0;
int scrub_windows;
longint patrol_window[NumPartitions];
longint patrol_total[NumPartitions];
longint patrol_peak[NumPartitions];
longint last_rollover;

// Wrapper instances that the specification lists as scrubbed
function automatic bit scrubbed_ram(input int r);
  if (r == RamEventRegs || r == RamEventLadder || r == RamEventLadder + 1) return 1'b1;
  for (int e = 0; e < NumEngines; e++) if (r == RamEventLdpc + e * NumLdpcRams + LdpcRamTable) return 1'b1;
  return 1'b0;
endfunction

// Scrub passes of every RAM
longint last_pass[int];
longint longest_gap[int];
longint scrub_start;

function automatic logic [31:0] refresh_key(input int p, input int channel, input int die,
                                            input int block);
  return (32'(p) << 24) | (32'(channel) << 20) | (32'(die) << 16) | 32'(block);
endfunction

function automatic longint patrol_budget(input int p);
  return longint'(patrol_words[p][2][19:0]);
endfunction

// Booked cost of the partition's dearest step
function automatic longint dearest_step(input int p);
  int limit = int'(partition_words[p][6][5:0]);
  if (partition_words[p][7][16] && int'(partition_words[p][6][13:8]) > limit)
    limit = int'(partition_words[p][6][13:8]);
  return longint'((limit + 1) * CostPerIteration + CostFill);
endfunction

// Read the patrol settings and expected requests that follow the end line
function automatic bit load_patrol(input string path);
  int fd;
  string keyword;
  bit after_end = 1'b0;
  int p;
  int values[5];
  foreach (patrol_used[q]) begin
    patrol_used[q] = 1'b0;
    walk_key[q].delete();
    walk_reasons[q].delete();
  end
  refresh_expected.delete();
  fd = $fopen(path, "r");
  if (fd == 0) return 1'b0;
  while ($fscanf(fd, "%s", keyword) == 1) begin
    if (keyword == "end") after_end = 1'b1;
    if (!after_end) continue;
    if (keyword == "patrol") begin
      // Read the partition first, because the other targets are indexed by it
      void'($fscanf(fd, "%d", p));
      void'($fscanf(fd, "%h %h %h %h %d", patrol_words[p][0], patrol_words[p][1],
                    patrol_words[p][2], patrol_words[p][3], patrol_length[p]));
      patrol_used[p] = 1'b1;
    end else if (keyword == "walk") begin
      void'($fscanf(fd, "%d %d %d %d %d %d", p, values[0], values[1], values[2], values[3],
                    values[4]));
      walk_key[p].push_back(refresh_key(p, values[1], values[2], values[3]));
      walk_reasons[p].push_back(values[4]);
    end else if (keyword == "refresh") begin
      void'($fscanf(fd, "%d %d %d %d %d", values[0], values[1], values[2], values[3], values[4]));
      refresh_expected[refresh_key(values[0], values[1], values[2], values[3])] = values[4];
    end
  end
  $fclose(fd);
  return 1'b1;
endfunction

// Write the patrol settings before the apply, and allow reads of every patrol codeword
task automatic scrub_prepare(input string path);
  bit ok;
  ok = load_patrol(path);
  check(ok, $sformatf("patrol section of %s", path));
  for (int p = 0; p < NumPartitions; p++) begin
    if (!patrol_used[p]) continue;
    for (int w = 0; w < 4; w++) write_reg(part_reg(p, PatrolOffsets[w]), patrol_words[p][w]);
    for (int block = int'(patrol_words[p][0][11:0]); block <= int'(patrol_words[p][0][27:16]);
         block++) begin
      for (int page = int'(patrol_words[p][3][9:0]); page <= int'(patrol_words[p][3][25:16]);
           page++) begin
        for (int c = 0; c < NumChannels; c++) begin
          for (int d = 0; d < 8; d++) begin
            if (!patrol_words[p][1][c] || !patrol_words[p][1][8+d]) continue;
            for (int k = 0; k < 8; k++)
            known_address[address_word(c, '{die: 3'(d), block: 12'(block), page: 10'(page),
                                              codeword: 3'(k)})] = 1'b1;
          end
        end
      end
    end
  end
  write_reg(RegScrubPeriod, 32'(ScrubPeriod));
  write_reg(RegScrubLimit, 32'(ScrubPassBound));
  write_reg(RegControl, 32'h2);
  foreach (patrol_window[p]) begin
    patrol_window[p] = 0;
    patrol_total[p]  = 0;
    patrol_peak[p]   = 0;
  end
  last_pass.delete();
  longest_gap.delete();
  scrub_windows = 0;
  last_rollover = 0;
  scrub_start = cycle;
  scrub_watch = 1'b1;
endtask

// Check each window's patrol cycles when it closes
always @(posedge clk) begin
  if (scrub_watch && rst_n) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (u_top.usage_valid[e] && u_top.usage[e].patrol) begin
        patrol_window[u_top.usage[e].partition] += longint'(u_top.usage[e].cycles);
        patrol_total[u_top.usage[e].partition] += longint'(u_top.usage[e].cycles);
      end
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
    if (u_top.u_scrub.window_q == '1) begin
      if (last_rollover != 0)
        check(cycle - last_rollover == ScrubWindowCycles, $sformatf(
              "budget window of %0d cycles", cycle - last_rollover));
      last_rollover = cycle;
      for (int p = 0; p < NumPartitions; p++) begin
        if (!patrol_used[p]) continue;
        check(patrol_window[p] <= 2 * patrol_budget(p) + dearest_step(p), $sformatf(
              "partition %0d patrol used %0d engine cycles in window %0d, limit %0d",
              p, patrol_window[p], scrub_windows, 2 * patrol_budget(p) + dearest_step(p)));
        check(patrol_total[p] <= longint'(scrub_windows + 1) * patrol_budget(p), $sformatf(
              "partition %0d patrol used %0d engine cycles in %0d windows, budget %0d each",
              p, patrol_total[p], scrub_windows + 1, patrol_budget(p)));
        if (patrol_window[p] > patrol_peak[p]) patrol_peak[p] = patrol_window[p];
        patrol_window[p] = 0;
      end
      $display("[%0t] %s: budget window %0d closed, patrol engine cycles so far %p", $time,
               test_name, scrub_windows, patrol_total);
      scrub_windows++;
    end
  end
end

// Wait for patrol progress in every partition, quiesce, then check the refresh queue and
// the scrub passes
task automatic scrub_finish();
  logic [31:0] value;
  logic [31:0] head0;
  logic [31:0] head1;
  int seen[logic [31:0]];
  int reads[NumPartitions];
  longint start = cycle;
  bit done = 1'b0;
  bit idle;
  int sources;
  while (!done && cycle - start < PatrolWaitCycles) begin
    done = scrub_windows >= ScrubMinWindows;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!patrol_used[p]) continue;
      read_reg(12'h840 + 12'(32 * p + 4 * PatrolReads), value);
      if (value < 32'(PatrolMinReads)) done = 1'b0;
    end
    if (!done) repeat (2000) @(posedge clk);
  end
  check(done, $sformatf("%0d patrol reads in every partition and %0d budget windows",
                        PatrolMinReads, ScrubMinWindows));

  // Hold further reads, so that no refresh request arrives while the queue is drained
  write_reg(RegControl, 32'h3);
  poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), QuiesceTries, idle);
  check(idle, "STATUS.idle after quiesce with patrol on");
  for (int p = 0; p < NumPartitions; p++) begin
    if (!patrol_used[p]) continue;
    read_reg(12'h840 + 12'(32 * p + 4 * PatrolReads), value);
    reads[p] = int'(value);
    read_reg(12'h840 + 12'(32 * p + 4 * PatrolPasses), head0);
    $display("%s: partition %0d patrolled %0d codewords in %0d passes, %0d engine cycles",
             test_name, p, reads[p], head0[15:0], patrol_total[p]);
    $display("%s: partition %0d used at most %0d patrol engine cycles in one window",
             test_name, p, patrol_peak[p]);
    for (int n = 0; n < reads[p] && n < walk_key[p].size(); n++) begin
      if (walk_reasons[p][n] == 0) continue;
      refresh_expected[walk_key[p][n]] = (refresh_expected.exists(walk_key[p][n]) ?
          refresh_expected[walk_key[p][n]] : 0) | walk_reasons[p][n];
    end
  end

  // Drain the refresh queue, merging repeats of a block
  read_reg(RegRefreshDropped, value);
  check(value == 0, $sformatf("%0d refresh requests dropped", value));
  do begin
    read_reg(RegRefreshCount, value);
    if (value == 0) break;
    read_reg(RegRefreshHead0, head0);
    read_reg(RegRefreshHead1, head1);
    write_reg(RegRefreshPop, 32'h0);
    begin
      logic [31:0] key;
      key = refresh_key(int'(head0[2:0]), int'(head0[6:4]), int'(head0[10:8]),
                        int'(head1[11:0]));
      seen[key] = (seen.exists(key) ? seen[key] : 0) | int'(head0[18:16]);
    end
  end while (1);
  check(seen.size() == refresh_expected.size(), $sformatf(
        "%0d refresh requests, model expects %0d", seen.size(), refresh_expected.size()));
  foreach (seen[key]) begin
    check(refresh_expected.exists(key) && refresh_expected[key] == seen[key], $sformatf(
          "refresh request partition %0d channel %0d die %0d block %0d reasons %0d, model %0d",
          key[31:24], key[23:20], key[19:16], key[15:0], seen[key],
          refresh_expected.exists(key) ? refresh_expected[key] : -1));
  end
  $display("%s: %0d refresh requests drained, %0d expected", test_name, seen.size(),
           refresh_expected.size());

  // Every covered RAM passes within the bound
  read_reg(RegRamSources, value);
  sources = int'(value[7:0]);
  check(sources == NumRamEvents, $sformatf("RAM_SOURCES %0d", sources));
  for (int k = 0; k < 4; k++) begin
    read_reg(RegRamLate + 12'(4 * k), value);
    check(value == 0, $sformatf("RAM_LATE%0d %h", k, value));
  end
  for (int r = 0; r < sources; r++) begin
    longint gap;
    if (!scrubbed_ram(r)) continue;
    gap = last_pass.exists(r) ? longest_gap[r] : cycle - scrub_start;
    if (last_pass.exists(r) && cycle - last_pass[r] > gap) gap = cycle - last_pass[r];
    read_reg(RegRamPasses + 12'(4 * r), value);
    check(value[15:0] != 0 && gap <= ScrubPassBound, $sformatf(
          "RAM source %0d: %0d scrub passes, longest gap %0d cycles, bound %0d",
          r, value[15:0], gap, ScrubPassBound));
  end
  scrub_watch = 1'b0;
endtask
