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
    output logic                                 data_error_o
);

  `include "pgh_assert.svh"

  localparam int ShortBeats = 600;
  localparam int LongBeats = BeatsPerCodeword + 16;
  localparam int FlagBeat = 500;

  typedef struct {
    codeword_t bits;
    int beats;
    int error_beat;
    longint due;
    bit closes_request;
  } transfer_t;

  transfer_t transfers[$];
  int outstanding;
  int beat;
  longint cycle;
  longint sense_free;

  int requests_seen = 0;
  int transfers_sent = 0;
  int faults_sent = 0;

  initial void'($urandom(Seed + Channel));

  // Queue the transfers of an accepted request
  task automatic accept(input nand_request_t request);
    logic [31:0] word;
    int thresholds[3];
    int count;
    int fault;
    int fault_at;
    codeword_t reads[3];
    transfer_t item;

    word = address_word(Channel, request.address);
    thresholds[0] = threshold(request.offset);
    thresholds[1] = thresholds[0] - SoftDelta;
    thresholds[2] = thresholds[0] + SoftDelta;
    count = (request.kind == ReadSoft) ? 3 : 1;
    sense(Channel, request.address, thresholds, count, reads);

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

    for (int t = 0; t < count; t++) begin
      item.bits = reads[t];
      item.beats = BeatsPerCodeword;
      item.error_beat = -1;
      if (t == fault_at && fault == FaultFlag) item.error_beat = FlagBeat;
      if (t == fault_at && fault == FaultShort) item.beats = ShortBeats;
      if (t == fault_at && fault == FaultLong) item.beats = LongBeats;
      if (sense_free < cycle) sense_free = cycle;
      sense_free += longint'(SenseCycles);
      item.due = sense_free;
      item.closes_request = (t == count - 1);
      transfers.push_back(item);
    end
    outstanding++;
    requests_seen++;
  endtask

  // Put the next beat on the bus
  function automatic void present();
    transfer_t item;
    item = transfers[0];
    data_valid_o <= 1'b1;
    data_o <= (beat < BeatsPerCodeword) ? item.bits[beat*ChannelBeatWidth+:ChannelBeatWidth] : '0;
    data_last_o <= (beat == item.beats - 1);
    data_error_o <= (beat == item.error_beat);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers.delete();
      outstanding = 0;
      beat = 0;
      cycle = 0;
      sense_free = 0;
      req_ready_o <= 1'b0;
      data_valid_o <= 1'b0;
      data_o <= '0;
      data_last_o <= 1'b0;
      data_error_o <= 1'b0;
    end else begin
      cycle++;

      // Retire the beat just taken
      if (data_valid_o && data_ready_i) begin
        beat++;
        if (beat == transfers[0].beats) begin
          if (transfers[0].closes_request) outstanding--;
          transfers.pop_front();
          transfers_sent++;
          beat = 0;
        end
      end

      if (req_valid_i && req_ready_o) accept(req_i);

      // Hold a beat that was not taken, else offer the next one
      if (!(data_valid_o && !data_ready_i)) begin
        if (transfers.size() > 0 && transfers[0].due <= cycle && $urandom_range(
                99
            ) >= gap_percent[Channel]) begin
          present();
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
  `PGH_ASSERT_STABLE(DataStable, data_valid_o, data_ready_i, {data_o, data_last_o, data_error_o})

endmodule
