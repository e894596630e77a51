// Top-level testbench

module tb_pgh_top;
  import pgh_pkg::*;
  import pgh_die_pkg::*;
  import pgh_vector_pkg::*;

  localparam int WatchdogCycles = 5_000_000;
  localparam int PollCycles = 8;
  localparam int ResetCycles = 8;
  localparam int SettleCycles = 2000;
  localparam logic [7:0] FillByte = 8'h5A;
  localparam logic [31:0] BlockId = 32'h50474831;
  localparam int TargetBitsPerCycle = 47;
  localparam int FullRingRecords = 4;
  localparam int ProgressCycles = 20_000;

  // Global registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegControl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegTableIndex = 12'h014;
  localparam logic [11:0] RegTableData = 12'h018;
  localparam logic [11:0] RegTableControl = 12'h01C;
  localparam logic [11:0] RegEngineCycles = 12'h040;

  // Partition registers
  localparam logic [11:0] PartitionBase = 12'h100;
  localparam logic [11:0] PartitionStride = 12'h080;
  localparam logic [11:0] RegRingProducer = 12'h08;
  localparam logic [11:0] RegRingConsumer = 12'h0C;
  localparam logic [11:0] RegCplConsumer = 12'h18;
  localparam logic [11:0] RegCplProducer = 12'h1C;
  localparam logic [11:0] RegPartControl = 12'h20;
  localparam logic [11:0] RegPartStatus = 12'h24;
  localparam logic [11:0] PartitionOffsets[NumPartitionWords] = '{
      12'h00,
      12'h04,
      12'h10,
      12'h14,
      12'h28,
      12'h2C,
      12'h30,
      12'h34,
      12'h38,
      12'h3C,
      12'h40,
      12'h44,
      12'h48,
      12'h4C,
      12'h50,
      12'h54
  };

  // Status bits
  localparam int StatusIdle = 0;
  localparam int StatusTableLoaded = 1;
  localparam int StatusInitDone = 3;
  localparam int PartEnabled = 0;
  localparam int PartApplyPending = 1;
  localparam int PartApplyRefused = 2;
  localparam int PartError = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic keep_models = 1'b0;
  logic model_rst_n;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int known_failures = 0;
  string known_issues = "";
  string test_name = "none";

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign model_rst_n = rst_n || keep_models;

  // Block and its surroundings
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ApbAddrWidth-1:0] apb_paddr;
  logic [ApbDataWidth-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic apb_pslverr;
  logic axi_awvalid;
  logic axi_awready;
  logic [AxiIdWidth-1:0] axi_awid;
  address_t axi_awaddr;
  logic [AxiLenWidth-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [AxiDataWidth-1:0] axi_wdata;
  logic [AxiStrbWidth-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AxiIdWidth-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AxiIdWidth-1:0] axi_arid;
  address_t axi_araddr;
  logic [AxiLenWidth-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [AxiIdWidth-1:0] axi_rid;
  logic [AxiDataWidth-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic [NumChannels-1:0] chan_req_valid;
  logic [NumChannels-1:0] chan_req_ready;
  nand_request_t [NumChannels-1:0] chan_req;
  logic [NumChannels-1:0] chan_data_valid;
  logic [NumChannels-1:0] chan_data_ready;
  logic [NumChannels-1:0][ChannelBeatWidth-1:0] chan_data;
  logic [NumChannels-1:0] chan_data_last;
  logic [NumChannels-1:0] chan_data_error;
  logic [NumChannels-1:0][RequestTagWidth-1:0] chan_data_tag;
  logic irq;

  pgh_top u_top (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_psel_i       (apb_psel),
      .apb_penable_i    (apb_penable),
      .apb_pwrite_i     (apb_pwrite),
      .apb_paddr_i      (apb_paddr),
      .apb_pwdata_i     (apb_pwdata),
      .apb_pstrb_i      (apb_pstrb),
      .apb_pprot_i      (apb_pprot),
      .apb_pready_o     (apb_pready),
      .apb_prdata_o     (apb_prdata),
      .apb_pslverr_o    (apb_pslverr),
      .axi_awvalid_o    (axi_awvalid),
      .axi_awready_i    (axi_awready),
      .axi_awid_o       (axi_awid),
      .axi_awaddr_o     (axi_awaddr),
      .axi_awlen_o      (axi_awlen),
      .axi_awsize_o     (axi_awsize),
      .axi_awburst_o    (axi_awburst),
      .axi_wvalid_o     (axi_wvalid),
      .axi_wready_i     (axi_wready),
      .axi_wdata_o      (axi_wdata),
      .axi_wstrb_o      (axi_wstrb),
      .axi_wlast_o      (axi_wlast),
      .axi_bvalid_i     (axi_bvalid),
      .axi_bready_o     (axi_bready),
      .axi_bid_i        (axi_bid),
      .axi_bresp_i      (axi_bresp),
      .axi_arvalid_o    (axi_arvalid),
      .axi_arready_i    (axi_arready),
      .axi_arid_o       (axi_arid),
      .axi_araddr_o     (axi_araddr),
      .axi_arlen_o      (axi_arlen),
      .axi_arsize_o     (axi_arsize),
      .axi_arburst_o    (axi_arburst),
      .axi_rvalid_i     (axi_rvalid),
      .axi_rready_o     (axi_rready),
      .axi_rid_i        (axi_rid),
      .axi_rdata_i      (axi_rdata),
      .axi_rresp_i      (axi_rresp),
      .axi_rlast_i      (axi_rlast),
      .chan_req_valid_o (chan_req_valid),
      .chan_req_ready_i (chan_req_ready),
      .chan_req_o       (chan_req),
      .chan_data_valid_i(chan_data_valid),
      .chan_data_ready_o(chan_data_ready),
      .chan_data_i      (chan_data),
      .chan_data_last_i (chan_data_last),
      .chan_data_error_i(chan_data_error),
      .chan_data_tag_i  (chan_data_tag),
      .irq_o            (irq)
  );

  pgh_apb_master u_apb (
      .clk_i    (clk),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .pready_i (apb_pready),
      .prdata_i (apb_prdata),
      .pslverr_i(apb_pslverr)
  );

  pgh_axi_memory #(
      .Seed(3)
  ) u_memory (
      .clk_i    (clk),
      .rst_ni   (model_rst_n),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .awid_i   (axi_awid),
      .awaddr_i (axi_awaddr),
      .awlen_i  (axi_awlen),
      .awsize_i (axi_awsize),
      .awburst_i(axi_awburst),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .wlast_i  (axi_wlast),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .bid_o    (axi_bid),
      .bresp_o  (axi_bresp),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .arid_i   (axi_arid),
      .araddr_i (axi_araddr),
      .arlen_i  (axi_arlen),
      .arsize_i (axi_arsize),
      .arburst_i(axi_arburst),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready),
      .rid_o    (axi_rid),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast)
  );

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    pgh_nand_channel #(
        .Channel(c),
        .Seed   (17)
    ) u_channel (
        .clk_i       (clk),
        .rst_ni      (model_rst_n),
        .req_valid_i (chan_req_valid[c]),
        .req_ready_o (chan_req_ready[c]),
        .req_i       (chan_req[c]),
        .data_valid_o(chan_data_valid[c]),
        .data_ready_i(chan_data_ready[c]),
        .data_o      (chan_data[c]),
        .data_last_o (chan_data_last[c]),
        .data_error_o(chan_data_error[c]),
        .data_tag_o  (chan_data_tag[c])
    );
  end

  // Scoreboard state
  int order[NumPartitions][$];
  int posted[NumPartitions];
  int retired[NumPartitions];
  longint first_completion[NumPartitions];
  longint last_completion[NumPartitions];
  int record_writes[NumPartitions];
  longint first_doorbell;
  int requests_seen[NumChannels];
  bit hold_consumer[NumPartitions];
  bit hold_ring[NumPartitions];
  int ring_skip[NumPartitions];
  bit in_sweep = 1'b0;
  int sweep_transfers = 0;
  int reset_accepts = 0;
  int release_edges = 2;
  int stray_requests = 0;
  bit known_address[logic [31:0]];

`include "tb_top_corners.svh"

  function automatic logic [11:0] part_reg(input int p, input logic [11:0] offset);
    return PartitionBase + PartitionStride * 12'(p) + offset;
  endfunction

  function automatic address_t ring_base(input int p);
    return partition_words[p][0];
  endfunction

  function automatic int ring_entries(input int p);
    return 1 << partition_words[p][1][3:0];
  endfunction

  function automatic address_t cpl_base(input int p);
    return partition_words[p][2];
  endfunction

  function automatic int cpl_log2(input int p);
    return int'(partition_words[p][3][3:0]);
  endfunction

  // Violations of the checker bound into the block, and its open work at the end of a run
  int invariant_violations = 0;

  task automatic check_invariants(input bit drained);
    int seen = u_top.u_invariant_checker.violations;
    check(seen == invariant_violations, $sformatf("%0d invariant violations inside the block",
                                                  seen - invariant_violations));
    invariant_violations = seen;
    if (!drained) return;
    check(u_top.u_invariant_checker.open_descriptors() == 0, $sformatf(
          "%0d admitted descriptors without a record",
          u_top.u_invariant_checker.open_descriptors()));
    check(u_top.u_invariant_checker.buffers_held() == 0, $sformatf(
          "%0d buffers still held after the last record", u_top.u_invariant_checker.buffers_held()));
  endtask

  // Channel reads still waiting for their verdict at the end of a run
  task automatic check_open_reads();
    int open = u_top.u_invariant_checker.reads_without_verdict();
    if (open != 0) u_top.u_invariant_checker.show_open_reads();
    check(open == 0, $sformatf("%0d channel reads sent without a verdict", open));
  endtask

  task automatic check(input bit condition, input string text);
    /*verilator no_inline_task*/
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] FAIL %s: %s", $time, test_name, text);
    end
  endtask

  // Whether the text holds the key anywhere
  function automatic bit contains(input string text, input string key);
    for (int i = 0; i + key.len() <= text.len(); i++)
      if (text.substr(i, i + key.len() - 1) == key) return 1'b1;
    return 1'b0;
  endfunction

  // Whether +known_issues names the issue in its comma-separated list
  function automatic bit is_known(input string issue);
    if (issue.len() == 0) return 1'b0;
    return contains({",", known_issues, ","}, {",", issue, ","});
  endfunction

  // Count the failure of a listed known issue apart, so that the run reports it without
  // failing. Unlisted, the check fails as usual.
  task automatic check_known(input bit condition, input string issue, input string text);
    /*verilator no_inline_task*/
    if (condition || !is_known(issue)) begin
      check(condition, text);
    end else begin
      known_failures++;
      $display("[%0t] KNOWN ISSUE %s: %s: %s", $time, issue, test_name, text);
    end
  endtask

  // Watch the ports
  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready) begin
      for (int p = 0; p < NumPartitions; p++) begin
        address_t ring_end;
        ring_end = cpl_base(p) + address_t'(CompletionBytes << cpl_log2(p));
        if (partition_used[p] && axi_awaddr >= cpl_base(p) && axi_awaddr < ring_end)
          record_writes[p]++;
      end
    end
    if (rst_n && in_sweep && (axi_awvalid || axi_arvalid || (|chan_req_valid))) sweep_transfers++;
    for (int c = 0; c < NumChannels; c++) begin
      if (rst_n && chan_req_valid[c] && chan_req_ready[c]) begin
        requests_seen[c]++;
        if (!known_address.exists(address_word(c, chan_req[c].address))) begin
          stray_requests++;
          $display("[%0t] channel %0d read of an address no descriptor names: %p", $time, c,
                   chan_req[c].address);
        end
      end
    end
    // Count ready outputs in reset and in the two edges the synchronizer takes to release it
    release_edges <= rst_n ? release_edges + 1 : 0;
    if ((!rst_n || release_edges < 2) && ((|chan_data_ready) === 1'b1 || axi_bready === 1'b1
        || axi_rready === 1'b1 || (apb_psel && apb_penable && apb_pready === 1'b1))) begin
      reset_accepts++;
      if (reset_accepts <= 5)
        $display("[%0t] ready in reset, cycle %0d, release edge %0d: data %b b %b r %b apb %b",
                 $time, cycle, rst_n ? release_edges : -1, chan_data_ready, axi_bready,
                 axi_rready, apb_psel && apb_penable && apb_pready);
    end
  end

  // Reset block and models
  task automatic reset_all();
    rst_n <= 1'b0;
    keep_models <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    in_sweep = 1'b1;
    @(posedge clk);
  endtask

  // Register access goes through one process, so that each call site stays small. Callers
  // take a ticket, because several processes read registers at once.
  bit apb_request = 1'b0;
  int apb_ticket = 0;
  int apb_serving = 0;
  bit request_write;
  logic [11:0] request_address;
  logic [31:0] request_data;
  logic [31:0] response_data;

  initial begin
    forever begin
      wait (apb_request);
      if (request_write) u_apb.write(request_address, request_data);
      else u_apb.read(request_address, response_data);
      apb_request = 1'b0;
    end
  end

  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] data,
                         output logic [31:0] value);
    /*verilator no_inline_task*/
    int ticket;
    ticket = apb_ticket;
    apb_ticket++;
    wait (apb_serving == ticket && !apb_request);
    request_write = write;
    request_address = address;
    request_data = data;
    apb_request = 1'b1;
    wait (!apb_request);
    value = response_data;
    apb_serving++;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] unused;
    access (1'b1, address, value, unused);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] value);
    access (1'b0, address, '0, value);
  endtask

  // Poll a register until the masked value matches
  task automatic poll(input logic [11:0] address, input logic [31:0] mask, input logic [31:0] value,
                      input int limit, output bit ok);
    logic [31:0] data;
    int tries = 0;
    do begin
      read_reg(address, data);
      tries++;
    end while ((data & mask) != value && tries < limit);
    ok = (data & mask) == value;
  endtask

  task automatic wait_init(output bit ok);
    poll(RegStatus, 32'(1 << StatusInitDone), 32'(1 << StatusInitDone), 2000, ok);
    in_sweep = 1'b0;
    check(ok, "STATUS.init_done after reset");
  endtask

  task automatic load_table(output bit ok);
    logic [31:0] words [TableWords];
    logic [31:0] value;
    $readmemh("dv/tests/cases/pgh_code_table.hex", words);
    write_reg(RegTableIndex, 32'd0);
    for (int w = 0; w < TableWords; w++) write_reg(RegTableData, words[w]);
    write_reg(RegTableControl, 32'd1);
    read_reg(RegStatus, value);
    ok = value[StatusTableLoaded];
    check(ok, "STATUS.table_loaded after the table load");
  endtask

  task automatic setup_partitions(output bit ok);
    logic [31:0] value;
    ok = 1'b1;
    for (int p = 0; p < NumPartitions; p++) begin
      bit done;
      if (!partition_used[p]) continue;
      for (int w = 0; w < NumPartitionWords; w++)
      write_reg(part_reg(p, PartitionOffsets[w]), partition_words[p][w]);
      write_reg(part_reg(p, RegPartControl), 32'h2);
      poll(part_reg(p, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, 500, done);
      read_reg(part_reg(p, RegPartStatus), value);
      check(done && !value[PartApplyRefused], $sformatf("partition %0d apply, status %h", p, value
            ));
      write_reg(part_reg(p, RegPartControl), 32'h1);
      read_reg(part_reg(p, RegPartStatus), value);
      check(value[PartEnabled], $sformatf("partition %0d enabled, status %h", p, value));
      ok &= done && value[PartEnabled];
    end
  endtask

  // Rings, destination buffers and the write windows
  task automatic prepare_memory();
    u_memory.clear();
    u_memory.clear_ranges();
    u_memory.check_writes = 1'b1;
    foreach (order[p]) begin
      order[p].delete();
      posted[p] = 0;
      retired[p] = 0;
      first_completion[p] = 0;
      last_completion[p] = 0;
      record_writes[p] = 0;
      hold_consumer[p] = 1'b0;
      hold_ring[p] = 1'b0;
      ring_skip[p] = 0;
    end
    known_address.delete();
    foreach (descriptors[i]) begin
      address_t start = descriptors[i].destination & ~address_t'(15);
      nand_address_t address;
      address.die = descriptors[i].dword1[26:24];
      address.block = descriptors[i].dword2[11:0];
      address.page = descriptors[i].dword2[25:16];
      address.codeword = descriptors[i].dword1[22:20];
      known_address[address_word(int'(descriptors[i].dword1[18:16]), address)] = 1'b1;
      order[descriptors[i].partition].push_back(i);
      u_memory.fill(start, SectorBytes + 16, FillByte);
      u_memory.allow_writes(descriptors[i].destination, SectorBytes);
      if (descriptors[i].bus_error) u_memory.fail_writes(descriptors[i].destination, SectorBytes);
    end
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      u_memory.allow_writes(cpl_base(p), CompletionBytes << cpl_log2(p));
      for (int i = 0; i < order[p].size() && i < ring_entries(p); i++) write_entry(p, i);
    end
    foreach (requests_seen[c]) requests_seen[c] = 0;
  endtask

  function automatic void write_entry(input int p, input int index);
    expected_t item = descriptors[order[p][index]];
    address_t entry = ring_base(p) + address_t'(DescriptorBytes * ((index + ring_skip[p]) %
                                                                    ring_entries(p)));
    u_memory.write_word(entry, item.destination);
    u_memory.write_word(entry + 4, item.dword1);
    u_memory.write_word(entry + 8, item.dword2);
    for (int w = 3; w < 8; w++) u_memory.write_word(entry + address_t'(4 * w), '0);
  endfunction

  // Publish every descriptor that fits in the ring
  task automatic post(input int p);
    int limit = retired[p] + ring_entries(p);
    if (post_limit[p] >= 0 && post_limit[p] < limit) limit = post_limit[p];
    if (hold_ring[p] || posted[p] >= order[p].size() || posted[p] >= limit) return;
    while (posted[p] < order[p].size() && posted[p] < limit) begin
      write_entry(p, posted[p]);
      posted[p]++;
    end
    write_reg(part_reg(p, RegRingProducer), 32'((posted[p] + ring_skip[p]) & 16'hFFFF));
    if (first_doorbell == 0) first_doorbell = cycle;
  endtask

  // Check one completion record and its sector
  task automatic check_record(input int p, input int index, input address_t address);
    /*verilator no_inline_task*/
    expected_t item = descriptors[order[p][index]];
    logic [31:0] dword[4];
    bit phase = ((index >> cpl_log2(p)) & 1) == 0;
    int bad_lines = 0;
    int first_bad = -1;
    bit handled;
    bit soft_fault = item.status == int'(StatusChannelError) && item.step == 8;
    memory_error_record(p, index, address, handled);
    if (handled) return;
    for (int w = 0; w < 4; w++) dword[w] = u_memory.read_word(address + address_t'(4 * w));
    check(
        dword[0][15:0] == item.dword1[15:0], $sformatf(
        "partition %0d record %0d tag %h, expected %h", p, index, dword[0][15:0], item.dword1[15:0]
        ));
    check_known(int'(dword[0][19:16]) == item.status, soft_fault ? "soft_fault" : "", $sformatf(
          "partition %0d record %0d (tag %h) status %0d, expected %0d",
          p,
          index,
          item.dword1[15:0],
          dword[0][19:16],
          item.status
          ));
    check(dword[0][31] == phase, $sformatf("partition %0d record %0d phase", p, index));
    check(dword[2] == item.destination && dword[3] == '0, $sformatf(
          "partition %0d record %0d destination %h, dword3 %h", p, index, dword[2], dword[3]));
    if (item.status != int'(StatusBusError)) begin
      check_known(
          int'(dword[0][23:20]) == item.step && int'(dword[0][29:24]) == item.iterations
            && int'(dword[0][30]) == item.refresh, soft_fault ? "soft_fault" : "",
          $sformatf(
          "partition %0d record %0d step %0d iterations %0d refresh %0d, expected %0d %0d %0d",
          p,
          index,
          dword[0][23:20],
          dword[0][29:24],
          dword[0][30],
          item.step,
          item.iterations,
          item.refresh
          ));
      check(
          int'(dword[1][14:0]) == item.ldpc && int'(dword[1][19:16]) == item.bch
            && dword[1][31:20] == '0 && !dword[1][15],
          $sformatf(
          "partition %0d record %0d counts LDPC %0d BCH %0d, expected %0d %0d",
          p,
          index,
          dword[1][14:0],
          dword[1][19:16],
          item.ldpc,
          item.bch
          ));
    end else begin
      check_known(int'(dword[0][23:20]) == item.step && int'(dword[0][30]) == item.refresh,
                  "bus_error_fields", $sformatf(
                  "partition %0d record %0d bus error with step %0d refresh %0d, expected %0d %0d",
                  p, index, dword[0][23:20], dword[0][30], item.step, item.refresh));
      check_known(int'(dword[0][29:24]) == item.iterations && int'(dword[1][14:0]) == item.ldpc
                  && int'(dword[1][19:16]) == item.bch && dword[1][31:20] == '0 && !dword[1][15],
                  "bus_error_counts", $sformatf(
                  "partition %0d record %0d bus error with iterations %0d and counts %h", p,
                  index, dword[0][29:24], dword[1]));
    end

    // Compare the sector, or check that none was written
    if (item.has_sector && item.status != int'(StatusBusError)) begin
      for (int m = 0; m < SectorBeats; m++) begin
        if (u_memory.read_line(item.destination + address_t'(16 * m)) != item.sector[m]) begin
          bad_lines++;
          if (first_bad < 0) first_bad = m;
        end
      end
      check(bad_lines == 0, $sformatf(
            "partition %0d record %0d sector: %0d of 129 beats differ, first %0d",
            p,
            index,
            bad_lines,
            first_bad
            ));
    end else if (item.status != int'(StatusBusError)) begin
      address_t start = item.destination & ~address_t'(15);
      check(u_memory.read_line(start) == {AxiStrbWidth{FillByte}}, $sformatf(
            "partition %0d record %0d wrote a sector with status %0d", p, index, item.status));
    end
  endtask

  // Collect records until every descriptor has completed or the budget runs out
  task automatic collect(input string kind, input longint budget, input int target,
                         output bit finished);
    /*verilator no_inline_task*/
    longint start = cycle;
    longint report = cycle;
    int total = 0;
    finished = 1'b0;
    while (!finished && total < target && cycle - start < budget) begin
      bit progress = 1'b0;
      longint spent;
      if (is_isolation(kind)) isolation_events(kind);
      if (mixed_run) mixed_step(total);
      rules_step(total, spent);
      start += spent;
      finished = 1'b1;
      total = 0;
      for (int p = 0; p < NumPartitions; p++) begin
        int previous = retired[p];
        if (!partition_used[p]) continue;
        post(p);
        while (retired[p] < order[p].size()) begin
          int slot = retired[p] % (1 << cpl_log2(p));
          address_t address = cpl_base(p) + address_t'(CompletionBytes * slot);
          logic [31:0] dword0 = u_memory.read_word(address);
          if (dword0[31] != (((retired[p] >> cpl_log2(p)) & 1) == 0)) break;
          check_record(p, retired[p], address);
          if (first_completion[p] == 0) first_completion[p] = cycle;
          last_completion[p] = cycle;
          retired[p]++;
        end
        if (retired[p] != previous) begin
          progress = 1'b1;
          if (!hold_consumer[p]) write_reg(part_reg(p, RegCplConsumer), 32'(retired[p]));
        end
        if (retired[p] < order[p].size()) finished = 1'b0;
        total += retired[p];
      end

      // Report progress now and then
      if (cycle - report >= ProgressCycles) begin
        $display("[%0t] %s: %0d of %0d descriptors completed", $time, test_name, total,
                 descriptors.size());
        report = cycle;
      end
      if (!progress) repeat (PollCycles) @(posedge clk);
    end
  endtask

  // Final checks of one run
  task automatic finish_checks(input bit finished);
    /*verilator no_inline_task*/
    logic [31:0] value;
    check(finished, "every descriptor completed within the budget");
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      if (!finished)
        $display("  partition %0d: %0d of %0d completed", p, retired[p], order[p].size());
    end
    repeat (SettleCycles) @(posedge clk);
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      read_reg(part_reg(p, RegCplProducer), value);
      check(value[15:0] == 16'(order[p].size()), $sformatf(
            "partition %0d CPL_PRODUCER %0d, expected %0d", p, value[15:0], order[p].size()));
      check(record_writes[p] == order[p].size(), $sformatf(
            "partition %0d: %0d record writes for %0d descriptors", p, record_writes[p],
            order[p].size()));
      read_reg(part_reg(p, RegPartStatus), value);
      check(!value[PartError], $sformatf("partition %0d not in its error state", p));
    end
    check(u_memory.violations == 0, $sformatf("%0d AXI memory violations", u_memory.violations));
    check(u_apb.timeouts == 0, "no APB time-out");
    check(sweep_transfers == 0, "no AXI or channel transfer during the clearing sweep");
    check_known(reset_accepts == 0, "reset_ready", $sformatf(
                "%0d cycles with a ready output in reset", reset_accepts));
    check(stray_requests == 0, $sformatf(
          "%0d channel requests for unknown addresses", stray_requests));
    check_ports(watch_reads);
    check_channel_requests();
    if (finished) check_engine_cycles();
    check_invariants(finished && test_name != "scrub");
    if (test_name != "scrub") check_open_reads();
    reset_accepts = 0;
    stray_requests = 0;
    u_memory.violations = 0;
    u_apb.timeouts = 0;
    sweep_transfers = 0;
  endtask

  task automatic bring_up(output bit ok);
    /*verilator no_inline_task*/
    bit step_ok;
    wait_init(ok);
    if (!ok) return;
    load_table(step_ok);
    ok &= step_ok;
    setup_partitions(step_ok);
    ok &= step_ok;
  endtask

  function automatic void traffic(input int percent, input int gap);
    u_memory.aw_percent = percent;
    u_memory.w_percent  = percent;
    u_memory.b_percent  = percent;
    u_memory.ar_percent = percent;
    u_memory.r_percent  = percent;
    foreach (gap_percent[c]) gap_percent[c] = gap;
  endfunction

  // Wait for an AXI phase, reset block and models, and ring a doorbell in the first cycle
  task automatic interrupt_at(input string phase);
    bit reached = 1'b0;
    logic [31:0] value;
    longint start = cycle;
    if (phase == "b") u_memory.b_percent = 0;
    if (phase == "ar") u_memory.r_percent = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    while (!reached && cycle - start < longint'(slack_cycles)) begin
      @(negedge clk);
      case (phase)
        "aw": reached = axi_awvalid && axi_awready;
        "w": reached = u_memory.write_beat_in_burst >= 5;
        "b": reached = u_memory.responses.size() > 0;
        default: reached = u_memory.reads_open > 0;
      endcase
    end
    check(reached, $sformatf("AXI phase %s reached", phase));
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    traffic(80, 10);
    rst_n <= 1'b1;
    in_sweep = 1'b1;
    u_apb.write_now(part_reg(0, RegRingProducer), 32'd3);
    read_reg(part_reg(0, RegRingProducer), value);
    check(value[15:0] == 16'd3, $sformatf("doorbell from the first cycle kept, read %h", value));
    read_reg(RegId, value);
    check(value == BlockId, $sformatf("ID reads %h", value));
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "memory dropped its transactions");
  endtask

  // Partition 1 stops at a full completion ring while partition 2 finishes
  task automatic release_full_ring();
    repeat (20_000) @(posedge clk);
    check(retired[1] == FullRingRecords && record_writes[1] == FullRingRecords, $sformatf(
          "partition 1 wrote %0d records into a ring of %0d", record_writes[1], FullRingRecords));
    check(retired[2] == order[2].size(), $sformatf(
          "partition 2 completed %0d of %0d beside the full ring", retired[2], order[2].size()));
    hold_consumer[1] = 1'b0;
    write_reg(part_reg(1, RegCplConsumer), 32'(retired[1]));
  endtask

  // Quiesce, wait for idle, then reset the block alone
  task automatic quiesce_and_reset();
    bit idle;
    write_reg(RegControl, 32'h1);
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), 20_000, idle);
    check(idle, "STATUS.idle after quiesce");
    if (!idle) begin
      logic [31:0] value;
      logic [31:0] produced;
      read_reg(RegStatus, value);
      $display("  STATUS %h, AXI writes open %0d, reads open %0d", value, u_memory.writes_open(),
               u_memory.reads_open);
      for (int p = 0; p < NumPartitions; p++) begin
        if (!partition_used[p]) continue;
        read_reg(part_reg(p, RegPartStatus), value);
        read_reg(part_reg(p, RegCplProducer), produced);
        $display("  partition %0d: PART_STATUS %h, CPL_PRODUCER %0d of %0d descriptors", p, value,
                 produced[15:0], order[p].size());
      end
      for (int c = 0; c < NumChannels; c++)
      $display(
          "  channel %0d: %0d requests seen, %0d open", c, requests_seen[c], channel_outstanding[c]
      );
    end
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "no AXI transaction open at idle");
    for (int c = 0; c < NumChannels; c++)
      check(channel_outstanding[c] == 0 && !chan_req_valid[c], $sformatf(
            "channel %0d has no request open at idle", c));
    keep_models <= 1'b1;
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    in_sweep = 1'b1;
    @(posedge clk);
    keep_models <= 1'b0;
  endtask

  // Stall AXI writes while partition 0 holds all its slots and partition 6 climbs the ladder
  task automatic stall_writes();
    u_memory.aw_percent = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    repeat (40_000) @(posedge clk);
    check(requests_seen[6] >= 8, $sformatf(
          "partition 6 issued %0d reads during the write stall", requests_seen[6]));
    u_memory.aw_percent = 80;
  endtask

  // Corrected user bits per cycle with every channel streaming
  task automatic report_throughput(input bit finished);
    logic [31:0] value;
    longint engine_cycles = 0;
    longint span;
    longint steady;
    int ok_sectors = 0;
    real overall;
    real rate;
    longint first = 0;
    longint last = 0;
    foreach (descriptors[i]) if (descriptors[i].status == int'(StatusOk)) ok_sectors++;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p] || order[p].size() == 0) continue;
      if (first == 0 || first_completion[p] < first) first = first_completion[p];
      if (last_completion[p] > last) last = last_completion[p];
    end
    for (int p = 0; p < NumPartitions; p++) begin
      read_reg(RegEngineCycles + 12'(4 * p), value);
      engine_cycles += longint'(value);
    end
    span = last - first_doorbell;
    steady = last - first;
    overall = real'(ok_sectors) * 16384.0 / real'(span);
    rate = real'(ok_sectors - 1) * 16384.0 / real'(steady);
    $display(
        "%s: %0d OK sectors, %0d cycles from the first doorbell, %0d from the first completion",
        scenario_name, ok_sectors, span, steady);
    $display("%s: %.1f corrected user bits per cycle overall, %.1f after start-up (target %0d)",
             scenario_name, overall, rate, TargetBitsPerCycle);
    $display("%s: engines busy %.1f%% of the time", scenario_name,
             100.0 * real'(engine_cycles) / (4.0 * real'(span)));
    $display("%s: matcher figure is judged by make match-top", scenario_name);
    check(finished && rate >= real'(TargetBitsPerCycle), $sformatf(
          "%s: %.1f bits per cycle, target %0d", scenario_name, rate, TargetBitsPerCycle));
  endtask

  `include "tb_top_isolation.svh"

  `include "tb_top_breakdown.svh"

  `include "tb_top_trace.svh"

  `include "tb_top_scrub.svh"

  `include "tb_top_windows.svh"

  `include "tb_top_upset.svh"

  `include "tb_top_upset_doubles.svh"

  `include "tb_top_table.svh"

  `include "tb_top_memerr.svh"

  `include "tb_top_rules.svh"

  `include "tb_top_errors.svh"

  `include "tb_top_pool.svh"

  `include "tb_top_region.svh"

  `include "tb_top_chanfault.svh"

  `include "tb_top_chanlimits.svh"

  `include "tb_top_modes.svh"

  `include "tb_top_limits.svh"

  `include "tb_top_audit.svh"

  // Run one test from reset to the last completion
  task automatic run_test(input string path, input string kind, input string phase);
    /*verilator no_inline_task*/
    bit ok;
    bit finished = 1'b0;
    int upset_register;
    int upset_copy;
    int rounds = (kind == "reset" || kind == "quiesce" || kind == "ringfull") ? 2 : 1;
    int percent = 80;
    int gap = 10;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    case (kind)
      "smoke", "throughput", "upset", "scrub": begin
        percent = 100;
        gap = 0;
      end
      "random1": percent = 70;
      "random2": begin
        percent = 50;
        gap = 25;
      end
      "random3": begin
        percent = 35;
        gap = 40;
      end
      "mix1", "mix3": begin
        percent = 60;
        gap = 20;
      end
      default: begin
        if (is_isolation(kind)) begin
          percent = 100;
          gap = 0;
        end
      end
    endcase
    mixed_run = kind.substr(0, 2) == "mix";
    request_ready_high = kind == "random1";
    overlapped_requests = 0;

    for (int round = 0; round < rounds; round++) begin
      int target = descriptors.size();
      if (round == 0 || kind != "ringfull") begin
        traffic(percent, gap);
        if (round == 0 && kind == "upset") reset_with_upset(upset_register, upset_copy);
        else if (round == 0) reset_all();
        if (round == 0 && (kind == "throughput" || kind == "scrub")) start_windows();
        prepare_memory();
        if (kind == "nine" || kind == "erasedretry" || kind == "stallsoft" || kind == "random3"
            || mixed_run)
          map_addresses();
        end_disable();
        if (mixed_run) plan_changes();
        if (kind == "random3") plan_disable();
        if (kind == "scrub") scrub_prepare(path);
        if (kind == "erased") start_fault_reads();
        bring_up(ok);
        if (!ok) return;
        first_doorbell = 0;
      end
      if (round == 0 && kind == "reset") begin
        interrupt_at(phase);
        continue;
      end
      if (kind == "upset") begin
        run_upset(upset_register, finished);
        finish_checks(finished);
        continue;
      end
      if (kind == "tablereload") begin
        run_table_reload(finished);
        finish_checks(finished);
        continue;
      end
      if (kind == "tablequiesce") begin
        run_table_quiesce(finished);
        finish_checks(finished);
        continue;
      end
      if (kind == "stall") stall_writes();
      if (kind == "stallsoft") stall_during_soft();
      if (is_isolation(kind)) start_isolation(kind);
      if (round == 0 && kind == "quiesce") target = 3;
      if (round == 0 && kind == "ringfull") begin
        target = FullRingRecords + order[2].size();
        hold_consumer[1] = 1'b1;
      end
      collect(kind, longint'(slack_cycles), target, finished);
      if (round == 0 && kind == "ringfull") begin
        release_full_ring();
        continue;
      end
      if (round == 0 && kind == "quiesce") begin
        quiesce_and_reset();
        continue;
      end
      finish_checks(finished);
    end

    if (kind == "quota")
      check(last_completion[2] != 0 && last_completion[2] < last_completion[1], $sformatf(
            "partition 2 finished at %0d, before partition 1 at its quota (%0d)",
            last_completion[2],
            last_completion[1]
            ));
    if (mixed_run) finish_mixed();
    if (kind == "erased") end_fault_reads();
    if (kind.substr(0, 5) == "random") check_host_refresh();
    if (kind == "random3") check(!disable_pending, "partition disabled under traffic");
    if (request_ready_high) begin
      $display("%s: %0d channel requests taken while an earlier one was open", test_name,
               overlapped_requests);
      check(overlapped_requests > 0, $sformatf(
            "%0d channel requests taken with an earlier one open and ready held high",
            overlapped_requests));
    end
    request_ready_high = 1'b0;
    end_disable();
    mixed_run = 1'b0;
    watch_reads = 1'b0;
    if (kind == "throughput" || kind == "scrub") begin
      print_windows();
      report_throughput(finished);
    end
    if (kind == "throughput") begin
      int met;
      int missed;
      real lowest;
      windows_by_sector_data(1'b0, met, missed, lowest);
    end
    if (kind == "scrub") scrub_finish();
    if (is_isolation(kind)) report_isolation(kind);
  endtask

  initial begin
    string directory;
    string tests;
    string names[$];
    string name;
    string phases[4];
    string targets;
    bit ok;
    phases = '{"aw", "w", "b", "ar"};

    // Hold reset released for one time step, so that its assertion is an edge
    #1;
    if (!$value$plusargs("dir=%s", directory)) directory = "build/top/vectors";
    if (!$value$plusargs("targets=%s", targets)) targets = "build/top/upset_targets.txt";
    if (!$value$plusargs("tests=%s", tests)) tests = "smoke";
    if (!$value$plusargs("known_issues=%s", known_issues)) known_issues = "";
    set_default_dies();

    // Split the test list at commas
    name = "";
    for (int i = 0; i <= tests.len(); i++) begin
      if (i == tests.len() || tests[i] == ",") begin
        if (name.len() > 0) names.push_back(name);
        name = "";
      end else begin
        name = {name, tests.substr(i, i)};
      end
    end

    foreach (names[t]) begin
      automatic string path;
      automatic int failures = failed;
      test_name = names[t];
      path = {directory, "/", names[t], ".txt"};
      $display("[%0t] test %s", $time, names[t]);
`ifdef PGH_GATE_LEVEL
      // Refuse the tests that look inside a unit, which a netlist may have taken over
      if (names[t] != "smoke" && names[t].substr(0, 9) != "throughput") begin
        check(1'b0, $sformatf("%s cannot run on a gate-level build", names[t]));
        continue;
      end
`endif
      if (names[t] == "reset") begin
        foreach (phases[k]) begin
          test_name = {"reset_", phases[k]};
          run_test(path, "reset", phases[k]);
        end
      end else if (names[t] == "stallsoft") begin
        run_test({directory, "/stall.txt"}, "stallsoft", "");
      end else if (names[t] == "resetsoft") begin
        run_soft_resets({directory, "/softreset.txt"});
      end else if (names[t] == "memerr") begin
        run_memerr(directory);
      end else if (names[t] == "tablereload") begin
        run_test({directory, "/random2.txt"}, "tablereload", "");
      end else if (names[t] == "tablequiesce") begin
        run_test({directory, "/random2.txt"}, "tablequiesce", "");
      end else if (names[t] == "recorderror") begin
        run_record_error({directory, "/random2.txt"});
      end else if (names[t] == "fetcherror") begin
        run_fetch_error({directory, "/random2.txt"});
      end else if (names[t] == "quiescefull") begin
        run_quiesce_full({directory, "/ringfull.txt"});
      end else if (names[t] == "fullpool") begin
        run_full_pool(path);
      end else if (names[t] == "softquota") begin
        run_soft_quota(path);
      end else if (names[t] == "waitreset") begin
        run_wait_reset({directory, "/fullpool.txt"});
      end else if (names[t] == "waitquiesce") begin
        run_wait_quiesce({directory, "/fullpool.txt"});
      end else if (names[t] == "waitdisable") begin
        run_wait_disable({directory, "/fullpool.txt"});
      end else if (names[t] == "enableoverlap") begin
        run_enable_overlap({directory, "/fullpool.txt"});
      end else if (names[t].substr(0, 3) == "mode") begin
        run_modes(names[t], {directory, "/fullpool.txt"});
      end else if (names[t] == "regionshrink") begin
        run_region_shrink({directory, "/fullpool.txt"});
      end else if (names[t] == "chanfault") begin
        run_chanfault(path);
      end else if (is_channel_limit_test(names[t])) begin
        run_channel_limits(names[t], names[t] == "chanwait" ? {directory, "/fullpool.txt"} : path,
                           targets);
      end else if (names[t] == "quiescegap") begin
        run_quiesce_gap({directory, "/random1.txt"});
      end else if (is_limit_test(names[t])) begin
        run_limits(path);
      end else if (names[t].substr(0, 4) == "audit") begin
        run_audit(names[t], directory);
      end else if (names[t] == "quiesce") begin
        run_test({directory, "/reset.txt"}, "quiesce", "");
      end else if (names[t].substr(0, 4) == "upset") begin
        load_upset_targets(targets, ok);
        seed_upset_draws();
        if (ok) run_test(path, "upset", "");
      end else if (names[t].substr(0, 9) == "throughput") begin
        run_test(path, "throughput", "");
      end else begin
        run_test(path, names[t], "");
      end
      $display("[%0t] test %s: %s (%0d passed, %0d failed so far)", $time, names[t],
               failed == failures ? "pass" : "FAIL", passed, failed);
    end
    $display("invariant checker: %0d reservations, %0d loads and %0d records checked",
             u_top.u_invariant_checker.reservations_checked, u_top.u_invariant_checker.loads_checked,
             u_top.u_invariant_checker.records_checked);
    if (u_top.u_invariant_checker.violations != invariant_violations) check_invariants(1'b0);
    if (known_failures > 0) $display("%0d failures of known issues (%s)", known_failures, known_issues);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "top-level test failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: %0d cycles in test %s", WatchdogCycles, test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
