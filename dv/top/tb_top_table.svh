// Code table writes while engines decode

  localparam string EngineTable = "tb_pgh_top.u_top.g_engine[0].u_ldpc.u_issue.u_table.u_array.words_q";
  localparam int StatusEnginesIdle = 4;
  localparam int TableStallCycles = 20_000;
  localparam int TableFaultPolls = 500;
  localparam int TableDrainPolls = 5_000;
  localparam int TableFaultRecords = 2;

  int table_writes_seen = 0;

  // Count table words that reach the engines
  always @(posedge clk) if (u_top.table_write) table_writes_seen++;

  // Write one table register and expect PSLVERR or not
  task automatic table_write(input logic [11:0] address, input logic [31:0] data,
                             input bit refused, input string what);
    write_reg(address, data);
    check(u_apb.last_error == refused, $sformatf(
          "%s: PSLVERR %0d, expected %0d", what, u_apb.last_error, refused));
  endtask

  // Refuse table writes while an engine holds a codeword, then reload after a table fault
  task automatic run_table_reload(output bit finished);
    logic [31:0] words[TableWords];
    logic [31:0] value;
    int writes_before;
    int errors_before;
    int depth;
    bit ok;
    $readmemh("dv/tests/cases/pgh_code_table.hex", words);

    // Hold the sector writes, so that the engines keep their codewords
    u_memory.aw_percent = 0;
    for (int p = 0; p < NumPartitions; p++) if (partition_used[p]) post(p);
    repeat (TableStallCycles) @(posedge clk);
    read_reg(RegStatus, value);
    check(value[StatusTableLoaded] && !value[StatusEnginesIdle], $sformatf(
          "STATUS %h: an engine holds a codeword while the writes are held", value));

    // Write the table while it is loaded
    writes_before = table_writes_seen;
    table_write(RegTableIndex, 32'd0, 1'b0, "TABLE_INDEX while decoding");
    table_write(RegTableData, words[0], 1'b1, "TABLE_DATA while decoding");
    table_write(RegTableControl, 32'd1, 1'b1, "commit while decoding");
    read_reg(RegStatus, value);
    check(value[StatusTableLoaded] && !value[StatusTableFault], $sformatf(
          "STATUS %h after refused table writes", value));

    // Put double errors into every word of engine 0's table and let the scrubber find them
    depth = upset_depth(EngineTable);
    check(depth == TableWords, $sformatf("%s holds %0d words", EngineTable, depth));
    @(negedge clk);
    for (int word = 0; word < depth; word++) begin
      check(upset_flip_pair(EngineTable, word, 0, 1) == 0, $sformatf("flip table word %0d", word));
    end
    write_reg(RegControl, ControlScrub);
    poll(RegStatus, 32'(1 << StatusTableFault), 32'(1 << StatusTableFault), TableFaultPolls, ok);
    check(ok, "table fault raised by the scrubber");
    read_reg(RegStatus, value);
    check(!value[StatusTableLoaded] && !value[StatusEnginesIdle], $sformatf(
          "STATUS %h after the table fault with the writes held", value));

    // Write the table after the fault while the engines still hold codewords
    table_write(RegTableData, words[0], 1'b1, "TABLE_DATA after a fault while decoding");
    table_write(RegTableControl, 32'd1, 1'b1, "commit after a fault while decoding");
    check(table_writes_seen == writes_before, $sformatf(
          "%0d table words reached the engines while they decoded",
          table_writes_seen - writes_before));
    read_reg(RegStatus, value);
    check(!value[StatusTableLoaded] && value[StatusTableFault], $sformatf(
          "STATUS %h after refused writes following the fault", value));

    // Release the writes and wait until no engine holds a codeword
    accept_memory_errors = 1'b1;
    memory_error_records = 0;
    u_memory.aw_percent = 80;
    poll(RegStatus, 32'(1 << StatusEnginesIdle), 32'(1 << StatusEnginesIdle), TableDrainPolls, ok);
    check(ok, "STATUS.engines_idle once the engines finish");

    // Reload and finish every descriptor
    write_reg(RegIrqStatus, 32'(1 << IrqTableFault));
    errors_before = u_apb.errors;
    load_table(ok);
    check(u_apb.errors == errors_before, "the reload completes without PSLVERR");
    read_reg(RegStatus, value);
    check(value[StatusTableLoaded] && !value[StatusTableFault], $sformatf(
          "STATUS %h after the reload", value));
    check(table_writes_seen == writes_before + TableWords, $sformatf(
          "%0d table words reached the engines in the reload", table_writes_seen - writes_before));
    collect("tablereload", longint'(slack_cycles), descriptors.size(), finished);
    check(memory_error_records <= TableFaultRecords, $sformatf(
          "%0d records with a memory error, at most %0d codewords met the faulty table",
          memory_error_records, TableFaultRecords));
    $display("[%0t] %s: %0d records with a memory error", $time, test_name, memory_error_records);
    accept_memory_errors = 1'b0;
    write_reg(RegControl, 32'd0);
  endtask

  // Fault the table under traffic, quiesce, reload, and only then wait for STATUS.idle
  localparam int TableQuiesceRecords = 6;
  localparam int TableIdlePolls = 20_000;

  task automatic run_table_quiesce(output bit finished);
    logic [31:0] words[TableWords];
    logic [31:0] value;
    bit at_fault[int];
    int waiting = 0;
    int errors_before;
    int unexpected = 0;
    int depth;
    bit busy = 1'b0;
    bit ok;
    $readmemh("dv/tests/cases/pgh_code_table.hex", words);
    map_addresses();
    read_end.delete();
    memory_error_seen.delete();

    // Run until some records are written and an engine holds a codeword. The collect at
    // the end checks these records with the rest.
    publish_request = 1'b1;
    wait (!publish_request);
    begin
      int written = 0;
      longint start = cycle;
      while (written < TableQuiesceRecords && cycle - start < longint'(slack_cycles)) begin
        repeat (PollCycles) @(posedge clk);
        written = 0;
        foreach (record_writes[p]) written += record_writes[p];
      end
    end
    for (int polls = 0; polls < TableFaultPolls && !busy; polls++) begin
      read_reg(RegStatus, value);
      busy = !value[StatusEnginesIdle];
    end
    check(busy, $sformatf("STATUS %h: an engine holds a codeword under traffic", value));

    // Put double errors into every word of engine 0's table and let the scrubber find them
    depth = upset_depth(EngineTable);
    check(depth == TableWords, $sformatf("%s holds %0d words", EngineTable, depth));
    @(negedge clk);
    for (int word = 0; word < depth; word++) begin
      check(upset_flip_pair(EngineTable, word, 0, 1) == 0, $sformatf("flip table word %0d", word));
    end
    write_reg(RegControl, ControlScrub);
    poll(RegStatus, 32'(1 << StatusTableFault), 32'(1 << StatusTableFault), TableFaultPolls, ok);
    check(ok, "table fault raised by the scrubber under traffic");

    // Only a codeword whose read had ended by the fault, and which has no record yet, can
    // have met the faulty table. Every later one waits parked and decodes after the reload.
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      for (int k = record_writes[p]; k < order[p].size(); k++) begin
        if (!read_end.exists(order[p][k])) continue;
        at_fault[order[p][k]] = 1'b1;
        waiting++;
      end
    end
    $display("[%0t] %s: table fault with %0d reads ended and no record written", $time,
             test_name, waiting);

    // Quiesce, let the engines finish and reload the table
    write_reg(RegControl, ControlScrub | 32'h1);
    poll(RegStatus, 32'(1 << StatusEnginesIdle), 32'(1 << StatusEnginesIdle), TableDrainPolls, ok);
    read_reg(RegStatus, value);
    check(ok && !value[StatusTableLoaded] && value[StatusTableFault], $sformatf(
          "STATUS %h: engines idle under quiesce with the table fault", value));
    write_reg(RegIrqStatus, 32'(1 << IrqTableFault));
    errors_before = u_apb.errors;
    load_table(ok);
    check(u_apb.errors == errors_before, "the reload under quiesce completes without PSLVERR");
    read_reg(RegStatus, value);
    check(value[StatusTableLoaded] && !value[StatusTableFault], $sformatf(
          "STATUS %h after the reload under quiesce", value));

    // Wait for idle, which the reload lets the bound buffers reach
    accept_memory_errors = 1'b1;
    memory_error_records = 0;
    poll(RegStatus, 32'(1 << StatusIdle), 32'(1 << StatusIdle), TableIdlePolls, ok);
    read_reg(RegStatus, value);
    check_known(ok, "table_quiesce", $sformatf("STATUS %h: idle under quiesce after the reload",
                                               value));
    check(u_memory.writes_open() == 0 && u_memory.reads_open == 0,
          "no AXI transaction open at idle");
    for (int c = 0; c < NumChannels; c++)
      check(channel_outstanding[c] == 0 && !chan_req_valid[c], $sformatf(
            "channel %0d has no request open at idle", c));

    // Resume and finish every descriptor
    write_reg(RegControl, ControlScrub);
    collect(test_name, longint'(slack_cycles), descriptors.size(), finished);
    foreach (memory_error_seen[i]) begin
      if (at_fault.exists(i)) continue;
      unexpected++;
      $display("[%0t] %s: descriptor %0d (partition %0d) has status memory error, read after the fault",
               $time, test_name, i, descriptors[i].partition);
    end
    check_known(unexpected == 0, "table_quiesce", $sformatf(
                "%0d records with a memory error whose read ended after the table fault",
                unexpected));
    $display("[%0t] %s: %0d records with a memory error of %0d reads ended at the fault", $time,
             test_name, memory_error_records, waiting);
    accept_memory_errors = 1'b0;
    write_reg(RegControl, 32'd0);
  endtask
