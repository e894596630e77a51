// LDPC hard-decision buffer and unload

module pgh_ldpc_hard
  import pgh_pkg::*;
  import pgh_ldpc_pkg::*;
#(
    parameter int unsigned Lanes = Circulant,
    parameter int unsigned UnloadBits = Lanes / 2
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // decoder side
    output logic                                               free_o,
    input  logic                                               start_i,
    input  logic           [     Slots-1:0]                    write_i,
    input  logic           [     Slots-1:0][BankAddrWidth-1:0] write_address_i,
    input  logic           [     Slots-1:0][        Lanes-1:0] write_data_i,
    input  logic                                               finish_i,
    input  logic                                               keep_i,
    input  unload_header_t                                     header_i,
    // unload stream
    output logic                                               unload_valid_o,
    input  logic                                               unload_ready_i,
    output unload_header_t                                     unload_header_o,
    output logic                                               unload_first_o,
    output logic                                               unload_last_o,
    output logic           [UnloadBits-1:0]                    unload_data_o,
    output logic                                               unload_error_o,
    // status
    output logic                                               init_done_o,
    output ram_event_t [2 * Slots-1:0] ram_event_o,
    output logic                                               tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned Halves = 2;
  localparam column_t LastColumn = column_t'(InfoColumns - 1);
  localparam int unsigned BufferCountWidth = $clog2(UnloadColumns + 1);

  if (UnloadBits * 2 != Lanes) begin : gen_bad_unload
    $error("pgh_ldpc_hard: a column must unload in two beats");
  end

  typedef enum logic [1:0] {
    HalfFree,
    HalfDecode,
    HalfUnload
  } half_state_e;

  typedef struct packed {
    half_state_e [Halves-1:0] half;
    unload_header_t [Halves-1:0] header;
    logic decode_half;
    logic unload_active;
    logic unload_half;
    column_t read_column;
    column_t beat_column;
    logic beat_high;
    logic read_inflight;
    logic read_bank;
  } hard_state_t;

  hard_state_t state_d;
  hard_state_t state_q;
  logic claim_half;
  logic read;
  logic beat_accept;
  logic unload_done;
  logic [Halves-1:0][Slots-1:0] ram_write;
  logic [Halves-1:0][Slots-1:0] ram_read;
  logic [Halves-1:0][Slots-1:0][Lanes-1:0] ram_data;
  logic [Halves-1:0][Slots-1:0] ram_init_done;
  logic [Halves*Slots-1:0] ram_mismatch;
  logic buffer_mismatch;
  logic state_mismatch;
  logic [Halves-1:0][Slots-1:0] unused_read_valid;
  logic read_uncorrectable;
  logic [Lanes:0] buffer_entry;
  logic [Lanes-1:0] buffer_data;
  logic buffer_valid;
  logic buffer_pop;
  logic unused_push_ready;
  logic [BufferCountWidth-1:0] buffer_count;

  // Decode into a free half
  assign free_o = state_q.half[0] == HalfFree || state_q.half[1] == HalfFree;
  assign claim_half = state_q.half[0] != HalfFree;

  // Read ahead while the buffer has room for the column in flight
  assign read = state_q.unload_active && state_q.read_column <= LastColumn &&
      (buffer_count + BufferCountWidth'(state_q.read_inflight)) <
      BufferCountWidth'(UnloadColumns);
  assign beat_accept = unload_valid_o && unload_ready_i;
  assign buffer_pop = beat_accept && state_q.beat_high;
  assign unload_done = beat_accept && unload_last_o;

  always_comb begin
    state_d = state_q;
    state_d.read_inflight = read;

    if (read) begin
      state_d.read_column = state_q.read_column + 1'b1;
      state_d.read_bank   = state_q.read_column[0];
    end

    if (beat_accept) begin
      state_d.beat_high = !state_q.beat_high;
      if (state_q.beat_high) begin
        state_d.beat_column = state_q.beat_column + 1'b1;
      end
    end

    // Retire the unloaded half
    if (unload_done) begin
      state_d.half[state_q.unload_half] = HalfFree;
      state_d.unload_active = 1'b0;
    end

    if (start_i) begin
      state_d.half[claim_half] = HalfDecode;
      state_d.decode_half = claim_half;
    end

    if (finish_i) begin
      state_d.half[state_q.decode_half]   = keep_i ? HalfUnload : HalfFree;
      state_d.header[state_q.decode_half] = header_i;
    end

    // Begin the next unload, oldest first
    if (!state_d.unload_active) begin
      if (state_d.half[!state_q.unload_half] == HalfUnload) begin
        state_d.unload_active = 1'b1;
        state_d.unload_half   = !state_q.unload_half;
      end else if (state_d.half[state_q.unload_half] == HalfUnload) begin
        state_d.unload_active = 1'b1;
      end
      state_d.read_column = '0;
      state_d.beat_column = '0;
      state_d.beat_high   = 1'b0;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(hard_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Column memories, one per half and bank
  for (genvar half = 0; half < Halves; half++) begin : gen_half
    for (genvar bank = 0; bank < Slots; bank++) begin : gen_bank
      assign ram_write[half][bank] = write_i[bank] && state_q.decode_half == 1'(half);
      assign ram_read[half][bank] = read && state_q.unload_half == 1'(half) &&
          state_q.read_column[0] == 1'(bank);

      pgh_ram_1p #(
          .Width     (Lanes),
          .Depth     (HardDepth),
          .WidthScale(Circulant / Lanes)
      ) u_ram (
          .clk_i,
          .rst_ni,
          .request_i(ram_write[half][bank] || ram_read[half][bank]),
          .write_i(ram_write[half][bank]),
          .address_i          (ram_write[half][bank] ? write_address_i[bank] :
                                                       state_q.read_column[ColumnWidth-1:1]),
          .write_data_i(write_data_i[bank]),
          .read_data_o(ram_data[half][bank]),
          .read_valid_o(unused_read_valid[half][bank]),
          .init_done_o(ram_init_done[half][bank]),
          .scrub_step_i  (1'b0),
          .event_o       (ram_event_o[half*Slots+bank]),
          .tmr_mismatch_o(ram_mismatch[half*Slots+bank])
      );

      `PGH_ASSERT(NoReadWriteClash, !(ram_write[half][bank] && ram_read[half][bank]))
    end
  end

  // Mark a column whose read found an uncorrectable error
  assign read_uncorrectable =
      ram_event_o[Slots*int'(state_q.unload_half)+int'(state_q.read_bank)].uncorrectable;

  // Hold up to two columns for the 64-bit beats
  pgh_fifo #(
      .Width(Lanes + 1),
      .Depth(UnloadColumns)
  ) u_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(state_q.read_inflight),
      .push_ready_o(unused_push_ready),
      .push_data_i ({read_uncorrectable, ram_data[state_q.unload_half][state_q.read_bank]}),
      .pop_valid_o (buffer_valid),
      .pop_ready_i (buffer_pop),
      .pop_data_o  (buffer_entry),
      .count_o     (buffer_count),
    .tmr_mismatch_o(buffer_mismatch)
  );

  assign buffer_data = buffer_entry[Lanes-1:0];
  assign unload_valid_o = buffer_valid && state_q.unload_active;
  assign unload_header_o = state_q.header[state_q.unload_half];
  assign unload_first_o = state_q.beat_column == '0 && !state_q.beat_high;
  assign unload_last_o = state_q.beat_column == LastColumn && state_q.beat_high;
  assign unload_data_o = state_q.beat_high ? buffer_data[Lanes-1:UnloadBits] :
      buffer_data[UnloadBits-1:0];
  // Hold the error flag low without an entry, because the FIFO word is not reset
  assign unload_error_o = buffer_valid && buffer_entry[Lanes];

  assign init_done_o = &ram_init_done;
  assign tmr_mismatch_o = state_mismatch || buffer_mismatch || (|ram_mismatch);

  // Unload stream and buffer rules
  `PGH_ASSERT_KNOWN(UnloadValidKnown, unload_valid_o)
  `PGH_ASSERT_KNOWN(UnloadReadyKnown, unload_ready_i)
  `PGH_ASSERT_STABLE(UnloadStable, unload_valid_o, unload_ready_i, {
                     unload_header_o, unload_first_o, unload_last_o, unload_data_o, unload_error_o})
  `PGH_ASSERT(BufferRoom, state_q.read_inflight |-> unused_push_ready)
  `PGH_ASSERT(StartOnFreeHalf, start_i |-> free_o)
  `PGH_ASSERT(WriteDecodedHalf, |write_i |-> state_q.half[state_q.decode_half] == HalfDecode)
  `PGH_ASSERT(FinishDecodedHalf, finish_i |-> state_q.half[state_q.decode_half] == HalfDecode)
  `PGH_ASSERT(UnloadHalfReady,
              state_q.unload_active |-> state_q.half[state_q.unload_half] == HalfUnload)

endmodule
