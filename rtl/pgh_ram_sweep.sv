// RAM clearing sweep and patrol scrubber

module pgh_ram_sweep #(
    parameter int unsigned Depth = 64,
    parameter int unsigned StoredWidth = 72,
    parameter bit Scrub = 1'b0,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    scrub_step_i,
    // functional traffic
    input  logic                    read_busy_i,
    input  logic                    write_busy_i,
    input  logic                    read_i,
    input  logic [AddressWidth-1:0] read_address_i,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] write_address_i,
    // decoded result of the previous cycle's read
    input  logic [ StoredWidth-1:0] read_word_i,
    input  logic                    read_corrected_i,
    // array access
    output logic                    read_o,
    output logic [AddressWidth-1:0] read_address_o,
    output logic                    write_o,
    output logic [AddressWidth-1:0] write_address_o,
    output logic [ StoredWidth-1:0] write_word_o,
    // result of the previous cycle's read
    output logic                    read_valid_o,
    output logic                    scrub_result_o,
    output logic [AddressWidth-1:0] result_address_o,
    output logic                    scrub_pass_o,
    output logic                    init_done_o,
    output logic                    tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam logic [AddressWidth-1:0] LastAddress = AddressWidth'(Depth - 1);

  typedef struct packed {
    logic init_done;
    logic step_pending;
    logic scrub_read;
    logic scrub_hit;
    logic read_step;
    logic read_valid;
    logic read_hit;
    logic writeback;
    logic [AddressWidth-1:0] address;
    logic [AddressWidth-1:0] read_address;
    logic [AddressWidth-1:0] writeback_address;
  } sweep_state_t;

  sweep_state_t state_d;
  sweep_state_t state_q;
  logic step;
  logic scrub_read_start;
  logic read_step_take;
  logic scrub_repair;
  logic scrub_capture;
  logic scrub_hold;
  logic advance;
  logic read_capture;
  logic capture;
  logic writeback_done;
  logic writeback_cancel;
  logic [AddressWidth-1:0] next_address;
  logic [AddressWidth-1:0] scrub_address;
  logic [StoredWidth-1:0] writeback_word_q;

  // Read in idle cycles, one word per step, never with a write-back or a read result pending.
  // A read may start in the result cycle of the previous one, at the next word, so that a step
  // in every cycle reads a word in every cycle.
  assign step = Scrub && (scrub_step_i || state_q.step_pending);
  assign scrub_read_start = step && state_q.init_done && !read_busy_i && !state_q.read_valid &&
      !state_q.writeback;
  assign next_address = (state_q.address == LastAddress) ? '0 : state_q.address + 1'b1;
  assign scrub_address = state_q.scrub_read ? next_address : state_q.address;

  assign writeback_done = state_q.writeback && !write_busy_i;
  assign writeback_cancel = state_q.writeback && write_i &&
      write_address_i == state_q.writeback_address;

  // Repair a corrected word unless a functional write reached it after its read
  assign scrub_repair = Scrub && state_q.scrub_read && read_corrected_i && !state_q.scrub_hit &&
      !(write_i && write_address_i == state_q.address);

  // Hold the pointer on a corrected word whose result meets the write-back of the word before
  // it, so that a later step reads it again. Only a read that followed the previous read can
  // meet a write-back, because no read starts while one waits. The hold does not look at the
  // write-back's progress, to keep the functional requests off the path to the pass pulse.
  assign scrub_capture = scrub_repair && !state_q.writeback;
  assign scrub_hold = scrub_repair && state_q.writeback;

  // A correction found by a functional read is dropped while another write-back waits, because
  // the next read or scrub pass of that word finds it again.
  assign read_capture = Scrub && state_q.read_valid && read_corrected_i && !state_q.read_hit &&
      !state_q.writeback && !(write_i && write_address_i == state_q.read_address);

  assign capture = scrub_capture || read_capture;

  // Let a functional read of the word under the pointer take the pending step, because its result
  // is decoded and written back like a scrub read. It takes the step only when no write-back waits
  // or starts before its result, so that its correction is never dropped.
  assign read_step_take = step && state_q.init_done && read_i &&
      read_address_i == state_q.address && !state_q.scrub_read && !state_q.read_step &&
      !state_q.writeback && !capture;

  assign advance = state_q.init_done && ((state_q.scrub_read && !scrub_hold) || state_q.read_step);

  // Step the sweep
  always_comb begin
    state_d = state_q;
    state_d.step_pending = step && !scrub_read_start && !read_step_take;
    state_d.scrub_read = scrub_read_start;
    state_d.scrub_hit = scrub_read_start && write_i && write_address_i == scrub_address;
    state_d.read_step = read_step_take;
    state_d.read_valid = read_i;
    state_d.read_hit = read_i && write_i && write_address_i == read_address_i;

    if (read_i) begin
      state_d.read_address = read_address_i;
    end

    if (!state_q.init_done && state_q.address == LastAddress) begin
      state_d.init_done = 1'b1;
    end

    if (!state_q.init_done || advance) begin
      state_d.address = next_address;
    end

    if (capture) begin
      state_d.writeback = 1'b1;
      state_d.writeback_address = scrub_capture ? state_q.address : state_q.read_address;
    end else if (writeback_done || writeback_cancel) begin
      state_d.writeback = 1'b0;
    end
  end

  // Vote the sweep state, because an upset address would write a valid word into the wrong place
  pgh_tmr_reg #(
      .Width($bits(sweep_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  // Hold the whole corrected codeword, check bits included, so that an upset here stays correctable
  if (Scrub) begin : gen_writeback_word
    always_ff @(posedge clk_i) begin
      if (capture) begin
        writeback_word_q <= read_word_i;
      end
    end
  end else begin : gen_no_writeback_word
    logic unused_read;
    assign writeback_word_q = '0;
    assign unused_read = ^{read_word_i, read_corrected_i};
  end

  // Drive the array
  assign read_o = scrub_read_start;
  assign read_address_o = scrub_address;
  assign write_o = !state_q.init_done || writeback_done;
  assign write_address_o = state_q.init_done ? state_q.writeback_address : state_q.address;

  // Clear with all zeros, which is a valid codeword
  assign write_word_o = state_q.init_done ? writeback_word_q : '0;

  // Report reads
  assign read_valid_o = state_q.read_valid;
  assign scrub_result_o = state_q.scrub_read;
  assign result_address_o = state_q.scrub_read ? state_q.address : state_q.read_address;
  assign scrub_pass_o = advance && state_q.address == LastAddress;
  assign init_done_o = state_q.init_done;

  // Sweep invariants
  `PGH_ASSERT(SweepWriteIdle, write_o |-> !write_busy_i)
  `PGH_ASSERT(SweepReadIdle, read_o |-> !read_busy_i)
  `PGH_ASSERT(SweepReadOrWrite, !(read_o && write_o))
  `PGH_ASSERT(SweepOneAtATime, state_q.scrub_read && state_q.writeback |-> $past(scrub_capture))
  `PGH_ASSERT(SweepReadAddress, state_q.scrub_read |-> state_q.address == $past(read_address_o))
  `PGH_ASSERT(SweepHoldPointer, scrub_hold |=> state_q.address == $past(state_q.address) &&
                                !state_q.scrub_read)
  `PGH_ASSERT(SweepHoldNoPass, scrub_hold |-> !scrub_pass_o && !capture)
  `PGH_ASSERT(SweepWritebackKept, capture |-> !state_q.writeback)
  `PGH_ASSERT(SweepOneResult, !(state_q.scrub_read && state_q.read_valid))
  `PGH_ASSERT(SweepStepRead, state_q.read_step |-> state_q.read_valid && !state_q.writeback)

  if (!Scrub) begin : gen_no_scrub_check
    `PGH_ASSERT(SweepNoScrub, !(state_q.scrub_read || state_q.read_step || state_q.writeback))
  end

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(SweepAddressRange, state_q.address <= LastAddress)
  end

endmodule
