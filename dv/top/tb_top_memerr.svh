// Memory errors in the hard-decision buffers

  localparam int HardErrorColumn = 41;
  localparam int HardRamSource = 33;
  localparam int EngineRamSources = 7;
  localparam logic [11:0] RegEccUncorrectable = 12'hE00;
  localparam int MemerrBudget = 400_000;

  logic [NumEngines-1:0] unload_half;

  for (genvar e = 0; e < NumEngines; e++) begin : gen_unload_half
`ifndef PGH_GATE_LEVEL
    assign unload_half[e] = u_top.g_engine[e].u_ldpc.u_hard.state_q.unload_half;
`else
    assign unload_half[e] = 1'b0;
`endif
  end

  // Flip two bits of one column of the first matching unload before it is read
  task automatic corrupt_unload(input bit raw, output int engine, output unload_header_t header);
    longint start;
    string path;
    engine = -1;
    wait (first_doorbell != 0);
    start = cycle;
    while (engine < 0 && cycle - start < MemerrBudget) begin
      @(negedge clk);
      for (int e = 0; e < NumEngines; e++) begin
        if (engine < 0 && u_top.unload_valid[e] && u_top.unload_first[e] &&
            u_top.unload_header[e].raw == raw) begin
          engine = e;
          header = u_top.unload_header[e];
        end
      end
    end
    check(engine >= 0, $sformatf("an unload with raw %0d seen", raw));
    if (engine < 0) return;

    // Column c sits in bank c % 2 at word c / 2
    path = $sformatf("tb_pgh_top.u_top.g_engine[%0d].u_ldpc.u_hard.gen_half[%0d].gen_bank[%0d]",
                     engine, unload_half[engine], HardErrorColumn % 2);
    path = {path, ".u_ram.u_array.words_q"};
    check(upset_flip_pair(path, HardErrorColumn / 2, 0, 1) == 0, $sformatf("flip in %s", path));
    $display("[%0t] %s: column %0d of context %0d (partition %0d, step %0d) corrupted, engine %0d",
             $time, test_name, HardErrorColumn, header.context_id, header.partition,
             header.step, engine);
  endtask

  // Check that exactly the corrupted codeword completed with a memory error
  task automatic check_memerr_records(input unload_header_t header, input bit raw);
    int hits = 0;
    for (int p = 0; p < NumPartitions; p++) begin
      if (!partition_used[p]) continue;
      check(order[p].size() <= (1 << cpl_log2(p)), $sformatf(
            "partition %0d records all held in the ring", p));
      for (int index = 0; index < order[p].size(); index++) begin
        expected_t item = descriptors[order[p][index]];
        address_t address = cpl_base(p) + address_t'(CompletionBytes * index);
        logic [31:0] dword0 = u_memory.read_word(address);
        if (int'(dword0[19:16]) != int'(StatusMemoryError)) continue;
        hits++;
        check(p == int'(header.partition) && item.step == int'(header.step) &&
              item.status == int'(raw ? StatusUncorrectable : StatusOk), $sformatf(
              "partition %0d record %0d with memory error, model status %0d step %0d", p, index,
              item.status, item.step));
      end
    end
    check(hits == 1, $sformatf("%0d records with memory error, expected 1", hits));
  endtask

  // One run with an error injected into a converged or a raw unload
  task automatic memerr_run(input string path, input bit raw);
    int engine;
    unload_header_t header;
    logic [31:0] value;
    int source;
    accept_memory_errors = 1'b1;
    fork
      run_test(path, "memerr", "");
      corrupt_unload(raw, engine, header);
    join
    accept_memory_errors = 1'b0;
    if (engine < 0) return;
    check_memerr_records(header, raw);
    source = HardRamSource + EngineRamSources * engine;
    read_reg(RegEccUncorrectable + 12'(4 * source), value);
    check(value == 32'd1, $sformatf("ECC_UNCORRECTABLE[%0d] is %0d, expected 1", source, value));
  endtask

  // Converged codeword first, then a raw one on the dead die
  task automatic run_memerr(input string directory);
    $display("[%0t] %s: error in the unload of a converged codeword", $time, test_name);
    memerr_run({directory, "/smoke.txt"}, 1'b0);
    $display("[%0t] %s: error in the unload of a raw codeword", $time, test_name);
    memerr_run({directory, "/dead.txt"}, 1'b1);
  endtask
