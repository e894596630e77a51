// BCH decoder

module pgh_bch
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              in_valid_i,
    output logic                              in_ready_o,
    input  unload_header_t                    in_header_i,
    input  logic                              in_first_i,
    input  logic                              in_last_i,
    input  logic           [ UnloadWidth-1:0] in_data_i,
    input  logic                              in_error_i,
    output logic                              sector_valid_o,
    input  logic                              sector_ready_i,
    output context_t                          sector_context_o,
    output logic                              sector_last_o,
    output logic           [AxiDataWidth-1:0] sector_data_o,
    output logic                              result_valid_o,
    input  logic                              result_ready_i,
    output bch_result_t                       result_o,
    output ram_event_t [NumBchRams-1:0] ram_event_o,
    output logic                              tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam logic [SectorWordWidth-1:0] CheckWords = SectorWordWidth'(SectorBeats);

  typedef enum logic [1:0] {
    DecodeIdle,
    DecodeSolve,
    DecodeSearch,
    DecodeDone
  } decode_state_e;

  typedef struct packed {
    logic [BufferSlots-1:0] slot_busy;
    decode_state_e state;
    logic slot;
    unload_header_t header;
    bch_status_e status;
    logic [BchCountWidth-1:0] corrected;
    logic [SectorWordWidth-1:0] check_word;
    logic check_inflight;
    logic memory_error;
    logic input_error;
  } control_t;

  control_t control_d;
  control_t control_q;
  logic control_mismatch;
  logic syndrome_mismatch;
  logic solver_mismatch;
  logic chien_mismatch;
  logic output_mismatch;
  logic buffer_mismatch;
  logic buffer_uncorrectable;

  logic buffer_ready;
  logic slot_available;
  logic free_slot;
  logic claim;
  logic write_request;
  logic [BufferAddrWidth-1:0] write_address;
  logic [AxiDataWidth-1:0] write_data;
  logic read_request;
  logic [BufferAddrWidth-1:0] read_address;
  logic [AxiDataWidth-1:0] read_data;
  logic read_valid;
  logic check_read;
  logic check_complete;

  logic syndrome_valid;
  logic syndrome_ready;
  syndrome_job_t syndrome_job;
  logic needs_search;

  logic solver_start;
  logic solver_busy;
  logic solver_done;
  locator_t locator;
  logic [DegreeWidth-1:0] degree;

  logic chien_start;
  logic chien_busy;
  logic chien_done;
  logic [RootCountWidth-1:0] root_count;
  error_list_t errors;

  logic sector_job_valid;
  logic sector_job_ready;
  sector_job_t sector_job;
  logic output_read_request;
  logic [BufferAddrWidth-1:0] output_read_address;
  logic release_slot;
  logic release_slot_index;

  // Pick a free buffer slot for the next sector
  assign slot_available = buffer_ready && !(&control_q.slot_busy);
  assign free_slot = control_q.slot_busy[0];

  pgh_bch_syndrome u_syndrome (
      .clk_i,
      .rst_ni,
      .in_valid_i,
      .in_ready_o,
      .in_header_i,
      .in_first_i,
      .in_last_i,
      .in_data_i,
      .in_error_i,
      .slot_available_i(slot_available),
      .free_slot_i     (free_slot),
      .claim_o         (claim),
      .write_request_o (write_request),
      .write_address_o (write_address),
      .write_data_o    (write_data),
      .job_valid_o     (syndrome_valid),
      .job_ready_i     (syndrome_ready),
      .job_o           (syndrome_job),
      .tmr_mismatch_o  (syndrome_mismatch)
  );

  // Sector buffer, two slots of 129 words
  pgh_ram_1r1w #(
      .Width       (AxiDataWidth),
      .Depth       (BufferDepth),
      .SegmentWidth(64),
      .Scrub       (1'b0)
  ) u_buffer (
      .clk_i,
      .rst_ni,
      .read_request_i (read_request),
      .read_address_i (read_address),
      .read_data_o    (read_data),
      .read_valid_o   (read_valid),
      .write_request_i(write_request),
      .write_address_i(write_address),
      .write_data_i   (write_data),
      .init_done_o    (buffer_ready),
      .scrub_step_i  (1'b0),
      .event_o       (ram_event_o[0]),
      .tmr_mismatch_o(buffer_mismatch)
  );

  // Read the whole sector once before it streams, in cycles the output stage leaves free, so
  // that an uncorrectable word fails the sector before any of its beats has left
  assign check_read = control_q.state != DecodeIdle && control_q.check_word < CheckWords &&
      !output_read_request;
  assign check_complete = control_q.check_word == CheckWords && !control_q.check_inflight;

  assign read_request = output_read_request || check_read;
  assign read_address = output_read_request ? output_read_address :
      BufferAddrWidth'(control_q.check_word) +
      (control_q.slot ? BufferAddrWidth'(SectorBeats) : '0);

  // Decode the sector in the other slot
  assign syndrome_ready = control_q.state == DecodeIdle;
  assign needs_search = !syndrome_job.header.raw && syndrome_job.syndromes != '0;
  assign solver_start = syndrome_valid && syndrome_ready && needs_search;
  assign chien_start = control_q.state == DecodeSolve && solver_done &&
      degree <= DegreeWidth'(BchT);

  assign sector_job_valid = control_q.state == DecodeDone && check_complete;
  always_comb begin
    sector_job = '{
        header: control_q.header,
        slot: control_q.slot,
        status: control_q.status,
        corrected: control_q.corrected,
        errors: '0
    };
    if (control_q.corrected != '0) begin
      sector_job.errors = errors;
    end
    if ((control_q.memory_error && control_q.status != BchFailed) || control_q.input_error) begin
      sector_job.status = BchMemoryError;
      sector_job.corrected = '0;
    end
  end

  always_comb begin
    control_d = control_q;
    control_d.check_inflight = check_read;

    if (claim) begin
      control_d.slot_busy[free_slot] = 1'b1;
    end
    if (release_slot) begin
      control_d.slot_busy[release_slot_index] = 1'b0;
    end

    if (check_read) begin
      control_d.check_word = control_q.check_word + 1'b1;
    end
    if (read_valid && control_q.check_inflight && buffer_uncorrectable) begin
      control_d.memory_error = 1'b1;
    end

    unique case (control_q.state)
      DecodeIdle: begin
        if (syndrome_valid) begin
          control_d.state = needs_search ? DecodeSolve : DecodeDone;
          control_d.slot = syndrome_job.slot;
          control_d.header = syndrome_job.header;
          control_d.status = syndrome_job.header.raw ? BchRaw : BchCorrected;
          control_d.corrected = '0;
          control_d.check_word = '0;
          control_d.memory_error = 1'b0;
          control_d.input_error = syndrome_job.input_error;
        end
      end
      DecodeSolve: begin
        if (solver_done) begin
          if (chien_start) begin
            control_d.state = DecodeSearch;
          end else begin
            control_d.state  = DecodeDone;
            control_d.status = BchFailed;
          end
        end
      end
      DecodeSearch: begin
        if (chien_done) begin
          control_d.state = DecodeDone;
          if (root_count == RootCountWidth'(degree)) begin
            control_d.corrected = BchCountWidth'(degree);
          end else begin
            control_d.status = BchFailed;
          end
        end
      end
      DecodeDone: begin
        if (sector_job_valid && sector_job_ready) begin
          control_d.state = DecodeIdle;
        end
      end
      default: control_d.state = DecodeIdle;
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

  pgh_bch_solver u_solver (
      .clk_i,
      .rst_ni,
      .start_i       (solver_start),
      .syndromes_i   (syndrome_job.syndromes),
      .busy_o        (solver_busy),
      .done_o        (solver_done),
      .locator_o     (locator),
      .degree_o      (degree),
      .tmr_mismatch_o(solver_mismatch)
  );

  pgh_bch_chien u_chien (
      .clk_i,
      .rst_ni,
      .start_i       (chien_start),
      .locator_i     (locator),
      .busy_o        (chien_busy),
      .done_o        (chien_done),
      .root_count_o  (root_count),
      .errors_o      (errors),
      .tmr_mismatch_o(chien_mismatch)
  );

  pgh_bch_output u_output (
      .clk_i,
      .rst_ni,
      .job_valid_i         (sector_job_valid),
      .job_ready_o         (sector_job_ready),
      .job_i               (sector_job),
      .read_request_o      (output_read_request),
      .read_address_o      (output_read_address),
      .read_valid_i        (read_valid && !control_q.check_inflight),
      .read_data_i         (read_data),
      .read_uncorrectable_i(buffer_uncorrectable),
      .release_o           (release_slot),
      .release_slot_o      (release_slot_index),
      .sector_valid_o,
      .sector_ready_i,
      .sector_context_o,
      .sector_last_o,
      .sector_data_o,
      .result_valid_o,
      .result_ready_i,
      .result_o,
      .tmr_mismatch_o      (output_mismatch)
  );

  assign buffer_uncorrectable = ram_event_o[0].uncorrectable;
  assign tmr_mismatch_o = control_mismatch || syndrome_mismatch || solver_mismatch ||
      chien_mismatch || output_mismatch || buffer_mismatch;

  // Port and pipeline rules
  `PGH_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `PGH_ASSERT_KNOWN(SectorValidKnown, sector_valid_o)
  `PGH_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `PGH_ASSERT_STABLE(InStable, in_valid_i, in_ready_o, {in_header_i, in_first_i, in_last_i,
                                                        in_data_i, in_error_i})
  `PGH_ASSERT_STABLE(SectorStable, sector_valid_o, sector_ready_i, {sector_context_o,
                                                                    sector_last_o, sector_data_o})
  `PGH_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i, result_o)
  `PGH_ASSERT(ReadyAfterInit, in_ready_o |-> buffer_ready)
  `PGH_ASSERT(ClaimFreeSlot, claim |-> !control_q.slot_busy[free_slot])
  `PGH_ASSERT(ReleaseBusySlot, release_slot |-> control_q.slot_busy[release_slot_index])
  `PGH_ASSERT(SolverDoneWhileSolving, solver_done |-> control_q.state == DecodeSolve)
  `PGH_ASSERT(ChienDoneWhileSearching, chien_done |-> control_q.state == DecodeSearch)
  `PGH_ASSERT(SolverIdleOutsideSolve, solver_busy |-> control_q.state == DecodeSolve)
  `PGH_ASSERT(ChienIdleOutsideSearch, chien_busy |-> control_q.state == DecodeSearch)
  `PGH_ASSERT(CorrectedBound, result_valid_o |-> result_o.corrected <= BchCountWidth'(BchT))

endmodule
