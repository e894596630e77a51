// BCH arbiter testbench

module tb_pgh_bch_arb;

  import pgh_pkg::*;
  import bch_cases_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Engines = NumEngines;
  localparam int unsigned Decoders = NumBch;
  localparam int unsigned OrderSpan = NumContexts / Engines;

  typedef struct {
    int case_number;
    int engine;
    int order;
    unload_header_t header;
    int input_beats;
    int error_beat;
    int sector_beats;
    bit started;
    bit finished;
    bit bad;
  } codeword_t;

  logic clk;
  logic rst_n;
  logic [Engines-1:0] engine_valid;
  logic [Engines-1:0] engine_ready;
  unload_header_t [Engines-1:0] engine_header;
  logic [Engines-1:0] engine_first;
  logic [Engines-1:0] engine_last;
  logic [Engines-1:0][UnloadWidth-1:0] engine_data;
  logic [Engines-1:0] engine_error;
  logic [Decoders-1:0] bch_valid;
  logic [Decoders-1:0] bch_ready;
  unload_header_t [Decoders-1:0] bch_header;
  logic [Decoders-1:0] bch_first;
  logic [Decoders-1:0] bch_last;
  logic [Decoders-1:0][UnloadWidth-1:0] bch_data;
  logic [Decoders-1:0] bch_error;
  logic arb_mismatch;
  logic [Decoders-1:0] sector_valid;
  logic [Decoders-1:0] sector_ready;
  context_t [Decoders-1:0] sector_context;
  logic [Decoders-1:0] sector_last;
  logic [Decoders-1:0][AxiDataWidth-1:0] sector_data;
  logic [Decoders-1:0] result_valid;
  logic [Decoders-1:0] result_ready;
  bch_result_t [Decoders-1:0] result;
  logic [Decoders-1:0] ecc_corrected;
  logic [Decoders-1:0] ecc_uncorrectable;
  ram_event_t [Decoders-1:0][NumBchRams-1:0] ram_event;
  logic [Decoders-1:0] tmr_mismatch;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  bit start_engines = 1'b0;
  int engines_done = 0;
  int results_seen = 0;
  int total_codewords = 0;
  codeword_t codewords[NumContexts];
  int next_order[Engines];
  int decoder_codewords[Decoders];
  int current_context[Decoders];

  pgh_bch_arb u_arb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .engine_valid_i (engine_valid),
      .engine_ready_o (engine_ready),
      .engine_header_i(engine_header),
      .engine_first_i (engine_first),
      .engine_last_i  (engine_last),
      .engine_data_i  (engine_data),
      .engine_error_i (engine_error),
      .bch_valid_o    (bch_valid),
      .bch_ready_i    (bch_ready),
      .bch_header_o   (bch_header),
      .bch_first_o    (bch_first),
      .bch_last_o     (bch_last),
      .bch_data_o     (bch_data),
      .bch_error_o    (bch_error),
      .tmr_mismatch_o (arb_mismatch)
  );

  for (genvar d = 0; d < Decoders; d++) begin : gen_decoder
    pgh_bch u_bch (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .in_valid_i         (bch_valid[d]),
        .in_ready_o         (bch_ready[d]),
        .in_header_i        (bch_header[d]),
        .in_first_i         (bch_first[d]),
        .in_last_i          (bch_last[d]),
        .in_data_i          (bch_data[d]),
        .in_error_i         (bch_error[d]),
        .sector_valid_o     (sector_valid[d]),
        .sector_ready_i     (sector_ready[d]),
        .sector_context_o   (sector_context[d]),
        .sector_last_o      (sector_last[d]),
        .sector_data_o      (sector_data[d]),
        .result_valid_o     (result_valid[d]),
        .result_ready_i     (result_ready[d]),
        .result_o           (result[d]),
        .ram_event_o        (ram_event[d]),
        .tmr_mismatch_o     (tmr_mismatch[d])
    );

    assign ecc_corrected[d] = ram_event[d][0].corrected;
    assign ecc_uncorrectable[d] = ram_event[d][0].uncorrectable;
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Randomize the decoder outputs' ready inputs
  always @(negedge clk) begin
    for (int d = 0; d < Decoders; d++) begin
      sector_ready[d] <= ($urandom_range(99) >= 30);
      result_ready[d] <= ($urandom_range(99) >= 30);
    end
  end

  // Check that every codeword reaches one decoder whole and in engine order
  always @(posedge clk) begin
    for (int d = 0; d < Decoders; d++) begin
      if (rst_n && bch_valid[d] && bch_ready[d]) begin
        int id;
        id = int'(bch_header[d].context_id);
        if (bch_first[d]) begin
          if (current_context[d] >= 0) begin
            $display("ERROR: decoder %0d: codeword %0d starts inside codeword %0d", d, id,
                     current_context[d]);
            failed++;
          end
          current_context[d] = id;
          decoder_codewords[d]++;
          if (codewords[id].started) begin
            $display("ERROR: codeword %0d started twice", id);
            codewords[id].bad = 1'b1;
          end
          codewords[id].started = 1'b1;
          if (codewords[id].order != next_order[codewords[id].engine]) begin
            $display("ERROR: engine %0d: codeword %0d arrived out of order", codewords[id].engine,
                     codewords[id].order);
            codewords[id].bad = 1'b1;
          end
          next_order[codewords[id].engine]++;
        end
        if (current_context[d] != id) begin
          $display("ERROR: decoder %0d: beat of codeword %0d inside codeword %0d", d, id,
                   current_context[d]);
          failed++;
        end else begin
          if (bch_header[d] !== codewords[id].header ||
              bch_data[d] !== cases[codewords[id].case_number].beats[codewords[id].input_beats] ||
              bch_error[d] !== (codewords[id].input_beats == codewords[id].error_beat) ||
              bch_last[d] !== (codewords[id].input_beats == UnloadBeats - 1)) begin
            if (!codewords[id].bad) begin
              $display("ERROR: codeword %0d beat %0d corrupted on decoder %0d", id,
                       codewords[id].input_beats, d);
            end
            codewords[id].bad = 1'b1;
          end
          codewords[id].input_beats++;
          if (bch_last[d]) begin
            current_context[d] = -1;
          end
        end
      end
    end
  end

  // Check sector beats and results by context
  always @(posedge clk) begin
    for (int d = 0; d < Decoders; d++) begin
      if (rst_n && sector_valid[d] && sector_ready[d]) begin
        int id;
        bch_case_t expected_case;
        id = int'(sector_context[d]);
        expected_case = cases[codewords[id].case_number];
        if (!(expected_case.status inside {0, 2}) || codewords[id].error_beat >= 0 ||
            codewords[id].sector_beats >= SectorBeats ||
            sector_data[d] !== expected_case.sector[codewords[id].sector_beats] ||
            sector_last[d] !== (codewords[id].sector_beats == SectorBeats - 1)) begin
          if (!codewords[id].bad) begin
            $display("ERROR: codeword %0d sector beat %0d wrong", id, codewords[id].sector_beats);
          end
          codewords[id].bad = 1'b1;
        end
        codewords[id].sector_beats++;
      end

      if (rst_n && result_valid[d] && result_ready[d]) begin
        int id;
        int status;
        int count;
        id = int'(result[d].context_id);
        status = cases[codewords[id].case_number].status;
        count = cases[codewords[id].case_number].count;
        if (codewords[id].error_beat >= 0) begin
          status = int'(BchMemoryError);
          count  = 0;
        end
        if (codewords[id].finished || !codewords[id].started ||
            result[d].status !== bch_status_e'(status) ||
            result[d].corrected !== BchCountWidth'(count) ||
            result[d].step !== codewords[id].header.step ||
            codewords[id].sector_beats != ((status inside {0, 2}) ? SectorBeats : 0)) begin
          $display("ERROR: codeword %0d: result status %0d count %0d after %0d sector beats", id,
                   result[d].status, result[d].corrected, codewords[id].sector_beats);
          codewords[id].bad = 1'b1;
        end
        codewords[id].finished = 1'b1;
        results_seen++;
        if (codewords[id].bad) begin
          failed++;
        end else begin
          passed++;
        end
        $display("  engine %0d codeword %0d on decoder %0d: status %0d, %0d corrected, %s",
                 codewords[id].engine, codewords[id].order, d, result[d].status,
                 result[d].corrected, codewords[id].bad ? "FAIL" : "ok");
      end
    end
  end

  // Drive one engine's unload stream with random gaps
  for (genvar e = 0; e < Engines; e++) begin : gen_engine
    initial begin
      engine_valid[e]  = 1'b0;
      engine_header[e] = '0;
      engine_first[e]  = 1'b0;
      engine_last[e]   = 1'b0;
      engine_data[e]   = '0;
      engine_error[e]  = 1'b0;
      wait (start_engines);
      @(negedge clk);
      for (int order = 0; order < OrderSpan; order++) begin
        int id;
        id = e * OrderSpan + order;
        if (codewords[id].case_number < 0) break;
        for (int beat = 0; beat < UnloadBeats; beat++) begin
          bit accepted;
          while ($urandom_range(
              99
          ) < 20) begin
            engine_valid[e] = 1'b0;
            @(negedge clk);
          end
          engine_valid[e] = 1'b1;
          engine_header[e] = codewords[id].header;
          engine_first[e] = beat == 0;
          engine_last[e] = beat == UnloadBeats - 1;
          engine_data[e] = cases[codewords[id].case_number].beats[beat];
          engine_error[e] = beat == codewords[id].error_beat;
          accepted = 1'b0;
          while (!accepted) begin
            #1;
            accepted = engine_ready[e];
            @(negedge clk);
          end
        end
        engine_valid[e] = 1'b0;
      end
      engines_done++;
    end
  end

  initial begin
    string path;
    int load_errors;
    longint start_cycle;

    rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      path = "bch_cases.txt";
    end
    load_errors = load_cases(path);
    $display("Loaded %0d cases from %s", cases.size(), path);
    if (load_errors != 0) begin
      $display("%0d passed, %0d failed", passed, load_errors);
      $fatal(1, "bad case file");
    end

    // Share the cases out among the engines, each case at least once
    foreach (codewords[id]) begin
      codewords[id].case_number = -1;
    end
    for (int e = 0; e < Engines; e++) begin
      next_order[e] = 0;
      for (int order = 0; order < OrderSpan; order++) begin
        int id;
        int number;
        id = e * OrderSpan + order;
        number = order * Engines + e;
        if (number >= 2 * cases.size() || order >= OrderSpan) break;
        codewords[id].case_number = number % cases.size();
        codewords[id].engine = e;
        codewords[id].order = order;
        codewords[id].header.context_id = context_t'(id);
        codewords[id].header.partition = partition_t'(e);
        codewords[id].header.step = step_t'(order % NumSteps);
        codewords[id].header.raw = cases[codewords[id].case_number].raw;
        codewords[id].input_beats = 0;
        codewords[id].error_beat = (id % 7 == 3) ? id % UnloadBeats : -1;
        codewords[id].sector_beats = 0;
        codewords[id].started = 1'b0;
        codewords[id].finished = 1'b0;
        codewords[id].bad = 1'b0;
        total_codewords++;
      end
    end
    for (int d = 0; d < Decoders; d++) begin
      current_context[d]   = -1;
      decoder_codewords[d] = 0;
    end
    $display("Sending %0d codewords from %0d engines to %0d decoders", total_codewords, Engines,
             Decoders);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_cycle = cycle;
    start_engines = 1'b1;
    while (results_seen < total_codewords && cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    $display("Checks after the run");
    foreach (codewords[id]) begin
      if (codewords[id].case_number >= 0 && !codewords[id].finished) begin
        $display("ERROR: codeword %0d never finished", id);
        failed++;
      end
    end
    for (int d = 0; d < Decoders; d++) begin
      $display("  decoder %0d took %0d codewords", d, decoder_codewords[d]);
      if (decoder_codewords[d] == 0) begin
        $display("ERROR: decoder %0d was never used", d);
        failed++;
      end
      if (current_context[d] >= 0) begin
        $display("ERROR: decoder %0d left inside a codeword", d);
        failed++;
      end
    end
    if (engines_done != Engines) begin
      $display("ERROR: %0d of %0d engines finished", engines_done, Engines);
      failed++;
    end
    if (arb_mismatch || |tmr_mismatch) begin
      $display("ERROR: TMR mismatch without an upset");
      failed++;
    end
    $display("  %0d codewords in %0d cycles", total_codewords, cycle - start_cycle);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "BCH arbiter test failed");
    end
    $finish;
  end

endmodule
