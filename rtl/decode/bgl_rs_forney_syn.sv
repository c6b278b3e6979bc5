// RS Forney syndromes: syndromes times the erasure locator, one locator term per cycle.
module bgl_rs_forney_syn
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // from the input stage
    input  logic         syn_fney_valid_i,
    input  rs_syndrome_t syn_fney_result_i,
    output logic         fney_syn_take_o,
    // to Berlekamp-Massey
    output logic         fney_bm_valid_o,
    output rs_forney_t   fney_bm_result_o,
    input  logic         bm_fney_take_i
);

  localparam int unsigned SYNDROMES = PARITY_CAPACITY;  // terms above stay zero in the structs
  localparam int unsigned ERRATA_TERMS = PARITY_CAPACITY + 1;
  localparam int unsigned SYNDROME_FIELD_WIDTH = RS_SYNDROMES * GF_WIDTH;
  localparam int unsigned STEP_WIDTH = 6;

  logic                    busy_q;
  logic [  STEP_WIDTH-1:0] remaining_q;
  logic [  STEP_WIDTH-1:0] steps;
  logic                    take;
  logic                    finish;
  gf_t  [   SYNDROMES-1:0] shifted_syndromes_q;
  gf_t  [ERRATA_TERMS-1:0] shifted_locator_q;
  gf_t  [   SYNDROMES-1:0] products;

  // T = S * erasure locator mod x^p needs locator terms 1 .. min(f, p)
  assign steps = (syn_fney_result_i.info.erasures > 8'(syn_fney_result_i.info.p))
               ? syn_fney_result_i.info.p
               : STEP_WIDTH'(syn_fney_result_i.info.erasures);

  assign fney_syn_take_o = syn_fney_valid_i && !busy_q && (!fney_bm_valid_o || bm_fney_take_i);
  assign take = fney_syn_take_o;
  assign finish = busy_q && (remaining_q == STEP_WIDTH'(1));

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      remaining_q     <= '0;
      fney_bm_valid_o <= 1'b0;
    end else begin
      if (take) begin
        busy_q      <= (steps != '0);
        remaining_q <= steps;
      end else if (busy_q) begin
        busy_q      <= !finish;
        remaining_q <= remaining_q - STEP_WIDTH'(1);
      end
      if (take || finish || bm_fney_take_i) begin
        fney_bm_valid_o <= (take && (steps == '0)) || finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATION
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < SYNDROMES; j++) begin : g_term
    bgl_gf256_mul u_term (
        .a_i      (shifted_locator_q[0]),
        .b_i      (shifted_syndromes_q[j]),
        .product_o(products[j])
    );
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      fney_bm_result_o.info <= syn_fney_result_i.info;
      fney_bm_result_o.forney_syndromes <= syn_fney_result_i.syndromes;
      fney_bm_result_o.erasure_locator <= syn_fney_result_i.erasure_locator;
      shifted_syndromes_q <= {syn_fney_result_i.syndromes[SYNDROMES-2:0], gf_t'(0)};
      shifted_locator_q <= {gf_t'(0), syn_fney_result_i.erasure_locator[ERRATA_TERMS-1:1]};
    end else if (busy_q) begin
      fney_bm_result_o.forney_syndromes <= fney_bm_result_o.forney_syndromes
                                        ^ SYNDROME_FIELD_WIDTH'(products);
      shifted_syndromes_q <= {shifted_syndromes_q[SYNDROMES-2:0], gf_t'(0)};
      shifted_locator_q <= {gf_t'(0), shifted_locator_q[ERRATA_TERMS-1:1]};
    end
  end

endmodule
