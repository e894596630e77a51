// Flop FIFO

module pgh_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [          Width-1:0] push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic [          Width-1:0] pop_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  `include "pgh_assert.svh"

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  if (Depth < 1) begin : gen_bad_depth
    $error("pgh_fifo: Depth must be at least 1");
  end

  logic [Width-1:0] entries_q[Depth];
  logic [PointerWidth-1:0] head_q;
  logic [PointerWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic active_q;
  logic push;
  logic pop;

  // Take and give beats, none while in reset
  assign push_ready_o = active_q && count_q != Full;
  assign pop_valid_o = count_q != '0;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[tail_q] <= push_data_i;
    end
  end

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (push) begin
        tail_q <= (tail_q == LastEntry) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == LastEntry) ? '0 : head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign pop_data_o = entries_q[head_q];
  assign count_o = count_q;

  // Handshake and occupancy rules
  `PGH_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `PGH_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `PGH_ASSERT_STABLE(PushStable, push_valid_i, push_ready_o, push_data_i)
  `PGH_ASSERT_STABLE(PopStable, pop_valid_o, pop_ready_i, pop_data_o)
  `PGH_ASSERT(NoOverflow, push |-> count_q < Full)
  `PGH_ASSERT(NoUnderflow, pop |-> count_q != '0)
  `PGH_ASSERT(CountRange, count_q <= Full)
  `PGH_ASSERT(EmptyPointers, count_q == '0 |-> head_q == tail_q)
  `PGH_ASSERT(FullPointers, count_q == Full |-> head_q == tail_q)

endmodule
