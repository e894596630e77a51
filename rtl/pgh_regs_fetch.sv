// Descriptor fetch port and prefetch RAM

module pgh_regs_fetch
  import pgh_pkg::*;
  import pgh_regs_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions
) (
    input logic clk_i,
    input logic rst_ni,
    // partition requests
    input logic [Partitions-1:0] request_i,
    input address_t [Partitions-1:0] address_i,
    output logic [Partitions-1:0] grant_o,
    output logic [Partitions-1:0] beat_valid_o,
    output logic beat_last_o,
    output logic beat_error_o,
    // AXI4 read channels
    output logic axi_arvalid_o,
    input logic axi_arready_i,
    output logic [AxiIdWidth-1:0] axi_arid_o,
    output address_t axi_araddr_o,
    output logic [AxiLenWidth-1:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    input logic axi_rvalid_i,
    output logic axi_rready_o,
    input logic [AxiIdWidth-1:0] axi_rid_i,
    input logic [AxiDataWidth-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    // prefetch RAM
    input logic [Partitions-1:0] store_i,
    input slot_t [Partitions-1:0] store_slot_i,
    input logic [Partitions-1:0] read_request_i,
    input logic [Partitions-1:0] read_urgent_i,
    input slot_t [Partitions-1:0] read_slot_i,
    output logic [Partitions-1:0] read_grant_o,
    output descriptor_t read_data_o,
    output logic read_valid_o,
    output logic read_uncorrectable_o,
    input logic scrub_step_i,
    output logic init_done_o,
    output ram_event_t ram_event_o,
    output logic tmr_mismatch_o
);

  `include "pgh_assert.svh"

  // Prefetch RAM, one group of slots per partition
  localparam int unsigned PartitionBits = $clog2(Partitions);
  localparam int unsigned PrefetchBits = PartitionBits + SlotWidth;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  // Check the partition count
  // The prefetch RAM address starts with the partition bits, so one partition is refused.
  if (Partitions < 2 || Partitions != 2 ** PartitionBits || Partitions > NumPartitions)
  begin : gen_bad_size
    $error("pgh_regs_fetch: unsupported partition count");
  end

  typedef struct packed {
    logic valid;
    partition_t partition;
    address_t address;
  } request_t;

  request_t request_d;
  request_t request_q;
  logic active_q;
  logic active_mismatch;
  logic load;
  logic pick_valid;
  partition_t pick;
  partition_t store_partition;
  logic [Partitions-1:0] read_candidates;
  logic read_pick_valid;
  partition_t read_pick;
  logic ram_write;
  logic [PrefetchBits-1:0] ram_write_address;
  logic [PrefetchBits-1:0] ram_read_address;
  logic ram_uncorrectable;
  logic ram_mismatch;
  logic state_mismatch;
  logic fetch_arbiter_mismatch;
  logic read_arbiter_mismatch;
  descriptor_t store_descriptor;

  // Load the address register once it is free
  assign load = active_q && (!request_q.valid || axi_arready_i);

  // Round robin from the partition after the last grant
  pgh_ladder_arbiter #(
      .Width(Partitions)
  ) u_fetch_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (request_i),
      .advance_i     (load && pick_valid),
      .valid_o       (pick_valid),
      .index_o       (pick),
      .tmr_mismatch_o(fetch_arbiter_mismatch)
  );

  always_comb begin
    request_d = request_q;
    if (load) begin
      request_d.valid = pick_valid;
      request_d.partition = pick;
      request_d.address = address_i[pick];
    end
  end

  pgh_tmr_reg #(
      .Width($bits(request_t))
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(state_mismatch)
  );

  // Open the read channel one cycle after reset
  pgh_tmr_reg #(
      .Width(1)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (1'b1),
      .q_o       (active_q),
      .mismatch_o(active_mismatch)
  );

  always_comb begin
    grant_o = '0;
    grant_o[pick] = load && pick_valid;
  end

  assign axi_arvalid_o = request_q.valid;
  assign axi_arid_o = AxiIdWidth'(request_q.partition);
  assign axi_araddr_o = request_q.address;
  assign axi_arlen_o = AxiLenWidth'(1);
  assign axi_arsize_o = 3'($clog2(AxiStrbWidth));
  assign axi_arburst_o = BurstIncr;

  // Route read beats by ID
  assign axi_rready_o = active_q;
  always_comb begin
    beat_valid_o = '0;
    beat_valid_o[axi_rid_i[PartitionWidth-1:0]] = axi_rvalid_i && axi_rready_o;
  end
  assign beat_last_o = axi_rlast_i;
  assign beat_error_o = axi_rresp_i != RespOkay;

  // Store the first beat of a burst in its partition's free slot
  assign store_partition = axi_rid_i[PartitionWidth-1:0];
  assign ram_write = |store_i;
  assign ram_write_address = {store_partition[PartitionBits-1:0], store_slot_i[store_partition]};
  assign store_descriptor = decode_descriptor(axi_rdata_i);

  // Serve refills after a take first, so that a partition can hand out one per cycle
  assign read_candidates = (|read_urgent_i) ? read_urgent_i : read_request_i;

  pgh_ladder_arbiter #(
      .Width(Partitions)
  ) u_read_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (read_candidates),
      .advance_i     (read_pick_valid),
      .valid_o       (read_pick_valid),
      .index_o       (read_pick),
      .tmr_mismatch_o(read_arbiter_mismatch)
  );

  always_comb begin
    read_grant_o = '0;
    read_grant_o[read_pick] = read_pick_valid;
  end

  assign ram_read_address = {read_pick[PartitionBits-1:0], read_slot_i[read_pick]};

  pgh_ram_1r1w #(
      .Width($bits(descriptor_t)),
      .Depth(Partitions * PrefetchDepth),
      .SegmentWidth($bits(descriptor_t)),
      .Scrub(1'b1)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_request_i (read_pick_valid),
      .read_address_i (ram_read_address),
      .read_data_o    (read_data_o),
      .read_valid_o   (read_valid_o),
      .write_request_i(ram_write),
      .write_address_i(ram_write_address),
      .write_data_i   (store_descriptor),
      .init_done_o    (init_done_o),
      .scrub_step_i   (scrub_step_i),
      .event_o        (ram_event_o),
      .tmr_mismatch_o (ram_mismatch)
  );

  // Scrub reads also pulse the error flag, so qualify it with a functional read
  assign read_uncorrectable_o = read_valid_o && ram_uncorrectable;
  assign ram_uncorrectable = ram_event_o.uncorrectable;
  assign tmr_mismatch_o = state_mismatch || ram_mismatch || fetch_arbiter_mismatch ||
      read_arbiter_mismatch || active_mismatch;

  `PGH_ASSERT_STABLE(ArStable, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o})
  `PGH_ASSERT(ReadIdKnown, axi_rvalid_i |-> axi_rid_i < AxiIdWidth'(Partitions))
  `PGH_ASSERT_KNOWN(ReadValidKnown, axi_rvalid_i)
  `PGH_ASSERT_KNOWN(AddressReadyKnown, axi_arready_i)
  `PGH_ASSERT(OneStore, $onehot0(store_i))
  `PGH_ASSERT(StoreWithBeat, ram_write |-> beat_valid_o[store_partition])
  `PGH_ASSERT(UrgentRequested, (read_urgent_i & ~read_request_i) == '0)

endmodule
