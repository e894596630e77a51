// Completion unit testbench

`timescale 1ns / 1ps

module tb_pgh_cpl
  import pgh_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions
);

  localparam int unsigned Period = 10;
  localparam int unsigned RegionSize = 15;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned InitCycles = NumContexts;
  localparam logic [31:0] SectorSpace = 32'h1000_0000;
  localparam logic [31:0] RingSpace = 32'h2000_0000;
  localparam logic [31:0] ErrorSectorSpace = 32'h3000_0000;
  localparam logic [31:0] ErrorRingSpace = 32'h4000_0000;
  localparam int unsigned NumLookups = NumBch + 1 + Partitions;
  localparam int unsigned NumTmrRegisters = 7 + NumBch + 1 + Partitions;
  localparam int unsigned FinishStatusLow = $bits(pgh_cpl_pkg::slot_finish_entry_t) -
      $bits(cpl_status_e);
  localparam int unsigned ScrubPassBound = 131_072;
  localparam int unsigned ScrubPeriod = 16;
  localparam int unsigned ScrubIssues = 150;
  localparam int unsigned UnusedContext = NumContexts - 1;

  // Issue faster per partition in a reduced build, so that the cases see the traffic of a full one
  localparam int TrafficScale = NumPartitions / Partitions;

  // Slot RAMs in event order
  localparam int OpenRam = 0;
  localparam int FinishRam = 1;

  // Uses of the output trace
  localparam int TraceOff = 0;
  localparam int TraceRecord = 1;
  localparam int TraceCompare = 2;

  // Kinds of finished reads
  localparam int KindOk = 0;
  localparam int KindErased = 1;
  localparam int KindUncorrectable = 2;
  localparam int KindDescriptorError = 3;
  localparam int KindChannelError = 4;
  localparam int KindBusError = 5;
  localparam int KindMemoryError = 6;

  // Stages of a descriptor in the ladder model
  localparam int StageOpen = 0;
  localparam int StageWork = 1;
  localparam int StageStream = 2;
  localparam int StageFinish = 3;
  localparam int StageRetire = 4;

  // Check the size, because several cases watch a second partition
  if (Partitions < 2 || Partitions > NumPartitions) begin : gen_bad_size
    $error("tb_pgh_cpl: unsupported partition count");
  end

  logic clk;
  logic rst_n;

  partition_config_t [Partitions-1:0] config_value;
  completion_ring_t [Partitions-1:0] ring_value;
  logic [Partitions-1:0] resume;
  logic open_valid;
  logic open_ready;
  slot_open_t open_payload;
  logic finish_valid;
  logic finish_ready;
  slot_finish_t finish_payload;
  logic [NumBch-1:0] sector_valid;
  logic [NumBch-1:0] sector_ready;
  context_t [NumBch-1:0] sector_context;
  logic [NumBch-1:0] sector_last;
  logic [NumBch-1:0][AxiDataWidth-1:0] sector_data;
  logic awvalid;
  logic awready;
  logic [AxiIdWidth-1:0] awid;
  address_t awaddr;
  logic [AxiLenWidth-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic retire_valid;
  context_t retire_context;
  logic [Partitions-1:0][15:0] producer;
  logic [Partitions-1:0] written;
  logic [Partitions-1:0] record_error;
  logic idle;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  ram_event_t [NumCplRams-1:0] ram_event;
  logic scrub_step;
  logic tmr_mismatch;

  pgh_cpl #(
      .Partitions(Partitions)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .config_i             (config_value),
      .completion_ring_i    (ring_value),
      .completion_resume_i  (resume),
      .open_valid_i         (open_valid),
      .open_ready_o         (open_ready),
      .open_i               (open_payload),
      .finish_valid_i       (finish_valid),
      .finish_ready_o       (finish_ready),
      .finish_i             (finish_payload),
      .sector_valid_i       (sector_valid),
      .sector_ready_o       (sector_ready),
      .sector_context_i     (sector_context),
      .sector_last_i        (sector_last),
      .sector_data_i        (sector_data),
      .axi_awvalid_o        (awvalid),
      .axi_awready_i        (awready),
      .axi_awid_o           (awid),
      .axi_awaddr_o         (awaddr),
      .axi_awlen_o          (awlen),
      .axi_awsize_o         (awsize),
      .axi_awburst_o        (awburst),
      .axi_wvalid_o         (wvalid),
      .axi_wready_i         (wready),
      .axi_wdata_o          (wdata),
      .axi_wstrb_o          (wstrb),
      .axi_wlast_o          (wlast),
      .axi_bvalid_i         (bvalid),
      .axi_bready_o         (bready),
      .axi_bid_i            (bid),
      .axi_bresp_i          (bresp),
      .retire_valid_o       (retire_valid),
      .retire_context_o     (retire_context),
      .completion_producer_o(producer),
      .completion_written_o (written),
      .completion_error_o   (record_error),
      .idle_o               (idle),
      .scrub_step_i         (scrub_step),
      .ram_event_o          (ram_event),
      .tmr_mismatch_o       (tmr_mismatch)
  );

  // Merge the memory events
  always_comb begin
    ecc_corrected = 1'b0;
    ecc_uncorrectable = 1'b0;
    for (int unsigned ram = 0; ram < NumCplRams; ram++) begin
      ecc_corrected |= ram_event[ram].corrected;
      ecc_uncorrectable |= ram_event[ram].uncorrectable;
    end
  end

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  longint cycle = 0;
  int unsigned seed;

  // Traffic knobs
  int awready_percent;
  int wready_percent;
  int b_delay_max;
  int valid_percent;
  int early_finish_percent;
  int bus_error_percent;
  int patrol_percent;
  int issue_per_mille;
  logic [Partitions-1:0] partition_active;
  logic [Partitions-1:0] consumer_frozen;
  logic [Partitions-1:0] hold_head;
  logic [Partitions-1:0] ring_error;
  logic [Partitions-1:0] resume_pending;
  logic axi_stall;
  int issue_limit;
  int issued;

  // Descriptor model, indexed by a unique number
  int next_uid;
  int d_context[int];
  int d_partition[int];
  int d_tag[int];
  logic [31:0] d_dest[int];
  int d_kind[int];
  bit d_bus_error[int];
  bit d_patrol[int];
  int d_step[int];
  int d_iterations[int];
  int d_ldpc[int];
  int d_bch[int];
  bit d_refresh[int];
  int d_stage[int];
  longint d_time[int];
  int d_bytes[int];
  int d_outstanding[int];
  int d_acked[int];
  bit d_early[int];
  bit d_streamed[int];
  bit d_memory_error[int];
  bit d_sector_dropped[int];
  bit d_open_lost[int];
  bit d_late_error[int];

  int open_queue[$];
  int finish_queue[$];
  int stream_queue[NumBch][$];
  int order_queue[Partitions][$];
  int ring_tail[Partitions];
  int ring_head[Partitions];
  int region_base[Partitions];
  int region_size[Partitions];
  int ring_count[Partitions];
  int patrol_uid[Partitions];
  int records_written[Partitions];
  logic [31:0] record_address[Partitions];
  int consumer[Partitions];
  int ring_log2[Partitions];
  int retired_total;
  int patrol_retired;
  int erased_seen;
  int bus_errors_seen;
  int record_errors_seen;
  int early_seen;

  // Safety monitors
  bit upset_expected;
  int tmr_cycles;
  int corrected_cycles;
  int uncorrectable_cycles;
  int lookup_waits[NumLookups];

  // Scrub driver and monitors
  int scrub_period;
  bit pass_now[NumCplRams];
  int scrub_passes[NumCplRams];
  int busy_passes[NumCplRams];
  longint last_pass[NumCplRams];
  longint longest_gap[NumCplRams];
  int scrub_corrected[NumCplRams][NumContexts];
  int scrub_uncorrectable[NumCplRams][NumContexts];
  int read_corrected[NumCplRams];
  int read_uncorrectable[NumCplRams];
  int pass_corrected[NumCplRams][NumContexts];
  int pass_uncorrectable[NumCplRams][NumContexts];

  // Output trace of a run without scrub steps
  int trace_mode;
  int trace_position;
  int trace_mismatches;
  logic [63:0] trace_reference[$];

  // Stream drivers
  int stream_uid[NumBch];
  int stream_beat[NumBch];
  bit stream_taken[NumBch];

  // AXI memory model
  logic [7:0] memory[logic [31:0]];
  logic [31:0] aw_address[$];
  int aw_length[$];
  int aw_uid[$];
  int w_beat;
  int b_uid[$];
  int b_bytes[$];
  logic [1:0] b_response[$];
  longint b_time[$];
  logic b_presented;
  logic aw_waiting;
  int record_aw_count;
  int bursts_accepted;

  // Handshakes counted at the clock edge and by the model
  longint edge_handshakes[3] = '{0, 0, 0};
  longint model_handshakes[3] = '{0, 0, 0};

  // Count AXI handshakes at every clock edge out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) edge_handshakes[0]++;
      if (wvalid && wready) edge_handshakes[1]++;
      if (bvalid && bready) edge_handshakes[2]++;
    end
  end

  // Phase monitors for the reset tests
  bit seen_aw_accept;
  bit seen_mid_w;
  bit release_pending = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("  ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [127:0] beat_value(int uid, int beat);
    logic [127:0] value;
    for (int word = 0; word < 4; word++) begin
      logic [31:0] h;
      h = uid * 32'h9E37_79B9 ^ (beat * 4 + word) * 32'h85EB_CA6B;
      h = h ^ (h >> 13);
      h = h * 32'hC2B2_AE35;
      h = h ^ (h >> 16);
      value[32*word+:32] = h;
    end
    return value;
  endfunction

  function automatic bit percent(int value);
    return ($urandom % 100) < value;
  endfunction

  function automatic bit has_sector(int uid);
    return !d_patrol[uid] && !d_sector_dropped[uid] &&
        (d_kind[uid] == KindOk || d_kind[uid] == KindUncorrectable || d_kind[uid] == KindErased);
  endfunction

  function automatic bit streams(int uid);
    return d_kind[uid] == KindOk || d_kind[uid] == KindUncorrectable;
  endfunction

  function automatic int expected_status(int uid);
    if (d_memory_error[uid]) return KindMemoryError;
    if (has_sector(uid) && d_bus_error[uid]) return KindBusError;
    return d_kind[uid];
  endfunction

  function automatic logic [31:0] ring_base(int p);
    return (ring_error[p] ? ErrorRingSpace : RingSpace) + 32'(p) * 32'h1_0000;
  endfunction

  // Clear the model after a reset of the block
  task automatic clear_model();
    open_queue.delete();
    finish_queue.delete();
    for (int s = 0; s < NumBch; s++) begin
      stream_queue[s].delete();
      stream_uid[s] = -1;
      stream_beat[s] = 0;
      stream_taken[s] = 1'b0;
    end
    for (int p = 0; p < Partitions; p++) begin
      order_queue[p].delete();
      ring_tail[p] = 0;
      ring_head[p] = 0;
      ring_count[p] = 0;
      patrol_uid[p] = -1;
      records_written[p] = 0;
      consumer[p] = 0;
    end
    aw_address.delete();
    aw_length.delete();
    aw_uid.delete();
    w_beat = 0;
    b_uid.delete();
    b_bytes.delete();
    b_response.delete();
    b_time.delete();
    b_presented = 1'b0;
    aw_waiting = 1'b0;
    resume = '0;
    resume_pending = '0;
  endtask

  task automatic set_defaults();
    awready_percent = 70;
    wready_percent = 80;
    b_delay_max = 20;
    valid_percent = 85;
    early_finish_percent = 20;
    bus_error_percent = 4;
    patrol_percent = 3;
    issue_per_mille = 3 * TrafficScale;
    partition_active = '1;
    consumer_frozen = '0;
    hold_head = '0;
    ring_error = '0;
    axi_stall = 1'b0;
    issue_limit = 0;
    issued = 0;
  endtask

  // Create one host descriptor for partition p
  task automatic create_host(int p);
    int uid;
    int roll;
    uid = next_uid++;
    d_context[uid] = region_base[p] + ring_tail[p];
    d_partition[uid] = p;
    d_patrol[uid] = 1'b0;
    d_tag[uid] = $urandom % 65536;
    roll = $urandom % 100;
    d_kind[uid] = (roll < 55) ? KindOk : (roll < 67) ? KindErased : (roll < 79) ?
        KindUncorrectable : (roll < 86) ? KindDescriptorError : (roll < 93) ? KindChannelError :
        KindMemoryError;
    d_bus_error[uid] = percent(bus_error_percent);
    d_dest[uid] = (d_bus_error[uid] ? ErrorSectorSpace : SectorSpace) + 32'(uid) * 32'h1000 +
        32'($urandom % 128) * 16;
    d_step[uid] = (d_kind[uid] == KindUncorrectable) ? 9 : $urandom % 9;
    d_iterations[uid] = $urandom % 64;
    d_ldpc[uid] = $urandom % 32768;
    d_bch[uid] = $urandom % 9;
    d_refresh[uid] = $urandom % 2;
    d_stage[uid] = StageOpen;
    d_time[uid] = cycle + 1 + $urandom % 40;
    d_bytes[uid] = 0;
    d_outstanding[uid] = 0;
    d_acked[uid] = 0;
    d_early[uid] = percent(early_finish_percent);
    d_streamed[uid] = 1'b0;
    d_memory_error[uid] = 1'b0;
    d_sector_dropped[uid] = 1'b0;
    d_open_lost[uid] = 1'b0;
    d_late_error[uid] = 1'b0;
    ring_tail[p] = (ring_tail[p] == region_size[p] - 1) ? 0 : ring_tail[p] + 1;
    ring_count[p]++;
    order_queue[p].push_back(uid);
    open_queue.push_back(uid);
    issued++;
  endtask

  // Create a patrol read for partition p
  task automatic create_patrol(int p);
    int uid;
    uid = next_uid++;
    d_context[uid] = NumHostContexts + p;
    d_partition[uid] = p;
    d_patrol[uid] = 1'b1;
    d_tag[uid] = 0;
    d_kind[uid] = percent(70) ? KindOk : KindChannelError;
    d_bus_error[uid] = 1'b0;
    d_dest[uid] = '0;
    d_step[uid] = 0;
    d_iterations[uid] = 1;
    d_ldpc[uid] = 0;
    d_bch[uid] = 0;
    d_refresh[uid] = 1'b0;
    d_stage[uid] = StageWork;
    d_time[uid] = cycle + 1 + $urandom % 40;
    d_bytes[uid] = 0;
    d_outstanding[uid] = 0;
    d_acked[uid] = 0;
    d_early[uid] = 1'b0;
    d_streamed[uid] = 1'b0;
    d_memory_error[uid] = 1'b0;
    d_sector_dropped[uid] = 1'b0;
    d_late_error[uid] = 1'b0;
    patrol_uid[p] = uid;
  endtask

  // Advance the ladder model by one cycle
  task automatic ladder_step();
    for (int p = 0; p < Partitions; p++) begin
      if (partition_active[p] && ring_count[p] < region_size[p] &&
          (issue_limit == 0 || issued < issue_limit) && ($urandom % 1000) < issue_per_mille) begin
        create_host(p);
      end
      if (partition_active[p] && patrol_uid[p] < 0 && percent(patrol_percent)) create_patrol(p);
    end
    foreach (d_stage[uid]) begin
      if (d_stage[uid] == StageWork && cycle >= d_time[uid] &&
          !(hold_head[d_partition[uid]] && !d_patrol[uid] &&
            order_queue[d_partition[uid]].size() != 0 &&
            order_queue[d_partition[uid]][0] == uid)) begin
        if (streams(uid)) begin
          int s;
          s = $urandom % NumBch;
          stream_queue[s].push_back(uid);
          d_stage[uid] = StageStream;
        end else begin
          finish_queue.push_back(uid);
          d_stage[uid] = StageFinish;
        end
      end
    end
  endtask

  // Drive the ladder and decoder side
  task automatic drive_inputs();
    if (open_queue.size() != 0) begin
      int uid;
      uid = open_queue[0];
      open_valid = 1'b1;
      open_payload.context_id = context_t'(d_context[uid]);
      open_payload.partition = partition_t'(d_partition[uid]);
      open_payload.tag = 16'(d_tag[uid]);
      open_payload.destination = d_dest[uid];
    end else begin
      open_valid = 1'b0;
    end

    if (finish_queue.size() != 0) begin
      int uid;
      uid = finish_queue[0];
      finish_valid = 1'b1;
      finish_payload.context_id = context_t'(d_context[uid]);
      finish_payload.status = d_late_error[uid] ? StatusMemoryError : cpl_status_e'(d_kind[uid]);
      finish_payload.step = step_t'(d_step[uid]);
      finish_payload.iterations = iteration_t'(d_iterations[uid]);
      finish_payload.ldpc_corrected = CorrectedWidth'(d_ldpc[uid]);
      finish_payload.bch_corrected = BchCountWidth'(d_bch[uid]);
      finish_payload.refresh = d_refresh[uid];
      finish_payload.sector_follows = streams(uid) && !d_late_error[uid];
      finish_payload.erased_fill = (d_kind[uid] == KindErased);
    end else begin
      finish_valid = 1'b0;
    end

    for (int s = 0; s < NumBch; s++) begin
      if (stream_uid[s] < 0 && stream_queue[s].size() != 0) begin
        stream_uid[s] = stream_queue[s].pop_front();
        stream_beat[s] = 0;
        if (d_early[stream_uid[s]]) begin
          finish_queue.push_back(stream_uid[s]);
          d_stage[stream_uid[s]] = StageFinish;
        end
      end
      if (stream_uid[s] >= 0) begin
        if (!sector_valid[s] || stream_taken[s]) sector_valid[s] = percent(valid_percent);
        sector_context[s] = context_t'(d_context[stream_uid[s]]);
        sector_last[s] = (stream_beat[s] == SectorBeats - 1);
        sector_data[s] = beat_value(stream_uid[s], stream_beat[s]);
      end else begin
        sector_valid[s] = 1'b0;
      end
      stream_taken[s] = 1'b0;
    end
  endtask

  // Drive the memory side
  task automatic drive_memory();
    resume = resume_pending;
    resume_pending = '0;
    awready = !axi_stall && percent(awready_percent);
    wready = !axi_stall && aw_address.size() != 0 && percent(wready_percent);
    if (!b_presented && b_time.size() != 0 && cycle >= b_time[0]) b_presented = 1'b1;
    bvalid = b_presented;
    bid = '0;
    bresp = b_presented ? b_response[0] : 2'b00;
    for (int p = 0; p < Partitions; p++) begin
      ring_value[p].base = ring_base(p);
      ring_value[p].size_log2 = 4'(ring_log2[p]);
      ring_value[p].consumer = 16'(consumer[p]);
    end
  endtask

  // Find the descriptor a write belongs to
  function automatic int sector_owner(logic [31:0] address);
    int uid;
    if (address[31:28] != SectorSpace[31:28] && address[31:28] != ErrorSectorSpace[31:28]) begin
      return -1;
    end
    uid = int'(address[27:12]);
    if (!d_kind.exists(uid)) return -1;
    return uid;
  endfunction

  function automatic int record_head(logic [31:0] address);
    int p;
    int index;
    logic [31:0] offset;
    if (address[31:28] != RingSpace[31:28] && address[31:28] != ErrorRingSpace[31:28]) return -1;
    p = int'(address[18:16]);
    if (p >= Partitions || order_queue[p].size() == 0) return -1;
    index = records_written[p] % (1 << ring_log2[p]);
    offset = 32'(p) * 32'h1_0000 + 32'(index * 16);
    if (address != RingSpace + offset && address != ErrorRingSpace + offset) return -1;
    return order_queue[p][0];
  endfunction

  function automatic int record_owner(logic [31:0] address);
    int uid;
    uid = record_head(address);
    if (uid >= 0) record_address[int'(address[18:16])] = address;
    return uid;
  endfunction

  // Find the partition whose region holds a host context. Where regions overlap, the one with
  // contexts in flight owns it, because the apply rules leave the others drained.
  function automatic int region_owner(int c);
    int owner;
    owner = -1;
    for (int p = 0; p < Partitions; p++) begin
      if (c >= region_base[p] && c < region_base[p] + region_size[p] &&
          (owner < 0 || (ring_count[owner] == 0 && ring_count[p] != 0))) begin
        owner = p;
      end
    end
    return owner;
  endfunction

  // Check one record and its sector once it is reported written
  task automatic check_record(int p);
    int uid;
    int index;
    logic [31:0] base;
    logic [127:0] record;
    logic [127:0] expected;
    if (order_queue[p].size() == 0) begin
      fail($sformatf("record written on partition %0d with no descriptor", p));
      return;
    end
    uid = order_queue[p].pop_front();
    index = records_written[p] % (1 << ring_log2[p]);
    base = record_address[p];
    if (base != RingSpace + 32'(p) * 32'h1_0000 + 32'(index * 16)) begin
      fail($sformatf("partition %0d record %0d written at %h", p, records_written[p], base));
    end
    for (int b = 0; b < 16; b++) begin
      record[8*b+:8] = memory.exists(base + 32'(b)) ? memory[base+32'(b)] : 8'hxx;
    end
    expected = '0;
    expected[15:0] = 16'(d_tag[uid]);
    expected[19:16] = 4'(expected_status(uid));
    expected[23:20] = 4'(d_step[uid]);
    expected[30] = d_refresh[uid];
    expected[31] = ((records_written[p] >> ring_log2[p]) % 2) == 0;
    if (expected_status(uid) == int'(StatusOk)) begin
      expected[29:24] = 6'(d_iterations[uid]);
      expected[46:32] = 15'(d_ldpc[uid]);
      expected[51:48] = 4'(d_bch[uid]);
    end
    expected[95:64] = d_dest[uid];

    // Expect no tag or destination from an unreadable admission word
    if (d_open_lost[uid]) begin
      expected[15:0]  = '0;
      expected[95:64] = '0;
    end
    if (record !== expected) begin
      fail($sformatf("partition %0d record %0d: got %h expected %h", p, records_written[p], record,
                     expected));
    end
    if (d_stage[uid] != StageRetire) fail($sformatf("record for unfinished descriptor %0d", uid));
    if (has_sector(uid) && !d_bus_error[uid]) begin
      int wrong;
      wrong = 0;
      for (int b = 0; b < SectorBytes; b++) begin
        logic [7:0] value;
        logic [7:0] want;
        logic [31:0] address;
        address = d_dest[uid] + 32'(b);
        value = memory.exists(address) ? memory[address] : 8'hxx;
        want = (d_kind[uid] == KindErased) ? 8'hFF : beat_value(uid, b / 16)[8*(b%16)+:8];
        if (value !== want) wrong++;
      end
      if (wrong != 0) fail($sformatf("descriptor %0d: %0d sector bytes wrong", uid, wrong));
      if (d_bytes[uid] != SectorBytes) begin
        fail($sformatf("descriptor %0d: %0d bytes written", uid, d_bytes[uid]));
      end
    end else if (d_bytes[uid] != 0 && !d_bus_error[uid]) begin
      fail($sformatf("descriptor %0d without sector wrote %0d bytes", uid, d_bytes[uid]));
    end
    if (d_kind[uid] == KindErased) erased_seen++;
    if (has_sector(uid) && d_bus_error[uid]) bus_errors_seen++;
    if (d_early[uid] && streams(uid)) early_seen++;
    records_written[p]++;
    if (!retire_valid || retire_context != context_t'(d_context[uid])) begin
      fail($sformatf("record of context %0d without its retirement", d_context[uid]));
    end
    d_stage.delete(uid);
  endtask

  function automatic bit functional_read(int ram);
    return (ram == OpenRam) ? dut.u_open_ram.read_valid_o : dut.u_finish_ram.read_valid_o;
  endfunction

  task automatic clear_scrub_counts();
    for (int ram = 0; ram < NumCplRams; ram++) begin
      scrub_passes[ram] = 0;
      busy_passes[ram] = 0;
      last_pass[ram] = cycle;
      longest_gap[ram] = 0;
      read_corrected[ram] = 0;
      read_uncorrectable[ram] = 0;
      for (int word = 0; word < NumContexts; word++) begin
        scrub_corrected[ram][word] = 0;
        scrub_uncorrectable[ram][word] = 0;
      end
    end
  endtask

  function automatic int scrub_total(int ram, bit uncorrectable);
    int total;
    total = 0;
    for (int word = 0; word < NumContexts; word++) begin
      total += uncorrectable ? scrub_uncorrectable[ram][word] : scrub_corrected[ram][word];
    end
    return total;
  endfunction

  // Sort slot RAM events into scrub reads and functional reads
  task automatic observe_scrub();
    for (int ram = 0; ram < NumCplRams; ram++) begin
      int word;
      word = int'(ram_event[ram].address);
      pass_now[ram] = ram_event[ram].scrub_pass;
      if (functional_read(ram)) begin
        if (ram_event[ram].corrected) read_corrected[ram]++;
        if (ram_event[ram].uncorrectable) read_uncorrectable[ram]++;
      end else if (word >= NumContexts) begin
        if (ram_event[ram].corrected || ram_event[ram].uncorrectable) begin
          fail($sformatf("slot RAM %0d event at word %0d", ram, word));
        end
      end else begin
        if (ram_event[ram].corrected) scrub_corrected[ram][word]++;
        if (ram_event[ram].uncorrectable) scrub_uncorrectable[ram][word]++;
      end
      if (ram_event[ram].scrub_pass) begin
        scrub_passes[ram]++;
        if (!model_empty()) busy_passes[ram]++;
        if (cycle - last_pass[ram] > longest_gap[ram]) longest_gap[ram] = cycle - last_pass[ram];
        last_pass[ram] = cycle;
      end
    end
  endtask

  // Fold the outputs of one cycle into a signature, with payloads only where they are valid
  function automatic logic [63:0] cycle_signature();
    logic [511:0] outputs;
    logic [63:0] signature;
    outputs = 512'({awvalid, awvalid ? {awaddr, awlen} : '0, wvalid, wvalid ? {wdata, wlast} : '0,
                    bready, open_ready, finish_ready, sector_ready, retire_valid,
                    retire_valid ? retire_context : '0, producer, written, record_error, idle});
    signature = 64'hCBF2_9CE4_8422_2325;
    for (int chunk = 0; chunk < 8; chunk++) begin
      signature = (signature ^ outputs[64*chunk+:64]) * 64'h0000_0100_0000_01B3;
    end
    return signature;
  endfunction

  // Record the outputs of a run, or compare them with the recorded run
  task automatic trace_cycle();
    logic [63:0] signature;
    signature = cycle_signature();
    if (trace_mode == TraceRecord) begin
      trace_reference.push_back(signature);
    end else if (trace_position >= trace_reference.size() ||
                 trace_reference[trace_position] != signature) begin
      if (trace_mismatches == 0) begin
        fail($sformatf("outputs differ from the run without scrub steps in its cycle %0d",
                       trace_position));
      end
      trace_mismatches++;
    end
    trace_position++;
  endtask

  // Observe every handshake of the coming clock edge
  task automatic observe();
    seen_aw_accept = 1'b0;
    seen_mid_w = 1'b0;
    if (!rst_n) begin
      for (int r = 0; r < NumLookups; r++) lookup_waits[r] = 0;
      return;
    end

    // Count safety events, which only an injected upset may raise
    if (tmr_mismatch) tmr_cycles++;
    if (ecc_corrected) corrected_cycles++;
    if (ecc_uncorrectable) uncorrectable_cycles++;
    if ((tmr_mismatch || ecc_corrected || ecc_uncorrectable) && !upset_expected) begin
      fail("safety event without an injected upset");
    end
    observe_scrub();
    if (trace_mode != TraceOff) trace_cycle();

    // Serve every waiting lookup within one round of the other requesters
    for (int r = 0; r < NumLookups; r++) begin
      if (!dut.lookup_request[r] || dut.lookup_grant[r]) begin
        lookup_waits[r] = 0;
      end else if (dut.lookup_grant_valid) begin
        lookup_waits[r]++;
        if (lookup_waits[r] == NumLookups) begin
          fail($sformatf("lookup requester %0d passed over %0d times", r, lookup_waits[r]));
        end
      end
    end

    // Fail when a clock edge passed that the model did not see
    for (int channel = 0; channel < 3; channel++) begin
      if (edge_handshakes[channel] != model_handshakes[channel]) begin
        fail($sformatf("AXI channel %0d: %0d handshakes at the clock, %0d in the model", channel,
                       edge_handshakes[channel], model_handshakes[channel]));
        model_handshakes[channel] = edge_handshakes[channel];
      end
    end
    if (awvalid && awready) model_handshakes[0]++;
    if (wvalid && wready) model_handshakes[1]++;
    if (bvalid && bready) model_handshakes[2]++;

    if (open_valid && open_ready) begin
      int uid;
      uid = open_queue.pop_front();
      d_stage[uid] = StageWork;
    end

    if (finish_valid && finish_ready) begin
      int uid;
      uid = finish_queue.pop_front();
      d_stage[uid] = StageRetire;
    end

    for (int s = 0; s < NumBch; s++) begin
      if (sector_valid[s] && sector_ready[s]) begin
        int uid;
        uid = stream_uid[s];
        stream_taken[s] = 1'b1;
        stream_beat[s]++;
        if (stream_beat[s] == SectorBeats) begin
          d_streamed[uid] = 1'b1;
          stream_uid[s] = -1;
          if (!d_early[uid]) begin
            finish_queue.push_back(uid);
            d_stage[uid] = StageFinish;
          end
        end
      end
    end

    // Check a record in the cycle its AW is first valid, as B can only return later
    if (awvalid && !aw_waiting) begin
      int head_uid;
      head_uid = record_head(awaddr);
      if (head_uid >= 0) begin
        if (d_outstanding[head_uid] != 0) begin
          fail($sformatf("record of descriptor %0d before %0d sector responses", head_uid,
                         d_outstanding[head_uid]));
        end
        if (has_sector(head_uid) && d_acked[head_uid] != SectorBytes) begin
          fail($sformatf("record of descriptor %0d with %0d sector bytes acknowledged", head_uid,
                         d_acked[head_uid]));
        end
        if (has_sector(head_uid) && !d_bus_error[head_uid] && d_bytes[head_uid] != SectorBytes) begin
          fail($sformatf("record of descriptor %0d before its sector", head_uid));
        end
      end
    end
    aw_waiting = awvalid && !awready;

    if (awvalid && awready) begin
      int uid;
      int record_uid;
      uid = sector_owner(awaddr);
      record_uid = record_owner(awaddr);
      seen_aw_accept = 1'b1;
      bursts_accepted++;
      if (awid != 0 || awsize != 3'd4 || awburst != 2'b01) fail("AW attributes");
      if (awaddr[3:0] != 0) fail("AW unaligned");
      if (int'(awaddr[7:4]) + int'(awlen) > 15) fail($sformatf("burst crosses 256 bytes at %h", awaddr));
      if (uid >= 0) begin
        if (!has_sector(uid) || d_patrol[uid]) fail($sformatf("write for descriptor %0d without sector", uid));
        if (awaddr < d_dest[uid] || awaddr + 32'(16 * (int'(awlen) + 1)) > d_dest[uid] + SectorBytes) begin
          fail($sformatf("burst %h outside sector of descriptor %0d", awaddr, uid));
        end
        d_outstanding[uid]++;
      end else if (record_uid >= 0) begin
        record_aw_count++;
        if (awlen != 0) fail("record burst longer than one beat");
        if (d_stage[record_uid] != StageRetire) fail("record before finish");
      end else begin
        fail($sformatf("write to unexpected address %h", awaddr));
      end
      aw_address.push_back(awaddr);
      aw_length.push_back(int'(awlen));
      aw_uid.push_back(uid);
    end

    if (wvalid && wready) begin
      logic [31:0] address;
      if (aw_address.size() == 0) begin
        fail("W without AW");
      end else begin
        address = aw_address[0] + 32'(16 * w_beat);
        if (wstrb != '1) fail("partial strobes");
        if (address[31:28] != ErrorSectorSpace[31:28] && address[31:28] != ErrorRingSpace[31:28]) begin
          for (int b = 0; b < 16; b++) memory[address+32'(b)] = wdata[8*b+:8];
          if (aw_uid[0] >= 0) d_bytes[aw_uid[0]] += 16;
        end
        if (wlast != (w_beat == aw_length[0])) fail("WLAST on the wrong beat");
        if (w_beat > 0 && !wlast) seen_mid_w = 1'b1;
        if (w_beat == aw_length[0]) begin
          b_uid.push_back(aw_uid[0]);
          b_bytes.push_back(16 * (aw_length[0] + 1));
          b_response.push_back((address[31:28] == ErrorSectorSpace[31:28] ||
                                address[31:28] == ErrorRingSpace[31:28]) ? 2'b10 : 2'b00);
          b_time.push_back(cycle + 1 + $urandom % (b_delay_max + 1));
          void'(aw_address.pop_front());
          void'(aw_length.pop_front());
          void'(aw_uid.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end

    if (bvalid && bready) begin
      int uid;
      uid = b_uid.pop_front();
      void'(b_response.pop_front());
      void'(b_time.pop_front());
      b_presented = 1'b0;
      if (uid >= 0) begin
        d_outstanding[uid]--;
        d_acked[uid] += b_bytes[0];
      end
      void'(b_bytes.pop_front());
    end

    for (int p = 0; p < Partitions; p++) begin
      if (written[p]) check_record(p);
      if (record_error[p]) record_errors_seen++;
      if (written[p] && 16'(records_written[p]) != producer[p]) begin
        fail($sformatf("partition %0d producer %0d after %0d records", p, producer[p],
                       records_written[p]));
      end
    end

    if (retire_valid) begin
      int c;
      c = int'(retire_context);
      if (c >= NumHostContexts) begin
        int p;
        p = c - NumHostContexts;
        if (p >= Partitions || patrol_uid[p] < 0 || d_stage[patrol_uid[p]] != StageRetire) begin
          fail($sformatf("patrol context %0d retired before its finish", c));
        end else begin
          d_stage.delete(patrol_uid[p]);
          patrol_uid[p] = -1;
          patrol_retired++;
        end
      end else begin
        int p;
        p = region_owner(c);
        if (p < 0) begin
          fail($sformatf("host context %0d retired outside every region", c));
        end else begin
          if (!written[p]) fail($sformatf("host context %0d retired without a record", c));
          if (c != region_base[p] + ring_head[p]) begin
            fail($sformatf("context %0d retired out of order", c));
          end
          ring_head[p] = (ring_head[p] == region_size[p] - 1) ? 0 : ring_head[p] + 1;
          ring_count[p]--;
          retired_total++;
        end
      end
    end

    // Consume records like software does
    for (int p = 0; p < Partitions; p++) begin
      if (!consumer_frozen[p] && consumer[p] < records_written[p] && percent(15)) consumer[p]++;
    end
  endtask

  // Run one cycle of the testbench
  task automatic run_cycle();
    @(negedge clk);
    cycle++;
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
    if (cycle > MaxCycles) begin
      $display("  watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
    if (rst_n) ladder_step();
    scrub_step = rst_n && scrub_period != 0 && (cycle % longint'(scrub_period) == 0);
    drive_inputs();
    drive_memory();
    #(Period / 2 - 1);
    observe();
  endtask

  task automatic run_cycles(int count);
    repeat (count) run_cycle();
  endtask

  function automatic bit model_empty();
    int live;
    live = 0;
    foreach (d_stage[uid]) live++;
    return live == 0 && open_queue.size() == 0 && finish_queue.size() == 0;
  endfunction

  // Wait until every descriptor has retired, or fail after a bound
  task automatic drain(int bound, string name);
    int waited;
    waited = 0;
    while (!(model_empty() && idle) && waited < bound) begin
      run_cycle();
      waited++;
    end
    if (waited >= bound) begin
      int live;
      live = 0;
      foreach (d_stage[uid]) live++;
      fail($sformatf("%s: not drained after %0d cycles, %0d descriptors live", name, bound, live));
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    open_valid = 1'b0;
    finish_valid = 1'b0;
    sector_valid = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    clear_model();
    d_stage.delete();
    repeat (3) @(negedge clk);
    release_pending = 1'b1;
  endtask

  task automatic configure(int log2_entries);
    for (int p = 0; p < Partitions; p++) begin
      config_value[p] = '0;
      config_value[p].enable = 1'b1;
      config_value[p].region_base = context_t'(p * RegionSize);
      config_value[p].region_size = (ContextWidth + 1)'(RegionSize);
      region_base[p] = p * RegionSize;
      region_size[p] = RegionSize;
      ring_log2[p] = log2_entries;
    end
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Random traffic on all partitions
  task automatic test_random();
    int errors_before;
    errors_before = errors;
    $display("random traffic: %0d partitions, backpressure on AW, W and B", Partitions);
    set_defaults();
    issue_limit = 600;
    erased_seen = 0;
    bus_errors_seen = 0;
    early_seen = 0;
    patrol_retired = 0;
    while (issued < issue_limit) begin
      run_cycles(1000);
      $display("  cycle %0d: %0d issued, %0d retired", cycle, issued, retired_total);
    end
    partition_active = '0;
    drain(40000, "random traffic");
    $display("  %0d erased, %0d bus errors, %0d early finishes, %0d patrol retirements",
             erased_seen, bus_errors_seen, early_seen, patrol_retired);
    if (erased_seen == 0 || bus_errors_seen == 0 || early_seen == 0 || patrol_retired == 0) begin
      fail("random traffic missed a case");
    end
    finish_test("random traffic", errors_before);
  endtask

  // Records of the partitions watched beside the full ring
  function automatic int witness_records();
    localparam int Witness = (Partitions > 5) ? 5 : 0;
    return records_written[0] + ((Witness != 0) ? records_written[Witness] : 0);
  endfunction

  // A full completion ring stops only its own partition
  task automatic test_full_ring();
    int waited;
    int errors_before;
    int earlier_other;
    localparam int Full = (Partitions > 3) ? 3 : Partitions - 1;
    errors_before = errors;
    $display("full completion ring on partition %0d", Full);
    set_defaults();
    patrol_percent = 0;
    consumer_frozen[Full] = 1'b1;
    issue_per_mille = 6;
    waited = 0;
    while (records_written[Full] - consumer[Full] < (1 << ring_log2[Full]) && waited < 40000)
    begin
      run_cycle();
      waited++;
    end
    $display("  partition %0d ring full after %0d cycles", Full, waited);
    run_cycles(1000);
    earlier_other = witness_records();
    if (records_written[Full] - consumer[Full] != (1 << ring_log2[Full])) begin
      fail($sformatf("partition %0d holds %0d records, ring has %0d", Full,
                     records_written[Full] - consumer[Full], 1 << ring_log2[Full]));
    end
    run_cycles(3000);
    waited = 0;
    while (witness_records() <= earlier_other && waited < 20000) begin
      run_cycle();
      waited++;
    end
    if (witness_records() <= earlier_other) fail("other partitions stopped");
    if (records_written[Full] - consumer[Full] != (1 << ring_log2[Full])) fail("full ring overrun");
    $display("  partition %0d stuck at %0d records, others at %0d", Full, records_written[Full],
             witness_records());
    consumer_frozen[Full] = 1'b0;
    partition_active = '0;
    drain(40000, "full ring");
    finish_test("full completion ring", errors_before);
  endtask

  // Write stall with every slot of partition 0 held
  task automatic test_stall();
    int errors_before;
    int earlier;
    errors_before = errors;
    $display("write stall with all slots of partition 0 held");
    set_defaults();
    patrol_percent = 0;
    partition_active = Partitions'(2'b11);
    hold_head[0] = 1'b1;
    issue_per_mille = 30;
    run_cycles(2000);
    if (ring_count[0] != RegionSize) fail("partition 0 slots not all held");
    axi_stall = 1'b1;
    run_cycles(1500);
    if (bursts_accepted == 0) fail("no bursts at all");
    axi_stall = 1'b0;
    earlier = records_written[1];
    run_cycles(3000);
    $display("  partition 1 retired %0d records while partition 0 held %0d slots",
             records_written[1] - earlier, ring_count[0]);
    if (records_written[1] - earlier < 5) fail("partition 1 did not keep retiring");
    if (ring_count[0] != RegionSize) fail("partition 0 retired past its held head");
    hold_head[0] = 1'b0;
    partition_active = '0;
    drain(40000, "stall");
    finish_test("write stall with held slots", errors_before);
  endtask

  // Record write error on one partition
  task automatic test_record_error();
    int waited;
    int errors_before;
    int earlier;
    int stopped_at;
    localparam int Stopped = (Partitions > 5) ? 5 : Partitions - 1;
    localparam int Witness = (Partitions > 5) ? 2 : 0;
    errors_before = errors;
    $display("completion record write error on partition %0d", Stopped);
    set_defaults();
    patrol_percent = 0;
    bus_error_percent = 0;
    record_errors_seen = 0;
    run_cycles(1000);
    ring_error[Stopped] = 1'b1;
    waited = 0;
    while (record_errors_seen == 0 && waited < 30000) begin
      run_cycle();
      waited++;
    end
    $display("  first record error after %0d cycles", waited);
    stopped_at = records_written[Stopped];
    run_cycles(2000);
    if (record_errors_seen != 1) fail($sformatf("%0d record errors reported", record_errors_seen));
    earlier = records_written[Witness];
    waited = 0;
    while (records_written[Witness] <= earlier && waited < 20000) begin
      run_cycle();
      waited++;
    end
    $display("  partition %0d retired a record %0d cycles later", Witness, waited);
    if (records_written[Witness] <= earlier) begin
      fail($sformatf("partition %0d stopped with partition %0d", Witness, Stopped));
    end
    if (records_written[Stopped] != stopped_at || producer[Stopped] != 16'(stopped_at)) begin
      fail($sformatf("partition %0d retired in its error state", Stopped));
    end
    ring_error[Stopped] = 1'b0;
    resume_pending[Stopped] = 1'b1;
    partition_active = '0;
    drain(40000, "record error");
    finish_test("completion record write error", errors_before);
  endtask

  // A cleared fetch error pulses resume while the partition retires normally
  task automatic test_resume_while_retiring();
    int errors_before;
    int pulses;
    int records_before;
    errors_before = errors;
    $display("resume pulses on partitions that are not stopped");
    set_defaults();
    patrol_percent = 0;
    pulses = 0;
    records_before = retired_total;
    for (int slice = 0; slice < 60; slice++) begin
      run_cycles($urandom_range(10, 60));
      resume_pending[$urandom_range(Partitions - 1)] = 1'b1;
      pulses++;
    end
    partition_active = '0;
    drain(40000, "resume while retiring");
    $display("  %0d resume pulses, %0d records", pulses, retired_total - records_before);
    if (retired_total - records_before < 20) fail("too few records beside the resume pulses");
    finish_test("resume pulses while retiring", errors_before);
  endtask

  // Reset in one AXI phase, then an access in the first cycle after reset
  task automatic test_reset(int phase, string name);
    int errors_before;
    int waited;
    int uid;
    errors_before = errors;
    $display("reset %s", name);
    set_defaults();
    bus_error_percent = 0;
    b_delay_max = (phase == 2) ? 60 : 20;
    run_cycles(200);
    waited = 0;
    while (waited < 20000) begin
      run_cycle();
      waited++;
      if (phase == 0 && seen_aw_accept && w_beat == 0 && aw_address.size() != 0) break;
      if (phase == 1 && seen_mid_w && w_beat > 0) break;
      if (phase == 2 && b_time.size() != 0 && aw_address.size() == 0) break;
    end
    if (waited >= 20000) fail("phase never reached");
    apply_reset();
    set_defaults();
    partition_active = '0;

    // Offer an open in the very first cycle after reset
    for (int p = 0; p < Partitions; p++) create_host(p);
    uid = open_queue[0];
    for (int c = 0; c < InitCycles - 2; c++) begin
      run_cycle();
      if (awvalid || wvalid || open_ready || finish_ready || sector_ready != '0) begin
        fail("transfer accepted during the clearing sweep");
        break;
      end
    end
    drain(20000, name);
    if (d_stage.exists(uid)) fail("first access after reset lost");

    // Show normal traffic afterwards
    partition_active = '1;
    issue_limit = issued + 40;
    while (issued < issue_limit) run_cycle();
    partition_active = '0;
    drain(20000, name);
    finish_test(name, errors_before);
  endtask

  // Create a host descriptor with chosen kind and zero decode counts
  task automatic create_directed(int p, int kind, output int uid);
    create_host(p);
    uid = next_uid - 1;
    d_kind[uid] = kind;
    d_bus_error[uid] = 1'b0;
    d_dest[uid] = SectorSpace + 32'(uid) * 32'h1000 + 32'($urandom % 128) * 16;
    d_step[uid] = (kind == KindUncorrectable) ? 9 : 2;
    d_iterations[uid] = 0;
    d_ldpc[uid] = 0;
    d_bch[uid] = 0;
    d_refresh[uid] = 1'b0;
    d_early[uid] = 1'b0;
  endtask

  // Name the macro columns and write holds of the slot RAMs. One row of macros holds every
  // slot, and a held write reaches the macros one cycle after its clock edge.
`ifdef PGH_SRAM_MACROS
`define OPEN_COLUMN(column) \
  dut.u_open_ram.u_array.gen_macros.gen_row_tiles[0].gen_column_tiles[column].gen_256x32.u_macro \
      .u_core.words_q
`define FINISH_COLUMN(column) \
  dut.u_finish_ram.u_array.gen_macros.gen_row_tiles[0].gen_column_tiles[column].gen_256x16 \
      .u_macro.u_core.words_q
`define OPEN_HOLD dut.u_open_ram.u_array.gen_macros.gen_hold
`define FINISH_HOLD dut.u_finish_ram.u_array.gen_macros.gen_hold
`endif

  // Flip one stored bit of a slot RAM word
  task automatic flip_open_bit(int context_index, int bit_index);
`ifdef PGH_SRAM_MACROS
    if (`OPEN_HOLD.pending_write_q && int'(`OPEN_HOLD.pending_address_q) == context_index) begin
      `OPEN_HOLD.pending_data_q[bit_index] ^= 1'b1;
    end
    case (bit_index / 32)
      0: `OPEN_COLUMN(0)[context_index][bit_index%32] ^= 1'b1;
      1: `OPEN_COLUMN(1)[context_index][bit_index%32] ^= 1'b1;
      default: fail($sformatf("open slot word has no stored bit %0d", bit_index));
    endcase
`else
    dut.u_open_ram.u_array.words_q[context_index][bit_index] =
        ~dut.u_open_ram.u_array.words_q[context_index][bit_index];
`endif
  endtask

  task automatic flip_finish_bit(int context_index, int bit_index);
`ifdef PGH_SRAM_MACROS
    if (`FINISH_HOLD.pending_write_q && int'(`FINISH_HOLD.pending_address_q) == context_index)
    begin
      `FINISH_HOLD.pending_data_q[bit_index] ^= 1'b1;
    end
    case (bit_index / 16)
      0: `FINISH_COLUMN(0)[context_index][bit_index%16] ^= 1'b1;
      1: `FINISH_COLUMN(1)[context_index][bit_index%16] ^= 1'b1;
      2: `FINISH_COLUMN(2)[context_index][bit_index%16] ^= 1'b1;
      default: fail($sformatf("finish slot word has no stored bit %0d", bit_index));
    endcase
`else
    dut.u_finish_ram.u_array.words_q[context_index][bit_index] =
        ~dut.u_finish_ram.u_array.words_q[context_index][bit_index];
`endif
  endtask

  // Run until a descriptor reaches a stage, then let the write of that clock edge land
  // Run until the sector of a descriptor has been taken
  task automatic wait_streamed(int uid, output int waited);
    waited = 0;
    while (!d_streamed[uid] && waited < 5000) begin
      run_cycle();
      waited++;
    end
    if (!d_streamed[uid]) fail("sector of the upset slot never taken");
  endtask

  task automatic wait_stage(int uid, int stage, string name);
    int waited;
    waited = 0;
    while (d_stage[uid] != stage && waited < 5000) begin
      run_cycle();
      waited++;
    end
    if (d_stage[uid] != stage) begin
      fail($sformatf("%s: descriptor %0d stuck in stage %0d", name, uid, d_stage[uid]));
    end
    run_cycle();
  endtask

  task automatic start_safety_case(int p);
    set_defaults();
    patrol_percent = 0;
    bus_error_percent = 0;
    issue_per_mille = 5 * TrafficScale;
    partition_active[p] = 1'b0;
    upset_expected = 1'b1;
    tmr_cycles = 0;
    corrected_cycles = 0;
    uncorrectable_cycles = 0;
  endtask

  function automatic int other_records(int p);
    int total;
    total = 0;
    for (int q = 0; q < Partitions; q++) if (q != p) total += records_written[q];
    return total;
  endfunction

  // Double error in the open word seen by the sector lookup only
  task automatic test_open_memory_error();
    int errors_before;
    int uid;
    int next;
    int others;
    int waited;
    localparam int P = 2 % Partitions;
    errors_before = errors;
    $display("memory error in the open slot word during the sector lookup, partition %0d", P);
    start_safety_case(P);
    others = other_records(P);
    create_directed(P, KindOk, uid);
    create_directed(P, KindOk, next);
    d_time[uid] = cycle + 300;
    d_memory_error[uid] = 1'b1;
    d_sector_dropped[uid] = 1'b1;
    d_open_lost[uid] = 1'b1;
    wait_stage(uid, StageWork, "open memory error");
    flip_open_bit(d_context[uid], 4);
    flip_open_bit(d_context[uid], 5);

    // Repair the word once the sector has passed, so only the sector lookup saw it
    wait_streamed(uid, waited);
    flip_open_bit(d_context[uid], 4);
    flip_open_bit(d_context[uid], 5);
    $display("  sector taken after %0d cycles, word repaired before its finish", waited);

    partition_active = '0;
    drain(40000, "open memory error");
    $display("  %0d uncorrectable cycles, %0d records on other partitions", uncorrectable_cycles,
             other_records(P) - others);
    if (uncorrectable_cycles == 0) fail("uncorrectable error not reported");
    if (corrected_cycles != 0) fail("double error reported as corrected");
    if (other_records(P) == others) fail("other partitions stopped");
    upset_expected = 1'b0;
    finish_test("open slot memory error", errors_before);
  endtask

  // Double error in the destination bits of a waiting slot's open word, left in place for
  // both the sector and the record lookup
  task automatic test_open_word_lost();
    int errors_before;
    int uid;
    int others;
    int waited;
    localparam int P = 4 % Partitions;
    errors_before = errors;
    $display("memory error in the open slot word of a waiting slot, partition %0d", P);
    start_safety_case(P);
    others = other_records(P);
    create_directed(P, KindOk, uid);
    d_time[uid] = cycle + 300;
    d_memory_error[uid] = 1'b1;
    d_sector_dropped[uid] = 1'b1;
    d_open_lost[uid] = 1'b1;
    wait_stage(uid, StageWork, "open word lost");
    flip_open_bit(d_context[uid], 0);
    flip_open_bit(d_context[uid], 1);

    // Keep other traffic going until the sector is taken
    wait_streamed(uid, waited);
    partition_active = '0;
    drain(40000, "open word lost");
    $display("  %0d uncorrectable cycles, %0d sector bytes written, %0d records on other partitions",
             uncorrectable_cycles, d_bytes.exists(uid) ? d_bytes[uid] : 0,
             other_records(P) - others);
    if (uncorrectable_cycles == 0) fail("uncorrectable error not reported");
    if (corrected_cycles != 0) fail("double error reported as corrected");
    if (d_stage.exists(uid)) fail("record of the upset slot never written");
    if (other_records(P) == others) fail("other partitions stopped");

    // Restore the stale word so no later lookup counts it
    flip_open_bit(d_context[uid], 0);
    flip_open_bit(d_context[uid], 1);
    upset_expected = 1'b0;
    finish_test("open slot word lost", errors_before);
  endtask

  // Double error in the finish word seen by the record lookup
  task automatic test_finish_memory_error();
    int errors_before;
    int head;
    int uid;
    int others;
    localparam int P = 6 % Partitions;
    errors_before = errors;
    $display("memory error in the finish slot word before the record, partition %0d", P);
    start_safety_case(P);
    others = other_records(P);
    hold_head[P] = 1'b1;
    create_directed(P, KindOk, head);
    create_directed(P, KindOk, uid);
    d_memory_error[uid] = 1'b1;
    wait_stage(uid, StageRetire, "finish memory error");
    flip_finish_bit(d_context[uid], FinishStatusLow);
    flip_finish_bit(d_context[uid], FinishStatusLow + 1);
    hold_head[P] = 1'b0;
    partition_active = '0;
    drain(40000, "finish memory error");
    $display("  %0d uncorrectable cycles, %0d records on other partitions", uncorrectable_cycles,
             other_records(P) - others);
    if (uncorrectable_cycles == 0) fail("uncorrectable error not reported");
    if (corrected_cycles != 0) fail("double error reported as corrected");
    if (other_records(P) == others) fail("other partitions stopped");

    // Restore the stale word so no later lookup counts it
    flip_finish_bit(d_context[uid], FinishStatusLow);
    flip_finish_bit(d_context[uid], FinishStatusLow + 1);
    upset_expected = 1'b0;
    finish_test("finish slot memory error", errors_before);
  endtask

  // A BCH decoder that finds a sector buffer error only while the sector streams reports
  // memory error after the last beat, and the ladder then finishes the slot without a sector.
  // Slow write responses keep the sector's bursts open while the finish and the record lookup
  // go ahead.
  task automatic test_late_sector_error();
    int errors_before;
    int uid;
    int next;
    localparam int P = 5 % Partitions;
    errors_before = errors;
    $display("memory error reported after the sector streamed, partition %0d", P);
    set_defaults();
    b_delay_max = 200;
    issue_per_mille = 5;
    partition_active[P] = 1'b0;
    create_directed(P, KindOk, uid);
    create_directed(P, KindOk, next);
    d_late_error[uid] = 1'b1;
    d_memory_error[uid] = 1'b1;
    partition_active = '0;
    drain(40000, "late sector error");
    $display("  sector of descriptor %0d written with %0d bytes acknowledged", uid, d_acked[uid]);
    finish_test("memory error after the sector streamed", errors_before);
  endtask

  // Lookups never read the stale finish words of unfinished slots, so without scrub steps
  // their errors are never reported
  task automatic test_stale_finish_word();
    int errors_before;
    int broken;
    errors_before = errors;
    $display("double errors in the stale finish words of every unfinished slot");
    set_defaults();
    broken = 0;
    for (int c = 0; c < NumHostContexts; c++) begin
      if (!dut.flags_q[c].finished) begin
        flip_finish_bit(c, FinishStatusLow);
        flip_finish_bit(c, FinishStatusLow + 1);
        broken++;
      end
    end
    issue_limit = issued + 150;
    while (issued < issue_limit) begin
      run_cycles(1000);
      $display("  cycle %0d: %0d issued, %0d retired", cycle, issued, retired_total);
    end
    partition_active = '0;
    drain(40000, "stale finish words");
    $display("  %0d words broken, %0d uncorrectable cycles", broken, uncorrectable_cycles);
    if (broken == 0) fail("no stale finish word to break");
    finish_test("stale finish words not counted", errors_before);
  endtask

  // Single errors in both slot words are corrected
  task automatic test_corrected_error();
    int errors_before;
    int head;
    int uid;
    localparam int P = 4 % Partitions;
    errors_before = errors;
    $display("single bit errors in both slot words, partition %0d", P);
    start_safety_case(P);
    hold_head[P] = 1'b1;
    create_directed(P, KindOk, head);
    create_directed(P, KindOk, uid);
    d_iterations[uid] = 7;
    d_ldpc[uid] = 123;
    d_bch[uid] = 3;
    d_time[uid] = cycle + 300;
    wait_stage(uid, StageWork, "corrected error");
    flip_open_bit(d_context[uid], 8);
    wait_stage(uid, StageRetire, "corrected error");
    flip_finish_bit(d_context[uid], FinishStatusLow);
    hold_head[P] = 1'b0;
    partition_active = '0;
    drain(40000, "corrected error");
    $display("  %0d corrected cycles", corrected_cycles);
    if (corrected_cycles == 0) fail("corrected error not reported");
    if (uncorrectable_cycles != 0) fail("single error reported as uncorrectable");

    // Restore both words so no later lookup counts them
    flip_open_bit(d_context[uid], 8);
    flip_finish_bit(d_context[uid], FinishStatusLow);
    upset_expected = 1'b0;
    finish_test("corrected slot errors", errors_before);
  endtask

  // Run the same traffic from reset with a chosen scrub step period
  task automatic scrub_phase(int period, int trace, int first_uid, int traffic_seed, string name);
    apply_reset();
    memory.delete();
    next_uid = first_uid;
    void'($urandom(traffic_seed));
    set_defaults();
    scrub_period = period;
    clear_scrub_counts();
    if (trace == TraceRecord) trace_reference.delete();
    trace_position = 0;
    trace_mismatches = 0;
    trace_mode = trace;
    issue_limit = ScrubIssues;
    while (issued < issue_limit) run_cycles(1000);
    partition_active = '0;
    drain(40000, name);
    trace_mode = TraceOff;
    scrub_period = 0;
    if (trace == TraceCompare && trace_position != trace_reference.size()) begin
      fail($sformatf("%s ran %0d cycles, the run without scrub steps %0d", name, trace_position,
                     trace_reference.size()));
    end
    $display("  %s: %0d cycles, %0d retired in all", name, trace_position, retired_total);
    for (int ram = 0; ram < NumCplRams; ram++) begin
      $display("    slot RAM %0d: %0d passes, %0d of them with busy slots, longest gap %0d cycles",
               ram, scrub_passes[ram], busy_passes[ram], longest_gap[ram]);
    end
  endtask

  // Check the passes of one scrub phase
  task automatic check_passes(string name);
    for (int ram = 0; ram < NumCplRams; ram++) begin
      longint gap;
      gap = longest_gap[ram];
      if (cycle - last_pass[ram] > gap) gap = cycle - last_pass[ram];
      if (busy_passes[ram] == 0) begin
        fail($sformatf("%s: no pass of slot RAM %0d with busy slots", name, ram));
      end
      if (gap > ScrubPassBound) begin
        fail($sformatf("%s: slot RAM %0d went %0d cycles without a pass", name, ram, gap));
      end
    end
  endtask

  // Scrub steps take no cycle from the traffic
  task automatic test_scrub_traffic();
    int errors_before;
    int first_uid;
    int traffic_seed;
    errors_before = errors;
    $display("scrub steps under random traffic against the same traffic without them");
    first_uid = next_uid;
    traffic_seed = int'(seed) + 17;
    scrub_phase(0, TraceRecord, first_uid, traffic_seed, "no scrub steps");
    if (scrub_passes[OpenRam] != 0 || scrub_passes[FinishRam] != 0) begin
      fail("pass without scrub steps");
    end
    scrub_phase(ScrubPeriod, TraceCompare, first_uid, traffic_seed, "a step every 16 cycles");
    check_passes("a step every 16 cycles");
    scrub_phase(1, TraceCompare, first_uid, traffic_seed, "a step in every cycle");
    check_passes("a step in every cycle");
    finish_test("scrub steps under traffic", errors_before);
  endtask

  // Keep the scrub counts of one RAM as they stand at the end of a pass
  task automatic take_snapshot(int ram);
    for (int word = 0; word < NumContexts; word++) begin
      pass_corrected[ram][word] = scrub_corrected[ram][word];
      pass_uncorrectable[ram][word] = scrub_uncorrectable[ram][word];
    end
  endtask

  function automatic int pass_total(int ram, bit uncorrectable);
    int total;
    total = 0;
    for (int word = 0; word < NumContexts; word++) begin
      total += uncorrectable ? pass_uncorrectable[ram][word] : pass_corrected[ram][word];
    end
    return total;
  endfunction

  // Run until each slot RAM has finished some more passes, and keep its counts at the last one
  task automatic run_passes(int passes, string name);
    int target[NumCplRams];
    int waited;
    for (int ram = 0; ram < NumCplRams; ram++) target[ram] = scrub_passes[ram] + passes;
    waited = 0;
    while ((scrub_passes[OpenRam] < target[OpenRam] || scrub_passes[FinishRam] < target[FinishRam])
           && waited < 20000) begin
      run_cycle();
      waited++;
      for (int ram = 0; ram < NumCplRams; ram++) begin
        if (pass_now[ram] && scrub_passes[ram] == target[ram]) take_snapshot(ram);
      end
    end
    if (waited >= 20000) fail($sformatf("%s: %0d passes not reached", name, passes));
  endtask

  // Flip the same bits of one slot word
  task automatic flip_slot_word(int ram, int slot, int first_bit, int bits);
    for (int b = first_bit; b < first_bit + bits; b++) begin
      if (ram == OpenRam) flip_open_bit(slot, b);
      else flip_finish_bit(slot, b);
    end
  endtask

  // Read a stored slot word, taking a held write of the slot first
  function automatic logic [127:0] stored_word(int ram, int slot);
`ifdef PGH_SRAM_MACROS
    if (ram == OpenRam) begin
      if (`OPEN_HOLD.pending_write_q && int'(`OPEN_HOLD.pending_address_q) == slot) begin
        return 128'(`OPEN_HOLD.pending_data_q);
      end
      return 128'($bits(dut.u_open_ram.u_array.words_q[0])'(
          {`OPEN_COLUMN(1)[slot], `OPEN_COLUMN(0)[slot]}));
    end
    if (`FINISH_HOLD.pending_write_q && int'(`FINISH_HOLD.pending_address_q) == slot) begin
      return 128'(`FINISH_HOLD.pending_data_q);
    end
    return 128'($bits(dut.u_finish_ram.u_array.words_q[0])'(
        {`FINISH_COLUMN(2)[slot], `FINISH_COLUMN(1)[slot], `FINISH_COLUMN(0)[slot]}));
`else
    return (ram == OpenRam) ? 128'(dut.u_open_ram.u_array.words_q[slot]) :
        128'(dut.u_finish_ram.u_array.words_q[slot]);
`endif
  endfunction

  // Single errors in a live slot are repaired before the record reads them
  task automatic test_scrub_live_word();
    int errors_before;
    int head;
    int uid;
    int slot;
    int waited;
    logic [127:0] open_word;
    logic [127:0] finish_word;
    localparam int P = 4 % Partitions;
    errors_before = errors;
    $display("single bit errors in a live slot scrubbed before its record, partition %0d", P);
    start_safety_case(P);
    clear_scrub_counts();
    hold_head[P] = 1'b1;
    create_directed(P, KindOk, head);
    create_directed(P, KindOk, uid);
    d_iterations[uid] = 11;
    d_ldpc[uid] = 456;
    d_bch[uid] = 5;
    wait_stage(uid, StageRetire, "live slot scrub");
    slot = d_context[uid];
    open_word = stored_word(OpenRam, slot);
    finish_word = stored_word(FinishRam, slot);
    flip_open_bit(slot, 8);
    flip_finish_bit(slot, FinishStatusLow);

    // Scrub until both words are written back
    scrub_period = 1;
    waited = 0;
    while ((stored_word(OpenRam, slot) != open_word || stored_word(FinishRam, slot) != finish_word)
           && waited < 2000) begin
      run_cycle();
      waited++;
    end
    $display("  both words written back %0d cycles after the first step", waited);
    if (stored_word(OpenRam, slot) != open_word) fail("open word not written back");
    if (stored_word(FinishRam, slot) != finish_word) fail("finish word not written back");
    run_passes(1, "live slot scrub");
    for (int ram = 0; ram < NumCplRams; ram++) begin
      if (scrub_corrected[ram][slot] != 1 || scrub_total(ram, 1'b0) != 1) begin
        fail($sformatf("slot RAM %0d: %0d scrub corrections at slot %0d, %0d in all", ram,
                       scrub_corrected[ram][slot], slot, scrub_total(ram, 1'b0)));
      end
      if (read_corrected[ram] != 0) begin
        fail($sformatf("slot RAM %0d: slot read before the scrub", ram));
      end
    end

    // Retire the slot, whose reads now find clean words
    hold_head[P] = 1'b0;
    partition_active = '0;
    drain(40000, "live slot scrub");
    scrub_period = 0;
    run_cycles(4);
    for (int ram = 0; ram < NumCplRams; ram++) begin
      if (read_corrected[ram] != 0 || read_uncorrectable[ram] != 0 ||
          scrub_total(ram, 1'b1) != 0 || scrub_total(ram, 1'b0) != 1) begin
        fail($sformatf("slot RAM %0d: %0d/%0d read events, %0d/%0d scrub events", ram,
                       read_corrected[ram], read_uncorrectable[ram], scrub_total(ram, 1'b0),
                       scrub_total(ram, 1'b1)));
      end
    end
    upset_expected = 1'b0;
    finish_test("live slot scrubbed before its record", errors_before);
  endtask

  // Errors in stale and never written slot words count in scrub passes only
  task automatic test_scrub_stale_word();
    int errors_before;
    int stale;
    int uid;
    int waited;
    bit flipped[NumCplRams];
    int flip_pass[NumCplRams];
    logic [127:0] saved[NumCplRams][2];
    int slots[2];
    localparam int P = 3 % Partitions;
    errors_before = errors;
    set_defaults();
    patrol_percent = 0;
    bus_error_percent = 0;
    partition_active = '0;
    stale = region_base[P] + ring_tail[P];
    slots[0] = stale;
    slots[1] = UnusedContext;
    $display("errors in the stale word of slot %0d and the never written word of slot %0d", stale,
             UnusedContext);
    upset_expected = 1'b1;
    clear_scrub_counts();
    for (int ram = 0; ram < NumCplRams; ram++) begin
      for (int s = 0; s < 2; s++) saved[ram][s] = stored_word(ram, slots[s]);
      if (saved[ram][1] != '0) fail($sformatf("slot RAM %0d: unused word not clear", ram));
    end
    if (saved[OpenRam][0] == '0) fail($sformatf("slot %0d was never opened", stale));

    // Single errors are corrected and written back once
    for (int ram = 0; ram < NumCplRams; ram++) begin
      for (int s = 0; s < 2; s++) flip_slot_word(ram, slots[s], 3 + s, 1);
    end
    scrub_period = 1;
    run_passes(2, "stale single errors");
    for (int ram = 0; ram < NumCplRams; ram++) begin
      for (int s = 0; s < 2; s++) begin
        if (scrub_corrected[ram][slots[s]] != 1) begin
          fail($sformatf("slot RAM %0d word %0d: %0d corrections", ram, slots[s],
                         scrub_corrected[ram][slots[s]]));
        end
        if (stored_word(ram, slots[s]) != saved[ram][s]) begin
          fail($sformatf("slot RAM %0d word %0d not written back", ram, slots[s]));
        end
      end
      if (scrub_total(ram, 1'b0) != 2 || scrub_total(ram, 1'b1) != 0) begin
        fail($sformatf("slot RAM %0d: %0d corrected and %0d uncorrectable after single errors",
                       ram, scrub_total(ram, 1'b0), scrub_total(ram, 1'b1)));
      end
    end
    $display("  single errors: %0d and %0d corrections, words written back",
             scrub_total(OpenRam, 1'b0), scrub_total(FinishRam, 1'b0));

    // Double errors put in at the end of a pass count once in each later pass
    clear_scrub_counts();
    flipped = '{default: 1'b0};
    waited = 0;
    while ((!flipped[OpenRam] || !flipped[FinishRam] ||
            scrub_passes[OpenRam] < flip_pass[OpenRam] + 2 ||
            scrub_passes[FinishRam] < flip_pass[FinishRam] + 2) && waited < 20000) begin
      run_cycle();
      waited++;
      for (int ram = 0; ram < NumCplRams; ram++) begin
        if (flipped[ram] && pass_now[ram] && scrub_passes[ram] == flip_pass[ram] + 2) begin
          take_snapshot(ram);
        end
        if (!flipped[ram] && pass_now[ram]) begin
          for (int s = 0; s < 2; s++) flip_slot_word(ram, slots[s], 3 + s, 2);
          flipped[ram] = 1'b1;
          flip_pass[ram] = scrub_passes[ram];
        end
      end
    end
    if (waited >= 20000) fail("double errors: two passes not reached");
    for (int ram = 0; ram < NumCplRams; ram++) begin
      for (int s = 0; s < 2; s++) begin
        if (pass_uncorrectable[ram][slots[s]] != 2) begin
          fail($sformatf("slot RAM %0d word %0d: %0d uncorrectable in two passes", ram, slots[s],
                         pass_uncorrectable[ram][slots[s]]));
        end
        if (stored_word(ram, slots[s]) == saved[ram][s]) begin
          fail($sformatf("slot RAM %0d word %0d rewritten", ram, slots[s]));
        end
      end
      if (pass_total(ram, 1'b0) != 0 || pass_total(ram, 1'b1) != 4) begin
        fail($sformatf("slot RAM %0d: %0d corrected and %0d uncorrectable after double errors",
                       ram, pass_total(ram, 1'b0), pass_total(ram, 1'b1)));
      end
    end
    $display("  double errors: %0d and %0d uncorrectable in two passes, words left as they are",
             pass_total(OpenRam, 1'b1), pass_total(FinishRam, 1'b1));

    // Reuse the stale slot while scrubbing, and expect a clean record
    clear_scrub_counts();
    create_directed(P, KindOk, uid);
    d_time[uid] = cycle + 1500;
    if (d_context[uid] != stale) fail($sformatf("descriptor took slot %0d", d_context[uid]));
    drain(40000, "stale slot reuse");
    if (scrub_uncorrectable[FinishRam][stale] == 0) begin
      fail("stale finish word of the open slot never scrubbed");
    end
    for (int ram = 0; ram < NumCplRams; ram++) begin
      if (read_corrected[ram] != 0 || read_uncorrectable[ram] != 0) begin
        fail($sformatf("slot RAM %0d: %0d/%0d read events on reuse", ram, read_corrected[ram],
                       read_uncorrectable[ram]));
      end
    end
    $display("  slot reused with %0d and %0d uncorrectable scrub reads of its stale words",
             scrub_uncorrectable[OpenRam][stale], scrub_uncorrectable[FinishRam][stale]);

    // The rewritten words are clean, the unused ones stay counted
    clear_scrub_counts();
    run_passes(2, "after reuse");
    for (int ram = 0; ram < NumCplRams; ram++) begin
      if (pass_uncorrectable[ram][stale] != 0 || pass_total(ram, 1'b0) != 0) begin
        fail($sformatf("slot RAM %0d: rewritten word %0d still counted", ram, stale));
      end
      if (pass_uncorrectable[ram][UnusedContext] != 2 || pass_total(ram, 1'b1) != 2) begin
        fail($sformatf("slot RAM %0d: unused word counted %0d times in two passes, %0d in all",
                       ram, pass_uncorrectable[ram][UnusedContext], pass_total(ram, 1'b1)));
      end
    end

    // Repair the unused words so that no later case counts them
    scrub_period = 0;
    run_cycles(4);
    for (int ram = 0; ram < NumCplRams; ram++) flip_slot_word(ram, UnusedContext, 4, 2);
    clear_scrub_counts();
    scrub_period = 1;
    run_passes(1, "repaired");
    scrub_period = 0;
    run_cycles(4);
    for (int ram = 0; ram < NumCplRams; ram++) begin
      if (scrub_total(ram, 1'b0) != 0 || scrub_total(ram, 1'b1) != 0) begin
        fail($sformatf("slot RAM %0d: events after the repair", ram));
      end
    end
    upset_expected = 1'b0;
    finish_test("stale and unused slot words", errors_before);
  endtask

  // Invert copy b of a retirement block's state on a rising request. A task cannot name a
  // generate block by a variable index, so each block gets its own process.
  logic [Partitions-1:0] retire_upset = '0;

  for (genvar p = 0; p < Partitions; p++) begin : gen_retire_upset
    always @(posedge retire_upset[p]) begin
      dut.gen_retire[p].u_retire.u_state.u_copy_b.copy_q =
          ~dut.gen_retire[p].u_retire.u_state.u_copy_b.copy_q;
    end
  end

  // Invert copy b of one triplicated register for one cycle
  task automatic upset_register(int index, output string name);
    retire_upset = '0;
    unique case (index)
      0: begin
        name = "u_reply";
        dut.u_reply.u_copy_b.copy_q = ~dut.u_reply.u_copy_b.copy_q;
      end
      1: begin
        name = "u_retire_out";
        dut.u_retire_out.u_copy_b.copy_q = ~dut.u_retire_out.u_copy_b.copy_q;
      end
      2: begin
        name = "u_flags";
        dut.u_flags.u_copy_b.copy_q = ~dut.u_flags.u_copy_b.copy_q;
      end
      3: begin
        name = "u_writer.u_address";
        dut.u_writer.u_address.u_copy_b.copy_q = ~dut.u_writer.u_address.u_copy_b.copy_q;
      end
      4: begin
        name = "u_writer.u_beat";
        dut.u_writer.u_beat.u_copy_b.copy_q = ~dut.u_writer.u_beat.u_copy_b.copy_q;
      end
      5: begin
        name = "u_writer.u_output entry 0";
        dut.u_writer.u_output.gen_voted.gen_entry[0].u_entry.u_copy_b.copy_q =
            ~dut.u_writer.u_output.gen_voted.gen_entry[0].u_entry.u_copy_b.copy_q;
      end
      6: begin
        name = "u_writer.u_output entry 1";
        dut.u_writer.u_output.gen_voted.gen_entry[1].u_entry.u_copy_b.copy_q =
            ~dut.u_writer.u_output.gen_voted.gen_entry[1].u_entry.u_copy_b.copy_q;
      end
      7: begin
        name = "gen_source[0].u_source.u_state";
        dut.gen_source[0].u_source.u_state.u_copy_b.copy_q =
            ~dut.gen_source[0].u_source.u_state.u_copy_b.copy_q;
      end
      8: begin
        name = "gen_source[1].u_source.u_state";
        dut.gen_source[1].u_source.u_state.u_copy_b.copy_q =
            ~dut.gen_source[1].u_source.u_state.u_copy_b.copy_q;
      end
      9: begin
        name = "gen_source[2].u_source.u_state";
        dut.gen_source[2].u_source.u_state.u_copy_b.copy_q =
            ~dut.gen_source[2].u_source.u_state.u_copy_b.copy_q;
      end
      default: begin
        name = $sformatf("gen_retire[%0d].u_retire.u_state", index - 10);
        retire_upset[index-10] = 1'b1;
      end
    endcase
  endtask

  // Run partition p until it has written a number of records, and give the context of the
  // first one it retires
  task automatic run_records(int p, int count, output int first_context);
    int target;
    int waited;
    target = records_written[p] + count;
    first_context = -1;
    waited = 0;
    while (records_written[p] < target && waited < 40000) begin
      run_cycle();
      waited++;
      if (first_context < 0 && retire_valid && int'(retire_context) < NumHostContexts &&
          written[p]) begin
        first_context = int'(retire_context);
      end
    end
    if (records_written[p] < target) begin
      fail($sformatf("partition %0d wrote %0d of %0d records", p,
                     count - (target - records_written[p]), count));
    end
  endtask

  // Issue on partition p until its ring reaches a position
  task automatic move_ring(int p, int position);
    int waited;
    partition_active[p] = 1'b1;
    waited = 0;
    while (ring_tail[p] != position && waited < 40000) begin
      run_cycle();
      waited++;
    end
    if (ring_tail[p] != position) fail($sformatf("partition %0d ring stayed at %0d", p, ring_tail[p]));
  endtask

  // Stop issuing on partition p and wait until its last context has retired
  task automatic drain_partition(int p);
    int waited;
    partition_active[p] = 1'b0;
    waited = 0;
    while (ring_count[p] != 0 && waited < 40000) begin
      run_cycle();
      waited++;
    end
    if (ring_count[p] != 0) fail($sformatf("partition %0d kept %0d contexts", p, ring_count[p]));
  endtask

  // Apply a new region size to a drained partition. A ring position that the region no
  // longer reaches starts again at its first context, and any other position is kept.
  task automatic apply_region_size(int p, int size);
    config_value[p].region_size = (ContextWidth + 1)'(size);
    region_size[p] = size;
    if (ring_tail[p] >= size) begin
      ring_tail[p] = 0;
      ring_head[p] = 0;
    end
  endtask

  // Shrink the region of a drained partition so that it no longer reaches the head, then grow
  // it again from another ring position, while the partition whose region follows it keeps
  // streaming
  task automatic test_region_shrink(int P, int Position, int Shrunk, int Grown, int Kept,
                                    string name);
    int errors_before;
    int first_context;
    int neighbour;
    int neighbour_before;
    errors_before = errors;
    neighbour = (P + 1) % Partitions;
    $display("region of partition %0d shrunk from %0d contexts to %0d with its head at %0d, then grown to %0d",
             P, RegionSize, Shrunk, Position, Grown);
    set_defaults();
    patrol_percent = 0;
    issue_per_mille = 30;
    partition_active = '0;
    partition_active[neighbour] = 1'b1;
    neighbour_before = records_written[neighbour];

    // Move the ring of partition 2 to its position and let it drain
    move_ring(P, Position);
    drain_partition(P);
    $display("  partition %0d drained with its head at %0d", P, ring_head[P]);

    // Shrink and expect the next record from the first context of the region
    apply_region_size(P, Shrunk);
    partition_active[P] = 1'b1;
    run_records(P, 3 * Shrunk, first_context);
    $display("  shrunk region: first record from context %0d, %0d records", first_context,
             records_written[P]);
    if (first_context != region_base[P]) begin
      fail($sformatf("first record after the shrink from context %0d, expected %0d",
                     first_context, region_base[P]));
    end

    // Grow and expect the ring to go on from where it stood
    move_ring(P, Kept);
    drain_partition(P);
    apply_region_size(P, Grown);
    partition_active[P] = 1'b1;
    run_records(P, Grown + 3, first_context);
    $display("  grown region: first record from context %0d, %0d records", first_context,
             records_written[P]);
    if (first_context != region_base[P] + Kept) begin
      fail($sformatf("first record after the growth from context %0d, expected %0d",
                     first_context, region_base[P] + Kept));
    end

    // Drain everything and put the region back
    partition_active = '0;
    drain(40000, "region shrink");
    apply_region_size(P, RegionSize);
    $display("  partition %0d wrote %0d records beside them", neighbour,
             records_written[neighbour] - neighbour_before);
    if (records_written[neighbour] - neighbour_before < 10) fail("neighbour partition stopped");
    finish_test(name, errors_before);
  endtask

  // Move the region of a drained partition onto the region of another drained partition and
  // back, with both ring positions inside the region. Each partition goes on at its own
  // position and writes records only for the slots it opened.
  task automatic test_region_move();
    localparam int P = 6 % Partitions;
    localparam int Q = 7 % Partitions;
    localparam int PositionP = 3;
    localparam int PositionQ = 9;
    int errors_before;
    int first_context;
    int written_before;
    int expected_context;
    errors_before = errors;
    $display("region of partition %0d moved onto the region of partition %0d and back", Q, P);
    set_defaults();
    patrol_percent = 0;
    issue_per_mille = 30;
    partition_active = '0;

    // Leave both rings inside their regions
    move_ring(P, PositionP);
    drain_partition(P);
    move_ring(Q, PositionQ);
    drain_partition(Q);

    // Stream partition Q on the region of partition P
    config_value[Q].region_base = context_t'(region_base[P]);
    region_base[Q] = region_base[P];
    written_before = records_written[P];
    partition_active[Q] = 1'b1;
    run_records(Q, 2 * RegionSize, first_context);
    $display("  moved region: first record of partition %0d from context %0d", Q, first_context);
    if (first_context != region_base[P] + PositionQ) begin
      fail($sformatf("first record after the move from context %0d, expected %0d", first_context,
                     region_base[P] + PositionQ));
    end
    drain_partition(Q);
    if (records_written[P] != written_before) begin
      fail($sformatf("partition %0d wrote %0d records for slots of partition %0d", P,
                     records_written[P] - written_before, Q));
    end

    // Stream partition P on its own region beside the drained partition Q
    written_before = records_written[Q];
    partition_active[P] = 1'b1;
    run_records(P, 2 * RegionSize, first_context);
    $display("  own region: first record of partition %0d from context %0d", P, first_context);
    if (first_context != region_base[P] + PositionP) begin
      fail($sformatf("first record of partition %0d from context %0d, expected %0d", P,
                     first_context, region_base[P] + PositionP));
    end
    drain_partition(P);
    if (records_written[Q] != written_before) begin
      fail($sformatf("partition %0d wrote %0d records for slots of partition %0d", Q,
                     records_written[Q] - written_before, P));
    end

    // Move partition Q back and expect it at the position it left
    config_value[Q].region_base = context_t'(Q * RegionSize);
    region_base[Q] = Q * RegionSize;
    expected_context = region_base[Q] + ring_head[Q];
    partition_active[Q] = 1'b1;
    run_records(Q, RegionSize, first_context);
    $display("  moved back: first record of partition %0d from context %0d", Q, first_context);
    if (first_context != expected_context) begin
      fail($sformatf("first record after the move back from context %0d, expected %0d",
                     first_context, expected_context));
    end
    partition_active = '0;
    drain(40000, "region move");
    finish_test("region moved onto a drained region and back", errors_before);
  endtask

  // One upset per triplicated register under traffic
  task automatic test_tmr();
    int errors_before;
    int pulses;
    string name;
    errors_before = errors;
    $display("one-cycle upset of each triplicated register under traffic");
    set_defaults();
    issue_per_mille = 8;
    run_cycles(500);
    for (int index = 0; index < NumTmrRegisters; index++) begin
      run_cycles(20 + $urandom % 60);
      tmr_cycles = 0;
      upset_expected = 1'b1;

      // Flip just after the edge, so the vote has a whole cycle to see it
      @(posedge clk);
      #1;
      upset_register(index, name);
      run_cycles(4);
      upset_expected = 1'b0;
      pulses = tmr_cycles;
      $display("  %s: %0d mismatch cycles", name, pulses);
      if (pulses != 1) fail($sformatf("upset of %s raised %0d mismatch cycles", name, pulses));
    end
    partition_active = '0;
    drain(40000, "TMR upsets");
    finish_test("TMR upsets", errors_before);
  endtask

  initial begin
    rst_n = 1'b0;
    open_valid = 1'b0;
    finish_valid = 1'b0;
    sector_valid = '0;
    sector_context = '0;
    sector_last = '0;
    sector_data = '0;
    open_payload = '0;
    finish_payload = '0;
    scrub_step = 1'b0;
    scrub_period = 0;
    trace_mode = TraceOff;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    resume = '0;
    next_uid = 1;
    retired_total = 0;
    record_aw_count = 0;
    bursts_accepted = 0;
    upset_expected = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd20240611;
    $display("seed %0d", seed);
    void'($urandom(seed));
    set_defaults();
    partition_active = '0;
    configure(3);
    clear_model();
    for (int p = 0; p < Partitions; p++) begin
      ring_value[p] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_cycles(InitCycles + 2);

    test_random();
    test_full_ring();
    test_stall();
    test_record_error();
    test_resume_while_retiring();
    test_reset(0, "reset after AW accepted");
    test_reset(1, "reset in mid-W");
    test_reset(2, "reset while waiting for B");
    test_open_memory_error();
    test_open_word_lost();
    test_finish_memory_error();
    test_corrected_error();
    test_scrub_traffic();
    test_scrub_live_word();
    test_scrub_stale_word();
    test_stale_finish_word();
    test_tmr();
    test_late_sector_error();
    test_region_shrink(2 % Partitions, 10, 4, 12, 2, "region shrunk below the head and grown");
    test_region_shrink(4 % Partitions, 6, 6, 9, 0,
                       "region shrunk to the head and grown after a wrap");
    test_region_move();

    $display("%0d records, %0d bursts, %0d cycles", retired_total, bursts_accepted, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "completion unit test failed");
    $finish;
  end

endmodule
