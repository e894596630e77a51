// Invariant checker testbench

`timescale 1ns / 1ps

module tb_pgh_invariant_checker;
  import pgh_pkg::*;

  localparam int NumRules = 13;
  localparam int CaseCycles = 2;

  // Rules in the order of the checker's assertions
  localparam int ClaimWithinQuota = 0;
  localparam int CancelUnboundClaim = 1;
  localparam int BindFreeBuffer = 2;
  localparam int BindClaimedRead = 3;
  localparam int VerdictOnReservedBuffer = 4;
  localparam int ReleaseOnce = 5;
  localparam int LoadRequested = 6;
  localparam int LoadMasked = 7;
  localparam int LoadEngineFree = 8;
  localparam int LoadStartCommanded = 9;
  localparam int LoadEndCommanded = 10;
  localparam int QuotaHeldAtBoundary = 11;
  localparam int RecordInOrder = 12;

  localparam string RuleNames[NumRules] = '{
      "ClaimWithinQuota",
      "CancelUnboundClaim",
      "BindFreeBuffer",
      "BindClaimedRead",
      "VerdictOnReservedBuffer",
      "ReleaseOnce",
      "LoadRequested",
      "LoadMasked",
      "LoadEngineFree",
      "LoadStartCommanded",
      "LoadEndCommanded",
      "QuotaHeldAtBoundary",
      "RecordInOrder"
  };

  // Quotas and masks of the partitions the cases use
  localparam int QuotaSmall = 2;
  localparam int QuotaLarge = 4;
  localparam int NarrowPartition = 4;
  localparam engine_mask_t NarrowMask = 4'b0011;

  // Completion ring of the partition whose records the cases write
  localparam int RecordPartition = 5;
  localparam address_t RingBase = 32'h0020_0000;
  localparam int RingLog2 = 2;
  localparam address_t SectorBase = 32'h0100_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  // Checker inputs
  partition_config_t [NumPartitions-1:0] config_value;
  completion_ring_t [NumPartitions-1:0] ring_value;
  logic claim_valid;
  partition_t claim_partition;
  logic cancel_valid;
  partition_t cancel_partition;
  logic bind_valid;
  partition_t bind_partition;
  buffer_t bind_buffer;
  logic release_valid;
  buffer_t release_buffer;
  logic ready_valid;
  read_verdict_t ready;
  logic load_valid;
  load_command_t load;
  logic [NumEngines-1:0] engine_load_valid;
  logic [NumEngines-1:0] engine_load_first;
  logic [NumEngines-1:0] engine_load_last;
  logic [NumPartitions-1:0] descriptor_valid;
  descriptor_t [NumPartitions-1:0] descriptor;
  logic axi_awvalid;
  address_t axi_awaddr;
  logic axi_wvalid;
  logic [AxiDataWidth-1:0] axi_wdata;

  pgh_invariant_checker u_checker (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .config_i           (config_value),
      .completion_ring_i  (ring_value),
      .descriptor_valid_i (descriptor_valid),
      .descriptor_ready_i ('1),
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
      .ready_ready_i      (1'b1),
      .ready_i            (ready),
      .load_valid_i       (load_valid),
      .load_ready_i       (1'b1),
      .load_i             (load),
      .engine_load_valid_i(engine_load_valid),
      .engine_load_ready_i('1),
      .engine_load_first_i(engine_load_first),
      .engine_load_last_i (engine_load_last),
      .axi_awvalid_i      (axi_awvalid),
      .axi_awready_i      (1'b1),
      .axi_awaddr_i       (axi_awaddr),
      .axi_wvalid_i       (axi_wvalid),
      .axi_wready_i       (1'b1),
      .axi_wdata_i        (axi_wdata),
      .axi_wlast_i        (1'b1),
      .axi_bvalid_i       (1'b0),
      .axi_bready_i       (1'b0),
      .axi_bresp_i        (2'b00)
  );

  // Rule conditions seen at each edge where the assertions sample
  logic [NumRules-1:0] fired;
  int fired_count;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [NumRules-1:0] now = '0;
      now[ClaimWithinQuota] = u_checker.claim_beyond_quota;
      now[CancelUnboundClaim] = u_checker.cancel_unclaimed;
      now[BindFreeBuffer] = u_checker.bind_clash;
      now[BindClaimedRead] = u_checker.bind_unclaimed;
      now[VerdictOnReservedBuffer] = u_checker.verdict_unreserved;
      now[ReleaseOnce] = u_checker.release_unreserved;
      now[LoadRequested] = u_checker.load_unrequested;
      now[LoadMasked] = u_checker.load_unmasked;
      now[LoadEngineFree] = u_checker.load_engine_taken;
      now[LoadStartCommanded] = |u_checker.start_without_command;
      now[LoadEndCommanded] = |u_checker.end_without_load;
      now[QuotaHeldAtBoundary] = |u_checker.quota_exceeded;
      now[RecordInOrder] = u_checker.record_fault_q;
      fired |= now;
      fired_count += $countones(now);
    end
  end

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] FAIL %s", $time, text);
    end
  endtask

  function automatic string rule_list(input logic [NumRules-1:0] rules);
    string text = "";
    for (int r = 0; r < NumRules; r++)
      if (rules[r]) text = {text, text.len() > 0 ? ", " : "", RuleNames[r]};
    return text.len() > 0 ? text : "none";
  endfunction

  function automatic void quiet();
    claim_valid = 1'b0;
    cancel_valid = 1'b0;
    bind_valid = 1'b0;
    release_valid = 1'b0;
    ready_valid = 1'b0;
    load_valid = 1'b0;
    engine_load_valid = '0;
    engine_load_first = '0;
    engine_load_last = '0;
    descriptor_valid = '0;
    axi_awvalid = 1'b0;
    axi_wvalid = 1'b0;
  endfunction

  // One event per cycle, driven at the falling edge
  task automatic claim_read(input int p);
    claim_valid = 1'b1;
    claim_partition = partition_t'(p);
    @(negedge clk);
    quiet();
  endtask

  task automatic cancel_read(input int p);
    cancel_valid = 1'b1;
    cancel_partition = partition_t'(p);
    @(negedge clk);
    quiet();
  endtask

  task automatic bind_read(input int p, input int b);
    bind_valid = 1'b1;
    bind_partition = partition_t'(p);
    bind_buffer = buffer_t'(b);
    @(negedge clk);
    quiet();
  endtask

  task automatic release_read(input int b);
    release_valid = 1'b1;
    release_buffer = buffer_t'(b);
    @(negedge clk);
    quiet();
  endtask

  task automatic decode_verdict(input int p, input int b, input int context_id);
    ready_valid = 1'b1;
    ready = '0;
    ready.verdict = VerdictDecode;
    ready.buffer = buffer_t'(b);
    ready.partition = partition_t'(p);
    ready.context_id = context_t'(context_id);
    ready.step = step_t'(0);
    @(negedge clk);
    quiet();
  endtask

  task automatic load_engine(input int p, input int b, input int context_id, input int e);
    load_valid = 1'b1;
    load = '0;
    load.buffer = buffer_t'(b);
    load.engine = engine_t'(e);
    load.job.partition = partition_t'(p);
    load.job.context_id = context_t'(context_id);
    load.job.step = step_t'(0);
    @(negedge clk);
    quiet();
  endtask

  task automatic engine_beat(input int e, input bit first, input bit last);
    engine_load_valid[e] = 1'b1;
    engine_load_first[e] = first;
    engine_load_last[e] = last;
    @(negedge clk);
    quiet();
  endtask

  task automatic admit_descriptor(input int p, input int tag, input address_t destination);
    descriptor_valid[p] = 1'b1;
    descriptor[p] = '0;
    descriptor[p].tag = TagWidth'(tag);
    descriptor[p].destination = destination;
    @(negedge clk);
    quiet();
  endtask

  // One-beat record write, address and data in the same cycle
  task automatic write_record(input address_t address, input int tag, input address_t destination);
    axi_awvalid = 1'b1;
    axi_awaddr = address;
    axi_wvalid = 1'b1;
    axi_wdata = '0;
    axi_wdata[15:0] = 16'(tag);
    axi_wdata[95:64] = destination;
    @(negedge clk);
    quiet();
  endtask

  // A whole hard read of one partition from claim to the end of its load
  task automatic decoded_read(input int p, input int b, input int context_id, input int e);
    claim_read(p);
    bind_read(p, b);
    decode_verdict(p, b, context_id);
    load_engine(p, b, context_id, e);
    engine_beat(e, 1'b1, 1'b0);
    engine_beat(e, 1'b0, 1'b0);
    engine_beat(e, 1'b0, 1'b1);
  endtask

  // Reset the checker and clear the record of fired rules
  int violations_before;

  task automatic start_case(input string name);
    $display("[%0t] case %s", $time, name);
    rst_n = 1'b0;
    quiet();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fired = '0;
    fired_count = 0;
    violations_before = u_checker.violations;
  endtask

  // Judge a case by the rules that fired and the violations the checker counted for them
  task automatic end_case(input string name, input logic [NumRules-1:0] expected);
    int counted;
    int held;
    int open;
    repeat (CaseCycles) @(negedge clk);
    held = u_checker.buffers_held();
    open = u_checker.open_descriptors();
    rst_n = 1'b0;
    #1;
    counted = u_checker.violations - violations_before;
    check(fired == expected, $sformatf("%s: rules fired %s, expected %s", name, rule_list(fired),
                                       rule_list(expected)));
    check(counted == fired_count, $sformatf(
          "%s: checker counted %0d violations for %0d rule failures", name, counted, fired_count));
    if (expected == '0) begin
      check(held == 0 && open == 0, $sformatf(
            "%s: %0d reads still claimed and %0d descriptors without a record at the end", name,
            held, open));
    end else begin
      check(counted > 0, $sformatf("%s: the planted fault counted as a violation", name));
    end
    $display("[%0t] case %s: %s, rules fired %s, %0d violations", $time, name,
             fired == expected && counted == fired_count ? "pass" : "FAIL", rule_list(fired),
             counted);
  endtask

  initial begin
    int claims_before;
    int binds_before;
    int loads_before;
    int records_before;
    config_value = '0;
    ring_value = '0;
    foreach (config_value[p]) begin
      config_value[p].enable = 1'b1;
      config_value[p].engine_mask = '1;
      config_value[p].quota = (QuotaWidth)'(p == 0 ? QuotaSmall : QuotaLarge);
      config_value[p].reserve = (QuotaWidth)'(1);
    end
    config_value[NarrowPartition].engine_mask = NarrowMask;
    ring_value[RecordPartition].base = RingBase;
    ring_value[RecordPartition].size_log2 = 4'(RingLog2);
    descriptor = '0;
    axi_awaddr = '0;
    axi_wdata = '0;
    quiet();
    claim_partition = '0;
    cancel_partition = '0;
    bind_partition = '0;
    bind_buffer = '0;
    release_buffer = '0;
    ready = '0;
    load = '0;
    fired = '0;
    fired_count = 0;
    @(negedge clk);

    // Legal reads: decoded up to the quota, failed, rebound after a release, and lost
    start_case("legal");
    claims_before = u_checker.claims_checked;
    binds_before = u_checker.reservations_checked;
    loads_before = u_checker.loads_checked;
    records_before = u_checker.records_checked;
    claim_read(0);
    claim_read(0);
    bind_read(0, 3);
    bind_read(0, 4);
    decode_verdict(0, 3, 5);
    decode_verdict(0, 4, 6);
    load_engine(0, 3, 5, 1);
    engine_beat(1, 1'b1, 1'b0);
    load_engine(0, 4, 6, 1);
    engine_beat(1, 1'b0, 1'b1);
    engine_beat(1, 1'b1, 1'b1);
    decoded_read(0, 3, 7, 2);
    claim_read(1);
    bind_read(1, 7);
    release_read(7);
    claim_read(1);
    bind_read(1, 7);
    release_read(7);
    claim_read(1);
    cancel_read(1);
    claim_read(NarrowPartition);
    bind_read(NarrowPartition, 15);
    decode_verdict(NarrowPartition, 15, 9);
    load_engine(NarrowPartition, 15, 9, 1);
    engine_beat(1, 1'b1, 1'b1);
    admit_descriptor(RecordPartition, 'h11, SectorBase);
    admit_descriptor(RecordPartition, 'h12, SectorBase + 'h1000);
    write_record(RingBase, 'h11, SectorBase);
    write_record(RingBase + 16, 'h12, SectorBase + 'h1000);
    check(u_checker.records_checked - records_before == 2, $sformatf(
          "legal: checker saw %0d records, expected 2", u_checker.records_checked - records_before));
    check(u_checker.claims_checked - claims_before == 7 &&
          u_checker.reservations_checked - binds_before == 6 &&
          u_checker.loads_checked - loads_before == 4, $sformatf(
          "legal: checker saw %0d claims, %0d binds and %0d loads, expected 7, 6 and 4",
          u_checker.claims_checked - claims_before, u_checker.reservations_checked - binds_before,
          u_checker.loads_checked - loads_before));
    end_case("legal", '0);

    // Deliberate test faults, one per case
    start_case("claim past the quota");
    claim_read(0);
    claim_read(0);
    claim_read(0);
    end_case("claim past the quota", (1 << ClaimWithinQuota) | (1 << QuotaHeldAtBoundary));

    start_case("dropped claim without a claim");
    cancel_read(2);
    end_case("dropped claim without a claim", (1 << CancelUnboundClaim) |
             (1 << QuotaHeldAtBoundary));

    start_case("dropped claim of a bound read");
    claim_read(2);
    bind_read(2, 1);
    cancel_read(2);
    end_case("dropped claim of a bound read", (1 << CancelUnboundClaim) |
             (1 << QuotaHeldAtBoundary));

    start_case("bind without a claim");
    bind_read(2, 0);
    end_case("bind without a claim", (1 << BindClaimedRead) | (1 << QuotaHeldAtBoundary));

    start_case("second bind for one claim");
    claim_read(2);
    bind_read(2, 0);
    bind_read(2, 1);
    end_case("second bind for one claim", (1 << BindClaimedRead) | (1 << QuotaHeldAtBoundary));

    start_case("bind of a buffer bound by another partition");
    claim_read(2);
    claim_read(3);
    bind_read(2, 5);
    bind_read(3, 5);
    end_case("bind of a buffer bound by another partition", 1 << BindFreeBuffer);

    start_case("bind of a buffer with a decode verdict");
    claim_read(2);
    bind_read(2, 5);
    decode_verdict(2, 5, 1);
    claim_read(2);
    bind_read(2, 5);
    end_case("bind of a buffer with a decode verdict", 1 << BindFreeBuffer);

    start_case("release of a buffer never bound");
    release_read(9);
    end_case("release of a buffer never bound", 1 << ReleaseOnce);

    start_case("second release of a buffer");
    claim_read(2);
    bind_read(2, 9);
    release_read(9);
    release_read(9);
    end_case("second release of a buffer", 1 << ReleaseOnce);

    start_case("release of a buffer with a decode verdict");
    claim_read(2);
    bind_read(2, 9);
    decode_verdict(2, 9, 1);
    release_read(9);
    end_case("release of a buffer with a decode verdict", 1 << ReleaseOnce);

    start_case("decode verdict on an unbound buffer");
    decode_verdict(2, 6, 1);
    end_case("decode verdict on an unbound buffer", 1 << VerdictOnReservedBuffer);

    start_case("decode verdict for another partition");
    claim_read(2);
    bind_read(2, 6);
    decode_verdict(3, 6, 1);
    end_case("decode verdict for another partition", 1 << VerdictOnReservedBuffer);

    start_case("load with another context");
    claim_read(2);
    bind_read(2, 6);
    decode_verdict(2, 6, 1);
    load_engine(2, 6, 2, 0);
    end_case("load with another context", 1 << LoadRequested);

    start_case("load outside the engine mask");
    claim_read(NarrowPartition);
    bind_read(NarrowPartition, 6);
    decode_verdict(NarrowPartition, 6, 1);
    load_engine(NarrowPartition, 6, 1, 3);
    end_case("load outside the engine mask", 1 << LoadMasked);

    start_case("second load before the first starts");
    claim_read(2);
    claim_read(2);
    bind_read(2, 6);
    bind_read(2, 8);
    decode_verdict(2, 6, 1);
    decode_verdict(2, 8, 2);
    load_engine(2, 6, 1, 0);
    load_engine(2, 8, 2, 0);
    end_case("second load before the first starts", 1 << LoadEngineFree);

    start_case("load start without a command");
    engine_beat(2, 1'b1, 1'b0);
    end_case("load start without a command", 1 << LoadStartCommanded);

    start_case("load end without a command");
    engine_beat(2, 1'b0, 1'b1);
    end_case("load end without a command", 1 << LoadEndCommanded);

    start_case("record out of descriptor order");
    admit_descriptor(RecordPartition, 'h11, SectorBase);
    admit_descriptor(RecordPartition, 'h12, SectorBase + 'h1000);
    write_record(RingBase, 'h12, SectorBase + 'h1000);
    end_case("record out of descriptor order", 1 << RecordInOrder);

    start_case("record in the wrong ring slot");
    admit_descriptor(RecordPartition, 'h11, SectorBase);
    write_record(RingBase + 32, 'h11, SectorBase);
    end_case("record in the wrong ring slot", 1 << RecordInOrder);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "invariant checker test failed");
    $finish;
  end

endmodule
