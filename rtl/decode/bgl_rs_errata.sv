// RS errata locator and evaluator, one error locator term per cycle.
module bgl_rs_errata
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // from Berlekamp-Massey
    input  logic        bm_err_valid_i,
    input  rs_locator_t bm_err_result_i,
    output logic        err_bm_take_o,
    // to the Chien search
    output logic        err_chien_valid_o,
    output rs_errata_t  err_chien_result_o,
    input  logic        chien_err_take_i
);

  localparam int unsigned SYNDROMES = PARITY_CAPACITY;  // terms above stay zero in the structs
  localparam int unsigned ERRATA_TERMS = PARITY_CAPACITY + 1;
  localparam int unsigned ERROR_TERMS = PARITY_CAPACITY / 2 + 1;
  localparam int unsigned SYNDROME_FIELD_WIDTH = RS_SYNDROMES * GF_WIDTH;
  localparam int unsigned ERRATA_FIELD_WIDTH = RS_ERRATA_TERMS * GF_WIDTH;
  localparam int unsigned STEP_WIDTH = 6;
  localparam int unsigned DEGREE_WIDTH = 9;

  // errata locator = error locator * erasure locator, and
  // errata evaluator = error locator * T mod x^32, one error locator term per
  // step; terms of the evaluator from x^p up are cleared by the Chien stage

  logic                    busy_q;
  logic [  STEP_WIDTH-1:0] remaining_q;
  logic [  STEP_WIDTH-1:0] steps;
  logic [  STEP_WIDTH-1:0] half_parity;
  logic                    take;
  logic                    finish;
  gf_t  [ ERROR_TERMS-1:0] shifted_error_q;
  gf_t  [ERRATA_TERMS-1:0] shifted_erasure_q;
  gf_t  [   SYNDROMES-1:0] shifted_forney_q;
  gf_t  [ERRATA_TERMS-1:0] locator_products;
  gf_t  [   SYNDROMES-1:0] evaluator_products;
  logic [DEGREE_WIDTH-1:0] twice_length_erasures;

  assign half_parity = STEP_WIDTH'(bm_err_result_i.info.p >> 1);
  assign steps = ((bm_err_result_i.length > half_parity) ? half_parity : bm_err_result_i.length)
               + STEP_WIDTH'(1);
  assign twice_length_erasures = DEGREE_WIDTH'({bm_err_result_i.length, 1'b0})
                               + DEGREE_WIDTH'(bm_err_result_i.info.erasures);

  assign err_bm_take_o = bm_err_valid_i && !busy_q && (!err_chien_valid_o || chien_err_take_i);
  assign take = err_bm_take_o;
  assign finish = busy_q && (remaining_q == STEP_WIDTH'(1));

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q            <= 1'b0;
      remaining_q       <= '0;
      err_chien_valid_o <= 1'b0;
    end else begin
      if (take) begin
        busy_q      <= 1'b1;
        remaining_q <= steps;
      end else if (busy_q) begin
        busy_q      <= !finish;
        remaining_q <= remaining_q - STEP_WIDTH'(1);
      end
      if (finish || chien_err_take_i) begin
        err_chien_valid_o <= finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < ERRATA_TERMS; j++) begin : g_locator
    bgl_gf256_mul u_locator (
        .a_i      (shifted_error_q[0]),
        .b_i      (shifted_erasure_q[j]),
        .product_o(locator_products[j])
    );
  end

  for (genvar j = 0; j < SYNDROMES; j++) begin : g_evaluator
    bgl_gf256_mul u_evaluator (
        .a_i      (shifted_error_q[0]),
        .b_i      (shifted_forney_q[j]),
        .product_o(evaluator_products[j])
    );
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      err_chien_result_o.info <= bm_err_result_i.info;
      err_chien_result_o.over_capacity    <= twice_length_erasures > DEGREE_WIDTH'(bm_err_result_i.info.p);
      err_chien_result_o.degree           <= DEGREE_WIDTH'(bm_err_result_i.length)
                                           + DEGREE_WIDTH'(bm_err_result_i.info.erasures);
      err_chien_result_o.errata_locator <= '0;
      err_chien_result_o.errata_evaluator <= '0;
      shifted_error_q <= bm_err_result_i.error_locator[ERROR_TERMS-1:0];
      shifted_erasure_q <= bm_err_result_i.erasure_locator[ERRATA_TERMS-1:0];
      shifted_forney_q <= bm_err_result_i.forney_syndromes[SYNDROMES-1:0];
    end else if (busy_q) begin
      err_chien_result_o.errata_locator <= err_chien_result_o.errata_locator
                                         ^ ERRATA_FIELD_WIDTH'(locator_products);
      err_chien_result_o.errata_evaluator <= err_chien_result_o.errata_evaluator
                                           ^ SYNDROME_FIELD_WIDTH'(evaluator_products);
      shifted_error_q <= {gf_t'(0), shifted_error_q[ERROR_TERMS-1:1]};
      shifted_erasure_q <= {shifted_erasure_q[ERRATA_TERMS-2:0], gf_t'(0)};
      shifted_forney_q <= {shifted_forney_q[SYNDROMES-2:0], gf_t'(0)};
    end
  end

endmodule
