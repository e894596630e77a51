// Round-robin arbiter

module pgh_ladder_arbiter #(
    parameter int unsigned Width = 8,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  advance_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o,
    output logic                  tmr_mismatch_o
);

  `include "pgh_assert.svh"

  logic [IndexWidth-1:0] pointer_d;
  logic [IndexWidth-1:0] pointer_q;
  logic [IndexWidth-1:0] start;

  // Search from zero when the pointer is past the last request. Only upsets of two copies in
  // one cycle can leave it there, and from there the search would skip the lowest requests.
  if (Width < 2 ** IndexWidth) begin : gen_fold
    assign start = (pointer_q >= IndexWidth'(Width)) ? '0 : pointer_q;
    `PGH_ASSERT(IndexInRange, valid_o |-> index_o < IndexWidth'(Width))
  end else begin : gen_full
    assign start = pointer_q;
  end

  // Find the first request at or after the pointer
  always_comb begin
    valid_o = 1'b0;
    index_o = '0;
    for (int unsigned offset = 0; offset < Width; offset++) begin
      logic [IndexWidth:0] candidate;
      candidate = {1'b0, start} + (IndexWidth + 1)'(offset);
      if (candidate >= (IndexWidth + 1)'(Width)) candidate = candidate - (IndexWidth + 1)'(Width);
      if (!valid_o && request_i[candidate[IndexWidth-1:0]]) begin
        valid_o = 1'b1;
        index_o = candidate[IndexWidth-1:0];
      end
    end
  end

  // Move priority past the winner
  always_comb begin
    pointer_d = pointer_q;
    if (advance_i && valid_o) begin
      pointer_d = (index_o == IndexWidth'(Width - 1)) ? '0 : index_o + 1'b1;
    end
  end

  pgh_tmr_reg #(
      .Width(IndexWidth)
  ) u_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .mismatch_o(tmr_mismatch_o)
  );

  `PGH_ASSERT(AdvanceNeedsRequest, advance_i |-> valid_o)

endmodule
