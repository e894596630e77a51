// Matcher core testbench

// Stimulus is driven with blocking assignments on the falling clock edge.
/* verilator lint_off BLKSEQ */
module tb_pgh_match_core;
  import pgh_pkg::*;

  parameter int unsigned Channels = NumChannels;
  parameter int unsigned Engines = NumEngines;
  localparam int unsigned ValueWidth = DeficitWidth + 1;
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);
  localparam int unsigned EngineIndexWidth = $clog2(Engines);
  localparam int unsigned CaseFields = 2 + Channels * Engines + Channels;
  localparam int unsigned DoneTimeout = 20;
  localparam int unsigned ReportInterval = 10000;

  logic clk;
  logic rst_n;
  logic start;
  logic [ChannelIndexWidth-1:0] start_index;
  logic [Channels-1:0][Engines-1:0] request;
  logic signed [Channels-1:0][Engines-1:0][ValueWidth-1:0] value;
  logic done;
  logic [Channels-1:0] accept_valid;
  logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine;
  logic tmr_mismatch;

  int passed;
  int failed;
  int cycle;

  pgh_match_core #(
      .Channels(Channels),
      .Engines (Engines)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .start_index_i(start_index),
      .request_i(request),
      .value_i(value),
      .done_o(done),
      .accept_valid_o(accept_valid),
      .accept_engine_o(accept_engine),
      .tmr_mismatch_o(tmr_mismatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tmr_mismatch) begin
      $display("FAIL: TMR mismatch without an injected upset at cycle %0d", cycle);
      failed++;
    end
  end

  // Run one decision and return its accepted engines
  task automatic run_case(input logic [ChannelIndexWidth-1:0] start_value,
                          input logic [31:0] request_bits, input int values[Channels*Engines],
                          output int accepted[Channels]);
    int waited;
    @(negedge clk);
    start_index = start_value;
    for (int i = 0; i < Channels; i++) begin
      for (int j = 0; j < Engines; j++) begin
        request[i][j] = request_bits[i*Engines+j];
        value[i][j]   = ValueWidth'(values[i*Engines+j]);
      end
    end
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;

    waited = 0;
    while (!done) begin
      @(negedge clk);
      waited++;
      if (waited > DoneTimeout) begin
        $display("FAIL: no done within %0d cycles", DoneTimeout);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end

    for (int i = 0; i < Channels; i++) begin
      accepted[i] = accept_valid[i] ? int'(accept_engine[i]) : -1;
    end
    @(negedge clk);
  endtask

  // Read the fields of one case line: start, request bits in hex, values, expected engines
  function automatic int parse_case(input string line, output int start_value,
                                    output logic [31:0] request_bits,
                                    output int values[Channels*Engines],
                                    output int expected[Channels]);
    string tokens[$];
    string token = "";
    int fields = 0;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, line.substr(i, i)};
      end
    end
    start_value = 0;
    request_bits = '0;
    values = '{default: 0};
    expected = '{default: 0};
    foreach (tokens[t]) begin
      if (t == 0) start_value = tokens[t].atoi();
      else if (t == 1) request_bits = 32'(tokens[t].atohex());
      else if (t < 2 + Channels * Engines) values[t-2] = tokens[t].atoi();
      else if (t < CaseFields) expected[t-2-Channels*Engines] = tokens[t].atoi();
      fields++;
    end
    return fields;
  endfunction

  initial begin
    string cases_path;
    string results_path;
    string line;
    int cases_file;
    int results_file;
    int fields;
    int start_value;
    logic [31:0] request_bits;
    int values[Channels*Engines];
    int expected[Channels];
    int accepted[Channels];
    int count;
    bit match;

    passed = 0;
    failed = 0;
    start = 1'b0;
    start_index = '0;
    request = '0;
    value = '0;

    if (!$value$plusargs("cases=%s", cases_path)) $fatal(1, "missing +cases=<file>");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "missing +results=<file>");
    cases_file = $fopen(cases_path, "r");
    if (cases_file == 0) $fatal(1, "cannot open %s", cases_path);
    results_file = $fopen(results_path, "w");
    if (results_file == 0) $fatal(1, "cannot open %s", results_path);

    // Reset
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Drive every case
    count = 0;
    while ($fgets(
        line, cases_file
    ) != 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      fields = parse_case(line, start_value, request_bits, values, expected);
      if (fields != CaseFields) begin
        $display("FAIL: case %0d has %0d fields, expected %0d: %s", count, fields, CaseFields,
                 line);
        failed++;
        count++;
        continue;
      end

      if (start_value < 0 || start_value >= Channels) begin
        $display("FAIL: case %0d has start %0d", count, start_value);
        failed++;
        count++;
        continue;
      end

      run_case(ChannelIndexWidth'(start_value), request_bits, values, accepted);

      match = 1'b1;
      for (int i = 0; i < Channels; i++) begin
        $fwrite(results_file, "%0d%s", accepted[i], (i == Channels - 1) ? "\n" : " ");
        if (accepted[i] != expected[i]) match = 1'b0;
      end
      if (match) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10) begin
          $display("FAIL: case %0d start %0d request %08h", count, start_value, request_bits);
          $display("  got      %p", accepted);
          $display("  expected %p", expected);
        end
      end

      count++;
      if (count % ReportInterval == 0) begin
        $display("%0d cases run, %0d mismatches", count, failed);
      end
    end
    $fclose(cases_file);
    $fclose(results_file);

    if (count == 0) begin
      $display("FAIL: no cases in %s", cases_path);
      failed++;
    end

    $display("%0d cases from %s, %0d cycles", count, cases_path, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "core test failed");
    $finish;
  end

endmodule
