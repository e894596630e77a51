// BCH corrected sector output

module pgh_bch_output
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Decoded sector
    input  logic                              job_valid_i,
    output logic                              job_ready_o,
    input  sector_job_t                       job_i,
    // Buffer reads, granted whenever requested
    output logic                              read_request_o,
    output logic        [BufferAddrWidth-1:0] read_address_o,
    input  logic                              read_valid_i,
    input  logic        [   AxiDataWidth-1:0] read_data_i,
    input  logic                              read_uncorrectable_i,
    output logic                              release_o,
    output logic                              release_slot_o,
    // Sector stream
    output logic                              sector_valid_o,
    input  logic                              sector_ready_i,
    output context_t                          sector_context_o,
    output logic                              sector_last_o,
    output logic        [   AxiDataWidth-1:0] sector_data_o,
    // Result
    output logic                              result_valid_o,
    input  logic                              result_ready_i,
    output bch_result_t                       result_o,
    output logic                              tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam logic [SectorWordWidth-1:0] LastWord = SectorWordWidth'(SectorBeats - 1);
  localparam int unsigned LaneWidth = $clog2(ChienPerWord);
  localparam int unsigned WordCycleWidth = ChienCycleWidth - LaneWidth;

  typedef enum logic [1:0] {
    OutputIdle,
    OutputStream,
    OutputResult
  } output_state_e;

  typedef struct packed {
    output_state_e state;
    logic slot;
    logic [SectorWordWidth-1:0] word;
    logic inflight;
    logic inflight_last;
    logic memory_error;
    unload_header_t header;
    bch_status_e status;
    logic [BchCountWidth-1:0] corrected;
  } control_t;

  control_t control_d;
  control_t control_q;
  error_list_t errors_d;
  error_list_t errors_q;
  logic control_mismatch;
  logic errors_mismatch;
  logic mask_mismatch;
  logic skid_mismatch;
  logic streams;
  logic [FifoCountWidth-1:0] fifo_count;
  logic fifo_push_ready;
  logic fifo_pop;
  logic [FifoCountWidth:0] occupancy;
  logic [AxiDataWidth-1:0] word_mask;
  logic [AxiDataWidth-1:0] mask_d;
  logic [AxiDataWidth-1:0] mask_q;
  logic [AxiDataWidth:0] push_entry;
  logic [AxiDataWidth:0] pop_entry;

  assign job_ready_o = control_q.state == OutputIdle;
  assign streams = job_i.status == BchCorrected || job_i.status == BchRaw;

  // Keep at most two words between the buffer and the port
  assign fifo_pop = sector_valid_o && sector_ready_i;
  assign occupancy = {1'b0, fifo_count} + (FifoCountWidth + 1)'(control_q.inflight) -
      (FifoCountWidth + 1)'(fifo_pop);
  assign read_request_o = control_q.state == OutputStream && control_q.word <= LastWord &&
      occupancy < (FifoCountWidth + 1)'(FifoDepth);
  assign read_address_o = BufferAddrWidth'(control_q.word) +
      (control_q.slot ? BufferAddrWidth'(SectorBeats) : '0);

  // Build the correction mask of the word being read, one Chien cycle per lane
  always_comb begin
    word_mask = '0;
    for (int lane = 0; lane < ChienPerWord; lane++) begin
      for (int e = 0; e < BchT; e++) begin
        if (errors_q[e].valid &&
            errors_q[e].cycle == {WordCycleWidth'(control_q.word), LaneWidth'(lane)}) begin
          word_mask[lane*ChienWays+:ChienWays] = word_mask[lane*ChienWays+:ChienWays] |
              errors_q[e].hits;
        end
      end
    end
  end

  // Take the error list of a new job
  always_comb begin
    errors_d = errors_q;
    if (job_valid_i && job_ready_o) begin
      errors_d = (job_i.status == BchCorrected) ? job_i.errors : '0;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(error_list_t))
  ) u_errors (
      .clk_i,
      .rst_ni,
      .d_i       (errors_d),
      .q_o       (errors_q),
      .mismatch_o(errors_mismatch)
  );

  // Hold the mask of the word in flight
  assign mask_d = read_request_o ? word_mask : mask_q;

  pgh_tmr_reg #(
      .Width(AxiDataWidth)
  ) u_mask (
      .clk_i,
      .rst_ni,
      .d_i       (mask_d),
      .q_o       (mask_q),
      .mismatch_o(mask_mismatch)
  );

  // Step through the sector
  always_comb begin
    control_d = control_q;
    control_d.inflight = read_request_o;
    release_o = 1'b0;
    release_slot_o = control_q.slot;

    if (read_request_o) begin
      control_d.word = control_q.word + 1'b1;
      control_d.inflight_last = control_q.word == LastWord;
      release_o = control_q.word == LastWord;
    end
    if (read_valid_i && read_uncorrectable_i) begin
      control_d.memory_error = 1'b1;
    end

    unique case (control_q.state)
      OutputIdle: begin
        if (job_valid_i) begin
          control_d.state = streams ? OutputStream : OutputResult;
          control_d.slot = job_i.slot;
          control_d.word = '0;
          control_d.memory_error = 1'b0;
          control_d.header = job_i.header;
          control_d.status = job_i.status;
          control_d.corrected = job_i.corrected;
          release_o = !streams;
          release_slot_o = job_i.slot;
        end
      end
      OutputStream: begin
        if (fifo_pop && sector_last_o) begin
          control_d.state = OutputResult;
        end
      end
      OutputResult: begin
        if (result_ready_i) begin
          control_d.state = OutputIdle;
        end
      end
      default: control_d.state = OutputIdle;
    endcase
  end

  pgh_tmr_reg #(
      .Width($bits(control_t))
  ) u_control (
      .clk_i,
      .rst_ni,
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Apply the corrections on the way into the skid buffer
  assign push_entry = {control_q.inflight_last, read_data_i ^ mask_q};

  // Queue the data with the last flag voted, because an upset flag would end or extend the
  // sector
  pgh_fifo #(
      .Width    (AxiDataWidth + 1),
      .Depth    (FifoDepth),
      .VotedBits(1)
  ) u_skid (
      .clk_i,
      .rst_ni,
      .push_valid_i  (read_valid_i),
      .push_ready_o  (fifo_push_ready),
      .push_data_i   (push_entry),
      .pop_valid_o   (sector_valid_o),
      .pop_ready_i   (sector_ready_i),
      .pop_data_o    (pop_entry),
      .count_o       (fifo_count),
      .tmr_mismatch_o(skid_mismatch)
  );

  assign tmr_mismatch_o = control_mismatch || errors_mismatch || mask_mismatch || skid_mismatch;
  // Show last only beside valid
  assign sector_last_o = sector_valid_o && pop_entry[AxiDataWidth];
  assign sector_data_o = pop_entry[AxiDataWidth-1:0];
  assign sector_context_o = control_q.header.context_id;

  // Report the outcome once the sector has left
  assign result_valid_o = control_q.state == OutputResult;
  always_comb begin
    result_o = '{
        context_id: control_q.header.context_id,
        step: control_q.header.step,
        status: control_q.status,
        corrected: control_q.corrected
    };
    if (control_q.memory_error) begin
      result_o.status = BchMemoryError;
      result_o.corrected = '0;
    end
  end

  // Handshakes and ordering
  `PGH_ASSERT_KNOWN(SectorReadyKnown, sector_ready_i)
  `PGH_ASSERT_KNOWN(ResultReadyKnown, result_ready_i)
  `PGH_ASSERT_STABLE(SectorStable, sector_valid_o, sector_ready_i, {sector_context_o,
                                                                    sector_last_o, sector_data_o})
  `PGH_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i, result_o)
  `PGH_ASSERT_STABLE(JobStable, job_valid_i, job_ready_o, job_i)
  `PGH_ASSERT(SkidNeverFull, read_valid_i |-> fifo_push_ready)
  `PGH_ASSERT(ReadReturns, control_q.inflight == read_valid_i)
  `PGH_ASSERT(SectorOnlyWhileStreaming, sector_valid_o |-> control_q.state == OutputStream)
  `PGH_ASSERT(FailedSectorSilent,
              control_q.state == OutputStream |-> control_q.status inside {BchCorrected, BchRaw})

endmodule
