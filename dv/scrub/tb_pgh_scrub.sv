// Scrub unit testbench

module tb_pgh_scrub
  import pgh_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions
);

  localparam int unsigned NumRams = 4;
  localparam int WatchdogCycles = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Assert reset one time step in, so that flops from any initial state see an edge
  initial #1 rst_n = 1'b0;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  // Block inputs
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] apb_paddr = '0;
  logic [ApbDataWidth-1:0] apb_pwdata = '0;
  logic apb_pready;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic apb_pslverr;
  patrol_config_t [Partitions-1:0] patrol_config = '0;
  logic [Partitions-1:0] patrol_valid;
  logic [Partitions-1:0] patrol_ready = '0;
  channel_t [Partitions-1:0] patrol_channel;
  nand_address_t [Partitions-1:0] patrol_address;
  logic [Partitions-1:0] patrol_request = '0;
  cost_t [Partitions-1:0] patrol_cost = '0;
  logic [Partitions-1:0] patrol_grant;
  logic take_valid = 1'b0;
  partition_t take_partition = '0;
  logic refund_valid = 1'b0;
  partition_t refund_partition = '0;
  cost_t refund_cost = '0;
  logic [NumEngines-1:0] usage_valid = '0;
  engine_usage_t [NumEngines-1:0] usage = '0;
  logic result_valid = 1'b0;
  patrol_result_t result = '0;
  logic refresh_valid = 1'b0;
  logic refresh_ready;
  refresh_request_t refresh = '0;
  logic scrub_enable = 1'b0;
  ram_event_t [NumRams-1:0] ram_events = '0;
  logic scrub_step;
  logic irq;
  logic tmr_mismatch;

  // Apply check
  logic [NumPartitions-1:0] apply_request = '0;
  partition_config_t [NumPartitions-1:0] shadow = '0;
  partition_config_t [NumPartitions-1:0] active = '0;
  logic [NumPartitions-1:0] apply_commit;
  logic [NumPartitions-1:0] apply_refuse;
  logic apply_mismatch;

  pgh_scrub #(
      .Partitions(Partitions),
      .NumRams   (NumRams)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .apb_psel_i               (apb_psel),
      .apb_penable_i            (apb_penable),
      .apb_pwrite_i             (apb_pwrite),
      .apb_paddr_i              (apb_paddr),
      .apb_pwdata_i             (apb_pwdata),
      .apb_pstrb_i              (4'hF),
      .apb_pready_o             (apb_pready),
      .apb_prdata_o             (apb_prdata),
      .apb_pslverr_o            (apb_pslverr),
      .patrol_config_i          (patrol_config),
      .patrol_valid_o           (patrol_valid),
      .patrol_ready_i           (patrol_ready),
      .patrol_channel_o         (patrol_channel),
      .patrol_address_o         (patrol_address),
      .patrol_request_i         (patrol_request),
      .patrol_cost_i            (patrol_cost),
      .patrol_grant_o           (patrol_grant),
      .patrol_take_valid_i      (take_valid),
      .patrol_take_partition_i  (take_partition),
      .patrol_refund_valid_i    (refund_valid),
      .patrol_refund_partition_i(refund_partition),
      .patrol_refund_cost_i     (refund_cost),
      .usage_valid_i            (usage_valid),
      .usage_i                  (usage),
      .patrol_result_valid_i    (result_valid),
      .patrol_result_i          (result),
      .refresh_valid_i          (refresh_valid),
      .refresh_ready_o          (refresh_ready),
      .refresh_i                (refresh),
      .scrub_enable_i           (scrub_enable),
      .ram_event_i              (ram_events),
      .scrub_step_o             (scrub_step),
      .irq_o                    (irq),
      .tmr_mismatch_o           (tmr_mismatch)
  );

  pgh_regs_apply u_apply (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .request_i     (apply_request),
      .shadow_i      (shadow),
      .active_i      (active),
      .in_flight_i   ('0),
      .enable_partition_i('0),
      .enable_accept_i('0),
      .enable_overlap_o(),
      .commit_o      (apply_commit),
      .refuse_o      (apply_refuse),
      .tmr_mismatch_o(apply_mismatch)
  );

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[cycle %0d] FAIL %s", cycle, text);
    end
  endtask

  // Run one APB transfer at a time beside the event stream
  typedef struct {
    bit write;
    bit error;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
  } transfer_t;

  transfer_t transfers[$];
  transfer_t current;
  bit apb_busy = 1'b0;

  // Start a queued transfer after the event stream has run in its cycle
  always @(posedge clk) begin
    bit taken;
    logic [31:0] data;
    logic error;
    taken = apb_busy && apb_penable && apb_pready;
    data = apb_prdata;
    error = apb_pslverr;
    #2;
    if (taken) begin
      check(error == current.error, $sformatf("APB %h error %0d, expected %0d",
                                              current.address, error, current.error));
      if (current.error) begin
        check(data == '0, $sformatf("read of %h with error returns %h", current.address, data));
      end else if (!current.write) begin
        check((data & current.mask) == current.data, $sformatf(
              "read %h gave %h, model expects %h (mask %h)",
              current.address,
              data,
              current.data,
              current.mask
              ));
      end
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_busy = 1'b0;
    end else if (apb_busy && !apb_penable) begin
      apb_penable = 1'b1;
    end
    if (!apb_busy && transfers.size() > 0) begin
      current = transfers.pop_front();
      apb_busy = 1'b1;
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = current.write;
      apb_paddr = current.address;
      apb_pwdata = current.data;
    end
  end

  // Record scrub steps
  int step_cycles[$];
  always @(posedge clk) if (rst_n && scrub_step) step_cycles.push_back(cycle);

  // Refresh requests merged into a queued entry or dropped at a full queue, from a queue
  // kept by the rule of the specification, and patrol bookings carried over or refused
  localparam int RefreshEntries = 16;
  localparam logic [ApbAddrWidth-1:0] RegRefreshPop = 'h81C;
  localparam int BudgetWindow = 65_536;

  covergroup cp_refresh_queue with function sample (int outcome);
    option.per_instance = 1;
    request: coverpoint outcome {
      bins merged = {1};
      bins dropped = {2};
    }
  endgroup

  covergroup cp_patrol_budget with function sample (int event_kind);
    option.per_instance = 1;
    budget: coverpoint event_kind {
      bins carry_over = {0};
      bins refused_booking = {1};
    }
  endgroup

  cp_refresh_queue refresh_cover = new();
  cp_patrol_budget budget_cover = new();
  logic [31:0] refresh_keys[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_keys.delete();
    end else begin
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegRefreshPop &&
          refresh_keys.size() != 0)
        void'(refresh_keys.pop_front());
      if (refresh_valid && refresh_ready) begin
        automatic logic [31:0] key = {
          5'(refresh.partition), 4'(refresh.channel), 3'(refresh.address.die),
          12'(refresh.address.block)
        };
        automatic int found[$] = refresh_keys.find_index with (item == key);
        if (found.size() != 0) refresh_cover.sample(1);
        else if (refresh_keys.size() == RefreshEntries) refresh_cover.sample(2);
        else refresh_keys.push_back(key);
      end
      if (cycle % BudgetWindow == 4) begin
        for (int p = 0; p < Partitions; p++)
          if (patrol_config[p].enable && patrol_config[p].budget != '0 &&
              int'(dut.balance[p]) > int'(patrol_config[p].budget))
            budget_cover.sample(0);
      end
    end
  end

  // Count cycles with a copy mismatch
  int mismatch_cycles = 0;
  bit upsets_done = 1'b0;
  always @(posedge clk) if (rst_n && tmr_mismatch) mismatch_cycles <= mismatch_cycles + 1;

  // Invert one copy of each triplicated register while the event stream runs
  initial begin
    wait (rst_n && cycle >= 1000);
    @(negedge clk);
    dut.u_window.u_copy_b.copy_q = ~dut.u_window.u_copy_b.copy_q;
    $display("cycle %0d: inverted a window count copy", cycle);
    @(negedge clk);
    while (dut.refund_q == '0) @(negedge clk);
    dut.u_refund.u_copy_b.copy_q = ~dut.u_refund.u_copy_b.copy_q;
    dut.u_refund_amount.u_copy_c.copy_q = ~dut.u_refund_amount.u_copy_c.copy_q;
    $display("cycle %0d: inverted the refund copies", cycle);
    @(negedge clk);
    while (dut.refresh_count == '0) @(negedge clk);
    dut.u_refresh.u_entry.u_copy_b.copy_q = ~dut.u_refresh.u_entry.u_copy_b.copy_q;
    @(negedge clk);
    dut.u_refresh.u_incoming.u_copy_a.copy_q = ~dut.u_refresh.u_incoming.u_copy_a.copy_q;
    $display("cycle %0d: inverted the refresh queue copies", cycle);
    @(negedge clk);
    dut.u_irq.u_copy_c.copy_q = ~dut.u_irq.u_copy_c.copy_q;
    $display("cycle %0d: inverted an interrupt register copy", cycle);
    upsets_done = 1'b1;
  end

  // Clear the pulses of the last cycle
  task automatic clear_pulses();
    patrol_ready = '0;
    patrol_request = '0;
    take_valid = 1'b0;
    refund_valid = 1'b0;
    usage_valid = '0;
    result_valid = 1'b0;
    refresh_valid = 1'b0;
    ram_events = '0;
  endtask

  task automatic run_apply(input int p, input int hard_limit, input int soft_limit,
                           input int soft_enable, input int budget, input int refused);
    int waited = 0;
    shadow[p] = '0;
    shadow[p].engine_mask = 4'h1;
    shadow[p].weight = 4'h1;
    shadow[p].hard_limit = iteration_t'(hard_limit);
    shadow[p].soft_limit = iteration_t'(soft_limit);
    shadow[p].soft_enable = 1'(soft_enable);
    shadow[p].patrol.budget = BudgetWidth'(budget);
    apply_request[p] = 1'b1;
    while (!apply_commit[p] && !apply_refuse[p] && waited < 6) begin
      @(posedge clk);
      #1;
      cycle++;
      clear_pulses();
      waited++;
    end
    check(apply_refuse[p] == 1'(refused) && apply_commit[p] == !1'(refused), $sformatf(
          "apply hard %0d soft %0d soft_enable %0d budget %0d: refused %0d, model %0d",
          hard_limit, soft_limit, soft_enable, budget, apply_refuse[p], refused));
    apply_request[p] = 1'b0;
  endtask

  // Carry out one event line
  task automatic run_event(input int fd, input string op);
    int p;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    logic [31:0] x;
    logic [31:0] y;
    case (op)
      "valid": begin
        void'($fscanf(fd, "%d %d", p, a));
        check(patrol_valid[p] == 1'(a), $sformatf("partition %0d patrol valid %0d, model %0d", p,
                                                  patrol_valid[p], a));
      end
      "grant": begin
        void'($fscanf(fd, "%d %d %d", p, a, b));
        patrol_request[p] = 1'b1;
        patrol_cost[p] = cost_t'(a);
        fork
          begin
            int partition = p;
            int cost = a;
            int expected = b;
            @(posedge clk);
            #2;
            check(patrol_grant[partition] == 1'(expected), $sformatf(
                  "partition %0d grant for cost %0d is %0d, model %0d (balance %0d)",
                  partition, cost, patrol_grant[partition], expected, dut.balance[partition]));
            if (expected == 0 && !patrol_grant[partition]) budget_cover.sample(1);
          end
        join_none
      end
      "request": begin
        void'($fscanf(fd, "%d %d", p, a));
        patrol_request[p] = 1'b1;
        patrol_cost[p] = cost_t'(a);
      end
      "take": begin
        void'($fscanf(fd, "%d", p));
        check(patrol_grant[p], $sformatf("partition %0d step taken with its grant", p));
        take_valid = 1'b1;
        take_partition = partition_t'(p);
        fork
          begin
            int partition = p;
            @(posedge clk);
            #2;
            check(!patrol_grant[partition], $sformatf(
                  "partition %0d grant released after the step was taken", partition));
          end
        join_none
      end
      "refund": begin
        void'($fscanf(fd, "%d %d", p, a));
        refund_valid = 1'b1;
        refund_partition = partition_t'(p);
        refund_cost = cost_t'(a);
      end
      "usage": begin
        void'($fscanf(fd, "%d %d %d %d %d", e, p, a, b, c));
        usage_valid[e] = 1'b1;
        usage[e].partition = partition_t'(p);
        usage[e].iteration_limit = iteration_t'(a);
        usage[e].cycles = CycleCountWidth'(b);
        usage[e].patrol = 1'(c);
      end
      "admit": begin
        void'($fscanf(fd, "%d %d %d %d %d %d", p, a, b, c, d, e));
        check(patrol_valid[p] && patrol_channel[p] == channel_t'(a) &&
              patrol_address[p] == '{die: 3'(b), block: 12'(c), page: 10'(d), codeword: 3'(e)},
              $sformatf("partition %0d offers channel %0d %p, model %0d %0d %0d %0d %0d", p,
                        patrol_channel[p], patrol_address[p], a, b, c, d, e));
        patrol_ready[p] = 1'b1;
      end
      "result": begin
        void'($fscanf(fd, "%d %d %d %d", p, a, b, c));
        result_valid = 1'b1;
        result.partition = partition_t'(p);
        result.status = cpl_status_e'(a);
        result.step = step_t'(b);
        result.corrected = CorrectedWidth'(c);
      end
      "refresh": begin
        void'($fscanf(fd, "%d %d %d %d %d %d %d", p, a, b, c, d, e, f));
        refresh_valid = 1'b1;
        refresh.partition = partition_t'(p);
        refresh.channel = channel_t'(a);
        refresh.address = '{die: 3'(b), block: 12'(c), page: 10'(d), codeword: 3'(e)};
        {refresh.reason_uncorrectable, refresh.reason_corrected, refresh.reason_step} = 3'(f);
        check(refresh_ready, "refresh request taken at once");
      end
      "pass": begin
        void'($fscanf(fd, "%d", a));
        ram_events[a].scrub_pass = 1'b1;
      end
      "enable": begin
        void'($fscanf(fd, "%d", a));
        scrub_enable = 1'(a);
        if (a != 0) step_cycles.delete();
      end
      "steps": begin
        void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
        fork
          begin
            int span = a;
            int count = b;
            int first = c;
            int last = d;
            int start = cycle;
            while (cycle < start + span) @(posedge clk);
            #2;
            while (step_cycles.size() > 0 && step_cycles[$] >= start + span) void'(step_cycles.pop_back());
            check(step_cycles.size() == count && step_cycles[0] == first && step_cycles[$] == last,
                  $sformatf("%0d scrub steps from %0d to %0d, model %0d from %0d to %0d",
                            step_cycles.size(), step_cycles[0], step_cycles[$], count, first,
                            last));
          end
        join_none
      end
      "idle": void'($fscanf(fd, "%d", a));
      "irq": begin
        void'($fscanf(fd, "%d", a));
        #1;
        check(irq == 1'(a), $sformatf("irq %0d, expected %0d", irq, a));
      end
      "region": begin
        int channels;
        int dies;
        void'($fscanf(fd, "%d %d %h %h %d %d %d %d %d", p, a, channels, dies, b, c, d, e, f));
        patrol_config[p] = '{
            enable: 1'(a),
            channels: 8'(channels),
            dies: 8'(dies),
            first_block: 12'(b),
            last_block: 12'(c),
            first_page: 10'(d),
            last_page: 10'(e),
            budget: BudgetWidth'(f)
        };
      end
      "error": begin
        transfer_t item;
        void'($fscanf(fd, "%h", x));
        item.write = 1'b0;
        item.error = 1'b1;
        item.address = 12'(x);
        item.data = '0;
        item.mask = '1;
        transfers.push_back(item);
      end
      "read", "write": begin
        transfer_t item;
        void'($fscanf(fd, "%h %h", x, y));
        item.write = (op == "write");
        item.error = 1'b0;
        item.address = 12'(x);
        item.data = y;
        item.mask = '1;
        if (op == "read") void'($fscanf(fd, "%h", item.mask));
        transfers.push_back(item);
      end
      "apply": begin
        void'($fscanf(fd, "%d %d %d %d %d %d", p, a, b, c, d, e));
        run_apply(p, a, b, c, d, e);
      end
      default: begin
        check(1'b0, $sformatf("unknown event %s", op));
      end
    endcase
  endtask

  initial begin
    string path;
    string keyword;
    int fd;
    int at;
    int p;
    int enable;
    int channels;
    int dies;
    int first_block;
    int last_block;
    int first_page;
    int last_page;
    int budget;
    bit done = 1'b0;
    if (!$value$plusargs("cases=%s", path)) path = "build/scrub/cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // Load the patrol settings, then leave reset
    while ($fscanf(fd, "%s", keyword) == 1 && keyword == "config") begin
      void'($fscanf(fd, "%d %d %h %h %d %d %d %d %d", p, enable, channels, dies, first_block,
                    last_block, first_page, last_page, budget));
      patrol_config[p] = '{
          enable: 1'(enable),
          channels: 8'(channels),
          dies: 8'(dies),
          first_block: 12'(first_block),
          last_block: 12'(last_block),
          first_page: 10'(first_page),
          last_page: 10'(last_page),
          budget: BudgetWidth'(budget)
      };
    end
    $display("patrol settings of %0d partitions loaded, starting the event stream", Partitions);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    at = keyword.atoi();

    // Step through the events cycle by cycle
    while (!done) begin
      string op;
      while (cycle < at) begin
        @(posedge clk);
        #1;
        cycle++;
        clear_pulses();
        if (cycle % 50_000 == 0) $display("cycle %0d: %0d passed, %0d failed", cycle, passed, failed);
      end
      if (cycle > at) check(1'b0, $sformatf("event for cycle %0d came late", at));
      void'($fscanf(fd, "%s", op));
      if (op == "end") begin
        done = 1'b1;
      end else begin
        run_event(fd, op);
        if ($fscanf(fd, "%d", at) != 1) begin
          check(1'b0, "cases end without an end line");
          done = 1'b1;
        end
      end
    end
    repeat (20) @(posedge clk);
    check(!tmr_mismatch && !apply_mismatch, "no TMR mismatch");
    check(upsets_done, "every TMR copy upset applied");
    check(mismatch_cycles == 5, $sformatf("%0d mismatch cycles after the upsets, expected 5",
                                          mismatch_cycles));
    check(transfers.size() == 0 && !apb_busy, "every APB transfer finished");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "scrub unit test failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
