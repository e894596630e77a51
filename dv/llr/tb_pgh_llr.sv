// Buffer unit testbench

module tb_pgh_llr
  import pgh_pkg::*;
;

  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned InitLimit = 400;
  localparam int unsigned CorruptBuffer = 3;
  localparam int unsigned CorruptColumn = 20;

  typedef enum int {
    BufferFree,
    BufferQueued,
    BufferWriting,
    BufferWritten,
    BufferLoading
  } buffer_state_e;

  typedef struct {
    buffer_t buffer;
    decode_job_t job;
    lut_step_t lut;
    bit corrupt;
  } load_record_t;

  logic clk;
  logic rst_n;

  partition_config_t [NumPartitions-1:0] config_value;
  logic [NumPartitions-1:0] can_reserve;
  logic reserve_valid;
  partition_t reserve_partition;
  buffer_t reserve_buffer;
  logic [NumChannels-1:0] write_valid;
  buffer_write_t [NumChannels-1:0] write;
  logic release_valid;
  buffer_t release_buffer;
  logic load_valid;
  logic load_ready;
  load_command_t load;
  logic [NumEngines-1:0] engine_valid;
  logic [NumEngines-1:0] engine_ready;
  logic [NumEngines-1:0] engine_first;
  logic [NumEngines-1:0] engine_last;
  decode_job_t [NumEngines-1:0] engine_job;
  logic [NumEngines-1:0][Circulant*LlrWidth-1:0] engine_llr;
  logic [NumEngines-1:0] engine_error;
  logic [NumPartitions-1:0][QuotaWidth-1:0] held;
  logic [BufferWidth:0] free_count;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  ram_event_t [NumLlrRams-1:0] ram_event;
  logic tmr_mismatch;

  pgh_llr dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .config_i           (config_value),
      .can_reserve_o      (can_reserve),
      .reserve_valid_i    (reserve_valid),
      .reserve_partition_i(reserve_partition),
      .reserve_buffer_o   (reserve_buffer),
      .write_valid_i      (write_valid),
      .write_i            (write),
      .release_valid_i    (release_valid),
      .release_buffer_i   (release_buffer),
      .load_valid_i       (load_valid),
      .load_ready_o       (load_ready),
      .load_i             (load),
      .engine_load_valid_o(engine_valid),
      .engine_load_ready_i(engine_ready),
      .engine_load_first_o(engine_first),
      .engine_load_last_o (engine_last),
      .engine_load_job_o  (engine_job),
      .engine_load_llr_o  (engine_llr),
      .engine_load_error_o(engine_error),
      .held_o             (held),
      .free_count_o       (free_count),
      .ram_event_o        (ram_event),
      .tmr_mismatch_o     (tmr_mismatch)
  );

  // Merge the memory events
  always_comb begin
    ecc_corrected = 1'b0;
    ecc_uncorrectable = 1'b0;
    for (int unsigned ram = 0; ram < NumLlrRams; ram++) begin
      ecc_corrected |= ram_event[ram].corrected;
      ecc_uncorrectable |= ram_event[ram].uncorrectable;
    end
  end

  int passed = 0;
  int failed = 0;
  int reported = 0;
  longint unsigned cycle = 0;

  // Reference state
  buffer_state_e state[NumBuffers];
  partition_t owner[NumBuffers];
  step_t planned_step[NumBuffers];
  int writer[NumBuffers];
  int next_column[NumBuffers];
  bit corrupt[NumBuffers];
  logic [Circulant-1:0] plane0[NumBuffers][NumColumns];
  logic [Circulant-1:0] plane1[NumBuffers][NumColumns];
  int held_model[NumPartitions];
  buffer_t queued[$];
  buffer_t written[$];
  int channel_buffer[NumChannels];
  load_record_t expected[NumEngines][$];
  int engine_column[NumEngines];

  // Traffic settings and statistics
  int reserve_percent = 50;
  int release_percent = 30;
  int load_percent = 60;
  int engine_ready_percent = 80;
  int favour_partition = -1;
  int reservations = 0;
  int verdict_releases = 0;
  int loads_done = 0;
  int soft_loads = 0;
  int hard_loads = 0;
  int lanes_checked = 0;
  int max_parallel = 0;
  int blocked_other = 0;
  bit load_pending = 0;
  bit corrupt_pending = 0;
  int corrupt_seen = 0;

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) $display("[%0d] FAIL: %s", cycle, message);
      reported++;
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("[%0d] FAIL: watchdog expired", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Quota rule of the specification
  function automatic bit model_can_reserve(input int partition);
    int free_buffers = 0;
    int owed = 0;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      if (state[buffer] == BufferFree) free_buffers++;
    end
    for (int other = 0; other < NumPartitions; other++) begin
      if (other != partition && int'(config_value[other].reserve) > held_model[other]) begin
        owed += int'(config_value[other].reserve) - held_model[other];
      end
    end
    return config_value[partition].enable &&
        held_model[partition] < int'(config_value[partition].quota) && free_buffers > owed;
  endfunction

  function automatic llr_t expected_llr(input load_record_t record, input int column,
                                        input int lane);
    logic strong_bit;
    logic center;
    center = plane0[record.buffer][column][lane];
    strong_bit = plane1[record.buffer][column][lane] && (record.job.step == StepSoft);
    return record.lut[{strong_bit, center}];
  endfunction

  // Pick random settings that keep the reserves within 16 and each quota
  task automatic set_config(input int mode);
    int reserve_left = NumBuffers;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      config_value[partition] = partition_config_t'('0);
      config_value[partition].enable = 1'b1;
      for (int step = 0; step < NumSteps; step++) begin
        config_value[partition].lut[step] = lut_step_t'($urandom);
      end
      case (mode)
        0: begin
          config_value[partition].quota = QuotaWidth'($urandom_range(1, NumBuffers));
          config_value[partition].reserve =
              QuotaWidth'($urandom_range(0, (reserve_left < 3) ? reserve_left : 3));
        end
        1: begin
          config_value[partition].quota   = QuotaWidth'((partition == 0) ? NumBuffers : 2);
          config_value[partition].reserve = QuotaWidth'(2);
        end
        default: begin
          config_value[partition].quota   = QuotaWidth'((partition == 0) ? 2 : 3);
          config_value[partition].reserve = QuotaWidth'((partition < 4) ? 1 : 0);
          config_value[partition].enable  = (partition != 7);
        end
      endcase
      if (config_value[partition].reserve > config_value[partition].quota) begin
        config_value[partition].reserve = config_value[partition].quota;
      end
      reserve_left -= int'(config_value[partition].reserve);
    end
  endtask

  task automatic clear_model();
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      state[buffer]   = BufferFree;
      corrupt[buffer] = 1'b0;
    end
    for (int partition = 0; partition < NumPartitions; partition++) held_model[partition] = 0;
    for (int channel = 0; channel < NumChannels; channel++) channel_buffer[channel] = -1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      expected[engine].delete();
      engine_column[engine] = 0;
    end
    queued.delete();
    written.delete();
    load_pending = 0;
    corrupt_pending = 0;
  endtask

  // Name the stored words that hold bits 47:0 of a plane word. On the macros these sit in
  // the first macro, which covers all 148 words of a plane.
`ifdef PGH_SRAM_MACROS
`define CORRUPT_WORDS \
  dut.g_buffer[CorruptBuffer].g_plane[0].u_ram.u_array.gen_macros.gen_row_tiles[0] \
      .gen_column_tiles[0].gen_256x48.u_macro.u_core.words_q
`else
`define CORRUPT_WORDS dut.g_buffer[CorruptBuffer].g_plane[0].u_ram.u_array.words_q
`endif

  task automatic corrupt_word();
    `CORRUPT_WORDS[CorruptColumn][5] ^= 1'b1;
    `CORRUPT_WORDS[CorruptColumn][9] ^= 1'b1;
  endtask

  // Drive every port for the next clock edge
  task automatic drive();
    int candidates[$];
    int partition;
    reserve_valid = 1'b0;
    release_valid = 1'b0;

    // Reserve for a partition that may
    if ($urandom_range(0, 99) < reserve_percent) begin
      for (int index = 0; index < NumPartitions; index++) begin
        if (model_can_reserve(index)) candidates.push_back(index);
      end
      if (candidates.size() > 0) begin
        partition = candidates[$urandom_range(0, candidates.size()-1)];
        if (favour_partition >= 0 && model_can_reserve(favour_partition)) begin
          partition = favour_partition;
        end
        reserve_valid = 1'b1;
        reserve_partition = partition_t'(partition);
      end
    end

    // Write one column per channel
    for (int channel = 0; channel < NumChannels; channel++) begin
      write_valid[channel] = 1'b0;
      if (channel_buffer[channel] < 0 && queued.size() > 0) begin
        channel_buffer[channel] = queued.pop_front();
        state[channel_buffer[channel]] = BufferWriting;
        next_column[channel_buffer[channel]] = 0;
      end
      if (channel_buffer[channel] >= 0 && $urandom_range(0, 3) != 0) begin
        int buffer = channel_buffer[channel];
        int column = next_column[buffer] % NumColumns;
        bit plane = next_column[buffer] >= NumColumns;
        write_valid[channel]  = 1'b1;
        write[channel].buffer = buffer_t'(buffer);
        write[channel].column = column_t'(column);
        write[channel].plane  = plane;
        write[channel].data   = {$urandom, $urandom, $urandom, $urandom};
      end else begin
        write[channel] = buffer_write_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        write_valid[channel] = 1'b0;
      end
    end

    // Give a verdict or a load command to a written buffer
    if (!load_pending && written.size() > 0 && $urandom_range(0, 99) < load_percent) begin
      int pick = $urandom_range(0, written.size() - 1);
      buffer_t buffer = written[pick];
      if ($urandom_range(0, 99) < release_percent && !corrupt[buffer]) begin
        written.delete(pick);
        release_valid  = 1'b1;
        release_buffer = buffer;
      end else begin
        written.delete(pick);
        load_pending = 1'b1;
        load.buffer = buffer;
        load.engine = engine_t'($urandom_range(0, NumEngines - 1));
        load.job.context_id = context_t'($urandom);
        load.job.partition = owner[buffer];
        load.job.step = planned_step[buffer];
        load.job.iteration_limit = iteration_t'($urandom);
        load.job.raw = planned_step[buffer] == StepRaw;
      end
    end
    load_valid = load_pending;

    for (int engine = 0; engine < NumEngines; engine++) begin
      engine_ready[engine] = ($urandom_range(0, 99) < engine_ready_percent);
    end
  endtask

  // Compare the outputs and follow the transfers of the coming edge
  task automatic observe();
    int parallel = 0;
    int free_model = 0;

    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      if (state[buffer] == BufferFree) free_model++;
    end
    check(free_count == (BufferWidth + 1)'(free_model), $sformatf(
          "free count %0d, expected %0d", free_count, free_model));
    for (int partition = 0; partition < NumPartitions; partition++) begin
      check(can_reserve[partition] == model_can_reserve(partition), $sformatf(
            "can_reserve[%0d] = %0b, expected %0b",
            partition,
            can_reserve[partition],
            model_can_reserve(
                partition
            )
            ));
      check(held[partition] == QuotaWidth'(held_model[partition]), $sformatf(
            "held[%0d] = %0d, expected %0d", partition, held[partition], held_model[partition]));
    end
    if (held_model[0] == int'(config_value[0].quota) && reserve_valid && reserve_partition != 0) begin
      blocked_other++;
    end

    // Reservation
    if (reserve_valid) begin
      int buffer = int'(reserve_buffer);
      check(state[buffer] == BufferFree, $sformatf("reserved buffer %0d is not free", buffer));
      state[buffer] = BufferQueued;
      owner[buffer] = reserve_partition;
      held_model[reserve_partition]++;
      planned_step[buffer] = ($urandom_range(0, 2) == 0) ? StepSoft :
          step_t'($urandom_range(0, NumSteps - 1));
      queued.push_back(buffer_t'(buffer));
      reservations++;
    end

    // Column writes
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (write_valid[channel]) begin
        int buffer = channel_buffer[channel];
        if (write[channel].plane) plane1[buffer][write[channel].column] = write[channel].data;
        else plane0[buffer][write[channel].column] = write[channel].data;
        next_column[buffer]++;
        if (next_column[buffer] == ((planned_step[buffer] == StepSoft) ? 2 : 1) * NumColumns) begin
          state[buffer] = BufferWritten;
          written.push_back(buffer_t'(buffer));
          channel_buffer[channel] = -1;
          if (corrupt_pending && buffer == CorruptBuffer) begin
            corrupt[buffer] = 1'b1;
            corrupt_pending = 0;
            corrupt_word();
          end
        end
      end
    end

    // Verdict release
    if (release_valid) begin
      state[release_buffer] = BufferFree;
      held_model[owner[release_buffer]]--;
      verdict_releases++;
    end

    // Load command
    if (load_valid && load_ready) begin
      load_record_t record;
      record.buffer = load.buffer;
      record.job = load.job;
      record.lut = config_value[load.job.partition].lut[load.job.step];
      record.corrupt = corrupt[load.buffer];
      check(state[load.buffer] == BufferWritten, "load of a buffer that is not written");
      state[load.buffer] = BufferLoading;
      expected[load.engine].push_back(record);
      load_pending = 0;
      if (load.job.step == StepSoft) soft_loads++;
      else hard_loads++;
    end

    // Engine beats
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (expected[engine].size() > 0) parallel++;
      if (engine_valid[engine] && engine_ready[engine]) begin
        if (expected[engine].size() == 0) begin
          check(1'b0, $sformatf("engine %0d beat without a load", engine));
        end else begin
          load_record_t record = expected[engine][0];
          int column = engine_column[engine];
          int mismatches = 0;
          bit expected_error = record.corrupt && column >= CorruptColumn;
          check(
              engine_first[engine] == (column == 0) &&
                engine_last[engine] == (column == NumColumns - 1),
              $sformatf("engine %0d first/last at column %0d", engine, column));
          check(engine_job[engine] == record.job, $sformatf("engine %0d job", engine));
          check(engine_error[engine] == expected_error, $sformatf(
                "engine %0d error flag %0b at column %0d", engine, engine_error[engine], column));
          if (!(record.corrupt && column == CorruptColumn)) begin
            for (int lane = 0; lane < Circulant; lane++) begin
              if (llr_t'(engine_llr[engine][lane*LlrWidth+:LlrWidth]) != expected_llr(
                      record, column, lane
                  )) begin
                mismatches++;
              end
            end
            lanes_checked += Circulant;
            check(mismatches == 0, $sformatf(
                  "engine %0d column %0d step %0d: %0d lanes wrong",
                  engine,
                  column,
                  record.job.step,
                  mismatches
                  ));
          end
          if (record.corrupt && column == CorruptColumn) corrupt_seen++;
          engine_column[engine]++;
          if (column == NumColumns - 1) begin
            void'(expected[engine].pop_front());
            engine_column[engine]  = 0;
            state[record.buffer]   = BufferFree;
            corrupt[record.buffer] = 1'b0;
            held_model[owner[record.buffer]]--;
            loads_done++;
          end
        end
      end
    end
    if (parallel > max_parallel) max_parallel = parallel;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      drive();
      #1;
      observe();
    end
  endtask

  // Stop new work and let every held buffer finish
  task automatic drain();
    int saved_reserve = reserve_percent;
    int guard = 0;
    bit busy = 1;
    reserve_percent  = 0;
    favour_partition = -1;
    while (busy && guard < 20_000) begin
      run_cycles(1);
      guard++;
      busy = 0;
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        if (state[buffer] != BufferFree) busy = 1;
      end
    end
    check(!busy, "buffers drained");
    reserve_percent = saved_reserve;
  endtask

  task automatic wait_ready(input string phase);
    int count = 0;
    @(negedge clk);
    #1;
    check(can_reserve == '0 && !load_ready && engine_valid == '0, $sformatf(
          "ports closed in the first cycle after %s", phase));
    while (can_reserve == '0 && count < InitLimit) begin
      @(negedge clk);
      #1;
      count++;
    end
    check(count < InitLimit, $sformatf("reservations open after %s", phase));
  endtask

  initial begin
    void'($urandom(32'd148));
    rst_n = 1'b0;
    reserve_valid = 1'b0;
    reserve_partition = '0;
    write_valid = '0;
    write = '0;
    release_valid = 1'b0;
    release_buffer = '0;
    load_valid = 1'b0;
    load = '0;
    engine_ready = '0;
    set_config(0);
    clear_model();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_ready("reset");

    // Random traffic under random quotas
    $display("[%0d] phase 1: random reserve, write, load and release", cycle);
    corrupt_pending = 1;
    run_cycles(20_000);
    drain();
    $display("[%0d] phase 1 done: %0d reservations, %0d loads (%0d soft, %0d hard), %0d verdicts",
             cycle, reservations, loads_done, soft_loads, hard_loads, verdict_releases);
    check(corrupt_seen > 0, "uncorrectable column reached an engine");
    check(max_parallel == NumEngines, $sformatf("%0d loads in parallel", max_parallel));

    // Reserves summing to 16 with one partition free to take the rest
    $display("[%0d] phase 2: reserves at their limit", cycle);
    set_config(1);
    favour_partition = 0;
    engine_ready_percent = 30;
    run_cycles(10_000);
    drain();

    // Partition 0 held at its quota while the others keep reserving
    $display("[%0d] phase 3: partition at its quota", cycle);
    set_config(2);
    favour_partition = 0;
    load_percent = 20;
    run_cycles(10_000);
    check(blocked_other > 0, "other partitions reserved while partition 0 was at its quota");
    load_percent = 60;
    engine_ready_percent = 80;
    drain();

    // Reset with loads in flight
    $display("[%0d] phase 4: reset in mid-load", cycle);
    set_config(0);
    favour_partition = -1;
    begin
      int guard = 0;
      while ((expected[0].size() + expected[1].size() + expected[2].size() +
              expected[3].size()) < 2 && guard < 20_000) begin
        run_cycles(1);
        guard++;
      end
      check(guard < 20_000, "loads in flight before reset");
    end
    @(negedge clk);
    rst_n = 1'b0;
    reserve_valid = 1'b0;
    release_valid = 1'b0;
    write_valid = '0;
    load_valid = 1'b0;
    clear_model();
    repeat (3) begin
      @(negedge clk);
      #1;
      check(can_reserve == '0 && !load_ready && engine_valid == '0, "ports closed in reset");
    end
    rst_n = 1'b1;
    wait_ready("reset in mid-load");
    run_cycles(10_000);
    drain();

    $display("[%0d] finished: %0d loads, %0d lanes checked, %0d verdict releases", cycle,
             loads_done, lanes_checked, verdict_releases);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "pgh_llr test failed");
    $finish;
  end

endmodule
