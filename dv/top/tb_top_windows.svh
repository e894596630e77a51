// Budget window breakdown of the playback runs

localparam int BinCycles = 8192;
localparam int BinsPerWindow = 8;
localparam int PlaybackBins = 512;

typedef enum int {
  CountRecords,
  CountHost,
  CountPatrol,
  CountIdleReady,
  CountIdleEmpty,
  CountBeats,
  CountSense,
  CountChannelIdle,
  CountHostReads,
  CountPatrolReads,
  CountBookings,
  CountHostDecodes,
  CountPatrolDecodes,
  CountFree,
  CountClaimed,
  NumBinCounts
} bin_count_e;

// Counts per bin of 8,192 cycles, eight to a budget window, both from the scrub unit's count
bit window_watch = 1'b0;
int bin_index;
longint bin_first[PlaybackBins];
longint bin_last[PlaybackBins];
longint bin_counts[PlaybackBins][NumBinCounts];
longint partition_first_record[NumPartitions];
longint playback_records[$];
longint last_host_read[NumChannels];
longint sector_write_cycles[$];
int sector_write_beats[$];

`ifndef PGH_GATE_LEVEL
logic [NumEngines-1:0] probe_engine_patrol;

// Mark engines that run a patrol context
for (genvar e = 0; e < NumEngines; e++) begin : gen_engine_probe
  assign probe_engine_patrol[e] =
      u_top.g_engine[e].u_ldpc.u_control.state_q.job.context_id >= context_t'(NumHostContexts);
end
`endif

// Start counting from the reset of a playback run
function automatic void start_windows();
  for (int b = 0; b < PlaybackBins; b++) begin
    bin_first[b] = 0;
    bin_last[b] = 0;
    for (int k = 0; k < NumBinCounts; k++) bin_counts[b][k] = 0;
  end
  foreach (partition_first_record[p]) partition_first_record[p] = 0;
  foreach (last_host_read[c]) last_host_read[c] = 0;
  playback_records.delete();
  sector_write_cycles.delete();
  sector_write_beats.delete();
  bin_index = 0;
  bin_first[0] = cycle;
  window_watch = 1'b1;
endfunction

// Find the partition whose completion ring holds an address, -1 for none
function automatic int record_partition(input address_t address);
  for (int p = 0; p < NumPartitions; p++) begin
    if (partition_used[p] && address >= cpl_base(p)
        && address < cpl_base(p) + address_t'(CompletionBytes << cpl_log2(p)))
      return p;
  end
  return -1;
endfunction

// Note every record and sector write burst at its address
always @(posedge clk) begin
  if (window_watch && rst_n && axi_awvalid && axi_awready) begin
    int p;
    p = record_partition(axi_awaddr);
    if (p >= 0 && partition_first_record[p] == 0) partition_first_record[p] = cycle;
    if (p >= 0) begin
      playback_records.push_back(cycle);
    end else begin
      sector_write_cycles.push_back(cycle);
      sector_write_beats.push_back(int'(axi_awlen) + 1);
    end
  end
end

// Count the sector write beats after one cycle and up to another
function automatic int beats_between(input longint start, input longint stop);
  int count = 0;
  foreach (sector_write_cycles[i])
    if (sector_write_cycles[i] > start && sector_write_cycles[i] <= stop) count += sector_write_beats[i];
  return count;
endfunction

// Count engines, channels, buffers and records in every cycle
always @(posedge clk) begin
`ifndef PGH_GATE_LEVEL
  if (window_watch && rst_n && bin_index < PlaybackBins) begin
    int b;
    bit ready;
    b = bin_index;
    ready = 1'b0;
    for (int i = 0; i < NumBuffers; i++) ready |= u_top.u_match.table_q[i].valid;

    // Split engine cycles into host, patrol and idle
    for (int e = 0; e < NumEngines; e++) begin
      if (!u_top.engine_busy[e]) begin
        if (ready) bin_counts[b][CountIdleReady]++;
        else bin_counts[b][CountIdleEmpty]++;
      end else if (probe_engine_patrol[e]) begin
        bin_counts[b][CountPatrol]++;
      end else begin
        bin_counts[b][CountHost]++;
      end
      if (u_top.usage_valid[e] && u_top.usage[e].patrol) bin_counts[b][CountPatrolDecodes]++;
      else if (u_top.usage_valid[e]) bin_counts[b][CountHostDecodes]++;
    end

    // Split channel cycles into beats, sense and idle
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_data_valid[c] && chan_data_ready[c]) bin_counts[b][CountBeats]++;
      else if (model_sense_free[c] > model_cycle[c]) bin_counts[b][CountSense]++;
      else if (channel_outstanding[c] == 0) bin_counts[b][CountChannelIdle]++;
      if (chan_req_valid[c] && chan_req_ready[c]) begin
        if (patrol_owner.exists(address_word(c, chan_req[c].address)))
          bin_counts[b][CountPatrolReads]++;
        else begin
          bin_counts[b][CountHostReads]++;
          last_host_read[c] = cycle;
        end
      end
    end

    // Count buffers, bookings and records
    bin_counts[b][CountFree] += longint'(u_top.buffers_free);
    for (int p = 0; p < NumPartitions; p++)
      bin_counts[b][CountClaimed] += longint'(u_top.reads_claimed[p]);
    if (u_top.patrol_take_valid) bin_counts[b][CountBookings]++;
    if (axi_awvalid && axi_awready && in_record_ring(axi_awaddr)) begin
      bin_counts[b][CountRecords]++;
    end

    // Close the bin at every eighth of the budget window
    bin_last[b] = cycle;
    if (u_top.u_scrub.window_q[$clog2(BinCycles)-1:0] == '1) begin
      bin_index++;
      if (bin_index < PlaybackBins) bin_first[bin_index] = cycle + 1;
    end
  end
`endif
end

// Print one row of counts, the cycle shares in percent and the buffers as means
function automatic void print_counts(input string label, input int number, input longint first,
                                     input longint last, input longint counts[NumBinCounts]);
  longint cycles = last - first + 1;
  real engines = real'(longint'(NumEngines) * cycles) / 100.0;
  real channels = real'(longint'(NumChannels) * cycles) / 100.0;
  $display("%s %0d %0d %0d %0d %.1f %.1f %.1f %.1f %.1f %.1f %.1f %0d %0d %0d %0d %0d %.2f %.2f",
           label, number, first, last, counts[CountRecords], real'(counts[CountHost]) / engines,
           real'(counts[CountPatrol]) / engines, real'(counts[CountIdleReady]) / engines,
           real'(counts[CountIdleEmpty]) / engines, real'(counts[CountBeats]) / channels,
           real'(counts[CountSense]) / channels, real'(counts[CountChannelIdle]) / channels,
           counts[CountHostReads], counts[CountPatrolReads], counts[CountBookings],
           counts[CountHostDecodes], counts[CountPatrolDecodes],
           real'(counts[CountFree]) / real'(cycles), real'(counts[CountClaimed]) / real'(cycles));
endfunction

// Print the bins, the windows and the first record of every partition
function automatic void print_windows();
  int used_bins = bin_index < PlaybackBins ? bin_index + 1 : PlaybackBins;
  window_watch = 1'b0;
  $display("# kind number first last records host patrol idle_ready idle_empty beats sense channel_idle host_reads patrol_reads bookings host_decodes patrol_decodes free claimed");
  for (int b = 0; b < used_bins; b++)
    print_counts("bin", b, bin_first[b], bin_last[b], bin_counts[b]);
  for (int w = 0; w * BinsPerWindow < used_bins; w++) begin
    longint sums[NumBinCounts];
    int top = (w + 1) * BinsPerWindow < used_bins ? (w + 1) * BinsPerWindow : used_bins;
    foreach (sums[k]) sums[k] = 0;
    for (int b = w * BinsPerWindow; b < top; b++)
      foreach (sums[k]) sums[k] += bin_counts[b][k];
    print_counts("window", w, bin_first[w*BinsPerWindow], bin_last[top-1], sums);
  end
  $display("%s: first records of the partitions at cycles %p", test_name, partition_first_record);
  $display("%s: last host reads of the channels at cycles %p", test_name, last_host_read);
endfunction

// Find the end of streaming, the last host read of the first channel to run out, 0 before any
function automatic longint streaming_end();
  longint earliest = 0;
  foreach (last_host_read[c])
    if (last_host_read[c] != 0 && (earliest == 0 || last_host_read[c] < earliest))
      earliest = last_host_read[c];
  return earliest;
endfunction

// Print each window's host throughput in sector data, from the first record or the window's
// opening edge to its closing edge or the end of streaming. Sector writes leave as their
// decodes end, while records wait for the partition's earlier descriptors. With judge set, a
// window below the target prints a TARGET MISSED line.
task automatic windows_by_sector_data(input bit judge, output int met, output int missed,
                                      output real lowest);
  int used_bins = bin_index < PlaybackBins ? bin_index + 1 : PlaybackBins;
  longint first = playback_records.size() > 0 ? playback_records[0] : 0;
  longint last = streaming_end();
  met = 0;
  missed = 0;
  lowest = -1.0;
  check(playback_records.size() >= 2 && last > first, $sformatf(
        "%s: %0d records, streaming from cycle %0d to %0d", test_name, playback_records.size(),
        first, last));
  for (int w = 0; w * BinsPerWindow < used_bins; w++) begin
    int top = (w + 1) * BinsPerWindow < used_bins ? (w + 1) * BinsPerWindow : used_bins;
    longint start = bin_first[w*BinsPerWindow] - 1 > first ? bin_first[w*BinsPerWindow] - 1 : first;
    longint stop = bin_last[top-1] < last ? bin_last[top-1] : last;
    int beats;
    real rate;
    if (playback_records.size() < 2) break;
    if (stop <= start) begin
      $display("%s: window %0d not judged, every channel streamed until cycle %0d", test_name, w,
               last);
      continue;
    end
    beats = beats_between(start, stop);
    rate = real'(beats) * real'(SectorUserBits) / real'(SectorBeats) / real'(stop - start);
    $display("%s: window %0d sector data, cycles %0d to %0d, %0d beats (%.1f sectors), %.1f corrected user bits per cycle",
             test_name, w, start, stop, beats, real'(beats) / real'(SectorBeats), rate);
    if (lowest < 0.0 || rate < lowest) lowest = rate;
    if (rate >= real'(TargetBitsPerCycle)) begin
      met++;
    end else begin
      missed++;
      if (judge)
        $display("[%0t] TARGET MISSED %s: %.1f corrected user bits per cycle from cycle %0d to %0d, target %0d",
                 $time, test_name, rate, start, stop, TargetBitsPerCycle);
    end
  end
endtask
