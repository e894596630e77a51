// Completion AXI write engine

module pgh_cpl_writer
  import pgh_pkg::*;
  import pgh_cpl_pkg::*;
#(
    parameter int unsigned Sources = NumSources
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // burst requests
    input  logic            [Sources-1:0]               burst_valid_i,
    output logic            [Sources-1:0]               burst_grant_o,
    input  burst_t          [Sources-1:0]               burst_i,
    // data beats
    input  logic            [Sources-1:0]               beat_valid_i,
    output logic            [Sources-1:0]               beat_ready_o,
    input  logic            [Sources-1:0][AxiDataWidth-1:0] beat_data_i,
    output logic            [Sources-1:0]               sector_done_o,
    // AXI4 write channels
    output logic                                        axi_awvalid_o,
    input  logic                                        axi_awready_i,
    output logic            [AxiIdWidth-1:0]            axi_awid_o,
    output address_t                                    axi_awaddr_o,
    output logic            [AxiLenWidth-1:0]           axi_awlen_o,
    output logic            [2:0]                       axi_awsize_o,
    output logic            [1:0]                       axi_awburst_o,
    output logic                                        axi_wvalid_o,
    input  logic                                        axi_wready_i,
    output logic            [AxiDataWidth-1:0]          axi_wdata_o,
    output logic            [AxiStrbWidth-1:0]          axi_wstrb_o,
    output logic                                        axi_wlast_o,
    input  logic                                        axi_bvalid_i,
    output logic                                        axi_bready_o,
    input  logic            [AxiIdWidth-1:0]            axi_bid_i,
    input  logic            [1:0]                       axi_bresp_i,
    // write responses
    output logic                                        response_valid_o,
    output response_t                                   response_o,
    output logic                                        response_error_o,
    output logic                                        idle_o,
    output logic                                        tmr_mismatch_o
);

  `include "pgh_assert.svh"

  typedef struct packed {
    logic valid;
    source_t source;
    burst_t burst;
  } address_stage_t;

  typedef struct packed {
    logic [BurstLengthWidth-1:0] count;
    source_t pointer;
  } beat_state_t;

  localparam int unsigned OrderCountWidth = $clog2(WriteOrderDepth + 1);
  localparam int unsigned ResponseCountWidth = $clog2(OutstandingBursts + 1);
  localparam int unsigned OutputCountWidth = 2;
  localparam int unsigned IndexWidth = $clog2(Sources);

  // Check the source count, which the package's source field must hold
  if (Sources < 2 || Sources > NumSources) begin : gen_bad_size
    $error("pgh_cpl_writer: unsupported source count");
  end

  address_stage_t address_d, address_q;
  beat_state_t beat_d, beat_q;
  logic address_mismatch;
  logic beat_mismatch;
  logic order_mismatch;
  logic response_mismatch;
  logic output_mismatch;
  logic address_handshake;
  logic grant_valid;
  source_t grant_source;
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  write_order_t order_push, order_head;
  logic [OrderCountWidth-1:0] order_count;
  logic response_push_ready;
  logic response_pop_valid;
  logic [ResponseCountWidth-1:0] response_count;
  response_t response_push;
  logic output_push;
  logic output_push_ready;
  logic [AxiDataWidth:0] output_word;
  logic [OutputCountWidth-1:0] output_count;
  logic beat_last;
  logic [IndexWidth-1:0] grant_index;
  logic [IndexWidth-1:0] head_index;

  // Pick the next burst round-robin
  always_comb begin
    grant_valid  = 1'b0;
    grant_source = '0;
    for (int unsigned offset = 0; offset < Sources; offset++) begin
      int unsigned candidate;
      candidate = int'(beat_q.pointer) + offset;
      if (candidate >= Sources) candidate = candidate - Sources;
      if (!grant_valid && burst_valid_i[candidate]) begin
        grant_valid  = 1'b1;
        grant_source = source_t'(candidate);
      end
    end
  end

  assign grant_index = IndexWidth'(grant_source);

  // Load the address stage only when both queues can take the burst
  always_comb begin
    address_d = address_q;
    burst_grant_o = '0;
    if (address_handshake) address_d.valid = 1'b0;
    if (!address_q.valid && grant_valid && order_push_ready && response_push_ready) begin
      address_d.valid  = 1'b1;
      address_d.source = grant_source;
      address_d.burst  = burst_i[grant_index];
      burst_grant_o[grant_index] = 1'b1;
    end
  end

  assign address_handshake = axi_awvalid_o && axi_awready_i;

  pgh_tmr_reg #(
      .Width($bits(address_stage_t))
  ) u_address (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (address_d),
      .q_o       (address_q),
      .mismatch_o(address_mismatch)
  );

  assign axi_awvalid_o = address_q.valid;
  assign axi_awid_o = '0;
  assign axi_awaddr_o = address_q.burst.address;
  assign axi_awlen_o = AxiLenWidth'(address_q.burst.length);
  assign axi_awsize_o = 3'd4;
  assign axi_awburst_o = 2'b01;

  // Queue the accepted burst for its data and its response
  assign order_push.source = address_q.source;
  assign order_push.length = address_q.burst.length;
  assign order_push.sector_last = address_q.burst.sector_last;

  pgh_fifo #(
      .Width($bits(write_order_t)),
      .Depth(WriteOrderDepth),
      .Voted(1'b1)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(address_handshake),
      .push_ready_o(order_push_ready),
      .push_data_i (order_push),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     (order_count),
    .tmr_mismatch_o(order_mismatch)
  );

  assign response_push.context_id = address_q.burst.context_id;
  assign response_push.partition = address_q.burst.partition;
  assign response_push.record = address_q.burst.record;
  assign response_push.sector_last = address_q.burst.sector_last;

  pgh_fifo #(
      .Width($bits(response_t)),
      .Depth(OutstandingBursts),
      .Voted(1'b1)
  ) u_response (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(address_handshake),
      .push_ready_o(response_push_ready),
      .push_data_i (response_push),
      .pop_valid_o (response_pop_valid),
      .pop_ready_i (axi_bvalid_i),
      .pop_data_o  (response_o),
      .count_o     (response_count),
    .tmr_mismatch_o(response_mismatch)
  );

  // Move data beats of the oldest burst
  assign head_index = IndexWidth'(order_head.source);
  assign beat_last = (beat_q.count == order_head.length);
  assign output_push = order_valid && output_push_ready && beat_valid_i[head_index];
  assign order_pop = output_push && beat_last;

  always_comb begin
    beat_ready_o  = '0;
    sector_done_o = '0;
    if (order_valid && output_push_ready) beat_ready_o[head_index] = 1'b1;
    if (order_pop && order_head.sector_last) sector_done_o[head_index] = 1'b1;
  end

  always_comb begin
    beat_d = beat_q;
    if (output_push) beat_d.count = beat_last ? '0 : beat_q.count + 1'b1;
    if (burst_grant_o != '0) begin
      beat_d.pointer = (grant_source == source_t'(Sources - 1)) ? '0 : grant_source + 1'b1;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(beat_state_t))
  ) u_beat (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (beat_d),
      .q_o       (beat_q),
      .mismatch_o(beat_mismatch)
  );

  // Register W so that no AXI output depends on a source combinationally. WLAST is voted.
  pgh_fifo #(
      .Width    (AxiDataWidth + 1),
      .Depth    (2),
      .VotedBits(1)
  ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (output_push),
      .push_ready_o  (output_push_ready),
      .push_data_i   ({beat_last, beat_data_i[head_index]}),
      .pop_valid_o   (axi_wvalid_o),
      .pop_ready_i   (axi_wready_i),
      .pop_data_o    (output_word),
      .count_o       (output_count),
      .tmr_mismatch_o(output_mismatch)
  );

  assign axi_wdata_o = output_word[AxiDataWidth-1:0];
  // Show last only beside valid
  assign axi_wlast_o = axi_wvalid_o && output_word[AxiDataWidth];
  assign axi_wstrb_o = '1;

  // Hand write responses back in issue order
  assign axi_bready_o = response_pop_valid;
  assign response_valid_o = axi_bvalid_i && response_pop_valid;
  assign response_error_o = (axi_bresp_i != 2'b00);

  assign idle_o = !address_q.valid && (order_count == '0) && (response_count == '0) &&
      (output_count == '0);
  assign tmr_mismatch_o = address_mismatch || beat_mismatch || order_mismatch || response_mismatch ||
      output_mismatch;

  // AXI rules
  `PGH_ASSERT_STABLE(AddressStable, axi_awvalid_o, axi_awready_i,
                     {axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o, axi_awid_o})
  `PGH_ASSERT_STABLE(DataStable, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wlast_o})
  `PGH_ASSERT(BurstWithinBoundary,
              axi_awvalid_o |-> ({1'b0, axi_awaddr_o[7:4]} + {1'b0, axi_awlen_o[3:0]} < 5'd16))
  `PGH_ASSERT(BurstAligned, axi_awvalid_o |-> (axi_awaddr_o[3:0] == 4'd0))
  `PGH_ASSERT(BurstShort, axi_awvalid_o |-> (axi_awlen_o < AxiLenWidth'(BurstBeats)))
  `PGH_ASSERT(ResponseExpected, axi_bvalid_i |-> response_pop_valid)
  `PGH_ASSERT(ResponseId, axi_bvalid_i |-> (axi_bid_i == '0))
  `PGH_ASSERT(BeatForOpenBurst, output_push |-> order_valid)
  `PGH_ASSERT_KNOWN(AddressValidKnown, axi_awvalid_o)

`ifndef SYNTHESIS
  // Check WLAST against the lengths of accepted bursts
  logic [AxiLenWidth-1:0] accepted_lengths[$];
  logic [AxiLenWidth-1:0] data_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_lengths.delete();
      data_beats <= '0;
    end else begin
      if (address_handshake) accepted_lengths.push_back(axi_awlen_o);
      if (axi_wvalid_o && axi_wready_i) begin
        if (accepted_lengths.size() == 0) begin
          $error("assertion DataAfterAddress failed");
        end else if (axi_wlast_o != (data_beats == accepted_lengths[0])) begin
          $error("assertion LastOnFinalBeat failed");
        end
        if (axi_wlast_o) begin
          data_beats <= '0;
          if (accepted_lengths.size() != 0) void'(accepted_lengths.pop_front());
        end else begin
          data_beats <= data_beats + 1'b1;
        end
      end
    end
  end
`endif
  `PGH_ASSERT_KNOWN(DataValidKnown, axi_wvalid_o)

endmodule
