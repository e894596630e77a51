// GF(2^15) multiplier by a power of alpha

module pgh_gf_const_mul
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
#(
    parameter int unsigned Exponent = 1
) (
    input  gf_t value_i,
    output gf_t product_o
);

  `include "pgh_assert.svh"

  localparam gf_t [GfWidth-1:0] Rows = gf_const_rows(gf_alpha_power(Exponent));

  for (genvar r = 0; r < GfWidth; r++) begin : gen_row
    assign product_o[r] = ^(value_i & Rows[r]);
  end

endmodule
