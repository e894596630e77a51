// Partition registers and prefetch

module pgh_regs_partition
  import pgh_pkg::*;
  import pgh_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // register access
    input logic register_write_i,
    input partition_index_t register_index_i,
    input logic [ApbDataWidth-1:0] register_data_i,
    output logic [ApbDataWidth-1:0] register_read_o,
    // global state
    input logic table_loaded_i,
    input logic quiesce_i,
    input logic fetch_allowed_i,
    // apply
    output logic apply_request_o,
    output partition_config_t shadow_o,
    output partition_config_t config_o,
    input logic apply_commit_i,
    input logic apply_refuse_i,
    input logic enable_overlap_i,
    output logic enable_accept_o,
    // descriptor fetch
    output logic fetch_request_o,
    output address_t fetch_address_o,
    input logic fetch_grant_i,
    input logic beat_valid_i,
    input logic beat_last_i,
    input logic beat_error_i,
    output logic fetch_pending_o,
    // prefetch RAM
    output logic store_o,
    output slot_t store_slot_o,
    output logic read_request_o,
    output logic read_urgent_o,
    output slot_t read_slot_o,
    input logic read_grant_i,
    input descriptor_t read_data_i,
    input logic read_uncorrectable_i,
    // ladder and completion
    output logic admit_enable_o,
    input logic in_flight_i,
    output logic descriptor_valid_o,
    input logic descriptor_ready_i,
    output descriptor_t descriptor_o,
    output completion_ring_t completion_ring_o,
    input logic [15:0] completion_producer_i,
    input logic completion_error_i,
    output logic completion_resume_o,
    input logic signed [DeficitWidth:0] rank_i,
    // events
    output logic error_event_o,
    output logic apply_done_o,
    output logic tmr_mismatch_o
);

  `include "pgh_assert.svh"

  // Settings are voted without their enable bit, which lives in the control state. The
  // shadow never sets it, and the active copy takes it from there.
  localparam int unsigned ConfigBits = $bits(partition_config_t);
  localparam int unsigned VotedBits = ConfigBits - 1;
  localparam partition_config_t Defaults = default_settings();
  localparam logic [VotedBits-1:0] VotedDefaults = Defaults[VotedBits-1:0];
  localparam int unsigned NumVoted = 6;

  part_control_t control_d;
  part_control_t control_q;
  ring_t ring_d;
  ring_t ring_q;
  prefetch_t prefetch_d;
  prefetch_t prefetch_q;
  partition_config_t shadow_q;
  /* verilator lint_off UNUSEDSIGNAL */
  partition_config_t shadow_d;
  partition_config_t active_d;
  /* verilator lint_on UNUSEDSIGNAL */
  partition_config_t active_q;
  logic [VotedBits-1:0] shadow_voted;
  logic [VotedBits-1:0] active_voted;
  descriptor_t stage_d;
  descriptor_t stage_q;
  logic [NumVoted-1:0] mismatch;

  logic [15:0] fetch_index;
  logic [15:0] ring_mask;
  logic [15:0] ring_slot;
  logic first_beat;
  logic burst_done;
  logic burst_failed;
  logic fetch_error;
  logic descriptor_taken;
  logic read_failed;
  logic output_empty;
  logic [CountWidth-1:0] unread;
  logic clear_error;
  logic ring_writable;
  logic [ApbDataWidth-1:0] data;

  assign data = register_data_i;

  // Next fetch position
  assign fetch_index = ring_q.ring_consumer + 16'(prefetch_q.outstanding);
  assign ring_mask = 16'((17'd1 << ring_q.ring_size) - 17'd1);
  assign ring_slot = fetch_index & ring_mask;
  assign fetch_address_o = {ring_q.ring_base, RingBaseShift'(0)} +
      address_t'({ring_slot, RingBaseShift'(0)});
  assign fetch_request_o = control_q.enabled && !control_q.error && fetch_allowed_i &&
      (prefetch_q.count + prefetch_q.outstanding < CountWidth'(PrefetchDepth)) &&
      ring_q.ring_producer != fetch_index;
  assign fetch_pending_o = prefetch_q.outstanding != '0;

  // Classify read beats
  assign first_beat = beat_valid_i && !prefetch_q.second_beat;
  assign burst_done = beat_valid_i && beat_last_i;
  assign burst_failed = beat_error_i || (prefetch_q.second_beat && prefetch_q.beat_error);
  assign fetch_error = beat_valid_i && beat_error_i && !control_q.error;
  assign descriptor_taken = descriptor_valid_o && descriptor_ready_i;

  // Keep the head in the output stage and refill it from the RAM in the cycle of a take
  assign read_failed = prefetch_q.reading && read_uncorrectable_i;
  assign output_empty = !prefetch_q.staged && !prefetch_q.reading;
  assign unread = prefetch_q.count - CountWidth'(prefetch_q.staged) -
      CountWidth'(prefetch_q.reading);
  assign read_request_o = unread != '0 && !read_failed && (output_empty || descriptor_taken);
  assign read_urgent_o = read_request_o && descriptor_taken;
  assign read_slot_o = prefetch_q.head;
  assign store_o = first_beat;
  assign store_slot_o = prefetch_q.tail;

  // Clear the error whether or not the partition is enabled or has contexts in flight, because
  // the context of a failed record write stays in flight until the clear resends its record.
  // A fetch still outstanding must have drained first, so that its data is never stored.
  assign clear_error = register_write_i && register_index_i == RegPartControl && data[2] &&
      control_q.error && prefetch_q.outstanding == '0;

  // Enable only with a loaded table, applied settings and a region clear of the others
  assign enable_accept_o = register_write_i && register_index_i == RegPartControl && data[0] &&
      !control_q.enabled && table_loaded_i && control_q.applied && !enable_overlap_i;

  // Hold the ring registers while contexts are in flight, even with the partition disabled,
  // because those contexts still write their records through CPL_BASE and CPL_SIZE. Hold them
  // too while a descriptor fetch from before the disable is outstanding, so that its data is
  // never counted against a ring that has moved.
  assign ring_writable = !control_q.enabled && !in_flight_i && prefetch_q.outstanding == '0;

  always_comb begin
    control_d = control_q;
    ring_d = ring_q;
    prefetch_d = prefetch_q;
    shadow_d = shadow_q;
    active_d = active_q;

    // Finish an apply
    if (control_q.apply_pending) begin
      control_d.apply_settled = 1'b1;
    end
    if (apply_commit_i) begin
      active_d = shadow_q;
      control_d.applied = 1'b1;
      control_d.apply_refused = 1'b0;
    end
    if (apply_refuse_i) begin
      control_d.apply_refused = 1'b1;
    end
    if (apply_commit_i || apply_refuse_i) begin
      control_d.apply_pending = 1'b0;
      control_d.apply_settled = 1'b0;
    end

    // Apply register writes
    if (register_write_i) begin
      unique case (register_index_i)
        RegRingBase: begin
          if (ring_writable) begin
            ring_d.ring_base = data[AxiAddrWidth-1:RingBaseShift];
          end
        end
        RegRingSize: begin
          if (ring_writable) begin
            ring_d.ring_size = data[3:0];
          end
        end
        RegRingProducer: ring_d.ring_producer = data[15:0];
        RegCplBase: begin
          if (ring_writable) begin
            ring_d.cpl_base = data[AxiAddrWidth-1:CplBaseShift];
          end
        end
        RegCplSize: begin
          if (ring_writable) begin
            ring_d.cpl_size = data[3:0];
          end
        end
        RegCplConsumer: ring_d.cpl_consumer = data[15:0];
        RegPartControl: begin
          if (!data[0]) begin
            control_d.enabled = 1'b0;
          end else if (enable_accept_o) begin
            control_d.enabled = 1'b1;
          end else if (!control_q.enabled) begin
            control_d.apply_refused = 1'b1;
          end
          if (data[1] && !control_q.apply_pending) begin
            control_d.apply_pending = 1'b1;
            control_d.apply_settled = 1'b0;
            control_d.apply_refused = 1'b0;
          end
          if (clear_error) begin
            control_d.error = 1'b0;
          end
        end
        RegRegion: begin
          shadow_d.region_base = data[6:0];
          shadow_d.region_size = {1'b0, data[14:8]};
        end
        RegSchedule: begin
          shadow_d.engine_mask = data[3:0];
          shadow_d.weight = data[11:8];
          shadow_d.quota = data[20:16];
          shadow_d.reserve = data[28:24];
        end
        RegLimits: begin
          shadow_d.hard_limit = data[5:0];
          shadow_d.soft_limit = data[13:8];
          shadow_d.erased_threshold = data[30:16];
        end
        RegOffsets: begin
          shadow_d.base_offset = data[4:0];
          shadow_d.soft_offset = data[12:8];
          shadow_d.soft_enable = data[16];
          shadow_d.retry_count = data[26:24];
        end
        RegRetryA: begin
          for (int k = 0; k < 4; k++) begin
            shadow_d.retry_offset[k] = data[8*k+:OffsetWidth];
          end
        end
        RegRetryB: begin
          for (int k = 0; k < 3; k++) begin
            shadow_d.retry_offset[4+k] = data[8*k+:OffsetWidth];
          end
        end
        RegRefresh: begin
          shadow_d.refresh_step = data[3:0];
          shadow_d.refresh_corrected = data[30:16];
        end
        RegLut, RegLut + 5'd1, RegLut + 5'd2, RegLut + 5'd3, RegLut + 5'd4: begin
          shadow_d.lut[2*(register_index_i-RegLut)]   = data[15:0];
          shadow_d.lut[2*(register_index_i-RegLut)+1] = data[31:16];
        end
        RegPatrolBlocks: begin
          shadow_d.patrol.first_block = data[11:0];
          shadow_d.patrol.last_block  = data[27:16];
        end
        RegPatrolTarget: begin
          shadow_d.patrol.channels = data[7:0];
          shadow_d.patrol.dies = data[15:8];
          shadow_d.patrol.enable = data[31];
        end
        RegPatrolBudget: shadow_d.patrol.budget = data[19:0];
        RegPatrolPages: begin
          shadow_d.patrol.first_page = data[9:0];
          shadow_d.patrol.last_page  = data[25:16];
        end
        default: ;
      endcase
    end

    // Enter the error state
    if (fetch_error || completion_error_i || read_failed) begin
      control_d.error = 1'b1;
    end

    // Track bursts and the prefetch queue
    if (fetch_grant_i) begin
      prefetch_d.outstanding = prefetch_d.outstanding + 1'b1;
    end
    if (first_beat) begin
      prefetch_d.second_beat = 1'b1;
      prefetch_d.beat_error  = beat_error_i;
    end
    if (burst_done) begin
      prefetch_d.second_beat = 1'b0;
      prefetch_d.beat_error  = 1'b0;
      prefetch_d.outstanding = prefetch_d.outstanding - 1'b1;
      if (!burst_failed && !control_q.error && !read_failed) begin
        prefetch_d.tail = prefetch_q.tail + 1'b1;
        prefetch_d.count = prefetch_d.count + 1'b1;
        ring_d.ring_consumer = ring_q.ring_consumer + 16'd1;
      end
    end
    if (descriptor_taken) begin
      prefetch_d.count = prefetch_d.count - 1'b1;
    end

    // Move entries from the RAM to the output stage
    prefetch_d.reading = read_grant_i;
    if (read_grant_i) begin
      prefetch_d.head = prefetch_q.head + 1'b1;
    end
    if (prefetch_q.reading) begin
      prefetch_d.staged = !descriptor_taken;
    end else if (descriptor_taken) begin
      prefetch_d.staged = 1'b0;
    end

    // Drop the failed descriptor and the ones behind it. The ring index is kept, because
    // software may already have rewritten the ring entries that it has passed.
    if (read_failed) begin
      prefetch_d.count  = '0;
      prefetch_d.head   = prefetch_q.tail;
      prefetch_d.staged = 1'b0;
    end
  end

  // Voted state
  pgh_tmr_reg #(
      .Width($bits(part_control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(mismatch[0])
  );

  pgh_tmr_reg #(
      .Width($bits(ring_t))
  ) u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ring_d),
      .q_o       (ring_q),
      .mismatch_o(mismatch[1])
  );

  pgh_tmr_reg #(
      .Width($bits(prefetch_t))
  ) u_prefetch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (prefetch_d),
      .q_o       (prefetch_q),
      .mismatch_o(mismatch[2])
  );

  pgh_tmr_reg #(
      .Width     (VotedBits),
      .ResetValue(VotedDefaults)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (active_d[VotedBits-1:0]),
      .q_o       (active_voted),
      .mismatch_o(mismatch[3])
  );

  pgh_tmr_reg #(
      .Width     (VotedBits),
      .ResetValue(VotedDefaults)
  ) u_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (shadow_d[VotedBits-1:0]),
      .q_o       (shadow_voted),
      .mismatch_o(mismatch[5])
  );

  assign tmr_mismatch_o = |mismatch;
  assign active_q = {1'b0, active_voted};
  assign shadow_q = {1'b0, shadow_voted};

  // Vote the head descriptor, because it can wait in the output stage for as long as the ladder
  // holds admission
  assign stage_d = prefetch_q.reading ? read_data_i : stage_q;

  pgh_tmr_reg #(
      .Width($bits(descriptor_t))
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_d),
      .q_o       (stage_q),
      .mismatch_o(mismatch[4])
  );

  // Outputs to the ladder
  always_comb begin
    config_o = active_q;
    config_o.enable = control_q.enabled;
  end
  assign shadow_o = shadow_q;
  assign admit_enable_o = control_q.enabled && !control_q.error && !control_q.apply_pending &&
      !quiesce_i;
  assign apply_request_o = control_q.apply_pending && control_q.apply_settled && !in_flight_i;
  assign descriptor_valid_o = prefetch_q.staged || (prefetch_q.reading && !read_failed);
  assign descriptor_o = prefetch_q.staged ? stage_q : read_data_i;
  assign completion_ring_o.base = {ring_q.cpl_base, CplBaseShift'(0)};
  assign completion_ring_o.size_log2 = ring_q.cpl_size;
  assign completion_ring_o.consumer = ring_q.cpl_consumer;
  // Hold the resume when a record error arrives with the clear, because the error state stays
  // and the retirement must stay stopped with it
  assign completion_resume_o = clear_error && !completion_error_i;
  assign error_event_o = fetch_error || completion_error_i || read_failed;
  assign apply_done_o = apply_commit_i || apply_refuse_i;

  // Read back
  always_comb begin
    register_read_o = '0;
    unique case (register_index_i)
      RegRingBase: register_read_o = {ring_q.ring_base, RingBaseShift'(0)};
      RegRingSize: register_read_o[3:0] = ring_q.ring_size;
      RegRingProducer: register_read_o[15:0] = ring_q.ring_producer;
      RegRingConsumer: register_read_o[15:0] = ring_q.ring_consumer;
      RegCplBase: register_read_o = {ring_q.cpl_base, CplBaseShift'(0)};
      RegCplSize: register_read_o[3:0] = ring_q.cpl_size;
      RegCplConsumer: register_read_o[15:0] = ring_q.cpl_consumer;
      RegCplProducer: register_read_o[15:0] = completion_producer_i;
      RegPartControl: register_read_o[0] = control_q.enabled;
      RegPartStatus: begin
        register_read_o[0] = control_q.enabled;
        register_read_o[1] = control_q.apply_pending;
        register_read_o[2] = control_q.apply_refused;
        register_read_o[3] = control_q.error;
        register_read_o[4] = in_flight_i;
      end
      RegRegion: begin
        register_read_o[6:0]  = shadow_q.region_base;
        register_read_o[14:8] = shadow_q.region_size[6:0];
      end
      RegSchedule: begin
        register_read_o[3:0]   = shadow_q.engine_mask;
        register_read_o[11:8]  = shadow_q.weight;
        register_read_o[20:16] = shadow_q.quota;
        register_read_o[28:24] = shadow_q.reserve;
      end
      RegLimits: begin
        register_read_o[5:0]   = shadow_q.hard_limit;
        register_read_o[13:8]  = shadow_q.soft_limit;
        register_read_o[30:16] = shadow_q.erased_threshold;
      end
      RegOffsets: begin
        register_read_o[4:0] = shadow_q.base_offset;
        register_read_o[12:8] = shadow_q.soft_offset;
        register_read_o[16] = shadow_q.soft_enable;
        register_read_o[26:24] = shadow_q.retry_count;
      end
      RegRetryA: begin
        for (int k = 0; k < 4; k++) begin
          register_read_o[8*k+:OffsetWidth] = shadow_q.retry_offset[k];
        end
      end
      RegRetryB: begin
        for (int k = 0; k < 3; k++) begin
          register_read_o[8*k+:OffsetWidth] = shadow_q.retry_offset[4+k];
        end
      end
      RegRefresh: begin
        register_read_o[3:0]   = shadow_q.refresh_step;
        register_read_o[30:16] = shadow_q.refresh_corrected;
      end
      RegLut, RegLut + 5'd1, RegLut + 5'd2, RegLut + 5'd3, RegLut + 5'd4: begin
        register_read_o = {
          shadow_q.lut[2*(register_index_i-RegLut)+1], shadow_q.lut[2*(register_index_i-RegLut)]
        };
      end
      RegPatrolBlocks: begin
        register_read_o[11:0]  = shadow_q.patrol.first_block;
        register_read_o[27:16] = shadow_q.patrol.last_block;
      end
      RegPatrolTarget: begin
        register_read_o[7:0]  = shadow_q.patrol.channels;
        register_read_o[15:8] = shadow_q.patrol.dies;
        register_read_o[31]   = shadow_q.patrol.enable;
      end
      RegPatrolBudget: register_read_o[19:0] = shadow_q.patrol.budget;
      RegPatrolPages: begin
        register_read_o[9:0]   = shadow_q.patrol.first_page;
        register_read_o[25:16] = shadow_q.patrol.last_page;
      end
      RegRank: register_read_o = ApbDataWidth'(rank_i);
      default: ;
    endcase
  end

  // Queue and burst rules
  `PGH_ASSERT(PrefetchBound,
              prefetch_q.count + prefetch_q.outstanding <= CountWidth'(PrefetchDepth))
  `PGH_ASSERT(BeatExpected, beat_valid_i |-> prefetch_q.outstanding != '0)
  `PGH_ASSERT(GrantRequested, fetch_grant_i |-> fetch_request_o)
  `PGH_ASSERT(ReadRequested, read_grant_i |-> read_request_o)
  `PGH_ASSERT(StageOrRead, !(prefetch_q.staged && prefetch_q.reading))
  `PGH_ASSERT(HeldInQueue,
              prefetch_q.count >= CountWidth'(prefetch_q.staged) + CountWidth'(prefetch_q.reading))
  `PGH_ASSERT(RingSettingsHeld, !ring_writable |=> $stable(
              {ring_q.ring_base, ring_q.ring_size, ring_q.cpl_base, ring_q.cpl_size}))
  `PGH_ASSERT(ApplyOutcomeOnce, !(apply_commit_i && apply_refuse_i))
  `PGH_ASSERT(ApplyOutcomePending, (apply_commit_i || apply_refuse_i) |-> control_q.apply_pending)
  `PGH_ASSERT_STABLE(DescriptorStable, descriptor_valid_o, descriptor_ready_i, descriptor_o)

endmodule
