// GF(2^15) multiplier

module pgh_gf_mul
  import pgh_pkg::*;
  import pgh_bch_pkg::*;
(
    input  gf_t a_i,
    input  gf_t b_i,
    output gf_t product_o
);

  `include "pgh_assert.svh"

  assign product_o = gf_mul(a_i, b_i);

endmodule
