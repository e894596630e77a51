// BCH syndrome and buffer write stage

module pgh_bch_syndrome
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Unload stream
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  unload_header_t                       in_header_i,
    input  logic                                 in_first_i,
    input  logic                                 in_last_i,
    input  logic           [    UnloadWidth-1:0] in_data_i,
    input  logic                                 in_error_i,
    // Buffer slot for the next sector
    input  logic                                 slot_available_i,
    input  logic                                 free_slot_i,
    output logic                                 claim_o,
    // Buffer writes
    output logic                                 write_request_o,
    output logic           [BufferAddrWidth-1:0] write_address_o,
    output logic           [   AxiDataWidth-1:0] write_data_o,
    // Finished syndromes
    output logic                                 job_valid_o,
    input  logic                                 job_ready_i,
    output syndrome_job_t                        job_o,
    output logic                                 tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam logic [BeatCountWidth-1:0] LastBeat = BeatCountWidth'(UnloadBeats - 1);
  localparam logic [BeatCountWidth-1:0] StoredBeats = BeatCountWidth'(2 * SectorBeats);
  localparam logic [UnloadWidth-1:0] LastBeatMask = {
    {(UnloadWidth - LastBeatBits) {1'b0}}, {LastBeatBits{1'b1}}
  };

  typedef struct packed {
    logic active;
    logic slot;
    logic [BeatCountWidth-1:0] beat;
    logic error;
    logic stage_valid;
    logic [BeatCountWidth-1:0] stage_beat;
    logic stage_slot;
    logic job_valid;
    logic job_slot;
    logic job_error;
  } control_t;

  typedef logic [GfWidth-1:0][UnloadWidth-1:0] beat_rows_t;

  // Row r of syndrome S_s holds the weights of the beat bits for result bit r
  function automatic beat_rows_t beat_rows(input int unsigned power);
    beat_rows_t rows;
    gf_t step;
    gf_t weight;
    step   = gf_alpha_power(power);
    weight = gf_t'(1);
    for (int b = UnloadWidth - 1; b >= 0; b--) begin
      for (int r = 0; r < GfWidth; r++) begin
        rows[r][b] = weight[r];
      end
      weight = gf_mul(weight, step);
    end
    return rows;
  endfunction

  control_t control_d;
  control_t control_q;
  logic control_mismatch;
  unload_header_t header_d;
  unload_header_t header_q;
  logic header_mismatch;
  unload_header_t job_header_d;
  unload_header_t job_header_q;
  logic job_header_mismatch;
  logic accept;
  logic [UnloadWidth-1:0] stage_data_q;
  logic [UnloadWidth-1:0] even_data_q;
  logic [UnloadWidth-1:0] masked_data;
  odd_syndromes_t accumulator_q;
  odd_syndromes_t accumulator_d;
  odd_syndromes_t scaled;
  odd_syndromes_t contribution;
  odd_syndromes_t job_syndromes_q;
  logic stage_last;

  // Hold the last beat of a sector while the previous result waits
  always_comb begin
    if (control_q.active) begin
      in_ready_o = !(control_q.beat == LastBeat && control_q.job_valid);
    end else begin
      in_ready_o = slot_available_i;
    end
  end

  assign accept = in_valid_i && in_ready_o;
  assign claim_o = accept && !control_q.active;
  assign stage_last = control_q.stage_valid && control_q.stage_beat == LastBeat;

  // Step the beat counters
  always_comb begin
    control_d = control_q;
    header_d = header_q;
    job_header_d = job_header_q;

    control_d.stage_valid = accept;
    if (accept) begin
      control_d.stage_beat = control_q.active ? control_q.beat : '0;
      control_d.stage_slot = control_q.active ? control_q.slot : free_slot_i;
      if (!control_q.active) begin
        control_d.active = 1'b1;
        control_d.slot = free_slot_i;
        control_d.beat = BeatCountWidth'(1);
        control_d.error = in_error_i;
        header_d = in_header_i;
      end else begin
        control_d.error = control_q.error || in_error_i;
        if (control_q.beat == LastBeat) begin
          control_d.active = 1'b0;
          control_d.beat   = '0;
        end else begin
          control_d.beat = control_q.beat + 1'b1;
        end
      end
    end

    if (job_valid_o && job_ready_i) begin
      control_d.job_valid = 1'b0;
    end
    if (stage_last) begin
      control_d.job_valid = 1'b1;
      control_d.job_slot = control_q.stage_slot;
      control_d.job_error = control_q.error;
      job_header_d = header_q;
    end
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

  pgh_tmr_reg #(
      .Width($bits(unload_header_t))
  ) u_header (
      .clk_i,
      .rst_ni,
      .d_i       (header_d),
      .q_o       (header_q),
      .mismatch_o(header_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(unload_header_t))
  ) u_job_header (
      .clk_i,
      .rst_ni,
      .d_i       (job_header_d),
      .q_o       (job_header_q),
      .mismatch_o(job_header_mismatch)
  );

  // Register the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_data_q <= '0;
    end else if (accept) begin
      stage_data_q <= in_data_i;
    end
  end

  // Hold the even beat in a voted register until the odd beat writes the pair. The syndromes
  // have already taken this beat, so an upset here would reach the buffer unseen by the decode.
  logic [UnloadWidth-1:0] even_data_d;
  logic even_data_mismatch;

  assign even_data_d = (control_q.stage_valid && !control_q.stage_beat[0]) ? stage_data_q :
      even_data_q;

  pgh_tmr_reg #(
      .Width(UnloadWidth)
  ) u_even_data (
      .clk_i,
      .rst_ni,
      .d_i       (even_data_d),
      .q_o       (even_data_q),
      .mismatch_o(even_data_mismatch)
  );

  assign tmr_mismatch_o = control_mismatch || header_mismatch || job_header_mismatch ||
      even_data_mismatch;

  // Write beat pairs, leaving out the parity beats
  assign write_request_o = control_q.stage_valid && control_q.stage_beat[0] &&
      control_q.stage_beat < StoredBeats;
  assign write_address_o = BufferAddrWidth'(control_q.stage_beat[BeatCountWidth-1:1]) +
      (control_q.stage_slot ? BufferAddrWidth'(SectorBeats) : '0);
  assign write_data_o = {stage_data_q, even_data_q};

  // Drop the pad bits of the last beat
  assign masked_data = (control_q.stage_beat == LastBeat) ? (stage_data_q & LastBeatMask) :
      stage_data_q;

  // Accumulate the odd syndromes
  for (genvar j = 0; j < NumOddSyndromes; j++) begin : gen_syndrome
    localparam int unsigned Power = 2 * j + 1;
    localparam beat_rows_t Rows = beat_rows(Power);

    pgh_gf_const_mul #(
        .Exponent(UnloadWidth * Power)
    ) u_scale (
        .value_i  (accumulator_q[j]),
        .product_o(scaled[j])
    );

    for (genvar r = 0; r < GfWidth; r++) begin : gen_bit
      assign contribution[j][r] = ^(masked_data & Rows[r]);
    end

    assign accumulator_d[j] = ((control_q.stage_beat == '0) ? '0 : scaled[j]) ^ contribution[j];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulator_q   <= '0;
      job_syndromes_q <= '0;
    end else begin
      if (control_q.stage_valid) begin
        accumulator_q <= accumulator_d;
      end
      if (stage_last) begin
        job_syndromes_q <= accumulator_d;
      end
    end
  end

  assign job_valid_o = control_q.job_valid;
  assign job_o = '{
          header: job_header_q,
          slot: control_q.job_slot,
          input_error: control_q.job_error,
          syndromes: job_syndromes_q
      };

  // Handshakes and framing
  `PGH_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `PGH_ASSERT_STABLE(InStable, in_valid_i, in_ready_o, {in_header_i, in_first_i, in_last_i,
                                                        in_data_i, in_error_i})
  `PGH_ASSERT_STABLE(JobStable, job_valid_o, job_ready_i, job_o)
  `PGH_ASSERT(FirstOnFirstBeat, accept |-> (in_first_i == !control_q.active))
  `PGH_ASSERT(LastOnLastBeat,
              accept |-> (in_last_i == (control_q.active && control_q.beat == LastBeat)))
  `PGH_ASSERT(HeaderConstant, accept && control_q.active |-> in_header_i == header_q)
  `PGH_ASSERT(ClaimFreeSlot, claim_o |-> slot_available_i)
  `PGH_ASSERT(JobNotOverwritten, stage_last |-> !control_q.job_valid)

endmodule
