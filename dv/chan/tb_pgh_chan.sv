// Channel unit testbench

module tb_pgh_chan
  import pgh_pkg::*;
;

  localparam int unsigned Transfers = 3;
  localparam int unsigned WatchdogCycles = 700_000;
  localparam int unsigned MemoryErrorChannel = 5;
  localparam int unsigned MemoryErrorColumn = 37;
  localparam int unsigned DirectedChannel = 2;
  localparam int unsigned DirectedTimeout = 300;
  localparam int unsigned TrafficTimeout = 20000;

  // Read scenarios
  typedef enum int {
    Good,
    ErrorFlag,
    Short,
    Long,
    MemoryError,
    CenterError
  } scenario_e;

  class read_item;
    int channel;
    int sequence_number;
    read_command_t command;
    bit soft_read;
    int transfers;
    logic [ChannelBeatWidth-1:0] data[Transfers][];
    int length[Transfers];
    int error_beat[Transfers];
    int delivered[Transfers];
    bit memory_error;
    bit bound;
    buffer_t buffer;
    bit [NumColumns-1:0] written[2];
    read_status_e expected_status;
    read_status_e observed_status;
    logic [RequestTagWidth-1:0] tag;
    bit completed;
    int bad_writes;
    bit failed;
    longint unsigned sent_cycle;
    int zero_count;
  endclass

  logic clk;
  logic rst_n;

  logic [NumChannels-1:0] command_valid;
  logic [NumChannels-1:0] command_ready;
  read_command_t [NumChannels-1:0] command;
  logic [NumChannels-1:0] req_valid;
  logic [NumChannels-1:0] req_ready;
  nand_request_t [NumChannels-1:0] req;
  logic [NumChannels-1:0] data_valid;
  logic [NumChannels-1:0] data_ready;
  logic [NumChannels-1:0][ChannelBeatWidth-1:0] data;
  logic [NumChannels-1:0] data_last;
  logic [NumChannels-1:0] data_error;
  logic [NumPartitions-1:0] can_bind;
  logic bind_valid;
  partition_t bind_partition;
  buffer_t bind_buffer;
  logic [NumChannels-1:0] write_valid;
  buffer_write_t [NumChannels-1:0] write;
  logic done_valid;
  logic done_ready;
  read_done_t done;
  logic idle;
  logic [NumChannels-1:0][1:0] fault_count;
  logic [NumChannels-1:0][RequestTagWidth-1:0] data_tag;
  logic [ChanTimeoutWidth-1:0] chan_timeout;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  ram_event_t [NumChanRams-1:0] ram_event;
  logic tmr_mismatch;

  pgh_chan dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .command_valid_i    (command_valid),
      .command_ready_o    (command_ready),
      .command_i          (command),
      .chan_req_valid_o   (req_valid),
      .chan_req_ready_i   (req_ready),
      .chan_req_o         (req),
      .chan_data_valid_i  (data_valid),
      .chan_data_ready_o  (data_ready),
      .chan_data_i        (data),
      .chan_data_last_i   (data_last),
      .chan_data_error_i  (data_error),
      .chan_data_tag_i    (data_tag),
      .timeout_i          (chan_timeout),
      .can_bind_i         (can_bind),
      .bind_valid_o       (bind_valid),
      .bind_partition_o   (bind_partition),
      .bind_buffer_i      (bind_buffer),
      .write_valid_o      (write_valid),
      .write_o            (write),
      .done_valid_o       (done_valid),
      .done_ready_i       (done_ready),
      .done_o             (done),
      .idle_o             (idle),
      .fault_count_o      (fault_count),
      .ram_event_o        (ram_event),
      .tmr_mismatch_o     (tmr_mismatch)
  );

  // Merge the memory events
  always_comb begin
    ecc_corrected = 1'b0;
    ecc_uncorrectable = 1'b0;
    for (int unsigned ram = 0; ram < NumChanRams; ram++) begin
      ecc_corrected |= ram_event[ram].corrected;
      ecc_uncorrectable |= ram_event[ram].uncorrectable;
    end
  end

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  bit abort = 0;
  bit probing = 0;
  int reads_checked = 0;
  int writes_checked = 0;
  int max_outstanding[NumChannels];
  int outstanding[NumChannels];
  int next_sequence[NumChannels];
  int statuses_seen[3];
  int reads_held = 0;
  int idle_checks = 0;
  int waiting_done_checks = 0;
  int idle_failures = 0;
  bit hold_done = 0;
  int done_hold_cycles = 0;
  int partition_offset = 0;
  int pool_size = NumBuffers;
  int bind_gate_percent = 100;
  logic [NumPartitions-1:0] bind_gate;
  logic [NumBuffers-1:0] pool_busy;
  int binds = 0;
  int soft_binds = 0;
  bit bind_eligible[NumChannels];
  int bind_passes[NumChannels];
  int worst_passes = 0;
  int last_pick = -1;
  int bind_waits = 0;
  int wait_cycles = 0;
  read_item pending_request[NumChannels][$];
  read_item sent[NumChannels][$];
  read_item open_reads[NumChannels][$];
  read_item orphan[NumChannels][$];
  int model_beat[NumChannels];
  int model_transfer[NumChannels];
  int model_timer[NumChannels];
  bit model_dead[NumChannels];
  bit model_drop[NumChannels];
  logic [RequestTagWidth-1:0] model_drop_tag[NumChannels];
  int model_count[NumChannels];
  int next_tag[NumChannels];
  int faults_expected[NumChannels];
  int faults_seen[NumChannels];
  longint unsigned fault_cycle[NumChannels];
  longint unsigned last_beat_cycle[NumChannels];
  int framing_faults = 0;
  int timeout_faults = 0;
  int drop_runs = 0;
  int dropped_beats = 0;
  int orphan_binds = 0;
  read_item owed[NumChannels][$];
  read_item active[NumChannels][$];

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("[%0d] FAIL: watchdog expired", cycle);
      for (int channel = 0; channel < NumChannels; channel++) begin
        $display("  channel %0d: issued %0d, waiting %0d, owed %0d, in flight %0d", channel,
                 next_sequence[channel], pending_request[channel].size(), owed[channel].size(),
                 active[channel].size());
      end
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Build one read with its data and expected outcome
  function automatic read_item make_read(input int channel, input bit soft_read,
                                         input scenario_e scenario);
    read_item item = new();
    int victim;
    item.channel = channel;
    item.sequence_number = next_sequence[channel]++;
    item.soft_read = soft_read;
    item.transfers = soft_read ? 3 : 1;
    item.command.context_id = context_t'(channel * 16 + item.sequence_number % 16);
    item.command.step = soft_read ? StepSoft : step_t'($urandom_range(0, 7));
    item.command.partition = partition_t'((channel + partition_offset) % NumPartitions);
    item.command.request.address = nand_address_t'($urandom);
    item.command.request.kind = soft_read ? ReadSoft : ReadHard;
    item.command.request.offset = offset_t'($urandom);
    victim = $urandom_range(0, item.transfers - 1);
    for (int transfer = 0; transfer < Transfers; transfer++) begin
      item.length[transfer] = BeatsPerCodeword;
      item.error_beat[transfer] = -1;
      item.delivered[transfer] = 0;
    end
    case (scenario)
      ErrorFlag: item.error_beat[victim] = $urandom_range(0, BeatsPerCodeword - 1);
      CenterError: item.error_beat[0] = $urandom_range(0, 3);
      Short: item.length[victim] = $urandom_range(1, BeatsPerCodeword - 1);
      Long: item.length[victim] = BeatsPerCodeword + $urandom_range(1, 40);
      MemoryError: item.memory_error = 1'b1;
      default: ;
    endcase
    for (int transfer = 0; transfer < item.transfers; transfer++) begin
      item.data[transfer] = new[item.length[transfer]];
      for (int beat = 0; beat < item.length[transfer]; beat++) begin
        item.data[transfer][beat] = ChannelBeatWidth'($urandom);
      end
    end
    item.zero_count = 0;
    for (int beat = 0; beat < BeatsPerCodeword && beat < item.length[0]; beat++) begin
      item.zero_count += ChannelBeatWidth - $countones(item.data[0][beat]);
    end
    if (scenario inside {ErrorFlag, Short, Long, CenterError}) begin
      item.expected_status = ReadChannelError;
    end
    else if (scenario == MemoryError) item.expected_status = ReadMemoryError;
    else item.expected_status = ReadOk;
    return item;
  endfunction

  function automatic logic [Circulant-1:0] column_of(input read_item item, input int transfer,
                                                     input int column);
    logic [Circulant-1:0] word;
    for (int beat = 0; beat < BeatsPerColumn; beat++) begin
      word[beat*ChannelBeatWidth+:ChannelBeatWidth] =
          item.data[transfer][column * BeatsPerColumn + beat];
    end
    return word;
  endfunction

  // Name the stored merge plane words of the memory error channel
`ifdef PGH_SRAM_MACROS
`define MERGE_ARRAY dut.g_port[MemoryErrorChannel].u_port.u_merge.u_array.gen_macros
`define MERGE_COLUMN(column) \
  `MERGE_ARRAY.gen_row_tiles[0].gen_column_tiles[column].gen_256x48.u_macro.u_core.words_q
`endif

  // Flip one stored bit of a merge plane word
  task automatic flip_merge_bit(input int word, input int bit_index);
`ifdef PGH_SRAM_MACROS
    case (bit_index / 48)
      0: `MERGE_COLUMN(0)[word][bit_index%48] ^= 1'b1;
      1: `MERGE_COLUMN(1)[word][bit_index%48] ^= 1'b1;
      2: `MERGE_COLUMN(2)[word][bit_index%48] ^= 1'b1;
      default: $fatal(1, "merge plane has no stored bit %0d", bit_index);
    endcase
`else
    dut.g_port[MemoryErrorChannel].u_port.u_merge.u_array.words_q[word][bit_index] ^= 1'b1;
`endif
  endtask

  // Corrupt one merge plane word beyond correction
  task automatic corrupt_merge_word();
    flip_merge_bit(MemoryErrorColumn, 0);
    flip_merge_bit(MemoryErrorColumn, 1);
  endtask

  // Number the requests of a channel in the order the port takes their commands
  function automatic void take_tag(input read_item item);
    item.tag = RequestTagWidth'(next_tag[item.channel]);
    next_tag[item.channel] = (next_tag[item.channel] + 1) % (1 << RequestTagWidth);
  endfunction

  function automatic nand_request_t expected_request(input read_item item);
    nand_request_t request = item.command.request;
    request.tag = item.tag;
    return request;
  endfunction

  // Count the reads of a channel that the sequencer still owes data
  function automatic int live_owed(input int channel);
    int total = 0;
    foreach (owed[channel][index]) if (!owed[channel][index].failed) total++;
    return total;
  endfunction

  // Issue reads to one channel
  task automatic generate_reads(input int channel, input int count, input bit directed,
                                input bit at_once);
    scenario_e scenario;
    bit soft_read;
    read_item item;
    for (int index = 0; index < count && !abort; index++) begin
      soft_read = ($urandom_range(0, 99) < 35);
      scenario  = Good;
      if (directed) begin
        case (index)
          2: scenario = Short;
          5: scenario = Long;
          8: scenario = ErrorFlag;
          default: ;
        endcase
        if (channel == MemoryErrorChannel && index == 4) begin
          scenario  = MemoryError;
          soft_read = 1'b1;
        end
        if (index == 9) soft_read = 1'b1;
        if (index == 10) begin
          scenario  = CenterError;
          soft_read = 1'b1;
        end
      end
      item = make_read(channel, soft_read, scenario);
      if (!(at_once && index == 0)) @(negedge clk);
      command_valid[channel] = 1'b1;
      command[channel] = item.command;
      forever begin
        #1;
        if (abort) return;
        if (command_ready[channel]) break;
        @(negedge clk);
      end
      check(pending_request[channel].size() == 0 && sensing_reads(channel) == 0, $sformatf(
            "channel %0d took a command while a request was still sensing", channel));
      take_tag(item);
      pending_request[channel].push_back(item);
      active[channel].push_back(item);
      @(negedge clk);
      command_valid[channel] = 1'b0;
      command[channel] = read_command_t'({$urandom, $urandom});
      repeat ($urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 300)) @(negedge clk);
    end
  endtask

  // Bind buffers from a pool of pool_size as the buffer unit would
  // Each channel reads for its own partition, so the partition of a bind names the channel.
  always_comb begin
    int free_buffers;
    free_buffers = 0;
    bind_buffer = '0;
    for (int buffer = NumBuffers - 1; buffer >= 0; buffer--) begin
      if (buffer < pool_size && !pool_busy[buffer]) begin
        free_buffers++;
        bind_buffer = buffer_t'(buffer);
      end
    end
    can_bind = (free_buffers > 0) ? bind_gate : '0;
  end

  always @(negedge clk) begin
    for (int partition = 0; partition < NumPartitions; partition++) begin
      bind_gate[partition] = ($urandom_range(0, 99) < bind_gate_percent);
    end
  end

  // Ask for a buffer as a port does, for the round-robin bound
  function automatic bit wants_bind(input int channel);
    bit waiting;
    waiting = orphan[channel].size() != 0 ||
        (open_reads[channel].size() != 0 && !open_reads[channel][0].bound && data_valid[channel]);
    return waiting && can_bind[(channel + partition_offset) % NumPartitions];
  endfunction

  // Model the framing, timeout and tag rules of one channel
  // The model sees the handshakes of the cycle before the clock edge. It keeps its own list of
  // the reads whose requests were accepted and whose verdict is still open.
  function automatic void model_channel(input int channel);
    bit request_taken = req_valid[channel] && req_ready[channel];
    bit beat_taken = data_valid[channel] && data_ready[channel];
    bit presented_live = req_valid[channel] && !model_dead[channel];
    bit live = open_reads[channel].size() != 0 || presented_live;
    bit matching, data_now, waiting, fault_now, run_now;
    read_item item;

    // Check the fault count of the cycle before
    check(fault_count[channel] == 2'(model_count[channel]), $sformatf(
          "channel %0d fault count %0d, model %0d", channel, fault_count[channel],
          model_count[channel]));
    if (fault_count[channel] != '0) begin
      faults_seen[channel] += int'(fault_count[channel]);
      fault_cycle[channel] = cycle - 1;
    end

    // Time out on the count of earlier cycles, before any beat of this cycle
    fault_now = live && chan_timeout != '0 && model_timer[channel] >= int'(chan_timeout);
    if (fault_now) timeout_faults++;

    // Take the beat of the oldest live read, drop every other
    matching = !fault_now && open_reads[channel].size() != 0 &&
        data_tag[channel] == open_reads[channel][0].tag;
    data_now = matching && beat_taken;
    waiting = matching && data_valid[channel] && !data_ready[channel];
    if (waiting) check(!open_reads[channel][0].bound, $sformatf(
          "channel %0d held a beat of a bound read", channel));
    if (data_valid[channel] && !matching) begin
      check(data_ready[channel], $sformatf("channel %0d refused a beat to drop", channel));
    end
    run_now = 1'b0;
    if (beat_taken && !data_now) begin
      dropped_beats++;
      if (!model_drop[channel] || data_tag[channel] != model_drop_tag[channel]) begin
        run_now = 1'b1;
        drop_runs++;
      end
      model_drop[channel] = 1'b1;
      model_drop_tag[channel] = data_tag[channel];
    end
    if (data_now) begin
      model_drop[channel] = 1'b0;
      item = open_reads[channel][0];
      model_beat[channel]++;
      last_beat_cycle[channel] = cycle;
      if (data_last[channel] != (model_beat[channel] == BeatsPerCodeword)) begin
        fault_now = 1'b1;
        framing_faults++;
      end else if (data_last[channel]) begin
        model_beat[channel] = 0;
        model_transfer[channel]++;
        if (model_transfer[channel] == item.transfers) begin
          void'(open_reads[channel].pop_front());
          model_transfer[channel] = 0;
        end
      end
    end

    // Count, clear or hold the timer
    if (!live || request_taken || data_now || fault_now) begin
      model_timer[channel] = 0;
    end else if (!waiting) begin
      model_timer[channel]++;
    end

    // Accept a request, a failed one without a read to receive
    if (request_taken) begin
      if (sent[channel].size() == 0) begin
        check(1'b0, $sformatf("channel %0d request taken with no read sent", channel));
      end else begin
        item = sent[channel].pop_front();
        item.sent_cycle = cycle;
        if (model_dead[channel]) begin
          check(item.failed, $sformatf("channel %0d failed request not failed", channel));
        end else begin
          open_reads[channel].push_back(item);
        end
      end
      model_dead[channel] = 1'b0;
    end

    // Fail every read accepted or presented, and keep the presented request
    if (fault_now) begin
      if (req_valid[channel] && !request_taken && !model_dead[channel]) begin
        if (pending_request[channel].size() == 0) begin
          check(1'b0, $sformatf("channel %0d presents a request with no command", channel));
        end else begin
          open_reads[channel].push_back(pending_request[channel][0]);
        end
        model_dead[channel] = 1'b1;
      end
      foreach (open_reads[channel][index]) begin
        item = open_reads[channel][index];
        item.failed = 1'b1;
        item.expected_status = ReadChannelError;
        if (!item.bound) orphan[channel].push_back(item);
      end
      check(orphan[channel].size() <= 1, $sformatf("channel %0d has %0d reads without a buffer",
                                                   channel, orphan[channel].size()));
      open_reads[channel].delete();
      model_beat[channel] = 0;
      model_transfer[channel] = 0;
      model_timer[channel] = 0;
    end
    model_count[channel] = int'(fault_now) + int'(run_now);
    faults_expected[channel] += model_count[channel];
  endfunction

  function automatic void reset_model();
    for (int channel = 0; channel < NumChannels; channel++) begin
      sent[channel].delete();
      open_reads[channel].delete();
      orphan[channel].delete();
      model_beat[channel] = 0;
      model_transfer[channel] = 0;
      model_timer[channel] = 0;
      model_dead[channel] = 1'b0;
      model_drop[channel] = 1'b0;
      model_drop_tag[channel] = '0;
      model_count[channel] = 0;
      next_tag[channel] = 0;
    end
  endfunction


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_busy <= '0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        bind_eligible[channel] = 1'b0;
        bind_passes[channel] = 0;
      end
      last_pick = -1;
      reset_model();
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) model_channel(channel);

      // A channel that could bind is passed over by at most seven picks of other channels.
      // The pick in flight is left out of the next pick, so that pick does not count.
      if (dut.bind_q.valid) begin
        automatic int picked = int'(dut.bind_q.channel);
        for (int other = 0; other < NumChannels; other++) begin
          if (other == picked) begin
            check(bind_passes[other] < NumChannels, $sformatf(
                  "channel %0d picked after %0d picks of other channels", other,
                  bind_passes[other]));
            if (bind_passes[other] > worst_passes) worst_passes = bind_passes[other];
            bind_passes[other] = 0;
          end else if (!bind_eligible[other]) begin
            bind_passes[other] = 0;
          end else if (other != last_pick) begin
            bind_passes[other]++;
          end
        end
        last_pick = picked;
      end else begin
        last_pick = -1;
      end

      if (bind_valid) begin
        automatic int channel =
            (int'(bind_partition) + NumPartitions - partition_offset) % NumPartitions;
        binds++;
        check(can_bind[bind_partition], $sformatf("bind for partition %0d while refused",
                                                   bind_partition));
        check(!pool_busy[bind_buffer], $sformatf("buffer %0d bound twice", bind_buffer));
        if (orphan[channel].size() != 0) begin
          // A read failed before its first beat binds for its verdict alone
          automatic read_item item = orphan[channel].pop_front();
          check(item.failed && !item.bound, $sformatf("channel %0d orphan bind", channel));
          item.bound = 1'b1;
          item.buffer = bind_buffer;
          orphan_binds++;
        end else if (open_reads[channel].size() == 0) begin
          check(1'b0, $sformatf("bind for channel %0d with no read owed", channel));
        end else begin
          automatic read_item item = open_reads[channel][0];
          check(!item.bound && model_beat[channel] == 0 && model_transfer[channel] == 0 &&
                    data_valid[channel],
                $sformatf("channel %0d binds other than at the first beat of a read", channel));
          if (item.soft_read) soft_binds++;
          item.bound  = 1'b1;
          item.buffer = bind_buffer;
        end
        pool_busy[bind_buffer] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        check(pool_busy[done.buffer], $sformatf("completion names free buffer %0d", done.buffer));
        pool_busy[done.buffer] <= 1'b0;
      end

      // Note who could bind in this cycle, where the pick for the bind after next is made
      for (int channel = 0; channel < NumChannels; channel++) begin
        bind_eligible[channel] = wants_bind(channel);
      end
    end
  end

  // Accept requests on one channel
  task automatic sequence_requests(input int channel);
    read_item item;
    while (!abort) begin
      @(negedge clk);
      req_ready[channel] = ($urandom_range(0, 3) != 0);
      #1;
      if (req_valid[channel] && req_ready[channel]) begin
        if (pending_request[channel].size() == 0) begin
          check(1'b0, $sformatf("channel %0d request without a command", channel));
        end else begin
          item = pending_request[channel].pop_front();
          check(req[channel] == expected_request(item), $sformatf(
                "channel %0d request payload %h, expected %h",
                channel,
                req[channel],
                expected_request(item)
                ));
          owed[channel].push_back(item);
          sent[channel].push_back(item);
          outstanding[channel]++;
          check(live_owed(channel) <= MaxOutstandingReads, $sformatf(
                "channel %0d has %0d live requests outstanding", channel, live_owed(channel)));
          if (live_owed(channel) > max_outstanding[channel]) begin
            max_outstanding[channel] = live_owed(channel);
          end
        end
      end
    end
  endtask

  // Return the transfers of one channel in request order
  task automatic sequence_data(input int channel);
    read_item item;
    while (!abort) begin
      @(negedge clk);
      if (owed[channel].size() == 0) continue;
      item = owed[channel][0];

      // Skip a read that a fault failed before its data, as a sequencer that was reset would
      if (item.failed) begin
        void'(owed[channel].pop_front());
        outstanding[channel]--;
        continue;
      end
      repeat ($urandom_range(0, 60)) @(negedge clk);
      for (int transfer = 0; transfer < item.transfers; transfer++) begin
        for (int beat = 0; beat < item.length[transfer]; beat++) begin
          automatic bit waited = 1'b0;
          if ($urandom_range(0, 3) == 0) begin
            data_valid[channel] = 1'b0;
            repeat ($urandom_range(1, 4)) @(negedge clk);
          end
          data_valid[channel] = 1'b1;
          data_tag[channel] = item.tag;
          data[channel] = item.data[transfer][beat];
          data_last[channel] = (beat == item.length[transfer] - 1);
          data_error[channel] = (beat == item.error_beat[transfer]);
          forever begin
            #1;
            if (abort) begin
              data_valid[channel] = 1'b0;
              return;
            end
            if (data_ready[channel]) break;
            if (!item.bound && !can_bind[item.command.partition]) begin
              waited = 1'b1;
              wait_cycles++;
            end
            @(negedge clk);
          end
          check(item.bound || item.failed, $sformatf(
                "channel %0d took a beat before its buffer was bound", channel));
          if (waited) bind_waits++;
          item.delivered[transfer] = beat + 1;
          @(negedge clk);
        end
        data_valid[channel] = 1'b0;
        data_last[channel]  = 1'b0;
        data_error[channel] = 1'b0;
        if (item.memory_error && transfer == 1) begin
          repeat (8) @(negedge clk);
          corrupt_merge_word();
        end
      end
      void'(owed[channel].pop_front());
      outstanding[channel]--;
    end
  endtask

  // Check column writes against the data sent
  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (write_valid[channel]) begin
          automatic read_item owner = null;
          automatic int column = int'(write[channel].column);
          foreach (active[channel][index]) begin
            if (active[channel][index].bound &&
                active[channel][index].buffer == write[channel].buffer) begin
              owner = active[channel][index];
            end
          end
          writes_checked++;
          if (owner == null) begin
            check(
                1'b0, $sformatf(
                "channel %0d wrote buffer %0d of no read in flight", channel, write[channel].buffer
                ));
          end else if (column >= NumColumns) begin
            check(1'b0, $sformatf("channel %0d wrote column %0d", channel, column));
          end else if (!write[channel].plane) begin
            // A misframed read may write shifted data, so data faults count against the read
            // and fail the test only if it completes as OK
            check(!owner.written[0][column], $sformatf("channel %0d plane 0 column %0d twice",
                                                       channel, column));
            if (owner.delivered[0] < (column + 1) * BeatsPerColumn ||
                write[channel].data != column_of(owner, 0, column)) begin
              owner.bad_writes++;
            end
            owner.written[0][column] = 1'b1;
          end else begin
            check(owner.soft_read && !owner.written[1][column], $sformatf(
                  "channel %0d plane 1 column %0d twice or of a hard read", channel, column));
            if (owner.delivered[1] < BeatsPerCodeword ||
                owner.delivered[2] < (column + 1) * BeatsPerColumn ||
                write[channel].data != ~(column_of(owner, 1, column) ^
                                         column_of(owner, 2, column))) begin
              owner.bad_writes++;
            end
            owner.written[1][column] = 1'b1;
          end
        end
      end
    end
  end

  // Check read completions
  always @(negedge clk) begin
    #2;
    if (rst_n && done_valid && done_ready) begin
      automatic int channel = int'(done.context_id) / 16;
      automatic read_item item;
      if (active[channel].size() == 0) begin
        check(1'b0, $sformatf("completion for context %0d with no read", done.context_id));
      end else begin
        item = active[channel].pop_front();
        item.completed = 1'b1;
        item.observed_status = done.status;
        check(
            done.context_id == item.command.context_id && done.step == item.command.step &&
              item.bound && done.buffer == item.buffer,
            $sformatf("channel %0d completion out of order or wrong fields", channel));
        check(done.status == item.expected_status, $sformatf(
              "channel %0d read %0d status %s, expected %s",
              channel,
              item.sequence_number,
              done.status.name(),
              item.expected_status.name()
              ));
        statuses_seen[done.status]++;
        if (item.expected_status == ReadOk) begin
          check(
              done.zero_count == ZeroCountWidth'(item.zero_count), $sformatf(
              "channel %0d zero count %0d, expected %0d", channel, done.zero_count, item.zero_count
              ));
        end
        if (item.expected_status == ReadOk) begin
          check(item.bad_writes == 0, $sformatf("channel %0d read %0d wrote %0d wrong columns",
                                                channel, item.sequence_number, item.bad_writes));
          check(&item.written[0], $sformatf("channel %0d plane 0 incomplete", channel));
          if (item.soft_read) begin
            check(&item.written[1], $sformatf("channel %0d plane 1 incomplete", channel));
          end
        end
        reads_checked++;
      end
    end
  end

  // Count cycles with a copy mismatch
  int mismatch_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && tmr_mismatch) mismatch_cycles <= mismatch_cycles + 1;
  end

  // Check that nothing is accepted in reset
  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      if (command_ready != '0 || data_ready != '0 || req_valid != '0 || write_valid != '0 ||
          done_valid || bind_valid) begin
        check(1'b0, "port active during reset");
      end
    end
  end

  // Hand over completions, in long stalls while hold_done is set
  always @(negedge clk) begin
    if (!hold_done) begin
      done_ready = ($urandom_range(0, 2) != 0);
    end else if (done_hold_cycles > 0) begin
      done_ready = 1'b0;
      done_hold_cycles--;
    end else begin
      done_ready = 1'b1;
      if ($urandom_range(0, 7) == 0) done_hold_cycles = $urandom_range(200, 3000);
    end
  end

  // Count reads taken and not yet handed over
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_held <= 0;
    end else begin
      reads_held <= reads_held + $countones(command_valid & command_ready) -
          int'(done_valid && done_ready);
    end
  end

  // Check that idle stays low while a read is held
  always @(negedge clk) begin
    #3;
    if (rst_n && reads_held > 0) begin
      idle_checks++;
      if (done_valid && !done_ready) waiting_done_checks++;
      // Report only the first cycles of a long violation to keep the log short
      if (idle) begin
        idle_failures++;
        failed++;
        if (idle_failures <= 10) begin
          $display("[%0d] FAIL: idle with %0d reads held, completion waiting %0d", cycle,
                   reads_held, done_valid);
        end
      end
    end
  end

  // Count requests whose final transfer has not started
  function automatic int sensing_reads(input int channel);
    int total = 0;
    foreach (owed[channel][index])
      if (!owed[channel][index].failed &&
          owed[channel][index].delivered[owed[channel][index].transfers-1] == 0) begin
        total++;
      end
    return total;
  endfunction

  function automatic int reads_in_flight();
    int total = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      total += active[channel].size();
    end
    return total;
  endfunction

  // Run reads on every channel until they finish or the run is cut
  task automatic run_traffic(input int count, input bit directed, input int cut_after,
                             input bit at_once);
    abort = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      automatic int index = channel;
      fork
        generate_reads(index, count, directed, at_once);
        sequence_requests(index);
        sequence_data(index);
      join_none
    end
    if (cut_after > 0) begin
      repeat (cut_after) @(negedge clk);
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        while (next_sequence[channel] < count) @(negedge clk);
      end
      while (reads_in_flight() != 0) @(negedge clk);
    end
    abort = 1;
    wait fork;
    abort = 0;
  endtask

  task automatic clear_ports();
    command_valid = '0;
    data_valid = '0;
    data_last = '0;
    data_error = '0;
  endtask

  task automatic expect_idle(input string phase);
    repeat (4) @(negedge clk);
    #2;
    check(idle, $sformatf("idle after %s", phase));
  endtask

  function automatic int total_faults(input bit seen);
    int total = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      total += seen ? faults_seen[channel] : faults_expected[channel];
    end
    return total;
  endfunction

  // Offer one command and wait until the port takes it
  task automatic offer_command(input read_item item);
    automatic int channel = item.channel;
    @(negedge clk);
    command_valid[channel] = 1'b1;
    command[channel] = item.command;
    forever begin
      #1;
      if (command_ready[channel]) break;
      @(negedge clk);
    end
    take_tag(item);
    pending_request[channel].push_back(item);
    active[channel].push_back(item);
    @(negedge clk);
    command_valid[channel] = 1'b0;
  endtask

  // Accept the next request of a channel, with ready held high until it comes
  task automatic take_request(input int channel);
    read_item item;
    forever begin
      @(negedge clk);
      req_ready[channel] = 1'b1;
      #1;
      if (req_valid[channel]) break;
    end
    item = pending_request[channel].pop_front();
    check(req[channel] == expected_request(item), $sformatf(
          "channel %0d directed request payload", channel));
    sent[channel].push_back(item);
    @(negedge clk);
    req_ready[channel] = 1'b0;
  endtask

  // Present beats of one transfer, with a last flag on beat last_at and on beat extra_last
  task automatic send_beats(input read_item item, input int transfer, input int count,
                            input int last_at, input int extra_last, input int start = 0);
    automatic int channel = item.channel;
    for (int beat = start; beat < start + count; beat++) begin
      data_valid[channel] = 1'b1;
      data_tag[channel] = item.tag;
      data[channel] = (beat < item.length[transfer]) ? item.data[transfer][beat] :
          ChannelBeatWidth'($urandom);
      data_last[channel] = (beat == last_at) || (beat == extra_last);
      data_error[channel] = 1'b0;
      forever begin
        #1;
        if (data_ready[channel]) break;
        @(negedge clk);
      end
      if (beat < item.length[transfer]) item.delivered[transfer] = beat + 1;
      @(negedge clk);
    end
    data_valid[channel] = 1'b0;
    data_last[channel]  = 1'b0;
  endtask

  // Present beats that belong to no read
  task automatic send_junk(input int channel, input int count, input int tag);
    for (int beat = 0; beat < count; beat++) begin
      data_valid[channel] = 1'b1;
      data_tag[channel] = RequestTagWidth'(tag);
      data[channel] = ChannelBeatWidth'($urandom);
      data_last[channel] = (beat == count - 1);
      forever begin
        #1;
        if (data_ready[channel]) break;
        @(negedge clk);
      end
      @(negedge clk);
    end
    data_valid[channel] = 1'b0;
    data_last[channel]  = 1'b0;
  endtask

  // Read one codeword normally from command to last beat
  task automatic normal_read(input int channel, input bit soft_read, output read_item item);
    item = make_read(channel, soft_read, Good);
    offer_command(item);
    take_request(channel);
    for (int transfer = 0; transfer < item.transfers; transfer++) begin
      send_beats(item, transfer, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  // Wait for every verdict of a channel
  task automatic settle(input int channel);
    while (active[channel].size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Check the outcome of one directed case
  task automatic expect_case(input string name, input read_item reads[$],
                             input read_status_e statuses[$], input int faults_before,
                             input int channel, input int faults_added);
    foreach (reads[index]) begin
      check(reads[index].completed, $sformatf("%s: read %0d has no verdict", name, index));
      check(reads[index].observed_status == statuses[index], $sformatf(
            "%s: read %0d status %s, expected %s", name, index,
            reads[index].observed_status.name(), statuses[index].name()));
    end
    check(faults_seen[channel] == faults_before + faults_added, $sformatf(
          "%s: %0d faults, expected %0d", name, faults_seen[channel] - faults_before,
          faults_added));
    check(pool_busy == '0, $sformatf("%s: buffers %h still bound", name, pool_busy));
    $display("[%0d] %s: %0d reads, %0d faults", cycle, name, reads.size(),
             faults_seen[channel] - faults_before);
  endtask

  initial begin
    void'($urandom(32'd1184));
    rst_n = 1'b0;
    command_valid = '0;
    command = '0;
    req_ready = '0;
    data_valid = '0;
    data = '0;
    data_tag = '0;
    data_last = '0;
    data_error = '0;
    done_ready = 1'b0;
    bind_gate = '1;
    chan_timeout = ChanTimeoutWidth'(TrafficTimeout);
    for (int channel = 0; channel < NumChannels; channel++) begin
      max_outstanding[channel] = 0;
      outstanding[channel] = 0;
      next_sequence[channel] = 0;
    end
    statuses_seen = '{default: 0};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random and directed reads on all channels
    $display("[%0d] phase 1: random hard and soft reads, errors, eight channels", cycle);
    run_traffic(12, 1'b1, 0, 1'b0);
    $display("[%0d] phase 1 done: %0d reads, %0d column writes checked", cycle, reads_checked,
             writes_checked);
    for (int channel = 0; channel < NumChannels; channel++) begin
      check(max_outstanding[channel] == MaxOutstandingReads, $sformatf(
            "channel %0d reached %0d outstanding", channel, max_outstanding[channel]));
    end
    check(
        statuses_seen[ReadOk] > 0 && statuses_seen[ReadChannelError] > 0 &&
          statuses_seen[ReadMemoryError] == 1,
        "every read status seen");
    expect_idle("phase 1");

    // Offer beats while nothing is owed
    $display("[%0d] phase 2: stray beats on every channel with nothing owed", cycle);
    begin
      int faults_before[NumChannels];
      for (int channel = 0; channel < NumChannels; channel++) begin
        faults_before[channel] = faults_seen[channel];
      end
      @(negedge clk);
      data_valid = '1;
      data_last  = '1;
      repeat (20) begin
        #1;
        check(data_ready == '1, "stray beat refused");
        @(negedge clk);
      end
      clear_ports();
      repeat (2) @(negedge clk);
      for (int channel = 0; channel < NumChannels; channel++) begin
        check(faults_seen[channel] == faults_before[channel] + 1, $sformatf(
              "channel %0d counted %0d faults for one stray burst", channel,
              faults_seen[channel] - faults_before[channel]));
      end
    end

    // Share three buffers among eight channels, with partitions refused at random
    $display("[%0d] phase 3: transfers wait for a buffer", cycle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    reads_checked = 0;
    partition_offset = 3;
    pool_size = 3;
    bind_gate_percent = 70;
    run_traffic(12, 1'b1, 0, 1'b0);
    $display("[%0d] phase 3 done: %0d reads, %0d binds, %0d waited %0d cycles", cycle,
             reads_checked, binds, bind_waits, wait_cycles);
    $display("[%0d] at most %0d picks of other channels passed a waiting channel", cycle,
             worst_passes);
    check(worst_passes > 0, "picks passed a waiting channel");
    check(reads_checked == 12 * NumChannels, "all reads that waited for a buffer completed");
    check(bind_waits > NumChannels, $sformatf("only %0d transfers waited for a buffer",
                                              bind_waits));
    check(soft_binds > NumChannels, $sformatf("only %0d soft reads bound at the center transfer",
                                              soft_binds));
    expect_idle("phase 3");

    // Share three buffers with every partition allowed, so that a channel waits only for
    // the binds of the others
    $display("[%0d] phase 3b: transfers wait for a buffer in round-robin order", cycle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    reads_checked = 0;
    worst_passes = 0;
    bind_gate_percent = 100;
    run_traffic(8, 1'b0, 0, 1'b0);
    $display("[%0d] phase 3b done: %0d reads, at most %0d picks passed a waiting channel",
             cycle, reads_checked, worst_passes);
    check(reads_checked == 8 * NumChannels, "all reads in round-robin order completed");
    check(worst_passes >= NumChannels / 2, $sformatf(
          "only %0d picks passed a waiting channel with every partition allowed", worst_passes));
    expect_idle("phase 3b");
    pool_size = NumBuffers;
    partition_offset = 0;

    // Reset in the middle of transfers, with every channel's next transfer refused a buffer
    $display("[%0d] phase 4: reset in mid-transfer with transfers waiting", cycle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    begin
      int waiting_channels = 0;
      fork
        run_traffic(6, 1'b0, 3000, 1'b0);
        begin
          repeat (1000) @(negedge clk);
          pool_size = 0;
          repeat (1900) @(negedge clk);
          #1;
          for (int channel = 0; channel < NumChannels; channel++) begin
            if (data_valid[channel] && !data_ready[channel]) waiting_channels++;
          end
        end
      join
      check(reads_in_flight() > 0, "reads in flight at reset");
      check(waiting_channels > 0, $sformatf("%0d transfers waiting for a buffer before reset",
                                            waiting_channels));
    end
    @(negedge clk);
    rst_n = 1'b0;
    clear_ports();
    for (int channel = 0; channel < NumChannels; channel++) begin
      pending_request[channel].delete();
      owed[channel].delete();
      active[channel].delete();
      outstanding[channel] = 0;
    end
    repeat (3) @(negedge clk);
    pool_size = NumBuffers;

    // Command in the first cycle after reset
    $display("[%0d] phase 5: commands from the first cycle after reset", cycle);
    rst_n = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    reads_checked = 0;
    run_traffic(4, 1'b0, 0, 1'b1);
    check(reads_checked == 4 * NumChannels, "all reads after reset completed");
    expect_idle("phase 5");

    // Hold completions back so that transfers arrive behind a finished read
    $display("[%0d] phase 6: completions held back for up to 3000 cycles", cycle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    reads_checked = 0;
    waiting_done_checks = 0;
    hold_done = 1'b1;
    done_hold_cycles = 1500;
    run_traffic(8, 1'b0, 0, 1'b0);
    hold_done = 1'b0;
    check(reads_checked == 8 * NumChannels, "all reads with held completions completed");
    check(waiting_done_checks > 1000, $sformatf(
          "only %0d cycles with a completion held back", waiting_done_checks));
    $display("[%0d] phase 6 done: %0d reads, idle checked low in %0d cycles", cycle, reads_checked,
             idle_checks);
    expect_idle("phase 6");

    // Invert one copy of the held request and of the completion while reads run
    $display("[%0d] phase 7: upset of one TMR copy in a port and in the completion", cycle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_sequence[channel] = 0;
    end
    reads_checked = 0;
    check(mismatch_cycles == 0, $sformatf("%0d mismatch cycles before the upsets", mismatch_cycles
          ));
    fork
      run_traffic(6, 1'b0, 0, 1'b0);
      begin
        while (!req_valid[3]) @(negedge clk);
        dut.g_port[3].u_port.u_held.u_copy_b.copy_q = ~dut.g_port[3].u_port.u_held.u_copy_b.copy_q;
        $display("[%0d] inverted the held request copy of channel 3", cycle);
        @(negedge clk);
        while (!done_valid) @(negedge clk);
        dut.u_done.u_copy_b.copy_q = ~dut.u_done.u_copy_b.copy_q;
        $display("[%0d] inverted the completion copy", cycle);
      end
    join
    check(reads_checked == 6 * NumChannels, "all reads with upsets completed");
    check(mismatch_cycles == 2, $sformatf(
          "%0d mismatch cycles after two upsets, expected 2", mismatch_cycles));
    expect_idle("phase 7");

    // Directed channel faults on one channel, with a short timeout
    $display("[%0d] phase 8: channel faults on channel %0d, CHAN_TIMEOUT %0d", cycle,
             DirectedChannel, DirectedTimeout);
    chan_timeout = ChanTimeoutWidth'(DirectedTimeout);
    req_ready = '0;
    done_ready = 1'b1;
    begin
      automatic int channel = DirectedChannel;
      read_item first, second, third;
      int faults_start;
      longint unsigned stop_cycle;

      // Missing last, the rest of the transfer dropped, then ordinary reads
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_beats(first, 0, BeatsPerCodeword + 24, BeatsPerCodeword + 23, -1);
      normal_read(channel, 1'b0, second);
      normal_read(channel, 1'b1, third);
      settle(channel);
      expect_case("missing last", '{first, second, third}, '{ReadChannelError, ReadOk, ReadOk},
                  faults_start, channel, 2);

      // Early last
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_beats(first, 0, 500, 499, -1);
      normal_read(channel, 1'b0, second);
      settle(channel);
      expect_case("early last", '{first, second}, '{ReadChannelError, ReadOk}, faults_start,
                  channel, 1);

      // Extra last in the middle of a full transfer
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_beats(first, 0, BeatsPerCodeword, BeatsPerCodeword - 1, 600);
      normal_read(channel, 1'b0, second);
      settle(channel);
      expect_case("extra last", '{first, second}, '{ReadChannelError, ReadOk}, faults_start,
                  channel, 2);

      // Sequencer stops in mid-transfer
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_beats(first, 0, 700, -1, -1);
      stop_cycle = last_beat_cycle[channel];
      while (faults_seen[channel] == faults_start) @(negedge clk);
      check(fault_cycle[channel] == stop_cycle + DirectedTimeout + 1, $sformatf(
            "stop: timeout %0d cycles after the last beat, expected %0d",
            fault_cycle[channel] - stop_cycle, DirectedTimeout + 1));
      normal_read(channel, 1'b0, second);
      settle(channel);
      expect_case("stop in mid-transfer", '{first, second}, '{ReadChannelError, ReadOk},
                  faults_start, channel, 1);

      // Request never answered, so the read binds for its verdict only
      faults_start = faults_seen[channel];
      begin
        int binds_before;
        binds_before = orphan_binds;
        first = make_read(channel, 1'b0, Good);
        offer_command(first);
        take_request(channel);
        while (faults_seen[channel] == faults_start) @(negedge clk);
        check(fault_cycle[channel] == first.sent_cycle + DirectedTimeout + 1, $sformatf(
              "no answer: timeout %0d cycles after the request, expected %0d",
              fault_cycle[channel] - first.sent_cycle, DirectedTimeout + 1));
        normal_read(channel, 1'b1, second);
        settle(channel);
        check(orphan_binds == binds_before + 1, "no answer: read bound for its verdict");
      end
      expect_case("no answer", '{first, second}, '{ReadChannelError, ReadOk}, faults_start,
                  channel, 1);

      // Request presented and never accepted, then accepted with its data dropped
      faults_start = faults_seen[channel];
      begin
        longint unsigned presented;
        first = make_read(channel, 1'b0, Good);
        offer_command(first);
        presented = cycle;
        while (faults_seen[channel] == faults_start) @(negedge clk);
        check(fault_cycle[channel] == presented + DirectedTimeout, $sformatf(
              "not accepted: timeout %0d cycles after the request was presented, expected %0d",
              fault_cycle[channel] - presented, DirectedTimeout));
        repeat (DirectedTimeout * 2) @(negedge clk);
        check(req_valid[channel], "not accepted: failed request no longer presented");
        check(faults_seen[channel] == faults_start + 1, "not accepted: failed request timed out twice");
        take_request(channel);
        send_beats(first, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
        normal_read(channel, 1'b0, second);
        settle(channel);
      end
      expect_case("request not accepted", '{first, second}, '{ReadChannelError, ReadOk},
                  faults_start, channel, 2);

      // Stray beats with nothing owed, counted once per run
      faults_start = faults_seen[channel];
      @(negedge clk);
      send_junk(channel, 5, 5);
      repeat (DirectedTimeout / 2) @(negedge clk);
      send_junk(channel, 3, 5);
      send_junk(channel, 2, 6);
      normal_read(channel, 1'b0, second);
      send_junk(channel, 1, 6);
      settle(channel);
      expect_case("stray beats", '{second}, '{ReadOk}, faults_start, channel, 3);

      // Late transfer of a timed-out read ahead of the next read's data
      // Dropped beats do not hold the timer, so with a timeout shorter than the late transfer
      // the next read times out too, and its own data is dropped after it.
      for (int longer = 0; longer < 2; longer++) begin
        faults_start = faults_seen[channel];
        first = make_read(channel, 1'b0, Good);
        second = make_read(channel, 1'b0, Good);
        offer_command(first);
        take_request(channel);
        while (faults_seen[channel] == faults_start) @(negedge clk);
        if (longer) chan_timeout = ChanTimeoutWidth'(2 * BeatsPerCodeword);
        offer_command(second);
        take_request(channel);
        send_beats(first, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
        send_beats(second, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
        settle(channel);
        chan_timeout = ChanTimeoutWidth'(DirectedTimeout);
        if (longer) begin
          expect_case("beats after a timeout", '{first, second}, '{ReadChannelError, ReadOk},
                      faults_start, channel, 2);
        end else begin
          expect_case("beats after a timeout, next read timed out", '{first, second},
                      '{ReadChannelError, ReadChannelError}, faults_start, channel, 4);
        end
      end

      // Timeout in each transfer of a soft sense
      for (int stopped = 0; stopped < Transfers; stopped++) begin
        faults_start = faults_seen[channel];
        first = make_read(channel, 1'b1, Good);
        offer_command(first);
        take_request(channel);
        for (int transfer = 0; transfer < stopped; transfer++) begin
          send_beats(first, transfer, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
        end
        send_beats(first, stopped, 300 + 100 * stopped, -1, -1);
        while (faults_seen[channel] == faults_start) @(negedge clk);
        normal_read(channel, 1'b1, second);
        settle(channel);
        expect_case($sformatf("soft sense stopped in transfer %0d", stopped), '{first, second},
                    '{ReadChannelError, ReadOk}, faults_start, channel, 1);
      end

      // Fault while two requests are outstanding, the second one's data dropped later
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      second = make_read(channel, 1'b1, Good);
      offer_command(first);
      take_request(channel);
      fork
        send_beats(first, 0, 900, 899, -1);
        begin
          offer_command(second);
          take_request(channel);
        end
      join
      check(second.sent_cycle < last_beat_cycle[channel], "two owed: second request taken late");
      send_beats(second, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
      normal_read(channel, 1'b0, third);
      settle(channel);
      expect_case("two outstanding", '{first, second, third},
                  '{ReadChannelError, ReadChannelError, ReadOk}, faults_start, channel, 2);

      // Fault while the second request is presented
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      second = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      fork
        send_beats(first, 0, 900, 899, -1);
        offer_command(second);
      join
      check(req_valid[channel], "presented at fault: request withdrawn");
      take_request(channel);
      send_beats(second, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
      normal_read(channel, 1'b0, third);
      settle(channel);
      expect_case("presented at fault", '{first, second, third},
                  '{ReadChannelError, ReadChannelError, ReadOk}, faults_start, channel, 2);

      // Request accepted in the cycle of a timeout
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      second = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_beats(first, 0, 100, -1, -1);
      offer_command(second);
      stop_cycle = last_beat_cycle[channel];
      while (cycle != stop_cycle + DirectedTimeout + 1) @(negedge clk);
      req_ready[channel] = 1'b1;
      #1;
      check(req_valid[channel], "timeout meets request: request not presented");
      void'(pending_request[channel].pop_front());
      sent[channel].push_back(second);
      @(negedge clk);
      req_ready[channel] = 1'b0;
      normal_read(channel, 1'b0, third);
      settle(channel);
      check(second.sent_cycle == fault_cycle[channel], "timeout meets request: cycles differ");
      expect_case("request in the timeout cycle", '{first, second, third},
                  '{ReadChannelError, ReadChannelError, ReadOk}, faults_start, channel, 1);

      // Beats with a stale tag ahead of the read's own
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      send_junk(channel, 10, int'(first.tag) ^ 3);
      send_beats(first, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
      settle(channel);
      expect_case("stale tag", '{first}, '{ReadOk}, faults_start, channel, 1);

      // First beat presented in the cycle its request is accepted
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      fork
        take_request(channel);
        begin
          @(negedge clk);
          send_beats(first, 0, BeatsPerCodeword, BeatsPerCodeword - 1, -1);
        end
      join
      settle(channel);
      expect_case("beat in the request cycle", '{first}, '{ReadChannelError}, faults_start,
                  channel, 2);

      // A disabled timer waits for ever
      chan_timeout = '0;
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      repeat (4 * DirectedTimeout) @(negedge clk);
      take_request(channel);
      repeat (4 * DirectedTimeout) @(negedge clk);
      send_beats(first, 0, 400, -1, -1);
      repeat (4 * DirectedTimeout) @(negedge clk);
      send_beats(first, 0, BeatsPerCodeword - 400, BeatsPerCodeword - 1, -1, 400);
      normal_read(channel, 1'b0, second);
      settle(channel);
      expect_case("CHAN_TIMEOUT 0", '{first, second}, '{ReadOk, ReadOk}, faults_start, channel, 0);
      chan_timeout = ChanTimeoutWidth'(DirectedTimeout);

      // Lower CHAN_TIMEOUT below a running count
      faults_start = faults_seen[channel];
      first = make_read(channel, 1'b0, Good);
      offer_command(first);
      take_request(channel);
      repeat (DirectedTimeout / 2) @(negedge clk);
      chan_timeout = ChanTimeoutWidth'(DirectedTimeout / 4);
      stop_cycle = cycle;
      while (faults_seen[channel] == faults_start) @(negedge clk);
      check(fault_cycle[channel] == stop_cycle, $sformatf(
            "lowered timeout: fault %0d cycles after the write", fault_cycle[channel] - stop_cycle));
      chan_timeout = ChanTimeoutWidth'(DirectedTimeout);
      normal_read(channel, 1'b0, second);
      settle(channel);
      expect_case("CHAN_TIMEOUT lowered", '{first, second}, '{ReadChannelError, ReadOk},
                  faults_start, channel, 1);
    end
    check(total_faults(1'b1) == total_faults(1'b0), $sformatf(
          "%0d faults counted, model %0d", total_faults(1'b1), total_faults(1'b0)));
    $display("[%0d] phase 8 done: %0d framing and %0d timeout faults, %0d runs of %0d dropped beats",
             cycle, framing_faults, timeout_faults, drop_runs, dropped_beats);
    expect_idle("phase 8");

    $display("[%0d] finished: %0d column writes checked", cycle, writes_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "pgh_chan test failed");
    $finish;
  end

endmodule
