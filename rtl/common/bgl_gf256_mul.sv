// Combinational GF(256) multiplier over the primitive polynomial 0x11D.
module bgl_gf256_mul
  import bgl_pkg::*;
(
    input  gf_t a_i,
    input  gf_t b_i,
    output gf_t product_o
);

  localparam int unsigned PRODUCT_WIDTH = 2 * GF_WIDTH - 1;

  // x^k mod the field polynomial for k = 8 .. 14
  function automatic gf_t reduction(int unsigned k);
    return gf256_alpha_power(k);
  endfunction

  logic [PRODUCT_WIDTH-1:0] carryless;

  // CARRYLESS PRODUCT
  always_comb begin
    carryless = '0;
    for (int i = 0; i < GF_WIDTH; i++) begin
      carryless = carryless ^ (PRODUCT_WIDTH'(a_i & {GF_WIDTH{b_i[i]}}) << i);
    end
  end

  // REDUCTION
  always_comb begin
    product_o = carryless[GF_WIDTH-1:0];
    for (int k = GF_WIDTH; k < PRODUCT_WIDTH; k++) begin
      product_o = product_o ^ (reduction(k) & {GF_WIDTH{carryless[k]}});
    end
  end

endmodule
