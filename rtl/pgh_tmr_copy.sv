// TMR register copy

(* keep_hierarchy *)
module pgh_tmr_copy #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  `include "pgh_assert.svh"

  (* keep *) logic [Width-1:0] copy_q;

  // Rewrite every cycle so that an upset lasts one cycle at most
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= ResetValue;
    end else begin
      copy_q <= d_i;
    end
  end

  assign q_o = copy_q;

endmodule
