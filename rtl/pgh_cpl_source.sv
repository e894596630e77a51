// Sector burst source

module pgh_cpl_source
  import pgh_pkg::*;
  import pgh_cpl_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // sector start
    input  logic         start_valid_i,
    input  context_t     start_context_i,
    input  logic         start_drop_i,
    output logic         start_ready_o,
    // slot lookup
    output logic         lookup_valid_o,
    output context_t     lookup_context_o,
    input  logic         lookup_grant_i,
    input  logic         lookup_reply_i,
    input  address_t     lookup_destination_i,
    input  partition_t   lookup_partition_i,
    input  logic         lookup_error_i,
    // bursts
    output logic         burst_valid_o,
    input  logic         burst_grant_i,
    output burst_t       burst_o,
    // end of the sector
    input  logic         sector_done_i,
    output logic         drop_o,
    input  logic         drop_last_i,
    output logic         dropped_valid_o,
    output context_t     dropped_context_o,
    output logic         dropped_error_o,
    output logic         idle_o,
    output logic         tmr_mismatch_o
);

  `include "pgh_assert.svh"

  typedef enum logic [2:0] {
    SourceIdle   = 3'd0,
    SourceLookup = 3'd1,
    SourceReply  = 3'd2,
    SourceBurst  = 3'd3,
    SourceDrain  = 3'd4,
    SourceDrop   = 3'd5
  } source_state_e;

  typedef struct packed {
    source_state_e state;
    context_t context_id;
    partition_t partition;
    address_t address;
    logic [SectorCountWidth-1:0] remaining;
    logic error;
  } source_state_t;

  source_state_t state_d, state_q;
  logic [BurstLengthWidth:0] boundary_beats;
  logic [BurstLengthWidth:0] burst_beats;

  // Size the next burst to the sector end and the 256-byte boundary
  assign boundary_beats = (BurstLengthWidth + 1)'(BurstBeats) -
      (BurstLengthWidth + 1)'(state_q.address[7:4]);
  assign burst_beats = (state_q.remaining < SectorCountWidth'(boundary_beats)) ?
      (BurstLengthWidth + 1)'(state_q.remaining) : boundary_beats;

  always_comb begin
    burst_o = '0;
    burst_o.address = state_q.address;
    burst_o.length = BurstLengthWidth'(burst_beats - 1'b1);
    burst_o.context_id = state_q.context_id;
    burst_o.partition = state_q.partition;
    burst_o.record = 1'b0;
    burst_o.sector_last = (state_q.remaining == SectorCountWidth'(burst_beats));
  end

  assign start_ready_o = (state_q.state == SourceIdle);
  assign lookup_valid_o = (state_q.state == SourceLookup);
  assign lookup_context_o = state_q.context_id;
  assign burst_valid_o = (state_q.state == SourceBurst);
  assign drop_o = (state_q.state == SourceDrop);

  // Step through lookup, bursts and drain
  always_comb begin
    state_d = state_q;
    dropped_valid_o = 1'b0;
    unique case (state_q.state)
      SourceIdle: begin
        if (start_valid_i) begin
          state_d.context_id = start_context_i;
          state_d.remaining = SectorCountWidth'(SectorBeats);
          state_d.error = 1'b0;
          state_d.state = start_drop_i ? SourceDrop : SourceLookup;
        end
      end
      SourceLookup: begin
        if (lookup_grant_i) state_d.state = SourceReply;
      end
      SourceReply: begin
        if (lookup_reply_i) begin
          state_d.address = lookup_destination_i;
          state_d.partition = lookup_partition_i;
          state_d.error = lookup_error_i;
          state_d.state = lookup_error_i ? SourceDrop : SourceBurst;
        end
      end
      SourceBurst: begin
        if (burst_grant_i) begin
          state_d.address = state_q.address + AxiAddrWidth'({burst_beats, 4'd0});
          state_d.remaining = state_q.remaining - SectorCountWidth'(burst_beats);
          if (burst_o.sector_last) state_d.state = SourceDrain;
        end
      end
      SourceDrain: begin
        if (sector_done_i) state_d.state = SourceIdle;
      end
      SourceDrop: begin
        if (drop_last_i) begin
          dropped_valid_o = 1'b1;
          state_d.state = SourceIdle;
        end
      end
      default: state_d.state = SourceIdle;
    endcase
  end

  assign dropped_context_o = state_q.context_id;
  assign dropped_error_o = state_q.error;

  pgh_tmr_reg #(
      .Width($bits(source_state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  assign idle_o = (state_q.state == SourceIdle);

  `PGH_ASSERT(ReplyOnlyWhenAsked, lookup_reply_i |-> (state_q.state == SourceReply))
  `PGH_ASSERT(DoneOnlyWhenDraining, sector_done_i |-> (state_q.state == SourceDrain))
  `PGH_ASSERT(BurstNotEmpty, burst_valid_o |-> (state_q.remaining != '0))

endmodule
