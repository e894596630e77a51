// Reset synchronizer

module pgh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "pgh_assert.svh"

  logic [1:0] sync_q;

  // Assert at once, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `PGH_ASSERT(ReleaseAfterTwoEdges, rst_no |-> $past(rst_ni) && $past(rst_ni, 2))

endmodule
