// APB4 address window split

module pgh_apb_split
  import pgh_pkg::*;
#(
    parameter int unsigned NumWindows = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // manager side
    input  logic                                     psel_i,
    input  logic [ApbAddrWidth-1:0]                  paddr_i,
    output logic                                     pready_o,
    output logic [ApbDataWidth-1:0]                  prdata_o,
    output logic                                     pslverr_o,
    // subordinate side, one select per window
    output logic [NumWindows-1:0]                    psel_o,
    input  logic [NumWindows-1:0]                    pready_i,
    input  logic [NumWindows-1:0][ApbDataWidth-1:0]  prdata_i,
    input  logic [NumWindows-1:0]                    pslverr_i
);

  `include "pgh_assert.svh"

  localparam int unsigned WindowWidth = $clog2(NumWindows);

  logic [WindowWidth-1:0] window;

  // Pick the window from the upper address bits
  always_comb begin
    window = '0;
    for (int w = 0; w < NumWindows; w++) begin
      if (paddr_i >= ApbWindowBase[w]) window = WindowWidth'(w);
    end
  end

  // Select one subordinate
  always_comb begin
    psel_o = '0;
    psel_o[window] = psel_i;
  end

  // Return its response
  assign pready_o  = pready_i[window];
  assign prdata_o  = prdata_i[window];
  assign pslverr_o = pslverr_i[window];

  `PGH_ASSERT(OneSelect, $onehot0(psel_o))
  `PGH_ASSERT(AddressStable, (psel_i && !pready_o) |=> $stable(window))

endmodule
