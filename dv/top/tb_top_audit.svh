// Register, reset and scrub rules at the ports

  localparam int AuditRamInstances = 103;
  localparam logic [31:0] AuditSources = 32'h0000_3B10;
  localparam logic [31:0] AuditLutHard = 32'h97C4_97C4;
  localparam logic [31:0] AuditLutLast = 32'h97C4_97E2;
  localparam logic [31:0] AuditIrqMask = 32'h0030_FFFF;
  localparam int AuditEventPolls = 4000;
  localparam int AuditSlotWord = 100;
  localparam int AuditTableWord = 7;
  localparam int AuditTableSource = 35;
  localparam int AuditOpenSource = 57;
  localparam int AuditFinishSource = 58;
  localparam string AuditTableRam =
      "tb_pgh_top.u_top.g_engine[1].u_ldpc.u_issue.u_table.u_array.words_q";
  localparam string AuditOpenRam = "tb_pgh_top.u_top.u_cpl.u_open_ram.u_array.words_q";
  localparam string AuditFinishRam = "tb_pgh_top.u_top.u_cpl.u_finish_ram.u_array.words_q";
  localparam int AuditResetPolls = 2000;
  localparam int AuditReleaseLimit = 16;
  localparam int AuditTrafficBudget = 600_000;
  localparam int AuditScrubSettle = 64;
  localparam int AuditLateCycles = 20_000;

  // Shadow registers of a partition, the fields they hold and their reset values
  localparam int AuditShadowCount = 16;
  localparam logic [11:0] AuditShadowOffsets[AuditShadowCount] = '{
      12'h28, 12'h2C, 12'h30, 12'h34, 12'h38, 12'h3C, 12'h40, 12'h44,
      12'h48, 12'h4C, 12'h50, 12'h54, 12'h58, 12'h5C, 12'h60, 12'h68
  };
  localparam logic [31:0] AuditShadowMasks[AuditShadowCount] = '{
      32'h0000_7F7F, 32'h1F1F_0F0F, 32'h7FFF_3F3F, 32'h0701_1F1F,
      32'h1F1F_1F1F, 32'h001F_1F1F, 32'h7FFF_000F, 32'hFFFF_FFFF,
      32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
      32'h0FFF_0FFF, 32'h8000_FFFF, 32'h000F_FFFF, 32'h03FF_03FF
  };
  localparam logic [31:0] AuditShadowResets[AuditShadowCount] = '{
      32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, AuditLutHard,
      AuditLutHard, AuditLutHard, AuditLutHard, AuditLutLast, 32'h0, 32'h0, 32'h0, 32'h0
  };

  // Global read-write registers of the three windows and their fields
  localparam int AuditGlobalCount = 6;
  localparam logic [11:0] AuditGlobalAddresses[AuditGlobalCount] = '{
      12'h004, 12'h010, 12'h014, 12'h804, 12'h808, 12'hC04
  };
  localparam logic [31:0] AuditGlobalMasks[AuditGlobalCount] = '{
      32'h3, AuditIrqMask, 32'h1FF, 32'h7, 32'hFFFF, 32'hF
  };

  // Addresses of no register, in each window
  localparam int AuditUnmappedCount = 34;
  localparam logic [11:0] AuditUnmapped[AuditUnmappedCount] = '{
      12'h024, 12'h028, 12'h03C, 12'h060, 12'h0FC, 12'h16C, 12'h170, 12'h17C, 12'h4EC,
      12'h4FC, 12'h500, 12'h520, 12'h528, 12'h7FC,
      12'h828, 12'h82C, 12'h940, 12'h944, 12'h95C, 12'h9FC, 12'hB9C, 12'hBA0, 12'hBFC,
      12'hC14, 12'hC18, 12'hC1C, 12'hC80, 12'hCFC, 12'hDEC, 12'hDFC, 12'hEEC, 12'hEFC,
      12'hF08, 12'hFFC
  };

  // Scrubbed RAM instances and their words
  localparam int AuditScrubbedCount = 9;
  localparam int AuditScrubbed[AuditScrubbedCount] = '{0, 1, 2, 47, 61, 75, 89, 101, 102};
  localparam int AuditScrubbedWords[AuditScrubbedCount] = '{32, 128, 128, 304, 304, 304, 304, 128,
                                                             128};

  logic [11:0] audit_watch[$];
  logic [31:0] audit_before[$];

  // Request tags and quiet outputs after a reset
  int audit_tag_count[NumChannels];
  int audit_tag_faults = 0;
  int audit_tag_requests = 0;
  int audit_quiet_faults = 0;
  bit audit_reset_watch = 1'b0;

  always @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (!rst_n) begin
        audit_tag_count[c] = 0;
      end else if (audit_reset_watch && chan_req_valid[c] && chan_req_ready[c]) begin
        if (int'(chan_req[c].tag) != audit_tag_count[c] % 8) begin
          audit_tag_faults++;
          if (audit_tag_faults <= 5)
            $display("[%0t] %s: channel %0d request %0d since reset carries tag %0d", $time,
                     test_name, c, audit_tag_count[c], chan_req[c].tag);
        end
        audit_tag_count[c]++;
        audit_tag_requests++;
      end
    end
    if (audit_reset_watch && ((!rst_n && reset_cycles >= 1) || (rst_n && release_edges < 2))
        && ((axi_awvalid === 1'b1) || (axi_wvalid === 1'b1) || (axi_arvalid === 1'b1)
        || ((|chan_req_valid) === 1'b1) || (irq === 1'b1))) begin
      audit_quiet_faults++;
      if (audit_quiet_faults <= 5)
        $display("[%0t] %s: valid or irq_o in reset or release, aw %b w %b ar %b req %b irq %b",
                 $time, test_name, axi_awvalid, axi_wvalid, axi_arvalid, chan_req_valid, irq);
    end
  end

  function automatic string audit_error_text(input logic error);
    string text = "";
    if (error) text = " with PSLVERR";
    return text;
  endfunction

  // Run one APB transfer with the given strobes
  task automatic audit_transfer(input bit write, input logic [11:0] address,
                                input logic [31:0] data, input logic [3:0] strobe,
                                output logic [31:0] value, output logic error);
    u_apb.transfer(write, address, data, strobe, 1'b0, value, error);
  endtask

  // Read one register and compare the masked value
  task automatic audit_expect(input logic [11:0] address, input logic [31:0] mask,
                              input logic [31:0] expected, input string what);
    logic [31:0] value;
    logic error;
    audit_transfer(1'b0, address, '0, 4'h0, value, error);
    check(!error && (value & mask) == expected, $sformatf(
          "%s: 0x%03h reads %h%s, expected %h under mask %h", what, address, value,
          audit_error_text(error), expected, mask));
  endtask

  task automatic audit_expect_known(input logic [11:0] address, input logic [31:0] mask,
                                    input logic [31:0] expected, input string issue,
                                    input string what);
    logic [31:0] value;
    logic error;
    audit_transfer(1'b0, address, '0, 4'h0, value, error);
    check_known(!error && (value & mask) == expected, issue, $sformatf(
                "%s: 0x%03h reads %h%s, expected %h under mask %h", what, address, value,
                audit_error_text(error), expected, mask));
  endtask

  // Write with strobes that are not all ones, which must be refused
  task automatic audit_refused_write(input logic [11:0] address, input logic [31:0] data,
                                     input logic [3:0] strobe);
    logic [31:0] value;
    logic error;
    audit_transfer(1'b1, address, data, strobe, value, error);
    check(error, $sformatf("write of %h to 0x%03h with strobes %b gets PSLVERR", data, address,
                           strobe));
  endtask

  // Poll a register until it is not zero
  task automatic audit_wait_nonzero(input logic [11:0] address, input int limit,
                                    output logic [31:0] value);
    int tries = 0;
    do begin
      read_reg(address, value);
      tries++;
      if (value == 0) repeat (PollCycles) @(posedge clk);
    end while (value == 0 && tries < limit);
  endtask

  // Registers that no refused access may change
  function automatic void audit_watch_list();
    audit_watch.delete();
    foreach (AuditGlobalAddresses[k]) audit_watch.push_back(AuditGlobalAddresses[k]);
    audit_watch.push_back(RegStatus);
    audit_watch.push_back(RegIrqStatus);
    for (int p = 0; p < NumPartitions; p++) begin
      audit_watch.push_back(RegEngineCycles + 12'(4 * p));
      for (int offset = 0; offset <= 'h24; offset += 4)
        audit_watch.push_back(part_reg(p, 12'(offset)));
      foreach (AuditShadowOffsets[k]) audit_watch.push_back(part_reg(p, AuditShadowOffsets[k]));
      for (int k = 0; k < 8; k++)
        if (k != 6) audit_watch.push_back(12'h840 + 12'(32 * p + 4 * k));
    end
    for (int offset = 'h800; offset <= 'h83C; offset += 4)
      if (offset != 'h81C && offset != 'h828 && offset != 'h82C)
        audit_watch.push_back(12'(offset));
    foreach (AuditScrubbed[k]) audit_watch.push_back(RegRamPasses + 12'(4 * AuditScrubbed[k]));
    for (int offset = 'hC00; offset <= 'hC10; offset += 4) audit_watch.push_back(12'(offset));
    for (int c = 0; c < NumChannels; c++) audit_watch.push_back(RegChannelFault + 12'(4 * c));
    for (int s = 0; s < TmrSources; s++) audit_watch.push_back(RegTmrCountBase + 12'(4 * s));
    audit_watch.push_back(RegCorrectedBase + 12'(4 * AuditTableSource));
    audit_watch.push_back(RegUncorrectableBase + 12'(4 * AuditOpenSource));
    audit_watch.push_back(RegUncorrectableBase + 12'(4 * AuditFinishSource));
  endfunction

  task automatic audit_snapshot(output logic [31:0] values[$]);
    logic [31:0] value;
    values.delete();
    foreach (audit_watch[k]) begin
      read_reg(audit_watch[k], value);
      values.push_back(value);
    end
  endtask

  task automatic audit_compare(input string what);
    logic [31:0] later[$];
    int changed = 0;
    audit_snapshot(later);
    foreach (audit_watch[k]) begin
      if (later[k] == audit_before[k]) continue;
      changed++;
      if (changed <= 8)
        $display("[%0t] %s: 0x%03h went from %h to %h", $time, test_name, audit_watch[k],
                 audit_before[k], later[k]);
    end
    check(changed == 0, $sformatf("%s changed %0d of %0d registers", what, changed,
                                  audit_watch.size()));
  endtask

  function automatic int audit_first_partition(input bit used);
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p] == used) return p;
    return -1;
  endfunction

  // Put a corrected and two uncorrectable errors where the scrubber finds them
  task automatic audit_safety_events();
    logic [31:0] value;
    logic [31:0] first;
    check(upset_depth(AuditTableRam) == TableWords && upset_depth(AuditOpenRam) == 128
          && upset_depth(AuditFinishRam) == 128, "code table and completion slot arrays found");
    write_reg(RegScrubPeriod, 32'd15);
    write_reg(RegSafeIrqStatus, 32'hF);
    write_reg(RegFirstError, 32'h0);
    write_reg(RegCorrectedBase + 12'(4 * AuditTableSource), 32'h0);
    write_reg(RegUncorrectableBase + 12'(4 * AuditOpenSource), 32'h0);
    write_reg(RegUncorrectableBase + 12'(4 * AuditFinishSource), 32'h0);
    @(negedge clk);
    check(upset_flip(AuditTableRam, AuditTableWord, 3) == 0, "flip one bit of a table word");
    check(upset_flip_pair(AuditFinishRam, AuditSlotWord, 0, 1) == 0, "flip two bits of a slot");
    write_reg(RegControl, ControlScrub);
    audit_wait_nonzero(RegUncorrectableBase + 12'(4 * AuditFinishSource), AuditEventPolls, value);
    check(value != 0, "scrubber finds the double error of the finish slot RAM");
    audit_wait_nonzero(RegCorrectedBase + 12'(4 * AuditTableSource), AuditEventPolls, value);
    check(value != 0, "scrubber finds the single error of the code table");
    audit_expect(RegFirstError, '1, 32'h8000_0000 | 32'(AuditFinishSource), "FIRST_ERROR");
    audit_expect(RegFirstError + 12'h4, '1, 32'(AuditSlotWord), "FIRST_ERROR_ADDRESS");

    // A later uncorrectable error keeps the first
    @(negedge clk);
    check(upset_flip_pair(AuditOpenRam, AuditSlotWord, 0, 1) == 0, "flip two bits of an open slot");
    audit_wait_nonzero(RegUncorrectableBase + 12'(4 * AuditOpenSource), AuditEventPolls, value);
    check(value != 0, "scrubber finds the double error of the open slot RAM");
    repeat (2 * TableWords * 16) @(posedge clk);
    write_reg(RegControl, 32'd0);
    repeat (AuditScrubSettle) @(posedge clk);
    read_reg(RegFirstError, first);
    check(first == (32'h8000_0000 | 32'(AuditFinishSource)), $sformatf(
          "FIRST_ERROR %h keeps source %0d after an error of source %0d", first,
          AuditFinishSource, AuditOpenSource));
    audit_expect(RegCorrectedBase + 12'(4 * AuditTableSource), '1, 32'd1,
                 "ECC_CORRECTED of the table, written back after one find");
    audit_expect(RegSafeIrqStatus, '1, 32'h6, "SAFE_IRQ_STATUS after the scrub finds");
  endtask

  // Unmapped addresses, partial strobes, PPROT, back-to-back transfers and reserved bits
  task automatic run_audit_apb(input string directory);
    string path = {directory, "/refreshfull.txt"};
    logic [31:0] value;
    logic [31:0] irq_status;
    logic error;
    int used;
    int spare;
    int writes_before;
    int errors_before;
    logic [2:0] protections[4] = '{3'b001, 3'b010, 3'b100, 3'b111};
    bit ok;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end

    // Fill the refresh queue and let it drop requests
    run_test(path, "refreshfull", "");
    used = audit_first_partition(1'b1);
    spare = audit_first_partition(1'b0);
    check(used >= 0 && spare >= 0, "one partition in use and one left spare");
    if (used < 0 || spare < 0) return;
    audit_safety_events();
    audit_watch_list();
    audit_snapshot(audit_before);
    read_reg(RegIrqStatus, irq_status);
    check(irq_status[used] && irq_status[IrqApplyFinished], $sformatf(
          "IRQ_STATUS %h holds the record and apply bits", irq_status));
    $display("[%0t] %s: %0d registers watched", $time, test_name, audit_watch.size());

    // Access every unmapped address
    foreach (AuditUnmapped[k]) begin
      audit_transfer(1'b0, AuditUnmapped[k], '0, 4'h0, value, error);
      check(error, $sformatf("read of unmapped 0x%03h gets PSLVERR", AuditUnmapped[k]));
      audit_transfer(1'b1, AuditUnmapped[k], '1, 4'hF, value, error);
      check(error, $sformatf("write of unmapped 0x%03h gets PSLVERR", AuditUnmapped[k]));
    end
    audit_compare("unmapped writes");

    // Write with partial strobes in every window
    writes_before = table_writes_seen;
    audit_refused_write(RegControl, 32'h3, 4'h1);
    audit_refused_write(RegIrqStatus, '1, 4'h7);
    audit_refused_write(RegIrqStatus, '1, 4'h0);
    audit_refused_write(RegIrqEnable, AuditIrqMask, 4'h1);
    audit_refused_write(RegTableIndex, 32'd5, 4'h1);
    audit_refused_write(RegTableData, 32'h1234_5678, 4'hE);
    audit_refused_write(RegTableControl, 32'h2, 4'h1);
    audit_refused_write(part_reg(used, RegPartControl), 32'h0, 4'h1);
    audit_refused_write(part_reg(used, RegCplConsumer), 32'h0, 4'h3);
    audit_refused_write(part_reg(spare, RegPartControl), 32'h2, 4'h1);
    audit_refused_write(part_reg(spare, RegRingProducer), 32'h1234, 4'h3);
    audit_refused_write(part_reg(spare, RegRegion), 32'h7F7F, 4'h1);
    audit_refused_write(part_reg(spare, 12'h44), 32'h0, 4'h7);
    audit_refused_write(part_reg(spare, 12'h60), 32'h1000, 4'h3);
    audit_refused_write(RegScrubIrqStatus, 32'h7, 4'h1);
    audit_refused_write(RegScrubIrqEnable, 32'h7, 4'h1);
    audit_refused_write(RegScrubPeriod, 32'h0, 4'h3);
    audit_refused_write(RegScrubLimit, 32'h100, 4'h1);
    audit_refused_write(RegRefreshPop, 32'h0, 4'h1);
    audit_refused_write(RegRefreshDropped, 32'h0, 4'h1);
    audit_refused_write(RegRamLate, '1, 4'h1);
    audit_refused_write(RegPatrolCounters, 32'h0, 4'h1);
    audit_refused_write(RegSafeIrqStatus, 32'hF, 4'h1);
    audit_refused_write(RegSafeIrqEnable, 32'hF, 4'h1);
    audit_refused_write(RegFirstError, 32'h0, 4'h1);
    audit_refused_write(RegChannelFault, 32'h0, 4'h1);
    audit_refused_write(RegTmrCountBase, 32'h0, 4'h1);
    audit_refused_write(RegCorrectedBase + 12'(4 * AuditTableSource), 32'h0, 4'h1);
    audit_refused_write(RegUncorrectableBase + 12'(4 * AuditFinishSource), 32'h0, 4'hE);
    check(table_writes_seen == writes_before, $sformatf(
          "%0d table words reached the engines from refused writes",
          table_writes_seen - writes_before));
    audit_compare("partial-strobe writes");
    check(irq == 1'b0, "irq_o low with every enable bit clear");

    // Ignore PPROT
    foreach (protections[k]) begin
      u_apb.protection = protections[k];
      audit_transfer(1'b1, RegScrubPeriod, 32'(16 + k), 4'hF, value, error);
      check(!error, $sformatf("write with PPROT %b", protections[k]));
      audit_expect(RegScrubPeriod, '1, 32'(16 + k), $sformatf("SCRUB_PERIOD with PPROT %b",
                                                               protections[k]));
      audit_expect(RegId, '1, BlockId, $sformatf("ID with PPROT %b", protections[k]));
      audit_expect(RegSources, '1, AuditSources, $sformatf("SOURCES with PPROT %b",
                                                           protections[k]));
      audit_expect(part_reg(used, RegPartStatus), 32'h1, 32'h1, $sformatf(
                   "PART_STATUS.enabled with PPROT %b", protections[k]));
    end
    u_apb.protection = 3'b000;

    // Run transfers back to back across the windows
    audit_back_to_back(spare);

    // Drop a table word written while the table is loaded and no engine holds a codeword
    writes_before = table_writes_seen;
    audit_expect(RegStatus, 32'h16, 32'h12, "STATUS with the table loaded and the engines idle");
    write_reg(RegTableData, 32'h1234_5678);
    repeat (AuditScrubSettle) @(posedge clk);
    check(table_writes_seen == writes_before, "TABLE_DATA ignored while the table is loaded");
    audit_expect(RegStatus, 32'h6, 32'h2, "STATUS.table_loaded after the ignored word");

    // Write ones to every read-write field and read back only the fields
    foreach (AuditGlobalAddresses[k]) begin
      write_reg(AuditGlobalAddresses[k], '1);
      audit_expect_known(AuditGlobalAddresses[k], '1, AuditGlobalMasks[k], "",
                         "reserved bits read zero");
      write_reg(AuditGlobalAddresses[k], '0);
    end
    foreach (AuditShadowOffsets[k]) begin
      write_reg(part_reg(spare, AuditShadowOffsets[k]), '1);
      audit_expect(part_reg(spare, AuditShadowOffsets[k]), '1, AuditShadowMasks[k],
                   $sformatf("reserved bits of partition %0d read zero", spare));
      write_reg(part_reg(spare, AuditShadowOffsets[k]), '0);
    end
    write_reg(RegScrubPeriod, 32'd15);

    // Refuse an apply of zero settings, then an enable that no accepted apply allows
    write_reg(RegIrqStatus, 32'(1 << IrqApplyFinished));
    read_reg(RegIrqStatus, value);
    check(value == (irq_status & ~(32'(1) << IrqApplyFinished)), $sformatf(
          "IRQ_STATUS %h after clearing the apply bit of %h", value, irq_status));
    write_reg(part_reg(spare, RegPartControl), 32'h2);
    poll(part_reg(spare, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, 500, ok);
    audit_expect(part_reg(spare, RegPartStatus), 32'h1F, 32'(1 << PartApplyRefused),
                 "apply of zero engine mask, weight and limit refused");
    audit_expect(RegIrqStatus, 32'(1 << IrqApplyFinished), 32'(1 << IrqApplyFinished),
                 "IRQ_STATUS apply bit set by the refusal");
    write_reg(part_reg(spare, RegPartControl), 32'h1);
    audit_expect(part_reg(spare, RegPartStatus), 32'h1F, 32'(1 << PartApplyRefused),
                 "enable without an accepted apply ignored");
    audit_expect(part_reg(spare, RegPartControl), 32'h1, 32'h0, "PART_CONTROL.enable stays clear");

    // Raise irq_o from the uncorrectable bit, then clear the safety registers
    write_reg(RegSafeIrqEnable, 32'(SafeUncorrectable));
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b1, "irq_o high for SAFE_IRQ_STATUS[2] with its enable");
    write_reg(RegSafeIrqEnable, 32'(SafeTmr));
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b0, "irq_o low with only the clear TMR bit enabled");
    write_reg(RegSafeIrqEnable, 32'd0);
    write_reg(RegSafeIrqStatus, 32'(SafeCorrected));
    audit_expect(RegSafeIrqStatus, '1, 32'(SafeUncorrectable), "SAFE_IRQ_STATUS clears one bit");
    write_reg(RegSafeIrqStatus, 32'(SafeUncorrectable));
    audit_expect(RegSafeIrqStatus, '1, 32'd0, "SAFE_IRQ_STATUS cleared");
    write_reg(RegFirstError, 32'h0);
    audit_expect(RegFirstError, 32'h8000_0000, 32'h0, "FIRST_ERROR cleared by a write");
    write_reg(RegCorrectedBase + 12'(4 * AuditTableSource), 32'h1234);
    audit_expect(RegCorrectedBase + 12'(4 * AuditTableSource), '1, 32'h0,
                 "ECC_CORRECTED cleared by a write");
    write_reg(RegUncorrectableBase + 12'(4 * AuditFinishSource), 32'h0);
    audit_expect(RegUncorrectableBase + 12'(4 * AuditFinishSource), '1, 32'h0,
                 "ECC_UNCORRECTABLE cleared by a write");

    // Drain the refresh queue that the refused pops left full
    errors_before = u_apb.errors;
    check_full_refresh();
    check(u_apb.errors == errors_before, "no PSLVERR in the drain");
    check(u_apb.timeouts == 0, $sformatf("%0d APB time-outs", u_apb.timeouts));
  endtask

  // Alternate the windows with no idle cycle between transfers
  int audit_idle_cycles = 0;
  bit audit_chain = 1'b0;

  always @(posedge clk) if (audit_chain && !apb_psel) audit_idle_cycles++;

  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    bit error;
  } audit_step_t;

  task automatic audit_back_to_back(input int spare);
    audit_step_t steps[$];
    logic [31:0] value;
    logic error;
    steps.push_back('{1'b1, RegScrubPeriod, 32'h1234, 4'hF, 1'b0});
    steps.push_back('{1'b0, RegId, BlockId, 4'h0, 1'b0});
    steps.push_back('{1'b1, part_reg(spare, RegRegion), 32'h1234, 4'hF, 1'b0});
    steps.push_back('{1'b0, RegRamSources, 32'd103, 4'h0, 1'b0});
    steps.push_back('{1'b0, 12'hFFC, 32'h0, 4'h0, 1'b1});
    steps.push_back('{1'b0, RegScrubPeriod, 32'h1234, 4'h0, 1'b0});
    steps.push_back('{1'b1, RegScrubLimit, 32'h5678, 4'h3, 1'b1});
    steps.push_back('{1'b0, RegSources, AuditSources, 4'h0, 1'b0});
    steps.push_back('{1'b0, RegScrubLimit, 32'h0, 4'h0, 1'b0});
    steps.push_back('{1'b0, part_reg(spare, RegRegion), 32'h1234, 4'h0, 1'b0});
    steps.push_back('{1'b1, 12'h024, 32'hFFFF_FFFF, 4'hF, 1'b1});
    steps.push_back('{1'b0, RegFirstError, 32'h8000_0000 | 32'(AuditFinishSource), 4'h0, 1'b0});
    steps.push_back('{1'b1, part_reg(spare, RegRegion), 32'h0, 4'hF, 1'b0});
    steps.push_back('{1'b0, RegStatus, 32'(1 << StatusTableLoaded), 4'h0, 1'b0});
    steps.push_back('{1'b1, RegScrubPeriod, 32'd15, 4'hF, 1'b0});
    steps.push_back('{1'b0, part_reg(spare, RegRegion), 32'h0, 4'h0, 1'b0});
    write_reg(RegScrubLimit, 32'h0);
    // Keep PSEL high from one transfer to the next. Releasing it and raising it again in the
    // same time step does not work, because Verilator commits the two writes in source order.
    audit_idle_cycles = 0;
    u_apb.hold_select = 1'b1;
    foreach (steps[k]) begin
      if (k == steps.size() - 1) u_apb.hold_select = 1'b0;
      u_apb.transfer(steps[k].write, steps[k].address, steps[k].data, steps[k].strobe, k != 0,
                     value, error);
      if (k == 0) audit_chain = 1'b1;
      if (k == steps.size() - 1) audit_chain = 1'b0;
      if (steps[k].address == RegStatus)
        value &= 32'(1 << StatusTableLoaded);
      check(error == steps[k].error && (steps[k].write || steps[k].error
            || value == steps[k].data), $sformatf(
            "back-to-back transfer %0d to 0x%03h: PSLVERR %0d, read %h, expected %0d and %h", k,
            steps[k].address, error, value, steps[k].error, steps[k].data));
    end
    check(audit_idle_cycles == 0, $sformatf("%0d idle cycles between the chained transfers",
                                            audit_idle_cycles));
  endtask

  // Reset in mid-traffic with a read started in reset, then every reset value and a full run
  task automatic run_audit_reset(input string directory);
    string path = {directory, "/random2.txt"};
    logic [31:0] value;
    logic [31:0] read_value;
    logic read_error;
    longint released = 0;
    longint answered = 0;
    int records = 0;
    int first;
    int second;
    bit reached = 1'b0;
    bit ok;
    bit finished;
    longint start;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(50, 25);
    reset_all();
    prepare_memory();
    bring_up(ok);
    if (!ok) return;
    audit_reset_watch = 1'b1;
    audit_tag_faults = 0;
    audit_tag_requests = 0;
    audit_quiet_faults = 0;

    // Leave every enable and some settings away from their reset values
    write_reg(RegIrqEnable, AuditIrqMask);
    write_reg(RegScrubIrqEnable, 32'h7);
    write_reg(RegSafeIrqEnable, 32'hF);
    write_reg(RegControl, ControlScrub);
    write_reg(part_reg(0, 12'h44), 32'h1234_5678);
    write_reg(part_reg(0, 12'h58), 32'h0005_0001);
    write_reg(part_reg(0, 12'h5C), 32'h8000_0101);
    write_reg(part_reg(0, 12'h60), 32'h0000_1000);
    write_reg(part_reg(0, 12'h68), 32'h0003_0002);

    // Run until records are written and a refresh request waits
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    start = cycle;
    while (!reached && cycle - start < AuditTrafficBudget) begin
      repeat (500) @(posedge clk);
      records = 0;
      foreach (record_writes[p]) records += record_writes[p];
      read_reg(RegRefreshCount, value);
      reached = records >= 4 && value[4:0] != 0;
    end
    check(reached, $sformatf("%0d records and %0d refresh requests before the reset", records,
                             value[4:0]));

    // Reset while a sector write or a channel transfer is open
    reached = 1'b0;
    start = cycle;
    while (!reached && cycle - start < AuditTrafficBudget) begin
      @(negedge clk);
      reached = u_memory.writes_open() > 0 || (|chan_data_valid);
      foreach (channel_outstanding[c]) if (channel_outstanding[c] > 0) reached = 1'b1;
    end
    check(reached, "an AXI write or a channel transfer open before the reset");

    // Ignore an unload while the block is busy
    read_reg(RegStatus, value);
    check(!value[StatusIdle] && value[StatusTableLoaded], $sformatf(
          "STATUS %h busy with the table loaded", value));
    write_reg(RegTableControl, 32'h2);
    audit_expect(RegStatus, 32'(1 << StatusTableLoaded), 32'(1 << StatusTableLoaded),
                 "unload ignored while STATUS.idle is clear");
    check(irq == 1'b1, "irq_o high before the reset");
    $display("[%0t] %s: reset with %0d records written, %0d AXI writes open, channel data %b",
             $time, test_name, records, u_memory.writes_open(), chan_data_valid);

    // Start a read while rst_ni is low and release reset under it
    rst_n <= 1'b0;
    keep_models <= 1'b0;
    repeat (2) @(posedge clk);
    fork
      begin
        repeat (ResetCycles) @(posedge clk);
        rst_n <= 1'b1;
        in_sweep = 1'b1;
        released = cycle;
      end
      begin
        audit_transfer(1'b0, RegIrqEnable, '0, 4'h0, read_value, read_error);
        answered = cycle;
      end
    join
    check(answered >= released + 2 && answered <= released + AuditReleaseLimit, $sformatf(
          "read started in reset answered %0d cycles after the release", answered - released));
    check(!read_error && read_value == 0, $sformatf(
          "read started in reset returns IRQ_ENABLE %h%s", read_value,
          audit_error_text(read_error)));
    prepare_memory();

    // Every stated reset value
    audit_expect(RegId, '1, BlockId, "ID after reset");
    audit_expect(RegControl, '1, 32'h0, "CONTROL after reset");
    audit_expect(RegStatus, 32'h6, 32'h0, "STATUS table bits after reset");
    audit_expect(RegIrqStatus, '1, 32'h0, "IRQ_STATUS after reset");
    audit_expect(RegIrqEnable, '1, 32'h0, "IRQ_ENABLE after reset");
    audit_expect(RegScrubIrqStatus, '1, 32'h0, "SCRUB_IRQ_STATUS after reset");
    audit_expect(RegScrubIrqEnable, '1, 32'h0, "SCRUB_IRQ_ENABLE after reset");
    audit_expect(RegSafeIrqStatus, '1, 32'h0, "SAFE_IRQ_STATUS after reset");
    audit_expect(RegSafeIrqEnable, '1, 32'h0, "SAFE_IRQ_ENABLE after reset");
    audit_expect(RegRefreshCount, '1, 32'h0, "REFRESH_COUNT after reset");
    audit_expect(RegRefreshHead0, 32'h8000_0000, 32'h0, "REFRESH_HEAD0 after reset");
    for (int p = 0; p < NumPartitions; p++) begin
      string what = $sformatf("partition %0d after reset", p);
      audit_expect(part_reg(p, RegRingProducer), '1, 32'h0, {"RING_PRODUCER of ", what});
      audit_expect(part_reg(p, RegRingConsumer), '1, 32'h0, {"RING_CONSUMER of ", what});
      audit_expect(part_reg(p, RegCplConsumer), '1, 32'h0, {"CPL_CONSUMER of ", what});
      audit_expect(part_reg(p, RegCplProducer), '1, 32'h0, {"CPL_PRODUCER of ", what});
      audit_expect(part_reg(p, RegPartControl), 32'h1, 32'h0, {"PART_CONTROL of ", what});
      audit_expect(part_reg(p, RegPartStatus), 32'h1F, 32'h0, {"PART_STATUS of ", what});
      foreach (AuditShadowOffsets[k])
        audit_expect(part_reg(p, AuditShadowOffsets[k]), '1, AuditShadowResets[k], $sformatf(
                     "shadow 0x%02h of %s", AuditShadowOffsets[k], what));
    end
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b0, "irq_o low after reset");
    wait_init(ok);
    if (!ok) return;

    // Enable before the table is loaded, then without an apply since reset
    first = audit_first_partition(1'b1);
    second = -1;
    for (int p = first + 1; p < NumPartitions && second < 0; p++) if (partition_used[p]) second = p;
    for (int w = 0; w < NumPartitionWords; w++)
      write_reg(part_reg(first, PartitionOffsets[w]), partition_words[first][w]);
    write_reg(part_reg(first, RegPartControl), 32'h2);
    poll(part_reg(first, RegPartStatus), 32'(1 << PartApplyPending), 32'h0, 500, ok);
    audit_expect(part_reg(first, RegPartStatus), 32'h1F, 32'h0, "apply accepted after reset");
    write_reg(part_reg(first, RegPartControl), 32'h1);
    audit_expect(part_reg(first, RegPartStatus), 32'h1F, 32'(1 << PartApplyRefused),
                 "enable ignored while no table is loaded");
    load_table(ok);
    if (!ok) return;
    if (second >= 0) begin
      write_reg(part_reg(second, RegPartControl), 32'h1);
      audit_expect(part_reg(second, RegPartStatus), 32'h1F, 32'(1 << PartApplyRefused),
                   "enable ignored without an apply since reset");
    end

    // Run every descriptor again from the ring start
    setup_partitions(ok);
    if (!ok) return;
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    finish_checks(finished);
    check_host_refresh();

    // Unload once idle, and enable only with the table loaded again
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), AuditResetPolls, ok);
    check(ok, "STATUS.idle after the run");
    write_reg(RegTableControl, 32'h2);
    audit_expect(RegStatus, 32'(1 << StatusTableLoaded), 32'h0, "unload accepted while idle");
    write_reg(part_reg(first, RegPartControl), 32'h0);
    write_reg(part_reg(first, RegPartControl), 32'h1);
    audit_expect(part_reg(first, RegPartStatus), 32'h1F, 32'(1 << PartApplyRefused),
                 "enable ignored after the unload");
    load_table(ok);
    write_reg(part_reg(first, RegPartControl), 32'h1);
    audit_expect(part_reg(first, RegPartStatus), 32'(1 << PartEnabled), 32'(1 << PartEnabled),
                 "enable accepted after the reload");
    audit_reset_watch = 1'b0;
    check(audit_quiet_faults == 0, $sformatf(
          "%0d cycles with a valid output or irq_o before the second edge after reset",
          audit_quiet_faults));
    check(audit_tag_faults == 0 && audit_tag_requests > 0, $sformatf(
          "%0d of %0d channel requests out of tag order since reset", audit_tag_faults,
          audit_tag_requests));
    write_reg(RegControl, 32'd0);
  endtask

  // Scrub pace, the scrub enable, the pass limit and the late flags
  task automatic audit_read_passes(output logic [15:0] passes[AuditRamInstances],
                                   output longint stamps[AuditRamInstances]);
    logic [31:0] value;
    for (int r = 0; r < AuditRamInstances; r++) begin
      read_reg(RegRamPasses + 12'(4 * r), value);
      passes[r] = value[15:0];
      stamps[r] = cycle;
    end
  endtask

  task automatic audit_scrub_pace(input int period, input bit scrubbing);
    logic [15:0] earlier[AuditRamInstances];
    logic [15:0] later[AuditRamInstances];
    longint start[AuditRamInstances];
    longint stop[AuditRamInstances];
    bit listed[AuditRamInstances];
    int words[AuditRamInstances];
    int span = 10 * TableWords * (period + 1);
    string state = "off";
    if (scrubbing) state = "on";
    foreach (listed[r]) listed[r] = 1'b0;
    foreach (AuditScrubbed[k]) begin
      listed[AuditScrubbed[k]] = 1'b1;
      words[AuditScrubbed[k]] = AuditScrubbedWords[k];
    end
    write_reg(RegScrubPeriod, 32'(period));
    write_reg(RegControl, scrubbing ? ControlScrub : 32'd0);
    repeat (2 * TableWords * (period + 1) + AuditScrubSettle) @(posedge clk);
    audit_read_passes(earlier, start);
    if (span < AuditLateCycles) span = AuditLateCycles;
    repeat (span) @(posedge clk);
    audit_read_passes(later, stop);
    for (int r = 0; r < AuditRamInstances; r++) begin
      logic [15:0] difference = later[r] - earlier[r];
      int delta = int'(difference);
      if (scrubbing && listed[r]) begin
        real pass_cycles = real'(words[r] * (period + 1));
        real expected = real'(stop[r] - start[r]) / pass_cycles;
        real slack = 1.0 + 8.0 / pass_cycles;
        check(real'(delta) >= expected - slack && real'(delta) <= expected + slack, $sformatf(
              "SCRUB_PERIOD %0d: RAM instance %0d of %0d words passed %0d times in %0d cycles, expected %.2f",
              period, r, words[r], delta, stop[r] - start[r], expected));
        $display("[%0t] %s: SCRUB_PERIOD %0d, instance %0d: %0d passes in %0d cycles, %.1f due",
                 $time, test_name, period, r, delta, stop[r] - start[r], expected);
      end else begin
        check(delta == 0, $sformatf("RAM instance %0d passed %0d times with scrub %s", r, delta,
                                    state));
      end
    end
    $display("[%0t] %s: scrub %s at SCRUB_PERIOD %0d judged over %0d cycles", $time, test_name,
             state, period, span);
  endtask

  task automatic audit_expect_late(input logic [31:0] expected[4], input string what);
    for (int k = 0; k < 4; k++)
      audit_expect(RegRamLate + 12'(4 * k), '1, expected[k], $sformatf("RAM_LATE%0d %s", k, what));
  endtask

  task automatic run_audit_scrub(input string directory);
    string path = {directory, "/smoke.txt"};
    logic [31:0] none[4] = '{32'h0, 32'h0, 32'h0, 32'h0};
    logic [31:0] tables[4] = '{32'h0, 32'h2000_8000, 32'h0200_0800, 32'h0};
    bit ok;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    traffic(100, 0);
    reset_all();
    prepare_memory();
    bring_up(ok);
    if (!ok) return;
    audit_expect(RegRamSources, '1, 32'(AuditRamInstances), "RAM_SOURCES");
    write_reg(RegScrubLimit, 32'd0);
    for (int k = 0; k < 4; k++) write_reg(RegRamLate + 12'(4 * k), '1);
    write_reg(RegScrubIrqStatus, 32'h7);

    // Pace of the scrub steps at three periods, and no pass with the scrub off
    audit_scrub_pace(15, 1'b1);
    audit_scrub_pace(3, 1'b1);
    audit_scrub_pace(1, 1'b1);
    audit_scrub_pace(0, 1'b1);
    audit_scrub_pace(15, 1'b0);
    audit_expect_late(none, "with SCRUB_LIMIT 0");

    // A limit above every pass time flags nothing
    write_reg(RegControl, ControlScrub);
    repeat (2 * TableWords * 16) @(posedge clk);
    write_reg(RegScrubLimit, 32'd6000);
    repeat (4 * 6000) @(posedge clk);
    audit_expect_late(none, "with every pass inside SCRUB_LIMIT 6000");
    audit_expect(RegScrubIrqStatus, '1, 32'h0, "SCRUB_IRQ_STATUS with no late RAM");

    // A limit between the 128-word and the table passes flags the four tables
    write_reg(RegScrubLimit, 32'd3000);
    repeat (AuditLateCycles) @(posedge clk);
    audit_expect_late(tables, "with the code tables past SCRUB_LIMIT 3000");
    audit_expect(RegScrubIrqStatus, '1, 32'h4, "SCRUB_IRQ_STATUS with late RAMs");
    check(irq == 1'b0, "irq_o low with SCRUB_IRQ_ENABLE clear");
    write_reg(RegScrubIrqEnable, 32'h4);
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b1, "irq_o high for SCRUB_IRQ_STATUS[2] with its enable");
    write_reg(RegScrubIrqEnable, 32'h3);
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b0, "irq_o low with only the other scrub bits enabled");
    write_reg(RegScrubIrqEnable, 32'h0);

    // Clear the flags bit by bit with the check off, and see none come back
    write_reg(RegScrubLimit, 32'd0);
    repeat (2 * 3000) @(posedge clk);
    write_reg(RegRamLate + 12'h4, 32'h0000_8000);
    audit_expect(RegRamLate + 12'h4, '1, 32'h2000_0000, "RAM_LATE1 after clearing one bit");
    write_reg(RegRamLate + 12'h4, '1);
    write_reg(RegRamLate + 12'h8, '1);
    write_reg(RegScrubIrqStatus, 32'h4);
    repeat (AuditLateCycles) @(posedge clk);
    audit_expect_late(none, "after clearing with SCRUB_LIMIT 0");
    audit_expect(RegScrubIrqStatus, '1, 32'h0, "SCRUB_IRQ_STATUS after clearing");
    write_reg(RegControl, 32'd0);
    check(u_apb.timeouts == 0, "no APB time-out");
  endtask

  task automatic run_audit(input string name, input string directory);
    case (name)
      "auditapb": run_audit_apb(directory);
      "auditreset": run_audit_reset(directory);
      "auditscrub": run_audit_scrub(directory);
      default: check(1'b0, $sformatf("no audit case %s", name));
    endcase
  endtask
