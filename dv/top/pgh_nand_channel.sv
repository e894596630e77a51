// NAND channel sequencer model

module pgh_nand_channel
  import pgh_pkg::*;
  import pgh_die_pkg::*;
#(
    parameter int unsigned Channel = 0,
    parameter int unsigned SenseCycles = 1600,
    parameter int unsigned Seed = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 req_valid_i,
    output logic                                 req_ready_o,
    input  nand_request_t                        req_i,
    output logic                                 data_valid_o,
    input  logic                                 data_ready_i,
    output logic          [ChannelBeatWidth-1:0] data_o,
    output logic                                 data_last_o,
    output logic                                 data_error_o,
    output logic          [ RequestTagWidth-1:0] data_tag_o
);

  `include "pgh_assert.svh"

  localparam int ShortBeats = 600;
  localparam int LongBeats = BeatsPerCodeword + 16;
  localparam int FlagBeat = 500;
  localparam int ExtraLastBeat = 500;
  localparam int StopBeat = 300;
  localparam int WrongTagFlip = 4;

  typedef struct {
    codeword_t bits;
    int beats;
    int error_beat;
    int extra_last;
    bit no_last;
    int stop_beat;
    bit resume;
    bit resume_at_timeout;
    logic [RequestTagWidth-1:0] tag;
    longint due;
    int request;
    bit closes_request;
    bit alternate;
  } transfer_t;

  // Requests that the port still waits for, oldest first
  typedef struct {
    int serial;
    logic [31:0] word;
    logic kind;
    logic [RequestTagWidth-1:0] tag;
    int ordinal;
    int transfers_left;
  } port_request_t;

  transfer_t transfers[$];
  int outstanding;
  int beat;
  longint cycle;
  longint sense_free;

  int requests_seen = 0;
  int transfers_sent = 0;
  int faults_sent = 0;

  // Sequencer state of the fault modes
  int next_serial;
  int request_count[logic [31:0]];
  bit silent[int];
  logic [RequestTagWidth-1:0] last_tag;
  bit paused;
  longint resume_at;
  bit resume_at_timeout;

  // The port's view, predicted from the channel rules
  port_request_t port_requests[$];
  int timer;
  bit in_run;
  logic [RequestTagWidth-1:0] run_tag;
  bit presented_failed;

  initial void'($urandom(Seed + Channel));

  function automatic logic [RequestTagWidth-1:0] request_tag(input nand_request_t request);
    return request.tag;
  endfunction

  // Queue the transfers of an accepted request
  task automatic accept(input nand_request_t request);
    logic [31:0] word;
    int thresholds[3];
    int count;
    int fault;
    int fault_at;
    int serial;
    int ordinal;
    codeword_t reads[3];
    transfer_t item;
    port_request_t view;

    word = address_word(Channel, request.address);
    thresholds[0] = threshold(request.offset);
    thresholds[1] = thresholds[0] - SoftDelta;
    thresholds[2] = thresholds[0] + SoftDelta;
    count = (request.kind == ReadSoft) ? 3 : 1;
    sense(Channel, request.address, thresholds, count, reads);
    serial = next_serial++;
    ordinal = request_count.exists(word) ? request_count[word] : 0;
    request_count[word] = ordinal + 1;
    last_tag = request_tag(request);

    // Take a one-shot fault for this address, one that names a transfer on a soft sense only
    fault = FaultNone;
    fault_at = 0;
    if (fault_kind.exists(word) && (!fault_transfer.exists(word) || request.kind == ReadSoft))
    begin
      fault = fault_kind[word];
      if (fault_transfer.exists(word)) fault_at = fault_transfer[word];
      fault_kind.delete(word);
      fault_transfer.delete(word);
      faults_sent++;
    end

    if (fault == FaultSilent) silent[serial] = 1'b1;
    for (int t = 0; t < count && fault != FaultSilent; t++) begin
      item.bits = reads[t];
      item.beats = BeatsPerCodeword;
      item.error_beat = -1;
      item.extra_last = -1;
      item.no_last = 1'b0;
      item.stop_beat = -1;
      item.resume = 1'b0;
      item.resume_at_timeout = 1'b0;
      item.tag = last_tag;
      item.request = serial;
      item.alternate = 1'b0;
      if (t == fault_at) begin
        case (fault)
          FaultFlag: item.error_beat = FlagBeat;
          FaultShort: item.beats = ShortBeats;
          FaultLong: item.beats = LongBeats;
          FaultNoLast: item.no_last = 1'b1;
          FaultExtraLast: item.extra_last = ExtraLastBeat;
          FaultStop: item.stop_beat = StopBeat;
          FaultStopResume: begin
            item.stop_beat = StopBeat;
            item.resume = 1'b1;
          end
          FaultStopTimeout: begin
            item.stop_beat = StopBeat;
            item.resume = 1'b1;
            item.resume_at_timeout = 1'b1;
          end
          FaultWrongTag: item.tag = last_tag ^ RequestTagWidth'(WrongTagFlip);
          default: ;
        endcase
      end
      if (sense_free < cycle) sense_free = cycle;
      sense_free += longint'(SenseCycles);
      item.due = sense_free;
      item.closes_request = (t == count - 1);
      transfers.push_back(item);
    end

    // Send the final transfer once more after the real one, under the same tag
    if (fault == FaultStaleTag) begin
      item.closes_request = 1'b0;
      transfers.push_back(item);
    end
    outstanding++;
    requests_seen++;

    // A request the port presented at a fault arrives with its tag already retired
    if (presented_failed) begin
      presented_failed = 1'b0;
    end else begin
      view.serial = serial;
      view.word = word;
      view.kind = request.kind;
      view.tag = last_tag;
      view.ordinal = ordinal;
      view.transfers_left = count;
      port_requests.push_back(view);
    end
  endtask

  // Judge a beat the port took: data of its oldest live read, or dropped
  function automatic int port_beat(output bit taken);
    bit last_early;
    bit last_missing;
    taken = port_requests.size() > 0 && data_tag_o == port_requests[0].tag;
    if (!taken) begin
      dropped_beats[Channel]++;
      if (!in_run || data_tag_o != run_tag) dropped_runs[Channel]++;
      in_run  = 1'b1;
      run_tag = data_tag_o;
      return 0;
    end
    in_run = 1'b0;
    last_early = data_last_o && beat < BeatsPerCodeword - 1;
    last_missing = !data_last_o && beat == BeatsPerCodeword - 1;
    if (last_early || last_missing) return CauseFraming;
    if (data_last_o) begin
      port_requests[0].transfers_left--;
      if (port_requests[0].transfers_left == 0) void'(port_requests.pop_front());
    end
    return 0;
  endfunction

  // Whether the beat on the bus belongs to the oldest live read, which may wait for a buffer
  function automatic bit oldest_waits();
    return data_valid_o && !data_ready_i && port_requests.size() > 0
        && data_tag_o == port_requests[0].tag;
  endfunction

  // Fail every read the port waits for, and give up the ones this sequencer abandoned
  function automatic void take_fault(input int cause, input bit presented);
    channel_fault_t fault;
    faulted_read_t read;
    bit failed[int];
    transfer_t kept[$];
    fault.channel = Channel;
    fault.cause = cause;
    fault.at = $time;
    fault.reads = 0;
    read.fault = channel_faults.size();
    read.channel = Channel;
    foreach (port_requests[k]) begin
      read.word = port_requests[k].word;
      read.kind = port_requests[k].kind;
      read.ordinal = port_requests[k].ordinal;
      read.presented = 1'b0;
      failed[port_requests[k].serial] = 1'b1;
      faulted_reads.push_back(read);
      fault.reads++;
    end
    if (presented) begin
      read.word = address_word(Channel, req_i.address);
      read.kind = req_i.kind;
      read.ordinal = request_count.exists(read.word) ? request_count[read.word] : 0;
      read.presented = 1'b1;
      faulted_reads.push_back(read);
      fault.reads++;
      presented_failed = 1'b1;
    end
    port_requests.delete();
    timer = 0;
    if (cause == CauseTimeout) timeouts_seen[Channel]++;
    else framings_seen[Channel]++;
    channel_faults.push_back(fault);
    $display("[%0t] channel %0d model: %s fault fails %0d reads", $time, Channel,
             cause == CauseTimeout ? "timeout" : "framing", fault.reads);
    if (cause != CauseTimeout) return;

    // Abandon the silent requests, and the transfers of a stop that never resumes
    foreach (failed[serial]) begin
      if (silent.exists(serial)) begin
        silent.delete(serial);
        outstanding--;
      end
    end
    if (!paused || resume_at >= 0) return;
    foreach (transfers[k]) begin
      if (failed.exists(transfers[k].request)) begin
        if (transfers[k].closes_request) outstanding--;
      end else begin
        kept.push_back(transfers[k]);
      end
    end
    transfers = kept;
    beat = 0;
    paused = 1'b0;
  endfunction

  // Put the next beat on the bus
  function automatic void present();
    transfer_t item;
    item = transfers[0];
    data_valid_o <= 1'b1;
    data_o <= (beat < BeatsPerCodeword) ? item.bits[beat*ChannelBeatWidth+:ChannelBeatWidth] : '0;
    data_last_o <= (beat == item.beats - 1 && !item.no_last) || beat == item.extra_last;
    data_error_o <= (beat == item.error_beat);
    data_tag_o <= (item.alternate && beat % 2 == 1) ? item.tag ^ RequestTagWidth'(WrongTagFlip) :
        item.tag;
  endfunction

  // Queue a run of beats under the tag of the last request, which no later request reuses
  // before seven more requests. Alternate beats may carry a second tag, so that every beat
  // starts a run of its own.
  function automatic void start_stray();
    transfer_t item;
    item.bits = {CodeBits{1'b1}};
    item.beats = stray_beats[Channel];
    item.error_beat = -1;
    item.extra_last = -1;
    item.no_last = 1'b0;
    item.stop_beat = -1;
    item.resume = 1'b0;
    item.resume_at_timeout = 1'b0;
    item.tag = last_tag;
    item.due = cycle;
    item.request = -1;
    item.closes_request = 1'b0;
    item.alternate = stray_alternate[Channel];
    transfers.push_back(item);
    stray_beats[Channel] = 0;
    $display("[%0t] channel %0d model: %0d stray beats under tag %0d%s", $time, Channel,
             item.beats, item.tag, item.alternate ? $sformatf(
             " and %0d in turn", item.tag ^ RequestTagWidth'(WrongTagFlip)) : "");
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers.delete();
      outstanding = 0;
      beat = 0;
      cycle = 0;
      sense_free = 0;
      next_serial = 0;
      request_count.delete();
      silent.delete();
      last_tag = '1;
      paused = 1'b0;
      resume_at = -1;
      resume_at_timeout = 1'b0;
      port_requests.delete();
      timer = 0;
      in_run = 1'b0;
      run_tag = '0;
      presented_failed = 1'b0;
      req_ready_o <= 1'b0;
      data_valid_o <= 1'b0;
      data_o <= '0;
      data_last_o <= 1'b0;
      data_error_o <= 1'b0;
      data_tag_o <= '0;
    end else begin
      automatic bit beat_taken = data_valid_o && data_ready_i;
      automatic bit request_taken = req_valid_i && req_ready_o;
      automatic bit data_beat = 1'b0;
      automatic bit hold = oldest_waits();
      automatic bit faulted = 1'b0;
      automatic bit timed_out = 1'b0;
      automatic bit forced = 1'b0;
      automatic int cause = 0;
      cycle++;

      // A timeout comes before any beat of its cycle
      if (chan_timeout > 0 && timer >= chan_timeout) begin
        take_fault(CauseTimeout, req_valid_i && !presented_failed);
        faulted = 1'b1;
        timed_out = 1'b1;
        hold = 1'b0;
      end
      if (data_valid_o && !data_ready_i && !hold) stalled_drops[Channel]++;

      // Retire the beat just taken
      if (beat_taken) begin
        cause = port_beat(data_beat);
        if (timed_out && !data_beat) timeout_drops[Channel]++;
        beat++;
        if (beat == transfers[0].beats) begin
          if (transfers[0].closes_request) outstanding--;
          transfers.pop_front();
          transfers_sent++;
          beat = 0;
        end
      end

      if (request_taken) accept(req_i);
      if (cause != 0) begin
        take_fault(cause, req_valid_i && !request_taken && !presented_failed);
        faulted = 1'b1;
      end

      // Response timer of the port
      if (faulted || request_taken || data_beat) timer = 0;
      else if (port_requests.size() == 0 && !(req_valid_i && !presented_failed)) timer = 0;
      else if (!hold) timer++;

      // Resume a stopped transfer after its pause, or with a beat in the cycle of its timeout
      if (paused && resume_at >= 0 && cycle >= resume_at) paused = 1'b0;
      if (paused && resume_at_timeout && chan_timeout > 0 && timer >= chan_timeout) begin
        paused = 1'b0;
        resume_at_timeout = 1'b0;
        forced = 1'b1;
      end
      if (stray_beats[Channel] > 0 && transfers.size() == 0 && outstanding == 0 && !req_valid_i)
        start_stray();

      // Hold a beat that was not taken, else offer the next one
      if (!(data_valid_o && !data_ready_i)) begin
        if (transfers.size() > 0 && transfers[0].due <= cycle && !paused
            && (forced || $urandom_range(99) >= gap_percent[Channel])) begin
          if (transfers[0].stop_beat == beat) begin
            paused = 1'b1;
            resume_at_timeout = transfers[0].resume_at_timeout;
            resume_at = transfers[0].resume && !resume_at_timeout ?
                cycle + 3 * longint'(chan_timeout) / 2 : -1;
            transfers[0].stop_beat = -1;
            data_valid_o <= 1'b0;
            data_last_o  <= 1'b0;
            data_error_o <= 1'b0;
          end else begin
            present();
          end
        end else begin
          data_valid_o <= 1'b0;
          data_last_o  <= 1'b0;
          data_error_o <= 1'b0;
        end
      end

      // Held high, the ready leaves the limit of two requests to the block
      req_ready_o <= request_ready_high || (outstanding < MaxOutstandingReads);
    end
    channel_outstanding[Channel] = outstanding;
  end

  `PGH_ASSERT(MaxTwoOutstanding, outstanding <= MaxOutstandingReads)
  `PGH_ASSERT_STABLE(RequestStable, req_valid_i, req_ready_o, req_i)
  `PGH_ASSERT_STABLE(DataStable, data_valid_o, data_ready_i,
                     {data_o, data_last_o, data_error_o, data_tag_o})

endmodule
