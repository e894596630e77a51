// Testbench models self-test

module tb_pgh_bfm;
  import pgh_pkg::*;
  import pgh_die_pkg::*;
  import pgh_vector_pkg::*;

  localparam int WatchdogCycles = 400_000;

  typedef struct {
    codeword_t bits;
    int beats;
    bit error;
    longint finished;
    logic [RequestTagWidth-1:0] tag;
    longint started;
  } transfer_record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] FAIL: %s", $time, text);
    end
  endtask

  // Channel models and their consumers
  logic [NumChannels-1:0] req_valid;
  logic [NumChannels-1:0] req_ready;
  nand_request_t [NumChannels-1:0] req;
  logic [NumChannels-1:0] data_valid;
  logic [NumChannels-1:0] data_ready;
  logic [NumChannels-1:0][ChannelBeatWidth-1:0] data;
  logic [NumChannels-1:0] data_last;
  logic [NumChannels-1:0] data_error;
  logic [NumChannels-1:0][RequestTagWidth-1:0] data_tag;
  transfer_record_t received[NumChannels][$];
  int ready_percent = 80;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    transfer_record_t current;

    pgh_nand_channel #(
        .Channel(c),
        .Seed   (11)
    ) u_channel (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .req_valid_i (req_valid[c]),
        .req_ready_o (req_ready[c]),
        .req_i       (req[c]),
        .data_valid_o(data_valid[c]),
        .data_ready_i(data_ready[c]),
        .data_o      (data[c]),
        .data_last_o (data_last[c]),
        .data_error_o(data_error[c]),
        .data_tag_o  (data_tag[c])
    );

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current.beats = 0;
        current.error = 1'b0;
        current.bits  = '0;
        data_ready[c] <= 1'b0;
      end else begin
        if (data_valid[c] && data_ready[c]) begin
          if (current.beats == 0) begin
            current.tag = data_tag[c];
            current.started = cycle;
          end
          if (current.beats < BeatsPerCodeword)
            current.bits[current.beats*ChannelBeatWidth+:ChannelBeatWidth] = data[c];
          current.beats++;
          current.error |= data_error[c];
          if (data_last[c]) begin
            current.finished = cycle;
            received[c].push_back(current);
            current.beats = 0;
            current.error = 1'b0;
            current.bits  = '0;
          end
        end
        data_ready[c] <= $urandom_range(99) < ready_percent;
      end
    end
  end

  // Issue one channel request and return its accept cycle
  task automatic request(input int channel, input nand_address_t address, input logic kind,
                         input offset_t offset, output longint accepted);
    @(posedge clk);
    req_valid[channel] <= 1'b1;
    req[channel].address <= address;
    req[channel].kind <= read_kind_e'(kind);
    req[channel].offset <= offset;
    @(negedge clk);
    while (!req_ready[channel]) @(negedge clk);
    @(posedge clk);
    accepted = cycle;
    req_valid[channel] <= 1'b0;
  endtask

  task automatic wait_transfers(input int channel, input int count);
    int waited = 0;
    while (received[channel].size() < count && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // AXI memory and a small manager
  logic awvalid = 1'b0;
  logic awready;
  logic [AxiIdWidth-1:0] awid = '0;
  address_t awaddr = '0;
  logic [AxiLenWidth-1:0] awlen = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [AxiDataWidth-1:0] wdata = '0;
  logic wlast = 1'b0;
  logic bvalid;
  logic bready = 1'b1;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [AxiIdWidth-1:0] arid = '0;
  address_t araddr = '0;
  logic [AxiLenWidth-1:0] arlen = '0;
  logic rvalid;
  logic rready = 1'b1;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [1:0] responses[$];
  int interleaved = 0;
  logic [AxiIdWidth-1:0] previous_rid = '0;
  bit previous_open = 1'b0;
  logic [AxiDataWidth-1:0] read_data[NumPartitions][$];
  logic [1:0] read_response[NumPartitions][$];

  pgh_axi_memory #(
      .Seed(5)
  ) u_memory (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (3'd4),
      .awburst_i(2'b01),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  ('1),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (3'd4),
      .arburst_i(2'b01),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  // Collect responses and read data
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) responses.push_back(bresp);
    if (rst_n && rvalid && rready) begin
      read_data[rid].push_back(rdata);
      read_response[rid].push_back(rresp);
      if (previous_open && rid != previous_rid) interleaved++;
      previous_open = !rlast;
      previous_rid  = rid;
    end
  end

  task automatic axi_write(input address_t address, input int beats, input int seed_value);
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= address;
    awlen   <= AxiLenWidth'(beats - 1);
    @(negedge clk);
    while (!awready) @(negedge clk);
    @(posedge clk);
    awvalid <= 1'b0;
    for (int b = 0; b < beats; b++) begin
      wvalid <= 1'b1;
      wdata  <= {4{32'(seed_value * 1000 + b)}};
      wlast  <= (b == beats - 1);
      @(negedge clk);
      while (!wready) @(negedge clk);
      @(posedge clk);
    end
    wvalid <= 1'b0;
    wlast  <= 1'b0;
  endtask

  task automatic axi_read(input address_t address, input int id);
    @(posedge clk);
    arvalid <= 1'b1;
    araddr <= address;
    arid <= AxiIdWidth'(id);
    arlen <= 8'd1;
    @(negedge clk);
    while (!arready) @(negedge clk);
    @(posedge clk);
    arvalid <= 1'b0;
  endtask

  // APB master and a register file with wait states
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic [31:0] registers[4];
  int wait_left = 0;

  pgh_apb_master u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  always_comb begin
    pready  = psel && penable && wait_left == 0;
    pslverr = pready && paddr >= 12'h010;
    prdata  = (pready && paddr < 12'h010) ? registers[paddr[3:2]] : '0;
  end

  always @(posedge clk) begin
    if (psel && !penable) wait_left <= int'(paddr[3:2]);
    else if (psel && penable && wait_left > 0) wait_left <= wait_left - 1;
    if (pready && pwrite && paddr < 12'h010) registers[paddr[3:2]] <= pwdata;
  end

  // Hash steps of the worked example
  task automatic test_die_example();
    nand_address_t address;
    logic [31:0] key;
    $display("test die_example");
    address.die = 3'd5;
    address.block = 12'h123;
    address.page = 10'h2A;
    address.codeword = 3'd6;
    check(address_word(3, address) == 32'h3A246156, "address word");
    check((address_word(3, address) ^ DefaultSeed) == 32'h64C96157, "address word xor seed");
    key = page_key(address_word(3, address));
    check(key == 32'h2E0E93CC, "page key");
    check(key + Golden == 32'hCC460D85, "hash input of bit 1");
    check(cell_hash(key, 0) == 32'h4AD16718, "hash of bit 0");
    check(cell_hash(key, 1) == 32'h0E52DA59, "hash of bit 1");
    check(cell_hash(key, 2) == 32'h40E2A8A7, "hash of bit 2");
    check(cell_hash(key, 18943) == 32'h0198CD43, "hash of bit 18943");
    check(noise(cell_hash(key, 0), 600) == -235, "noise of bit 0");
    check(noise(cell_hash(key, 1), 600) == -251, "noise of bit 1 rounds down");
    check(noise(cell_hash(key, 2), 600) == 269, "noise of bit 2");
    check(threshold(5'd16) == 1360 && threshold(5'd31) == 1960 && threshold(5'd8) == 2320,
          "vendor table");
  endtask

  // Every read of the vector file, one channel each, in parallel
  task automatic test_reads();
    longint accepted[$];
    int counts[NumChannels];
    $display("test channel_reads: %0d reads", read_cases.size());
    foreach (counts[c]) counts[c] = received[c].size();
    foreach (read_cases[i]) begin
      longint when;
      request(read_cases[i].channel, read_cases[i].address, read_cases[i].kind,
              read_cases[i].offset, when);
      accepted.push_back(when);
    end
    foreach (read_cases[i]) begin
      int channel = read_cases[i].channel;
      int transfers = read_cases[i].kind ? 3 : 1;
      wait_transfers(channel, counts[channel] + transfers);
      for (int t = 0; t < transfers; t++) begin
        transfer_record_t item;
        if (received[channel].size() == 0) begin
          check(1'b0, $sformatf("read %0d transfer %0d missing", i, t));
          continue;
        end
        item = received[channel].pop_front();
        check(item.beats == BeatsPerCodeword && !item.error, $sformatf(
              "read %0d transfer %0d: %0d beats, error %0d", i, t, item.beats, item.error));
        check(item.bits == read_cases[i].reads[t], $sformatf(
              "read %0d transfer %0d bits differ from the die model", i, t));
        check(item.finished - accepted[i] >= longint'(1600 * (t + 1)), $sformatf(
              "read %0d transfer %0d ended %0d cycles after the request",
              i,
              t,
              item.finished - accepted[i]
              ));
      end
    end
  endtask

  // Two requests outstanding at most, and overlap of sense and transfer
  task automatic test_outstanding();
    nand_address_t address;
    longint accepted[3];
    transfer_record_t item[3];
    $display("test outstanding");
    address = '0;
    ready_percent = 100;
    gap_percent[6] = 0;
    for (int r = 0; r < 3; r++) begin
      address.page = PageWidth'(r + 1);
      request(6, address, 1'b0, 5'd0, accepted[r]);
    end
    wait_transfers(6, 3);
    for (int r = 0; r < 3; r++) item[r] = received[6].pop_front();
    check(accepted[1] - accepted[0] < 10, "second request accepted at once");
    check(accepted[2] >= item[0].finished, "third request waits for the first transfer");
    check(item[1].finished - item[0].finished <= 1600 + 8, $sformatf(
          "second sense overlapped, %0d cycles apart", item[1].finished - item[0].finished));
    check(item[0].finished - accepted[0] >= 1600 + BeatsPerCodeword - 1, "sense plus transfer");
    ready_percent  = 80;
    gap_percent[6] = 10;
  endtask

  // Error flag, short and long transfers
  task automatic test_faults();
    nand_address_t address;
    longint accepted;
    transfer_record_t item;
    int expected_beats[3] = '{BeatsPerCodeword, 600, BeatsPerCodeword + 16};
    $display("test faults");
    address = '0;
    address.block = 12'd77;
    for (int kind = FaultFlag; kind <= FaultLong; kind++) begin
      address.codeword = CodewordIndexWidth'(kind);
      fault_kind[address_word(2, address)] = kind;
      request(2, address, 1'b1, 5'd0, accepted);
      wait_transfers(2, 3);
      item = received[2].pop_front();
      check(item.beats == expected_beats[kind-1] && item.error == (kind == FaultFlag), $sformatf(
            "fault %0d: %0d beats, error %0d", kind, item.beats, item.error));
      for (int t = 1; t < 3; t++) begin
        item = received[2].pop_front();
        check(item.beats == BeatsPerCodeword && !item.error, "transfers after a fault are clean");
      end
      check(!fault_kind.exists(address_word(2, address)), "fault is one-shot");
    end
  endtask

  // Send one request and return the tag that its beats must carry
  task automatic tagged_request(input int channel, input int block, input int kind,
                                output logic [RequestTagWidth-1:0] tag, output longint accepted);
    nand_address_t address;
    address = '0;
    address.block = BlockWidth'(block);
    if (kind != FaultNone) fault_kind[address_word(channel, address)] = kind;
    request(channel, address, 1'b0, 5'd0, accepted);
    tag = req[channel][RequestTagWidth-1:0];
  endtask

  function automatic logic [31:0] block_word(input int channel, input int block);
    nand_address_t address;
    address = '0;
    address.block = BlockWidth'(block);
    return address_word(channel, address);
  endfunction

  // Fault modes of the channel model and its view of the port
  task automatic test_fault_modes();
    localparam int C = 3;
    logic [RequestTagWidth-1:0] tag;
    logic [RequestTagWidth-1:0] second_tag;
    longint accepted;
    longint stopped;
    transfer_record_t item;
    int faults;
    int runs;
    int drops;
    $display("test fault_modes");
    clear_channel_faults();
    chan_timeout = 2000;
    received[C].delete();

    // Tag echo, missing last and extra last
    tagged_request(C, 1, FaultNone, tag, accepted);
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.beats == BeatsPerCodeword && item.tag == tag, $sformatf(
          "tag %0d echoed on a clean transfer, got %0d", tag, item.tag));
    tagged_request(C, 2, FaultNoLast, tag, accepted);
    tagged_request(C, 3, FaultNone, second_tag, accepted);
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.beats == 2 * BeatsPerCodeword, $sformatf(
          "missing last joins two transfers, %0d beats", item.beats));
    check(channel_faults.size() == 1 && channel_faults[0].cause == CauseFraming
          && channel_faults[0].reads == 2 && dropped_runs[C] == 1, $sformatf(
          "missing last fails both reads and drops one run, %0d faults, %0d runs",
          channel_faults.size(), dropped_runs[C]));
    tagged_request(C, 4, FaultExtraLast, tag, accepted);
    wait_transfers(C, 2);
    item = received[C].pop_front();
    check(item.beats == 501 && received[C][0].beats == BeatsPerCodeword - 501, $sformatf(
          "extra last splits the transfer at %0d beats", item.beats));
    received[C].delete();
    check(framings_seen[C] == 2 && dropped_runs[C] == 2, "extra last is one framing fault");

    // A silent request times out and is abandoned
    faults = channel_faults.size();
    tagged_request(C, 5, FaultSilent, tag, accepted);
    repeat (1990) @(posedge clk);
    check(channel_faults.size() == faults, "no timeout before its count");
    repeat (510) @(posedge clk);
    check(received[C].size() == 0 && gen_channel[C].current.beats == 0,
          "silent request sends no beat");
    check(channel_faults.size() == faults + 1 && channel_faults[faults].cause == CauseTimeout
          && faulted_reads[$].word == block_word(C, 5), "silent request times out");
    check(channel_outstanding[C] == 0, "silent request abandoned at the timeout");

    // A stop without resume drops the rest of its transfer
    tagged_request(C, 6, FaultStop, tag, accepted);
    repeat (1600 + 400 + 2500) @(posedge clk);
    check(gen_channel[C].current.beats == 300 && received[C].size() == 0, $sformatf(
          "stop after 300 beats, %0d received", gen_channel[C].current.beats));
    check(timeouts_seen[C] == 2 && channel_outstanding[C] == 0, "stopped transfer abandoned");
    gen_channel[C].current.beats = 0;

    // A stop with resume sends its late beats after the timeout
    runs = dropped_runs[C];
    tagged_request(C, 7, FaultStopResume, tag, accepted);
    while (gen_channel[C].current.beats < 300) @(posedge clk);
    stopped = cycle;
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.beats == BeatsPerCodeword && item.finished - stopped >= 3000, $sformatf(
          "resumed transfer ends %0d cycles after its stop", item.finished - stopped));
    check(timeouts_seen[C] == 3 && dropped_runs[C] == runs + 1, "late beats are one dropped run");

    // Wrong and stale tags
    tagged_request(C, 8, FaultWrongTag, tag, accepted);
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.tag == (tag ^ 3'd4), $sformatf("wrong tag %0d for request tag %0d", item.tag, tag));
    repeat (2100) @(posedge clk);
    check(timeouts_seen[C] == 4, "wrong tag ends in a timeout");
    runs = dropped_runs[C];
    tagged_request(C, 9, FaultStaleTag, tag, accepted);
    wait_transfers(C, 2);
    check(received[C][0].tag == tag && received[C][1].tag == tag
          && received[C][1].bits == received[C][0].bits && dropped_runs[C] == runs + 1,
          "stale tag repeats the transfer, dropped once");
    received[C].delete();

    // Stray beats under the last tag, with nothing outstanding, after a clean transfer ends
    // the dropped run
    tagged_request(C, 10, FaultNone, tag, accepted);
    wait_transfers(C, 1);
    received[C].delete();
    stray_beats[C] = 10;
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.beats == 10 && item.tag == tag && dropped_runs[C] == runs + 2, $sformatf(
          "%0d stray beats under tag %0d", item.beats, item.tag));

    // A stop that sends its next beat in the cycle of its timeout, with every beat taken
    ready_percent = 100;
    runs = dropped_runs[C];
    drops = timeout_drops[C];
    tagged_request(C, 11, FaultStopTimeout, tag, accepted);
    wait_transfers(C, 1);
    item = received[C].pop_front();
    check(item.beats == BeatsPerCodeword && timeouts_seen[C] == 5
          && timeout_drops[C] == drops + 1 && dropped_runs[C] == runs + 1, $sformatf(
          "stop until the timeout: %0d beats, %0d timeouts, %0d beats dropped at one, %0d runs",
          item.beats, timeouts_seen[C], timeout_drops[C] - drops, dropped_runs[C] - runs));
    ready_percent = 80;
    chan_timeout = ChanTimeoutReset;
  endtask

  // Reset drops a transfer in flight
  task automatic test_channel_reset();
    nand_address_t address;
    longint accepted;
    $display("test channel_reset");
    address = '0;
    address.block = 12'd99;
    request(4, address, 1'b0, 5'd0, accepted);
    while (!(data_valid[4] && data_ready[4])) @(posedge clk);
    repeat (100) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3000) @(posedge clk);
    check(!data_valid[4] && req_ready[4] && gen_channel[4].u_channel.transfers.size() == 0,
          "channel idle after reset");
    received[4].delete();
  endtask

  // Bursts, interleaved reads, error responses and reset
  task automatic test_axi();
    logic [AxiDataWidth-1:0] line;
    int violations;
    $display("test axi_memory");
    u_memory.aw_percent = 50;
    u_memory.w_percent  = 60;
    u_memory.b_percent  = 50;
    u_memory.ar_percent = 50;
    u_memory.r_percent  = 70;
    u_memory.fail_writes(32'h0000_3000, 256);
    u_memory.fail_reads(32'h0000_4000, 32);
    responses.delete();
    for (int b = 0; b < 8; b++) axi_write(32'h0000_1000 + 32'(256 * b), 16, b);
    axi_write(32'h0000_3000, 4, 99);
    repeat (200) @(posedge clk);
    check(responses.size() == 9, $sformatf("%0d write responses", responses.size()));
    for (int b = 0; b < 8; b++) check(responses[b] == 2'b00, "OKAY response");
    check(responses[8] == 2'b10, "SLVERR on the error range");
    line = u_memory.read_line(32'h0000_1000 + 32'(256 * 3 + 16 * 5));
    check(line == {4{32'(3 * 1000 + 5)}}, "backdoor read of written data");

    // Several reads outstanding across IDs
    for (int p = 0; p < NumPartitions; p++) begin
      read_data[p].delete();
      read_response[p].delete();
    end
    interleaved = 0;
    rready = 1'b1;
    for (int k = 0; k < 16; k++) axi_read(32'h0000_1000 + 32'(32 * k), k % NumPartitions);
    axi_read(32'h0000_4000, 3);
    repeat (300) @(posedge clk);
    for (int k = 0; k < 16; k++) begin
      int id = k % NumPartitions;
      logic [AxiDataWidth-1:0] first = read_data[id].pop_front();
      logic [AxiDataWidth-1:0] second = read_data[id].pop_front();
      int index = 2 * k;
      check(
          first == {4{32'((index / 16) * 1000 + index % 16)}}
            && second == {4{32'((index / 16) * 1000 + index % 16 + 1)}},
          $sformatf("read %0d data", k));
      void'(read_response[id].pop_front());
      void'(read_response[id].pop_front());
    end
    check(read_response[3].size() == 2 && read_response[3][0] == 2'b10, "read error response");
    check(interleaved > 0, $sformatf("read data interleaved %0d times", interleaved));

    // A burst across 256 bytes is flagged
    violations = u_memory.violations;
    u_memory.aw_percent = 100;
    axi_write(32'h0000_20F0, 2, 7);
    repeat (20) @(posedge clk);
    check(u_memory.violations == violations + 1, "256-byte boundary rule is checked");
    u_memory.violations = violations;

    // Reset with a burst half written
    u_memory.w_percent  = 100;
    fork
      axi_write(32'h0000_5000, 16, 8);
    join_none
    while (u_memory.write_beat_in_burst < 6) @(posedge clk);
    rst_n <= 1'b0;
    disable fork;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    wlast   <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(u_memory.writes_open() == 0 && !bvalid, "reset drops the open burst");
    responses.delete();
    axi_write(32'h0000_6000, 2, 9);
    repeat (50) @(posedge clk);
    check(responses.size() == 1 && responses[0] == 2'b00, "next burst after reset");
    u_memory.clear_ranges();
  endtask

  task automatic test_apb();
    logic [31:0] value;
    $display("test apb_master");
    u_apb.write(12'h004, 32'hCAFE0001);
    u_apb.write(12'h00C, 32'h12345678);
    u_apb.read(12'h004, value);
    check(value == 32'hCAFE0001 && !u_apb.last_error, "write then read with a wait state");
    u_apb.read(12'h00C, value);
    check(value == 32'h12345678 && !u_apb.last_error, "read with three wait states");
    u_apb.write(12'h040, 32'h1);
    check(u_apb.last_error, "PSLVERR captured");
    check(u_apb.timeouts == 0, "no APB time-out");
  endtask

  initial begin
    string path;
    req_valid = '0;
    req = '0;
    if (!$value$plusargs("vectors=%s", path)) path = "bfm.txt";
    check(load(path) != 0, "vector file loads");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    test_die_example();
    test_apb();
    test_axi();
    test_reads();
    test_outstanding();
    test_faults();
    test_fault_modes();
    test_channel_reset();
    check(u_memory.violations == 0, "no AXI protocol violation");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "model self-test failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
