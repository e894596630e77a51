// RAM clearing sweep and patrol scrubber

module pgh_ram_sweep #(
    parameter int unsigned Depth = 64,
    parameter int unsigned StoredWidth = 72,
    parameter bit Scrub = 1'b0,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    scrub_enable_i,
    // functional traffic
    input  logic                    read_busy_i,
    input  logic                    write_busy_i,
    input  logic [AddressWidth-1:0] write_address_i,
    // decoded result of the previous cycle's read
    input  logic [ StoredWidth-1:0] read_word_i,
    input  logic                    read_corrected_i,
    // array access
    output logic                    read_o,
    output logic                    write_o,
    output logic [AddressWidth-1:0] address_o,
    output logic [ StoredWidth-1:0] write_word_o,
    output logic                    scrub_result_o,
    output logic                    init_done_o
);

  `include "pgh_assert.svh"

  localparam logic [AddressWidth-1:0] LastAddress = AddressWidth'(Depth - 1);

  typedef struct packed {
    logic init_done;
    logic scrub_read;
    logic scrub_hit;
    logic writeback;
    logic [AddressWidth-1:0] address;
  } sweep_state_t;

  sweep_state_t state_d;
  sweep_state_t state_q;
  logic write_hit;
  logic scrub_read_start;
  logic capture;
  logic writeback_done;
  logic advance;
  logic [AddressWidth-1:0] next_address;
  logic [StoredWidth-1:0] writeback_word_q;

  // Detect functional writes to the swept word
  assign write_hit = write_busy_i && write_address_i == state_q.address;

  // Read in idle cycles, one word at a time
  assign scrub_read_start = Scrub && scrub_enable_i && state_q.init_done && !read_busy_i &&
      !state_q.scrub_read && !state_q.writeback;

  // Keep a corrected word unless a functional write reached it after the scrub read
  assign capture = state_q.scrub_read && read_corrected_i && !state_q.scrub_hit && !write_hit;

  assign writeback_done = state_q.writeback && !write_busy_i;

  assign advance = !state_q.init_done ||
      (state_q.scrub_read && !capture) ||
      (state_q.writeback && (write_hit || writeback_done));

  assign next_address = (state_q.address == LastAddress) ? '0 : state_q.address + 1'b1;

  // Step the sweep
  always_comb begin
    state_d = state_q;
    state_d.scrub_read = scrub_read_start;
    state_d.scrub_hit = scrub_read_start && write_hit;

    if (!state_q.init_done && state_q.address == LastAddress) begin
      state_d.init_done = 1'b1;
    end

    if (capture) begin
      state_d.writeback = 1'b1;
    end else if (state_q.writeback && (write_hit || writeback_done)) begin
      state_d.writeback = 1'b0;
    end

    if (advance) begin
      state_d.address = next_address;
    end
  end

  // Vote the sweep state, because an upset address would write a valid word into the wrong place
  logic unused_state_mismatch;

  pgh_tmr_reg #(
      .Width($bits(sweep_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(unused_state_mismatch)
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
  assign write_o = !state_q.init_done || writeback_done;
  assign address_o = state_q.address;

  // Clear with all zeros, which is a valid codeword
  assign write_word_o = state_q.init_done ? writeback_word_q : '0;
  assign scrub_result_o = state_q.scrub_read;
  assign init_done_o = state_q.init_done;

  // Sweep invariants
  `PGH_ASSERT(SweepWriteIdle, write_o |-> !write_busy_i)
  `PGH_ASSERT(SweepReadIdle, read_o |-> !read_busy_i)
  `PGH_ASSERT(SweepOneAtATime, !(state_q.scrub_read && state_q.writeback))

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(SweepAddressRange, state_q.address <= LastAddress)
  end

endmodule
