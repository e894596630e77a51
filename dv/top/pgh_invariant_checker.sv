// Top-level invariant checker

module pgh_invariant_checker
  import pgh_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input partition_config_t [NumPartitions-1:0] config_i,
    input completion_ring_t  [NumPartitions-1:0] completion_ring_i,
    input logic              [NumPartitions-1:0] descriptor_valid_i,
    input logic              [NumPartitions-1:0] descriptor_ready_i,
    input descriptor_t       [NumPartitions-1:0] descriptor_i,
    input logic                                  claim_valid_i,
    input partition_t                            claim_partition_i,
    input logic                                  cancel_valid_i,
    input partition_t                            cancel_partition_i,
    input logic                                  bind_valid_i,
    input partition_t                            bind_partition_i,
    input buffer_t                               bind_buffer_i,
    input logic                                  release_valid_i,
    input buffer_t                               release_buffer_i,
    input logic                                  ready_valid_i,
    input logic                                  ready_ready_i,
    input read_verdict_t                         ready_i,
    input logic                                  load_valid_i,
    input logic                                  load_ready_i,
    input load_command_t                         load_i,
    input logic              [   NumEngines-1:0] engine_load_valid_i,
    input logic              [   NumEngines-1:0] engine_load_ready_i,
    input logic              [   NumEngines-1:0] engine_load_first_i,
    input logic              [   NumEngines-1:0] engine_load_last_i,
    input logic                                  axi_awvalid_i,
    input logic                                  axi_awready_i,
    input address_t                              axi_awaddr_i,
    input logic                                  axi_wvalid_i,
    input logic                                  axi_wready_i,
    input logic              [ AxiDataWidth-1:0] axi_wdata_i,
    input logic                                  axi_wlast_i,
    input logic                                  axi_bvalid_i,
    input logic                                  axi_bready_i,
    input logic              [              1:0] axi_bresp_i,
    input logic              [  NumChannels-1:0] chan_req_valid_i,
    input logic              [  NumChannels-1:0] chan_req_ready_i,
    input nand_request_t     [  NumChannels-1:0] chan_req_i
);

  localparam int RecordBytes = 16;
  localparam int NoPartition = -1;
  localparam int StatusMemoryErrorValue = 6;

  typedef enum logic [1:0] {
    BufferFree,
    BufferBound,
    BufferReady,
    BufferLoading
  } buffer_state_e;

  typedef struct {
    logic [TagWidth-1:0] tag;
    address_t destination;
  } open_descriptor_t;

  typedef struct {
    int partition;
    open_descriptor_t record;
  } write_owner_t;

  // Violations so far, read by the testbench
  int violations = 0;
  int records_checked = 0;
  int loads_checked = 0;
  int reservations_checked = 0;
  int claims_checked = 0;

  // Buffer ownership
  buffer_state_e state_q[NumBuffers];
  partition_t owner_q[NumBuffers];
  read_verdict_t verdict_q[NumBuffers];
  int claimed_q[NumPartitions];
  int held_q[NumPartitions];

  // Loads per engine, in command order
  int unstarted_q[NumEngines];
  buffer_t loading_q[NumEngines][$];

  // Descriptors admitted and records seen
  open_descriptor_t admitted_q[NumPartitions][$];
  int admitted_total_q[NumPartitions];
  int records_q[NumPartitions];
  int aw_owner_q[$];
  address_t aw_address_q[$];
  logic [AxiDataWidth-1:0] w_first_q[$];
  write_owner_t response_owner_q[$];
  logic w_in_burst_q;
  logic [AxiDataWidth-1:0] w_data_q;
  logic record_fault_q;

  // Reads claimed up to the quota and buffers bound below the reserve
  covergroup cp_buffer_take with function sample (int taker, bit quota_reached, bit reserve_short);
    option.per_instance = 1;
    at_quota: coverpoint taker iff (quota_reached) {bins partition[] = {[0 : NumPartitions - 1]};}
    below_reserve: coverpoint taker iff (reserve_short) {
      bins partition[] = {[0 : NumPartitions - 1]};
    }
  endgroup

  // Completion records by status, and records that wrap their ring
  covergroup cp_completion_status with function sample (int record_status);
    option.per_instance = 1;
    status: coverpoint record_status {
      bins ok = {0};
      bins erased = {1};
      bins uncorrectable = {2};
      bins descriptor_error = {3};
      bins channel_error = {4};
      bins bus_error = {5};
      bins memory_error = {6};
    }
  endgroup

  cp_buffer_take buffer_take = new();
  cp_completion_status completion_status = new();
  logic record_wrap_q;

  logic load_fire;
  logic [NumEngines-1:0] load_start;
  logic [NumEngines-1:0] load_end;
  logic verdict_decode;

  assign load_fire = load_valid_i && load_ready_i;
  assign load_start = engine_load_valid_i & engine_load_ready_i & engine_load_first_i;
  assign load_end = engine_load_valid_i & engine_load_ready_i & engine_load_last_i;
  assign verdict_decode = ready_valid_i && ready_ready_i && ready_i.verdict == VerdictDecode;

  // Judge the events of this cycle against the state before it
  logic claim_beyond_quota;
  logic cancel_unclaimed;
  logic bind_clash;
  logic bind_unclaimed;
  logic verdict_unreserved;
  logic release_unreserved;
  logic load_unrequested;
  logic load_unmasked;
  logic load_engine_taken;
  logic [NumEngines-1:0] start_without_command;
  logic [NumEngines-1:0] end_without_load;
  logic [NumPartitions-1:0] quota_exceeded;

  always_comb begin
    claim_beyond_quota = claim_valid_i &&
        claimed_q[claim_partition_i] >= int'(config_i[claim_partition_i].quota);
    cancel_unclaimed = cancel_valid_i &&
        claimed_q[cancel_partition_i] <= held_q[cancel_partition_i];
    bind_clash = bind_valid_i && state_q[bind_buffer_i] != BufferFree;
    bind_unclaimed = bind_valid_i && claimed_q[bind_partition_i] <= held_q[bind_partition_i];
    verdict_unreserved = verdict_decode && (state_q[ready_i.buffer] != BufferBound ||
                                            owner_q[ready_i.buffer] != ready_i.partition);
    release_unreserved = release_valid_i && state_q[release_buffer_i] != BufferBound;
    load_unrequested = load_fire && (state_q[load_i.buffer] != BufferReady ||
        verdict_q[load_i.buffer].partition != load_i.job.partition ||
        verdict_q[load_i.buffer].context_id != load_i.job.context_id ||
        verdict_q[load_i.buffer].step != load_i.job.step);
    load_unmasked = load_fire && !config_i[load_i.job.partition].engine_mask[load_i.engine];
    load_engine_taken = load_fire &&
        unstarted_q[load_i.engine] - int'(load_start[load_i.engine]) != 0;
    for (int e = 0; e < NumEngines; e++) begin
      start_without_command[e] = load_start[e] && unstarted_q[e] == 0;
      end_without_load[e] = load_end[e] && loading_q[e].size() == 0;
    end
    for (int p = 0; p < NumPartitions; p++) begin
      quota_exceeded[p] = claimed_q[p] > int'(config_i[p].quota) || held_q[p] > claimed_q[p];
    end
  end

  // Read claims, buffer binding, verdicts, loads and releases
  // The quota counts a read from its claim at issue and the buffer from its binding, and both
  // end at the release.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (state_q[b]) begin
        state_q[b]   <= BufferFree;
        owner_q[b]   <= '0;
        verdict_q[b] <= '0;
      end
      foreach (held_q[p]) begin
        claimed_q[p] <= 0;
        held_q[p] <= 0;
      end
      foreach (unstarted_q[e]) begin
        unstarted_q[e] <= 0;
        loading_q[e].delete();
      end
    end else begin
      automatic int held_change[NumPartitions];
      automatic int claimed_change[NumPartitions];
      foreach (held_change[p]) begin
        held_change[p] = 0;
        claimed_change[p] = 0;
      end

      // Claim at issue
      if (claim_valid_i) begin
        claims_checked++;
        if (claim_beyond_quota)
          $display(
              "[%0t] INVARIANT partition %0d claims a read beyond its quota %0d (claims %0d)",
              $time,
              claim_partition_i,
              config_i[claim_partition_i].quota,
              claimed_q[claim_partition_i]
          );
        claimed_change[claim_partition_i]++;
        buffer_take.sample(
            int'(claim_partition_i),
            claimed_q[claim_partition_i] + 1 == int'(config_i[claim_partition_i].quota), 1'b0);
      end

      // Claim dropped with its lost read
      if (cancel_valid_i) begin
        if (cancel_unclaimed)
          $display(
              "[%0t] INVARIANT partition %0d drops a claim with every claim bound",
              $time,
              cancel_partition_i
          );
        claimed_change[cancel_partition_i]--;
      end

      // Bind at the first beat
      if (bind_valid_i) begin
        reservations_checked++;
        if (bind_clash)
          $display(
              "[%0t] INVARIANT buffer %0d bound for partition %0d while held",
              $time,
              bind_buffer_i,
              bind_partition_i
          );
        if (bind_unclaimed)
          $display(
              "[%0t] INVARIANT partition %0d binds buffer %0d without an unbound claim",
              $time,
              bind_partition_i,
              bind_buffer_i
          );
        state_q[bind_buffer_i] <= BufferBound;
        owner_q[bind_buffer_i] <= bind_partition_i;
        held_change[bind_partition_i]++;
        buffer_take.sample(
            int'(bind_partition_i), 1'b0,
            held_q[bind_partition_i] < int'(config_i[bind_partition_i].reserve));
      end

      // Decode verdict
      if (verdict_decode) begin
        if (verdict_unreserved)
          $display(
              "[%0t] INVARIANT decode verdict for buffer %0d of partition %0d, state %s",
              $time,
              ready_i.buffer,
              ready_i.partition,
              state_q[ready_i.buffer].name()
          );
        state_q[ready_i.buffer]   <= BufferReady;
        verdict_q[ready_i.buffer] <= ready_i;
      end

      // Release by verdict
      if (release_valid_i) begin
        if (release_unreserved)
          $display(
              "[%0t] INVARIANT release of buffer %0d in state %s",
              $time,
              release_buffer_i,
              state_q[release_buffer_i].name()
          );
        if (state_q[release_buffer_i] != BufferFree) begin
          held_change[owner_q[release_buffer_i]]--;
          claimed_change[owner_q[release_buffer_i]]--;
        end
        state_q[release_buffer_i] <= BufferFree;
      end

      // Load command
      if (load_fire) begin
        loads_checked++;
        if (load_unrequested)
          $display(
              "[%0t] INVARIANT load of buffer %0d (partition %0d, context %0d, step %0d) %s",
              $time,
              load_i.buffer,
              load_i.job.partition,
              load_i.job.context_id,
              load_i.job.step,
              state_q[load_i.buffer] == BufferReady ?
                   "differs from its verdict" : "without a decode verdict"
          );
        if (load_unmasked)
          $display(
              "[%0t] INVARIANT load of partition %0d to engine %0d outside mask %b",
              $time,
              load_i.job.partition,
              load_i.engine,
              config_i[load_i.job.partition].engine_mask
          );
        if (load_engine_taken)
          $display(
              "[%0t] INVARIANT load to engine %0d before its previous load started",
              $time,
              load_i.engine
          );
        state_q[load_i.buffer] <= BufferLoading;
        loading_q[load_i.engine].push_back(load_i.buffer);
      end

      // Load start and end
      for (int e = 0; e < NumEngines; e++) begin
        unstarted_q[e] <= unstarted_q[e] - int'(load_start[e] && unstarted_q[e] > 0) +
            int'(load_fire && int'(load_i.engine) == e);
        if (start_without_command[e])
          $display("[%0t] INVARIANT engine %0d starts a load without a command", $time, e);
        if (load_end[e]) begin
          if (end_without_load[e]) begin
            $display("[%0t] INVARIANT engine %0d ends a load without a command", $time, e);
          end else begin
            automatic buffer_t buffer = loading_q[e].pop_front();
            if (state_q[buffer] != BufferLoading)
              $display(
                  "[%0t] INVARIANT buffer %0d ends its load in state %s",
                  $time,
                  buffer,
                  state_q[buffer].name()
              );
            else begin
              held_change[owner_q[buffer]]--;
              claimed_change[owner_q[buffer]]--;
            end
            state_q[buffer] <= BufferFree;
          end
        end
      end

      foreach (held_q[p]) begin
        claimed_q[p] <= claimed_q[p] + claimed_change[p];
        held_q[p] <= held_q[p] + held_change[p];
      end
    end
  end

  // Name the partition whose completion ring holds an address
  function automatic int record_owner(input address_t address);
    for (int p = 0; p < NumPartitions; p++) begin
      longint base = longint'(completion_ring_i[p].base);
      longint span = longint'(RecordBytes) << completion_ring_i[p].size_log2;
      if (admitted_total_q[p] != 0 && longint'(address) >= base && longint'(address) < base + span)
        return p;
    end
    return NoPartition;
  endfunction

  // Check one record against the oldest open descriptor of its partition
  function automatic bit record_ok(input int p, input address_t address,
                                   input logic [AxiDataWidth-1:0] data,
                                   output open_descriptor_t expected);
    address_t slot;
    logic [TagWidth-1:0] tag = data[15:0];
    int status = int'(data[19:16]);
    address_t destination = data[95:64];
    bit ok = 1'b1;
    if (admitted_q[p].size() == 0) begin
      $display("[%0t] INVARIANT partition %0d record (tag %h) without an open descriptor", $time,
               p, tag);
      return 1'b0;
    end
    expected = admitted_q[p].pop_front();
    completion_status.sample(status);
    slot = completion_ring_i[p].base + address_t'(RecordBytes) *
        address_t'(records_q[p] % (1 << completion_ring_i[p].size_log2));
    if (address != slot) begin
      $display("[%0t] INVARIANT partition %0d record %0d at %h, expected slot %h", $time, p,
               records_q[p], address, slot);
      ok = 1'b0;
    end

    // A memory error in the admission slot zeroes tag and destination
    if (!(tag == expected.tag && destination == expected.destination) &&
        !(status == StatusMemoryErrorValue && tag == '0 && destination == '0)) begin
      $display("[%0t] INVARIANT partition %0d record %0d tag %h destination %h, oldest open %h %h",
               $time, p, records_q[p], tag, destination, expected.tag, expected.destination);
      ok = 1'b0;
    end
    return ok;
  endfunction

  // Descriptors admitted and records written
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (admitted_q[p]) begin
        admitted_q[p].delete();
        admitted_total_q[p] = 0;
        records_q[p] = 0;
      end
      aw_owner_q.delete();
      aw_address_q.delete();
      w_first_q.delete();
      response_owner_q.delete();
      w_in_burst_q   <= 1'b0;
      record_fault_q <= 1'b0;
      record_wrap_q  <= 1'b0;
    end else begin
      automatic bit fault = 1'b0;
      automatic bit wrap = 1'b0;
      for (int p = 0; p < NumPartitions; p++) begin
        if (descriptor_valid_i[p] && descriptor_ready_i[p]) begin
          admitted_q[p].push_back('{tag: descriptor_i[p].tag,
                                  destination: descriptor_i[p].destination});
          admitted_total_q[p]++;
        end
      end
      if (axi_awvalid_i && axi_awready_i) begin
        aw_owner_q.push_back(record_owner(axi_awaddr_i));
        aw_address_q.push_back(axi_awaddr_i);
      end
      if (axi_wvalid_i && axi_wready_i) begin
        if (!w_in_burst_q) w_first_q.push_back(axi_wdata_i);
        w_in_burst_q <= !axi_wlast_i;
      end

      // Pair bursts with their addresses in order
      while (aw_owner_q.size() != 0 && w_first_q.size() != 0) begin
        automatic int p = aw_owner_q.pop_front();
        automatic address_t address = aw_address_q.pop_front();
        automatic logic [AxiDataWidth-1:0] data = w_first_q.pop_front();
        automatic open_descriptor_t taken = '{tag: '0, destination: '0};
        if (p != NoPartition) begin
          records_checked++;
          if (!record_ok(p, address, data, taken)) fault = 1'b1;
          if (records_q[p] != 0 && records_q[p] % (1 << completion_ring_i[p].size_log2) == 0)
            wrap = 1'b1;
          records_q[p]++;
        end
        response_owner_q.push_back('{partition: p, record: taken});
      end

      // Reopen a record whose write failed, because the block writes it again after the clear
      if (axi_bvalid_i && axi_bready_i && response_owner_q.size() != 0) begin
        automatic write_owner_t owner = response_owner_q.pop_front();
        if (owner.partition != NoPartition && axi_bresp_i != 2'b00) begin
          admitted_q[owner.partition].push_front(owner.record);
          records_q[owner.partition]--;
        end
      end
      record_fault_q <= fault;
      record_wrap_q  <= wrap;
    end
  end

  // Channel reads from their request to their verdict, oldest first on each channel
  typedef struct {
    nand_request_t request;
    longint issued;
  } open_read_t;

  open_read_t open_reads_q[NumChannels][$];
  longint cycle_q;
  int release_verdicts_q;

  // A decode verdict names its channel, a release verdict only its buffer, so releases are
  // counted apart and the list holds the reads without a decode verdict
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (open_reads_q[c]) open_reads_q[c].delete();
      cycle_q = 0;
      release_verdicts_q = 0;
    end else begin
      cycle_q++;
      for (int c = 0; c < NumChannels; c++)
        if (chan_req_valid_i[c] && chan_req_ready_i[c])
          open_reads_q[c].push_back('{request: chan_req_i[c], issued: cycle_q});
      if (verdict_decode && open_reads_q[ready_i.channel].size() != 0)
        void'(open_reads_q[ready_i.channel].pop_front());
      if (release_valid_i) release_verdicts_q++;
    end
  end

  // Loads of each buffer, all and soft ones, read by the upset trials on the buffers
  typedef struct {
    int buffer;
    bit soft_step;
  } buffer_load_t;

  int loads_commanded[NumBuffers];
  int loads_ended[NumBuffers];
  int soft_loads_commanded[NumBuffers];
  int soft_loads_ended[NumBuffers];
  buffer_load_t load_buffers_q[NumEngines][$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (load_buffers_q[e]) load_buffers_q[e].delete();
    end else begin
      // Count the ends before the commands, as the buffer states do
      for (int e = 0; e < NumEngines; e++) begin
        if (load_end[e] && load_buffers_q[e].size() != 0) begin
          automatic buffer_load_t ended = load_buffers_q[e].pop_front();
          loads_ended[ended.buffer]++;
          if (ended.soft_step) soft_loads_ended[ended.buffer]++;
        end
      end

      // Keep the commands of each engine in order
      if (load_fire) begin
        automatic bit soft_step = load_i.job.step == StepSoft;
        loads_commanded[load_i.buffer]++;
        if (soft_step) soft_loads_commanded[load_i.buffer]++;
        load_buffers_q[load_i.engine].push_back('{buffer: int'(load_i.buffer),
                                                  soft_step: soft_step});
      end
    end
  end

  // Reads sent to a channel that have no verdict yet
  function automatic int reads_without_verdict();
    int total = -release_verdicts_q;
    foreach (open_reads_q[c]) total += open_reads_q[c].size();
    return total;
  endfunction

  function automatic void show_open_reads();
    $display("  %0d release verdicts, and the reads without a decode verdict:",
             release_verdicts_q);
    foreach (open_reads_q[c])
      foreach (open_reads_q[c][k])
        $display("  channel %0d read of die %0d block %0d page %0d codeword %0d, kind %0d, %s %0d",
                 c, open_reads_q[c][k].request.address.die, open_reads_q[c][k].request.address.block,
                 open_reads_q[c][k].request.address.page,
                 open_reads_q[c][k].request.address.codeword, open_reads_q[c][k].request.kind,
                 "sent in cycle", open_reads_q[c][k].issued);
  endfunction

  // Descriptors admitted since reset that have no record yet
  function automatic int open_descriptors();
    int total = 0;
    foreach (admitted_q[p]) total += admitted_q[p].size();
    return total;
  endfunction

  // Reads claimed and not yet released, whether or not they have bound a buffer
  function automatic int buffers_held();
    int total = 0;
    foreach (claimed_q[p]) total += claimed_q[p];
    return total;
  endfunction

  // Count every violation into the testbench's result
  `define PGH_INVARIANT(name, condition) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (condition)) \
      else begin violations++; $display("[%0t] INVARIANT %s failed", $time, `"name`"); end

  `PGH_INVARIANT(ClaimWithinQuota, !claim_beyond_quota)
  `PGH_INVARIANT(CancelUnboundClaim, !cancel_unclaimed)
  `PGH_INVARIANT(BindFreeBuffer, !bind_clash)
  `PGH_INVARIANT(BindClaimedRead, !bind_unclaimed)
  `PGH_INVARIANT(VerdictOnReservedBuffer, !verdict_unreserved)
  `PGH_INVARIANT(ReleaseOnce, !release_unreserved)
  `PGH_INVARIANT(LoadRequested, !load_unrequested)
  `PGH_INVARIANT(LoadMasked, !load_unmasked)
  `PGH_INVARIANT(LoadEngineFree, !load_engine_taken)
  `PGH_INVARIANT(LoadStartCommanded, start_without_command == '0)
  `PGH_INVARIANT(LoadEndCommanded, end_without_load == '0)
  `PGH_INVARIANT(QuotaHeldAtBoundary, quota_exceeded == '0)
  `PGH_INVARIANT(RecordInOrder, !record_fault_q)

  `undef PGH_INVARIANT

  cp_completion_ring_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_wrap_q);

endmodule

// Bind the checker into every build of the top-level testbench
bind pgh_top pgh_invariant_checker u_invariant_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .config_i           (config_active),
    .completion_ring_i  (completion_ring),
    .descriptor_valid_i (descriptor_valid),
    .descriptor_ready_i (descriptor_ready),
    .descriptor_i       (descriptor),
    .claim_valid_i      (claim_valid),
    .claim_partition_i  (claim_partition),
    .cancel_valid_i     (cancel_valid),
    .cancel_partition_i (cancel_partition),
    .bind_valid_i       (bind_valid),
    .bind_partition_i   (bind_partition),
    .bind_buffer_i      (bind_buffer),
    .release_valid_i    (release_valid),
    .release_buffer_i   (release_buffer),
    .ready_valid_i      (ready_valid),
    .ready_ready_i      (ready_ready),
    .ready_i            (ready),
    .load_valid_i       (load_valid),
    .load_ready_i       (load_ready),
    .load_i             (load),
    .engine_load_valid_i(engine_load_valid),
    .engine_load_ready_i(engine_load_ready),
    .engine_load_first_i(engine_load_first),
    .engine_load_last_i (engine_load_last),
    .axi_awvalid_i      (axi_awvalid_o),
    .axi_awready_i      (axi_awready_i),
    .axi_awaddr_i       (axi_awaddr_o),
    .axi_wvalid_i       (axi_wvalid_o),
    .axi_wready_i       (axi_wready_i),
    .axi_wdata_i        (axi_wdata_o),
    .axi_wlast_i        (axi_wlast_o),
    .axi_bvalid_i       (axi_bvalid_i),
    .axi_bready_i       (axi_bready_o),
    .axi_bresp_i        (axi_bresp_i),
    .chan_req_valid_i   (chan_req_valid_o),
    .chan_req_ready_i   (chan_req_ready_i),
    .chan_req_i         (chan_req_o)
);
