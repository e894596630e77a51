// LDPC table fetch and read issue

module pgh_ldpc_issue
  import pgh_pkg::*;
  import pgh_ldpc_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // code table port
    input  logic                                                  table_write_i,
    input  logic          [TableAddrWidth-1:0]                    table_address_i,
    input  table_word_t                                           table_data_i,
    output logic                                                  table_fault_o,
    output logic                                                  table_error_o,
    output ram_event_t                                            table_event_o,
    output logic                                                  init_done_o,
    // decode control
    input  logic                                                  scrub_step_i,
    input  logic                                                  start_i,
    input  logic                                                  run_i,
    output logic                                                  idle_o,
    // write-back of pending columns
    input  logic          [         Slots-1:0]                    clear_i,
    input  column_t       [         Slots-1:0]                    clear_column_i,
    // issued word and its reads
    output logic                                                  issue_valid_o,
    output word_control_t                                         issue_o,
    output logic          [         Slots-1:0]                    app_read_o,
    output logic          [         Slots-1:0]                    input_read_o,
    output logic          [         Slots-1:0][BankAddrWidth-1:0] read_address_o,
    output logic                                                  stall_o,
    output logic                                                  tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam logic [TableAddrWidth-1:0] LastAddress = TableAddrWidth'(TableWords - 1);
  localparam int unsigned PrefetchCountWidth = $clog2(TablePrefetch + 1);

  typedef struct packed {
    logic [TableAddrWidth-1:0] address;
    table_word_t entry;
  } fetched_t;

  typedef struct packed {
    logic [TableAddrWidth-1:0] fetch_address;
    logic [TableAddrWidth-1:0] inflight_address;
    logic fetch_inflight;
    logic [WordIndexWidth-1:0] word_index;
    logic [LayerWidth-1:0] layer;
    logic first_pass;
    logic fault;
    logic [NumColumns-1:0] visited;
    logic [NumColumns-1:0] pending;
  } issue_state_t;

  issue_state_t state_d;
  issue_state_t state_q;
  logic table_init_done;
  logic table_uncorrectable;
  logic table_mismatch;
  logic prefetch_mismatch;
  logic state_mismatch;
  table_word_t table_read_data;
  logic unused_table_read_valid;
  logic fetch;
  fetched_t fetched;
  fetched_t head;
  logic head_valid;
  logic head_pop;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic unused_push_ready;
  logic [Slots-1:0] slot_valid;
  column_t [Slots-1:0] slot_column;
  logic [Slots-1:0][ShiftWidth-1:0] slot_shift;
  logic [Slots-1:0] slot_pending;
  logic [Slots-1:0] slot_visited;
  logic hazard;
  logic fire;
  logic [NumColumns-1:0] issued_columns;
  logic [NumColumns-1:0] cleared_columns;

  // Table memory, shared with the table write port
  assign fetch = run_i && table_init_done && !table_write_i &&
      (prefetch_count + PrefetchCountWidth'(state_q.fetch_inflight)) <
      PrefetchCountWidth'(TablePrefetch);

  pgh_ram_1p #(
      .Width(TableWordWidth),
      .Depth(TableWords),
      .Scrub(1'b1)
  ) u_table (
      .clk_i,
      .rst_ni,
      .request_i     (table_write_i || fetch),
      .write_i       (table_write_i),
      .address_i     (table_write_i ? table_address_i : state_q.fetch_address),
      .write_data_i  (table_data_i),
      .read_data_o   (table_read_data),
      .read_valid_o  (unused_table_read_valid),
      .init_done_o   (table_init_done),
      .scrub_step_i  (scrub_step_i),
      .event_o       (table_event_o),
      .tmr_mismatch_o(table_mismatch)
  );

  assign fetched.address = state_q.inflight_address;
  assign fetched.entry   = table_read_data;

  // Queue fetched words ahead of the issue stage
  pgh_fifo #(
      .Width($bits(fetched_t)),
      .Depth(TablePrefetch),
      .Voted(1'b1)
  ) u_prefetch (
      .clk_i,
      .rst_ni,
      .push_valid_i  (state_q.fetch_inflight),
      .push_ready_o  (unused_push_ready),
      .push_data_i   (fetched),
      .pop_valid_o   (head_valid),
      .pop_ready_i   (head_pop),
      .pop_data_o    (head),
      .count_o       (prefetch_count),
      .tmr_mismatch_o(prefetch_mismatch)
  );

  // Unpack the head word
  assign slot_column[0] = head.entry.column_even;
  assign slot_column[1] = head.entry.column_odd;
  assign slot_shift[0]  = head.entry.shift_even;
  assign slot_shift[1]  = head.entry.shift_odd;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    assign slot_valid[slot] = slot_column[slot] != EmptyColumn;
    assign slot_pending[slot] = slot_valid[slot] && state_q.pending[slot_column[slot]];
    assign slot_visited[slot] = slot_valid[slot] && state_q.visited[slot_column[slot]];
    assign app_read_o[slot] = fire && slot_valid[slot] && slot_visited[slot];
    assign input_read_o[slot] = fire && slot_valid[slot];
    assign read_address_o[slot] = slot_column[slot][ColumnWidth-1:1];
  end

  // Hold a word whose column still waits for its write-back
  assign hazard = |slot_pending;
  assign fire = run_i && head_valid && !hazard;
  assign stall_o = run_i && head_valid && hazard;

  // Drop stale words while no decode runs
  assign head_pop = fire || !run_i;

  always_comb begin
    issue_o = '0;
    issue_o.slot_valid = slot_valid;
    issue_o.column = slot_column;
    issue_o.shift = slot_shift;
    issue_o.first_visit = slot_valid & ~slot_visited;
    issue_o.layer_end = head.entry.layer_end;
    issue_o.word_index = state_q.word_index;
    issue_o.layer = state_q.layer;
    issue_o.address = head.address;
    issue_o.first_pass = state_q.first_pass;
  end
  assign issue_valid_o = fire;

  // Mark and release columns
  always_comb begin
    issued_columns  = '0;
    cleared_columns = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (fire && slot_valid[slot]) begin
        issued_columns[slot_column[slot]] = 1'b1;
      end
      if (clear_i[slot]) begin
        cleared_columns[clear_column_i[slot]] = 1'b1;
      end
    end
  end

  // Advance pointers and counters
  always_comb begin
    state_d = state_q;
    state_d.fetch_inflight = fetch;
    state_d.fault = (state_q.fault && !table_write_i) || table_uncorrectable;
    state_d.visited = state_q.visited | issued_columns;
    state_d.pending = (state_q.pending & ~cleared_columns) | issued_columns;

    if (fetch) begin
      state_d.inflight_address = state_q.fetch_address;
      state_d.fetch_address = state_q.fetch_address == LastAddress ? '0 :
          state_q.fetch_address + 1'b1;
    end

    if (fire) begin
      if (head.entry.layer_end) begin
        state_d.word_index = '0;
        state_d.layer = (head.address == LastAddress) ? '0 : state_q.layer + 1'b1;
      end else begin
        state_d.word_index = state_q.word_index + 1'b1;
      end
      if (head.address == LastAddress) begin
        state_d.first_pass = 1'b0;
      end
    end

    if (start_i) begin
      state_d.fetch_address = '0;
      state_d.word_index = '0;
      state_d.layer = '0;
      state_d.first_pass = 1'b1;
      state_d.visited = '0;
      state_d.pending = '0;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(issue_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  assign idle_o = !state_q.fetch_inflight && prefetch_count == '0;
  assign init_done_o = table_init_done;
  assign table_fault_o = state_q.fault;
  assign table_error_o = table_uncorrectable;
  assign table_uncorrectable = table_event_o.uncorrectable;
  assign tmr_mismatch_o = state_mismatch || table_mismatch || prefetch_mismatch;

  // Table and scoreboard rules
  `PGH_ASSERT(TableWriteAfterInit, table_write_i |-> table_init_done)
  `PGH_ASSERT(TableWriteWhileIdle, table_write_i |-> !run_i)
  `PGH_ASSERT(PrefetchRoom, state_q.fetch_inflight |-> unused_push_ready)
  `PGH_ASSERT(NoReadOfPendingColumn, fire |-> (slot_pending == '0))
  `PGH_ASSERT(
      EvenColumnInBankZero,
      fire && slot_valid[0] |-> !slot_column[0][0] && slot_column[0] < column_t'(NumColumns))
  `PGH_ASSERT(OddColumnInBankOne,
              fire && slot_valid[1] |-> slot_column[1][0] && slot_column[1] < column_t'(NumColumns))
  `PGH_ASSERT(LastWordEndsLayer, fire && head.address == LastAddress |-> head.entry.layer_end)
  `PGH_ASSERT(LayerIndexRange, state_q.layer < LayerWidth'(NumLayers))
  `PGH_ASSERT(LayerWordsRange, fire && !head.entry.layer_end |-> state_q.word_index != '1)
  `PGH_ASSERT(LayerCoversSummaryParts,
              fire && head.entry.layer_end |-> state_q.word_index >= WordIndexWidth'(SummaryParts))
  `PGH_ASSERT(ClearOnlyPending, (cleared_columns & ~state_q.pending) == '0)
  `PGH_ASSERT(StartWhileIdle, start_i |-> !run_i)

endmodule
