// RS Berlekamp-Massey on the Forney syndromes, inversionless, one iteration per cycle.
module bgl_rs_bm
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // from the Forney syndrome stage
    input  logic        fney_bm_valid_i,
    input  rs_forney_t  fney_bm_result_i,
    output logic        bm_fney_take_o,
    // to the errata stage
    output logic        bm_err_valid_o,
    output rs_locator_t bm_err_result_o,
    input  logic        err_bm_take_i
);

  localparam int unsigned SYNDROMES = PARITY_CAPACITY;  // terms above stay zero in the structs
  localparam int unsigned ERROR_TERMS = PARITY_CAPACITY / 2 + 1;
  localparam int unsigned ERROR_FIELD_WIDTH = RS_ERROR_TERMS * GF_WIDTH;
  localparam int unsigned STEP_WIDTH = 6;
  localparam int unsigned LENGTH_WIDTH = 6;
  localparam gf_t [ERROR_TERMS-1:0] LOCATOR_ONE = (ERROR_TERMS * GF_WIDTH)'(1);

  // The discrepancy array holds the product of the current locator and the
  // Forney syndromes, advanced by one coefficient per step, so the
  // discrepancy of each step is always element 0 and no sum is needed. The
  // first f steps only shift it, which skips T_0 .. T_(f-1).

  logic                   busy_q;
  logic [ STEP_WIDTH-1:0] step_q;
  logic [ STEP_WIDTH-1:0] iteration_q;
  gf_t  [  SYNDROMES-1:0] delta_q;
  gf_t  [  SYNDROMES-1:0] theta_q;
  gf_t  [ERROR_TERMS-2:0] previous_q;  // top term never reaches the locator
  gf_t                    gamma_q;
  logic                   take;
  logic                   finish;
  logic                   skip;
  logic                   grow;
  gf_t                    discrepancy;
  gf_t  [  SYNDROMES-1:0] delta_shifted;
  gf_t  [  SYNDROMES-1:0] delta_scaled;
  gf_t  [  SYNDROMES-1:0] theta_scaled;
  gf_t  [ERROR_TERMS-1:0] locator_scaled;
  gf_t  [ERROR_TERMS-1:0] previous_scaled;

  assign bm_fney_take_o = fney_bm_valid_i && !busy_q && (!bm_err_valid_o || err_bm_take_i);
  assign take = bm_fney_take_o;
  assign finish = busy_q && (step_q == STEP_WIDTH'(bm_err_result_o.info.p - 6'd1));
  assign skip = 8'(step_q) < bm_err_result_o.info.erasures;
  assign discrepancy = delta_q[0];
  assign grow = !skip && (discrepancy != '0)
              && ({bm_err_result_o.length, 1'b0} <= {1'b0, iteration_q});
  assign delta_shifted = {gf_t'(0), delta_q[SYNDROMES-1:1]};

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      step_q         <= '0;
      iteration_q    <= '0;
      bm_err_valid_o <= 1'b0;
    end else begin
      if (take) begin
        busy_q      <= 1'b1;
        step_q      <= '0;
        iteration_q <= '0;
      end else if (busy_q) begin
        busy_q <= !finish;
        step_q <= step_q + STEP_WIDTH'(1);
        if (!skip) begin
          iteration_q <= iteration_q + STEP_WIDTH'(1);
        end
      end
      if (finish || err_bm_take_i) begin
        bm_err_valid_o <= finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UPDATE TERMS
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < SYNDROMES; i++) begin : g_delta
    bgl_gf256_mul u_delta (
        .a_i      (gamma_q),
        .b_i      (delta_shifted[i]),
        .product_o(delta_scaled[i])
    );

    bgl_gf256_mul u_theta (
        .a_i      (discrepancy),
        .b_i      (theta_q[i]),
        .product_o(theta_scaled[i])
    );
  end

  assign previous_scaled[0] = '0;
  for (genvar j = 0; j < ERROR_TERMS; j++) begin : g_locator
    bgl_gf256_mul u_locator (
        .a_i      (gamma_q),
        .b_i      (bm_err_result_o.error_locator[j]),
        .product_o(locator_scaled[j])
    );

    if (j > 0) begin : g_previous
      bgl_gf256_mul u_previous (
          .a_i      (discrepancy),
          .b_i      (previous_q[j-1]),
          .product_o(previous_scaled[j])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // ITERATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (take) begin
      bm_err_result_o.info             <= fney_bm_result_i.info;
      bm_err_result_o.forney_syndromes <= fney_bm_result_i.forney_syndromes;
      bm_err_result_o.erasure_locator  <= fney_bm_result_i.erasure_locator;
      bm_err_result_o.length           <= '0;
      bm_err_result_o.error_locator    <= ERROR_FIELD_WIDTH'(LOCATOR_ONE);
      delta_q                          <= fney_bm_result_i.forney_syndromes[SYNDROMES-1:0];
      theta_q                          <= fney_bm_result_i.forney_syndromes[SYNDROMES-1:0];
      previous_q                       <= LOCATOR_ONE[ERROR_TERMS-2:0];
      gamma_q                          <= 8'h01;
    end else if (busy_q) begin
      if (skip) begin
        delta_q <= delta_shifted;
        theta_q <= delta_shifted;
      end else begin
        delta_q <= delta_scaled ^ theta_scaled;
        bm_err_result_o.error_locator <= ERROR_FIELD_WIDTH'(locator_scaled ^ previous_scaled);
        if (grow) begin
          theta_q <= delta_shifted;
          previous_q <= bm_err_result_o.error_locator[ERROR_TERMS-2:0];
          gamma_q <= discrepancy;
          bm_err_result_o.length <= LENGTH_WIDTH'(iteration_q) + LENGTH_WIDTH'(1)
                                  - bm_err_result_o.length;
        end else begin
          previous_q <= {previous_q[ERROR_TERMS-3:0], gf_t'(0)};
        end
      end
    end
  end

endmodule
