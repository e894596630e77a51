// AXI4 memory model

module pgh_axi_memory
  import pgh_pkg::*;
#(
    parameter int unsigned Seed = 7
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        awvalid_i,
    output logic                        awready_o,
    input  logic     [  AxiIdWidth-1:0] awid_i,
    input  address_t                    awaddr_i,
    input  logic     [ AxiLenWidth-1:0] awlen_i,
    input  logic     [             2:0] awsize_i,
    input  logic     [             1:0] awburst_i,
    input  logic                        wvalid_i,
    output logic                        wready_o,
    input  logic     [AxiDataWidth-1:0] wdata_i,
    input  logic     [AxiStrbWidth-1:0] wstrb_i,
    input  logic                        wlast_i,
    output logic                        bvalid_o,
    input  logic                        bready_i,
    output logic     [  AxiIdWidth-1:0] bid_o,
    output logic     [             1:0] bresp_o,
    input  logic                        arvalid_i,
    output logic                        arready_o,
    input  logic     [  AxiIdWidth-1:0] arid_i,
    input  address_t                    araddr_i,
    input  logic     [ AxiLenWidth-1:0] arlen_i,
    input  logic     [             2:0] arsize_i,
    input  logic     [             1:0] arburst_i,
    output logic                        rvalid_o,
    input  logic                        rready_i,
    output logic     [  AxiIdWidth-1:0] rid_o,
    output logic     [AxiDataWidth-1:0] rdata_o,
    output logic     [             1:0] rresp_o,
    output logic                        rlast_o
);

  `include "pgh_assert.svh"

  localparam int NumIds = 2 ** AxiIdWidth;
  localparam int MaxWriteBursts = 8;
  localparam int MaxReadBursts = 16;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlaveError = 2'b10;
  localparam int BoundaryBytes = 256;

  typedef logic [AxiAddrWidth-5:0] line_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    address_t address;
    int length;
    int beat;
    logic [1:0] response;
    longint due;
    int serial;
  } burst_t;

  typedef struct {
    address_t first;
    address_t last;
  } range_t;

  typedef struct {
    int serial;
    address_t address;
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strobe;
  } pending_line_t;

  logic [AxiDataWidth-1:0] storage[line_t];
  burst_t write_bursts[$];
  burst_t responses[$];
  burst_t read_bursts[NumIds][$];
  pending_line_t pending_lines[$];
  int reads_open;
  int serial_count;
  longint cycle;
  logic arready_q;
  logic [NumIds-1:0] held_read_ids_q;

  // Settings the test may change
  int aw_percent = 100;
  int w_percent = 100;
  int b_percent = 100;
  int ar_percent = 100;
  int r_percent = 100;
  int response_delay = 4;
  int read_delay = 8;
  logic [NumIds-1:0] held_read_ids = '0;
  range_t write_error_ranges[$];
  range_t read_error_ranges[$];
  range_t allowed_writes[$];
  bit check_writes = 1'b0;

  // Counters the test reads
  int violations = 0;
  int aw_accepted = 0;
  int w_accepted = 0;
  int b_accepted = 0;
  int ar_accepted = 0;
  int r_accepted = 0;
  int write_beat_in_burst = 0;

  initial void'($urandom(Seed));

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit in_ranges(input address_t address, input range_t ranges[$]);
    foreach (ranges[i]) if (address >= ranges[i].first && address <= ranges[i].last) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void violation(input string text);
    violations++;
    $display("[%0t] AXI memory: %s", $time, text);
  endfunction

  // Backdoor access
  function automatic logic [AxiDataWidth-1:0] read_line(input address_t address);
    line_t line = line_t'(address >> 4);
    return storage.exists(line) ? storage[line] : '0;
  endfunction

  function automatic void write_line(input address_t address, input logic [AxiDataWidth-1:0] data);
    storage[line_t'(address>>4)] = data;
  endfunction

  function automatic logic [31:0] read_word(input address_t address);
    logic [AxiDataWidth-1:0] line = read_line(address);
    return line[32*address[3:2]+:32];
  endfunction

  function automatic void write_word(input address_t address, input logic [31:0] data);
    logic [AxiDataWidth-1:0] line = read_line(address);
    line[32*address[3:2]+:32] = data;
    write_line(address, line);
  endfunction

  function automatic void fill(input address_t address, input int bytes, input logic [7:0] value);
    for (int offset = 0; offset < bytes; offset += AxiStrbWidth)
    write_line(address + address_t'(offset), {AxiStrbWidth{value}});
  endfunction

  function automatic void clear();
    storage.delete();
  endfunction

  function automatic void clear_ranges();
    write_error_ranges.delete();
    read_error_ranges.delete();
    allowed_writes.delete();
  endfunction

  function automatic void allow_writes(input address_t first, input int bytes);
    range_t item;
    item.first = first;
    item.last  = first + address_t'(bytes - 1);
    allowed_writes.push_back(item);
  endfunction

  function automatic void fail_writes(input address_t first, input int bytes);
    range_t item;
    item.first = first;
    item.last  = first + address_t'(bytes - 1);
    write_error_ranges.push_back(item);
  endfunction

  function automatic void fail_reads(input address_t first, input int bytes);
    range_t item;
    item.first = first;
    item.last  = first + address_t'(bytes - 1);
    read_error_ranges.push_back(item);
  endfunction

  // Drop the error range added last, so that its next transfer passes
  function automatic void pass_last_write_error();
    void'(write_error_ranges.pop_back());
  endfunction

  function automatic void pass_last_read_error();
    void'(read_error_ranges.pop_back());
  endfunction

  function automatic int writes_open();
    return write_bursts.size() + responses.size();
  endfunction

  // Check the write address rules
  function automatic void check_aw();
    if (awid_i != '0) violation($sformatf("AWID %0d is not 0", awid_i));
    if (awsize_i != 3'd4) violation($sformatf("AWSIZE %0d", awsize_i));
    if (awburst_i != 2'b01) violation("AWBURST is not INCR");
    if (awaddr_i[3:0] != '0) violation($sformatf("AWADDR %h is not aligned", awaddr_i));
    if (awlen_i > 8'd15) violation($sformatf("AWLEN %0d above 15", awlen_i));
    if (int'(awaddr_i % BoundaryBytes) + (int'(awlen_i) + 1) * AxiStrbWidth > BoundaryBytes)
      violation($sformatf(
                "write burst at %h, %0d beats, crosses 256 bytes", awaddr_i, int'(awlen_i) + 1));
  endfunction

  function automatic void check_ar();
    if (arid_i >= AxiIdWidth'(NumPartitions)) violation($sformatf("ARID %0d", arid_i));
    if (arsize_i != 3'd4) violation($sformatf("ARSIZE %0d", arsize_i));
    if (arburst_i != 2'b01) violation("ARBURST is not INCR");
    if (arlen_i != 8'd1) violation($sformatf("ARLEN %0d is not 1", arlen_i));
    if (araddr_i[4:0] != '0) violation($sformatf("ARADDR %h is not 32-byte aligned", araddr_i));
    if (int'(araddr_i % BoundaryBytes) + (int'(arlen_i) + 1) * AxiStrbWidth > BoundaryBytes)
      violation($sformatf("read burst at %h crosses 256 bytes", araddr_i));
  endfunction

  // Store one write beat
  function automatic void take_w();
    burst_t burst;
    address_t address;
    pending_line_t pending;
    burst   = write_bursts[0];
    address = burst.address + address_t'(burst.beat * AxiStrbWidth);
    if (wstrb_i != '1) violation($sformatf("WSTRB %h at %h", wstrb_i, address));
    if (wlast_i != (burst.beat == burst.length))
      violation($sformatf("WLAST %0d on beat %0d of %0d", wlast_i, burst.beat, burst.length + 1));
    if (check_writes && !in_ranges(address, allowed_writes))
      violation($sformatf("write outside the allowed buffers at %h", address));
    if (in_ranges(address, write_error_ranges)) begin
      burst.response = RespSlaveError;
    end else begin
      pending.serial = burst.serial;
      pending.address = address;
      pending.data = wdata_i;
      pending.strobe = wstrb_i;
      pending_lines.push_back(pending);
    end
    burst.beat++;
    write_beat_in_burst = burst.beat;
    if (burst.beat > burst.length) begin
      burst.due = cycle + longint'($urandom_range(response_delay));
      responses.push_back(burst);
      void'(write_bursts.pop_front());
      write_beat_in_burst = 0;
    end else begin
      write_bursts[0] = burst;
    end
  endfunction

  // Data becomes visible only with its write response, so a record written before the
  // response of its sector finds the sector missing
  function automatic void commit(input int serial);
    logic [AxiDataWidth-1:0] line;
    while (pending_lines.size() > 0 && pending_lines[0].serial == serial) begin
      line = read_line(pending_lines[0].address);
      for (int i = 0; i < AxiStrbWidth; i++)
      if (pending_lines[0].strobe[i]) line[8*i+:8] = pending_lines[0].data[8*i+:8];
      write_line(pending_lines[0].address, line);
      void'(pending_lines.pop_front());
    end
  endfunction

  // Offer one read beat from a random ID whose data is due
  function automatic void offer_r();
    int candidates[$];
    int id;
    burst_t burst;
    address_t address;
    for (int i = 0; i < NumIds; i++)
    if (read_bursts[i].size() > 0 && read_bursts[i][0].due <= cycle) candidates.push_back(i);
    if (candidates.size() == 0 || !chance(r_percent)) begin
      rvalid_o <= 1'b0;
      return;
    end
    id = candidates[$urandom_range(candidates.size()-1)];
    burst = read_bursts[id][0];
    address = burst.address + address_t'(burst.beat * AxiStrbWidth);
    rvalid_o <= 1'b1;
    rid_o <= AxiIdWidth'(id);
    rdata_o <= read_line(address);
    rresp_o <= in_ranges(address, read_error_ranges) ? RespSlaveError : RespOkay;
    rlast_o <= (burst.beat == burst.length);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bursts.delete();
      responses.delete();
      pending_lines.delete();
      for (int i = 0; i < NumIds; i++) read_bursts[i].delete();
      reads_open = 0;
      cycle = 0;
      write_beat_in_burst = 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= RespOkay;
      arready_q <= 1'b0;
      held_read_ids_q <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= RespOkay;
      rlast_o <= 1'b0;
    end else begin
      burst_t burst;
      cycle++;

      // Accept addresses
      if (awvalid_i && awready_o) begin
        check_aw();
        burst.id = awid_i;
        burst.address = awaddr_i;
        burst.length = int'(awlen_i);
        burst.beat = 0;
        burst.response = RespOkay;
        burst.due = 0;
        burst.serial = serial_count++;
        write_bursts.push_back(burst);
        aw_accepted++;
      end
      if (arvalid_i && arready_o) begin
        check_ar();
        burst.id = arid_i;
        burst.address = araddr_i;
        burst.length = int'(arlen_i);
        burst.beat = 0;
        burst.response = RespOkay;
        burst.due = cycle + longint'($urandom_range(read_delay));
        burst.serial = 0;
        read_bursts[arid_i].push_back(burst);
        reads_open++;
        ar_accepted++;
      end

      // Take write data and retire responses
      if (wvalid_i && wready_o) begin
        take_w();
        w_accepted++;
      end
      if (bvalid_o && bready_i) begin
        commit(responses[0].serial);
        void'(responses.pop_front());
        b_accepted++;
      end

      // Retire a read beat
      if (rvalid_o && rready_i) begin
        r_accepted++;
        read_bursts[rid_o][0].beat++;
        if (read_bursts[rid_o][0].beat > read_bursts[rid_o][0].length) begin
          void'(read_bursts[rid_o].pop_front());
          reads_open--;
        end
      end

      // Drive the ready signals
      awready_o <= (write_bursts.size() < MaxWriteBursts) && chance(aw_percent);
      wready_o  <= (write_bursts.size() > 0) && chance(w_percent);
      arready_q <= (reads_open < MaxReadBursts) && chance(ar_percent);
      held_read_ids_q <= held_read_ids;

      // Offer the oldest write response
      if (!(bvalid_o && !bready_i)) begin
        if (responses.size() > 0 && responses[0].due <= cycle && chance(b_percent)) begin
          bvalid_o <= 1'b1;
          bid_o <= responses[0].id;
          bresp_o <= responses[0].response;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      if (!(rvalid_o && !rready_i)) offer_r();
    end
  end

  // Hold the read addresses of the IDs the test names. The names pass through a register,
  // so that a change made at a clock edge reaches the block and the model in the same cycle.
  assign arready_o = arready_q && !(arvalid_i && held_read_ids_q[arid_i]);

  // Check the manager's handshakes
  `PGH_ASSERT_STABLE(AwStable, awvalid_i, awready_o, {
                     awid_i, awaddr_i, awlen_i, awsize_i, awburst_i})
  `PGH_ASSERT_STABLE(WStable, wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i})
  `PGH_ASSERT_STABLE(ArStable, arvalid_i, arready_o, {
                     arid_i, araddr_i, arlen_i, arsize_i, arburst_i})
  `PGH_ASSERT_KNOWN(AwValidKnown, awvalid_i)
  `PGH_ASSERT_KNOWN(WValidKnown, wvalid_i)
  `PGH_ASSERT_KNOWN(ArValidKnown, arvalid_i)
  `PGH_ASSERT_KNOWN(BReadyKnown, bready_i)
  `PGH_ASSERT_KNOWN(RReadyKnown, rready_i)

endmodule
