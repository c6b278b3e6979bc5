// Unconstrained stand-in for the GF(256) multiplier, so that proofs of the decoder control see any product.
module bgl_gf256_mul
  import bgl_pkg::*;
(
    input  gf_t a_i,
    input  gf_t b_i,
    output gf_t product_o
);

  // left unknown here and made a free value in every cycle by the proof script
  assign product_o = 'x;

  logic unused_inputs;
  assign unused_inputs = ^{a_i, b_i};

endmodule
