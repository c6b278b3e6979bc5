// Complex square of a sample rescaled to 16 bits, or a bypass of equal latency.
module bgl_freq_square
  import bgl_pkg::*;
#(
    parameter int unsigned SHIFT = 12  // LSBs dropped from the 33-bit square
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  bypass_i,     // pass the input through unchanged
    input  logic  in_valid_i,
    input  cplx_t in_i,
    output logic  out_valid_o,
    output cplx_t out_o,
    output logic  saturate_o
);

  localparam int unsigned PRODUCT_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned SQUARE_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned TOP_LOG2 = SAMPLE_WIDTH - 2;  // largest output rail
  localparam int unsigned MAGNITUDE_WIDTH = SAMPLE_WIDTH - 1;
  localparam int unsigned SQUARE_TOP_LOG2 = 2 * MAGNITUDE_WIDTH + 1;
  localparam int unsigned SCALE_MAX = SQUARE_TOP_LOG2 - SHIFT - TOP_LOG2;
  localparam int unsigned SCALE_WIDTH = $clog2(SCALE_MAX + 1);
  localparam int unsigned WIDE_WIDTH = SQUARE_WIDTH + SCALE_MAX;

  logic [2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // SCALE
  // ---------------------------------------------------------------------------
  // A large input drops 2^scale more LSBs on both rails, which keeps the phase
  // and holds every rail at 2^14 or below, so the stage never saturates. The
  // scale comes from the top bit of |re| | |im| in ones' complement, and a
  // scaled square keeps a magnitude of at least 2^11.
  logic [MAGNITUDE_WIDTH-1:0] magnitude;
  logic [    SCALE_WIDTH-1:0] scale;

  assign magnitude = MAGNITUDE_WIDTH'(in_i.re ^ {SAMPLE_WIDTH{in_i.re[SAMPLE_WIDTH-1]}}) |
      MAGNITUDE_WIDTH'(in_i.im ^ {SAMPLE_WIDTH{in_i.im[SAMPLE_WIDTH-1]}});

  always_comb begin
    scale = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_WIDTH; bit_index++) begin
      if (magnitude[bit_index] && (2 * bit_index + 3 > SHIFT + TOP_LOG2)) begin
        scale = SCALE_WIDTH'(2 * bit_index + 3 - SHIFT - TOP_LOG2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_WIDTH-1:0] re_re_q;
  logic signed [PRODUCT_WIDTH-1:0] im_im_q;
  logic signed [PRODUCT_WIDTH-1:0] re_im_q;
  logic        [  SCALE_WIDTH-1:0] scale_s1_q;
  cplx_t                           bypass_s1_q;
  logic                            bypass_sel_s1_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      re_re_q         <= PRODUCT_WIDTH'(in_i.re * in_i.re);
      im_im_q         <= PRODUCT_WIDTH'(in_i.im * in_i.im);
      re_im_q         <= PRODUCT_WIDTH'(in_i.re * in_i.im);
      scale_s1_q      <= scale;
      bypass_s1_q     <= in_i;
      bypass_sel_s1_q <= bypass_i;
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS
  // ---------------------------------------------------------------------------
  // The scale is applied as a left shift by its complement, so that one
  // rounding with a fixed shift drops every LSB.
  logic signed [WIDE_WIDTH-1:0] square_re_q;
  logic signed [WIDE_WIDTH-1:0] square_im_q;
  cplx_t                        bypass_s2_q;
  logic                         bypass_sel_s2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      square_re_q <= (WIDE_WIDTH'(re_re_q) - WIDE_WIDTH'(im_im_q)) <<<
          (SCALE_WIDTH'(SCALE_MAX) - scale_s1_q);
      square_im_q <= (WIDE_WIDTH'(re_im_q) <<< 1) <<< (SCALE_WIDTH'(SCALE_MAX) - scale_s1_q);
      bypass_s2_q <= bypass_s1_q;
      bypass_sel_s2_q <= bypass_sel_s1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUANTIZATION
  // ---------------------------------------------------------------------------
  cplx_t rounded;
  logic  saturated_re;
  logic  saturated_im;

  bgl_round_sat #(
      .IN_WIDTH (WIDE_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (SHIFT + SCALE_MAX)
  ) u_round_re (
      .value_i    (square_re_q),
      .value_o    (rounded.re),
      .saturated_o(saturated_re)
  );

  bgl_round_sat #(
      .IN_WIDTH (WIDE_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (SHIFT + SCALE_MAX)
  ) u_round_im (
      .value_i    (square_im_q),
      .value_o    (rounded.im),
      .saturated_o(saturated_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= valid_q[1] && !bypass_sel_s2_q && (saturated_re || saturated_im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      out_o <= bypass_sel_s2_q ? bypass_s2_q : rounded;
    end
  end

  assign out_valid_o = valid_q[2];

endmodule
