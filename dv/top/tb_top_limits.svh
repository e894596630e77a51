// Decode, ladder and refresh queue limits

  localparam int RefreshQueueEntries = 16;

  // Channel reads of every descriptor in the order the ports took them, and the model's
  string limit_reads[int];
  string model_reads[int];
  bit limits_watch = 1'b0;

  function automatic string read_text(input int kind, input int offset);
    return $sformatf(" %s%0d", kind != 0 ? "s" : "h", offset);
  endfunction

  always @(posedge clk) begin
    if (rst_n && limits_watch) begin
      for (int c = 0; c < NumChannels; c++) begin
        automatic logic [31:0] word = address_word(c, chan_req[c].address);
        if (chan_req_valid[c] && chan_req_ready[c] && address_descriptor.exists(word)) begin
          automatic int i = address_descriptor[word];
          limit_reads[i] = {limit_reads.exists(i) ? limit_reads[i] : "",
                            read_text(int'(chan_req[c].kind), int'(chan_req[c].offset))};
        end
      end
    end
  end

  // Read the model's channel reads from the lines after the end of the vectors
  function automatic bit load_model_reads(input string path);
    int fd;
    string keyword;
    bit after_end = 1'b0;
    bit ok = 1'b1;
    int number;
    int count;
    int kind;
    int offset;
    model_reads.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fscanf(fd, "%s", keyword) == 1) begin
      if (keyword == "end") begin
        after_end = 1'b1;
        continue;
      end
      if (!after_end || keyword != "reads") continue;
      if ($fscanf(fd, "%d %d", number, count) != 2) ok = 1'b0;
      model_reads[number] = "";
      for (int k = 0; k < count; k++) begin
        if ($fscanf(fd, "%d %d", kind, offset) != 2) ok = 1'b0;
        model_reads[number] = {model_reads[number], read_text(kind, offset)};
      end
    end
    $fclose(fd);
    return ok && model_reads.size() == descriptors.size();
  endfunction

  // Compare every descriptor's reads, step by step, with the model's ladder
  task automatic check_limit_reads();
    foreach (descriptors[i]) begin
      string seen = limit_reads.exists(i) ? limit_reads[i] : " none";
      string expected = model_reads.exists(i) ? model_reads[i] : " none";
      check(seen == expected, $sformatf(
            "descriptor %0d (partition %0d, step %0d) reads%s, model%s", i,
            descriptors[i].partition, descriptors[i].step, seen, expected));
    end
  endtask

  task automatic check_limit_engine_cycles();
    logic [31:0] value;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      read_reg(RegEngineCycles + 12'(4 * p), value);
      check(engine_given[p] && value == engine_expected[p][31:0], $sformatf(
            "partition %0d ENGINE_CYCLES %0d, model %0d", p, value, engine_expected[p]));
    end
  endtask

  // Record and apply bits of IRQ_STATUS, irq_o from one enabled bit, and no safety event
  task automatic check_limit_interrupts();
    logic [31:0] value;
    logic [NumPartitions-1:0] written = '0;
    int last = 0;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p] || order[p].size() == 0) continue;
      written[p] = 1'b1;
      last = p;
    end
    read_reg(RegIrqStatus, value);
    check(value[NumPartitions-1:0] == written && value[IrqPartitionError+:NumPartitions] == '0
          && !value[IrqTableFault] && value[IrqApplyFinished], $sformatf(
          "IRQ_STATUS %h, records written by partitions %b", value, written));
    check(irq == 1'b0, "irq_o low with every enable bit clear");

    // Raise irq_o from the record bit of one partition, then clear it
    write_reg(RegIrqEnable, 32'(1 << IrqTableFault));
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b0, "irq_o low with only the table fault enabled");
    write_reg(RegIrqEnable, 32'(1 << last));
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b1, $sformatf("irq_o high for the record bit of partition %0d", last));
    write_reg(RegIrqStatus, 32'(1 << last));
    repeat (IrqSettleCycles) @(posedge clk);
    read_reg(RegIrqStatus, value);
    check(!value[last] && irq == 1'b0, $sformatf(
          "IRQ_STATUS %h and irq_o %0d after the record bit of partition %0d is cleared", value,
          irq, last));
    write_reg(RegIrqEnable, 32'd0);

    read_reg(RegSafeIrqStatus, value);
    check(value == '0, $sformatf("SAFE_IRQ_STATUS %h in a run without upsets or faults", value));
  endtask

  // Drain a refresh queue that more blocks asked for than it holds
  task automatic check_full_refresh();
    logic [31:0] value;
    logic [31:0] head;
    logic [31:0] block;
    refresh_t expected[$] = host_refresh;
    int dropped = host_refresh.size() - RefreshQueueEntries;
    check(dropped > 0, $sformatf("%0d blocks to refresh overfill the queue", host_refresh.size()));
    read_reg(RegScrubIrqStatus, value);
    check(value[ScrubIrqQueued] && value[ScrubIrqDropped], $sformatf(
          "SCRUB_IRQ_STATUS %h after requests were dropped", value));
    read_reg(RegRefreshCount, value);
    check(int'(value[4:0]) == RefreshQueueEntries, $sformatf(
          "REFRESH_COUNT %0d, expected a full queue of %0d", value[4:0], RefreshQueueEntries));
    read_reg(RegRefreshDropped, value);
    check(int'(value[15:0]) == dropped, $sformatf("REFRESH_DROPPED %0d, expected %0d",
                                                   value[15:0], dropped));

    // Pop every entry, each a block of the model's with its reasons, none twice
    for (int n = 0; n < RefreshQueueEntries; n++) begin
      int found = -1;
      read_reg(RegRefreshHead0, head);
      read_reg(RegRefreshHead1, block);
      foreach (expected[k])
        if (found < 0 && head[2:0] == 3'(expected[k].partition)
            && head[6:4] == 3'(expected[k].channel) && head[10:8] == 3'(expected[k].die)
            && block[11:0] == 12'(expected[k].block))
          found = k;
      check(head[31] && found >= 0, $sformatf(
            "refresh entry %0d, %h block %0d, is a block of the model's not yet popped", n, head,
            block[11:0]));
      if (found >= 0) begin
        check(int'(head[18:16]) == expected[found].reasons, $sformatf(
              "refresh entry %0d of block %0d reasons %b, model %b", n, block[11:0],
              head[18:16], 3'(expected[found].reasons)));
        expected.delete(found);
      end
      write_reg(RegRefreshPop, 32'd0);
    end
    read_reg(RegRefreshCount, value);
    read_reg(RegRefreshHead0, head);
    check(value[4:0] == '0 && !head[31], $sformatf(
          "REFRESH_COUNT %0d and REFRESH_HEAD0 %h after every pop", value[4:0], head));

    // Raise irq_o from the dropped bit alone, then clear both bits
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b0, "irq_o low with SCRUB_IRQ_ENABLE clear");
    write_reg(RegScrubIrqEnable, 32'(1 << ScrubIrqDropped));
    repeat (IrqSettleCycles) @(posedge clk);
    check(irq == 1'b1, "irq_o high for SCRUB_IRQ_STATUS[1] with its enable");
    write_reg(RegScrubIrqStatus, 32'(1 << ScrubIrqDropped));
    repeat (IrqSettleCycles) @(posedge clk);
    read_reg(RegScrubIrqStatus, value);
    check(!value[ScrubIrqDropped] && value[ScrubIrqQueued] && irq == 1'b0, $sformatf(
          "SCRUB_IRQ_STATUS %h and irq_o %0d after the dropped bit is cleared", value, irq));
    write_reg(RegScrubIrqEnable, 32'd0);
    write_reg(RegScrubIrqStatus, 32'(1 << ScrubIrqQueued));
  endtask

  function automatic bit is_limit_test(input string name);
    return name == "bchlimit" || name == "ldpclimit" || name == "ladderlimit"
        || name == "refreshfull";
  endfunction

  // One run of the limit vectors, then the ladder, counters and interrupts
  task automatic run_limits(input string path);
    bit ok;
    if (!load(path)) begin
      check(1'b0, $sformatf("vector file %s", path));
      return;
    end
    ok = load_model_reads(path);
    check(ok, $sformatf("model reads of every descriptor in %s", path));
    if (!ok) return;
    map_addresses();
    limit_reads.delete();
    limits_watch = 1'b1;
    run_test(path, test_name, "");
    limits_watch = 1'b0;
    check_limit_reads();
    check_limit_engine_cycles();
    if (test_name == "refreshfull") check_full_refresh();
    else check_host_refresh();
    check_limit_interrupts();
  endtask
