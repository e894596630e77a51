// Matcher core testbench

// Stimulus is driven with blocking assignments on the falling clock edge.
/* verilator lint_off BLKSEQ */
module tb_pgh_match_core;
  import pgh_pkg::*;

  localparam int unsigned Channels = NumChannels;
  localparam int unsigned Engines = NumEngines;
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
      fields = $sscanf(
          line,
          "%d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          start_value,
          request_bits,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11],
          values[12],
          values[13],
          values[14],
          values[15],
          values[16],
          values[17],
          values[18],
          values[19],
          values[20],
          values[21],
          values[22],
          values[23],
          values[24],
          values[25],
          values[26],
          values[27],
          values[28],
          values[29],
          values[30],
          values[31],
          expected[0],
          expected[1],
          expected[2],
          expected[3],
          expected[4],
          expected[5],
          expected[6],
          expected[7]
      );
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
          $display("  got      %0d %0d %0d %0d %0d %0d %0d %0d", accepted[0], accepted[1],
                   accepted[2], accepted[3], accepted[4], accepted[5], accepted[6], accepted[7]);
          $display("  expected %0d %0d %0d %0d %0d %0d %0d %0d", expected[0], expected[1],
                   expected[2], expected[3], expected[4], expected[5], expected[6], expected[7]);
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
