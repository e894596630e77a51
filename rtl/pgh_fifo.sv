// Flop FIFO

module pgh_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit Voted = 1'b0,
    parameter int unsigned VotedBits = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [          Width-1:0] push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic [          Width-1:0] pop_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o,
    output logic                       tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);
  localparam int unsigned VotedWidth = Voted ? Width : VotedBits;
  localparam int unsigned PlainWidth = Width - VotedWidth;

  if (Depth < 1) begin : gen_bad_depth
    $error("pgh_fifo: Depth must be at least 1");
  end
  if (VotedBits > Width) begin : gen_bad_voted_bits
    $error("pgh_fifo: VotedBits must not exceed Width");
  end

  typedef struct packed {
    logic active;
    logic [PointerWidth-1:0] head;
    logic [PointerWidth-1:0] tail;
    logic [CountWidth-1:0] count;
  } pointers_t;

  pointers_t pointers_d;
  pointers_t pointers_q;
  logic push;
  logic pop;
  logic pointer_mismatch;
  logic entry_mismatch;

  // Take and give beats, none while in reset
  assign push_ready_o = pointers_q.active && pointers_q.count != Full;
  assign pop_valid_o = pointers_q.count != '0;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Hold the low bits of each entry once
  if (PlainWidth > 0) begin : gen_plain
    logic [PlainWidth-1:0] entries_q[Depth];

    always_ff @(posedge clk_i) begin
      if (push) begin
        entries_q[pointers_q.tail] <= push_data_i[PlainWidth-1:0];
      end
    end

    assign pop_data_o[PlainWidth-1:0] = entries_q[pointers_q.head];
  end

  // Vote the top bits, which carry control state
  if (VotedWidth > 0) begin : gen_voted
    logic [VotedWidth-1:0] entries_q[Depth];
    logic [Depth-1:0] mismatch;

    for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
      logic [VotedWidth-1:0] entry_d;

      assign entry_d = (push && pointers_q.tail == PointerWidth'(entry)) ?
          push_data_i[Width-1-:VotedWidth] : entries_q[entry];

      pgh_tmr_reg #(
          .Width(VotedWidth)
      ) u_entry (
          .clk_i,
          .rst_ni,
          .d_i       (entry_d),
          .q_o       (entries_q[entry]),
          .mismatch_o(mismatch[entry])
      );
    end

    assign entry_mismatch = |mismatch;
    assign pop_data_o[Width-1-:VotedWidth] = entries_q[pointers_q.head];
  end else begin : gen_unvoted
    assign entry_mismatch = 1'b0;
  end

  // Move the pointers
  always_comb begin
    pointers_d = pointers_q;
    pointers_d.active = 1'b1;
    if (push) begin
      pointers_d.tail = (pointers_q.tail == LastEntry) ? '0 : pointers_q.tail + 1'b1;
    end
    if (pop) begin
      pointers_d.head = (pointers_q.head == LastEntry) ? '0 : pointers_q.head + 1'b1;
    end
    if (push && !pop) begin
      pointers_d.count = pointers_q.count + 1'b1;
    end else if (pop && !push) begin
      pointers_d.count = pointers_q.count - 1'b1;
    end
  end

  // Vote the pointers, because an upset pointer would lose or repeat an entry
  pgh_tmr_reg #(
      .Width($bits(pointers_t))
  ) u_pointers (
      .clk_i,
      .rst_ni,
      .d_i       (pointers_d),
      .q_o       (pointers_q),
      .mismatch_o(pointer_mismatch)
  );

  assign tmr_mismatch_o = pointer_mismatch || entry_mismatch;

  assign count_o = pointers_q.count;

  // Handshake and occupancy rules
  `PGH_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `PGH_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `PGH_ASSERT_STABLE(PushStable, push_valid_i, push_ready_o, push_data_i)
  `PGH_ASSERT_STABLE(PopStable, pop_valid_o, pop_ready_i, pop_data_o)
  `PGH_ASSERT(NoOverflow, push |-> pointers_q.count < Full)
  `PGH_ASSERT(NoUnderflow, pop |-> pointers_q.count != '0)
  `PGH_ASSERT(CountRange, pointers_q.count <= Full)
  `PGH_ASSERT(EmptyPointers, pointers_q.count == '0 |-> pointers_q.head == pointers_q.tail)
  `PGH_ASSERT(FullPointers, pointers_q.count == Full |-> pointers_q.head == pointers_q.tail)

endmodule
