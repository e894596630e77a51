// Reset synchronizer

module pgh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic mismatch_o
);

  `include "pgh_assert.svh"

  logic [1:0] sync_d;
  logic [1:0] sync_q;

  // Shift ones in from the voted first stage
  assign sync_d = {sync_q[0], 1'b1};

  // Assert at once, release after two clock edges. Both stages are voted, because the output
  // drives the asynchronous reset of the block. A flip of one copy leaves the other two inputs
  // of the 2-of-3 vote steady, and their own product term holds the output, so the reset does
  // not glitch. This holds for the sum of products written here, and no check shows that the
  // mapped voter keeps it. The vote costs the first stage one gate delay of settling time, which is small
  // against the clock period. All second stages take the vote, so they release together.
  pgh_tmr_reg #(
      .Width     (2),
      .ResetValue('0)
  ) u_sync (
      .clk_i,
      .rst_ni,
      .d_i(sync_d),
      .q_o(sync_q),
      .mismatch_o
  );

  assign rst_no = sync_q[1];

  `PGH_ASSERT(ReleaseAfterTwoEdges, rst_no |-> $past(rst_ni) && $past(rst_ni, 2))

endmodule
