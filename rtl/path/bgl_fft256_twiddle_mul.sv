// Twiddle multiplication after one radix-2^2 stage of the 256-point FFT.
module bgl_fft256_twiddle_mul
  import bgl_pkg::*;
  import bgl_fft256_twiddle_pkg::*;
#(
    parameter int unsigned STAGE = 0,  // 0, 1 or 2
    parameter int unsigned MARK_WIDTH = 2,
    parameter type data_t = cplx_t  // signed re and im rails
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  data_t                  in_i,
    input  logic  [           7:0] in_index_i,
    input  logic  [MARK_WIDTH-1:0] in_mark_i,
    output logic                   out_valid_o,
    output data_t                  out_o,
    output logic  [           7:0] out_index_o,
    output logic  [MARK_WIDTH-1:0] out_mark_o,
    output logic                   saturate_o    // only for samples of real frames
);

  localparam int unsigned PERIOD_LOG2 = 8 - 2 * STAGE;  // L = 256 / 4**STAGE
  localparam int unsigned QUARTER_LOG2 = PERIOD_LOG2 - 2;
  localparam int unsigned DATA_WIDTH = $bits(data_t) / 2;
  localparam int unsigned TWIDDLE_WIDTH = 16;
  localparam int unsigned FRACTION_BITS = TWIDDLE_WIDTH - 1;
  localparam int unsigned PRODUCT_WIDTH = DATA_WIDTH + TWIDDLE_WIDTH;

  typedef struct packed {
    logic signed [TWIDDLE_WIDTH-1:0] im;
    logic signed [TWIDDLE_WIDTH-1:0] re;
  } twiddle_t;

  typedef struct packed {
    logic [7:0]            index;
    logic [MARK_WIDTH-1:0] mark;
  } side_t;

  logic [4:0] valid_q;  // one bit per pipeline stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // EXPONENT
  // ---------------------------------------------------------------------------
  // Position m = (L/2) k1 + (L/4) k2 + n3 takes W_L^(n3 (k1 + 2 k2)), which is
  // entry n3 (k1 + 2 k2) 4**STAGE of the 256-entry table.
  logic  [             1:0] factor;
  logic  [QUARTER_LOG2-1:0] quarter_position;
  logic  [             7:0] exponent;
  logic  [             7:0] exponent_q;
  data_t                    data_s1_q;
  side_t                    side_s1_q;

  assign factor = {in_index_i[QUARTER_LOG2], in_index_i[PERIOD_LOG2-1]};
  assign quarter_position = in_index_i[QUARTER_LOG2-1:0];

  always_comb begin
    logic [7:0] position;
    position = 8'(quarter_position);
    unique case (factor)
      2'd0: exponent = '0;
      2'd1: exponent = position;
      2'd2: exponent = position << 1;
      default: exponent = position + (position << 1);
    endcase
    exponent = exponent << (2 * STAGE);
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      exponent_q <= exponent;
      data_s1_q  <= in_i;
      side_s1_q  <= '{index: in_index_i, mark: in_mark_i};
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE READ
  // ---------------------------------------------------------------------------
  // Both halves are read and the top exponent bit picks one. A single 256-word
  // table would be over the layout flow's memory limit.
  localparam int unsigned BANK_ADDR_WIDTH = $clog2(TWIDDLE_BANK_ENTRIES);

  logic     [BANK_ADDR_WIDTH-1:0] bank_addr;
  twiddle_t                       twiddle_q;
  data_t                          data_s2_q;
  side_t                          side_s2_q;

  assign bank_addr = exponent_q[BANK_ADDR_WIDTH-1:0];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      twiddle_q <= exponent_q[BANK_ADDR_WIDTH] ? TWIDDLE_HIGH[bank_addr] : TWIDDLE_LOW[bank_addr];
      data_s2_q <= data_s1_q;
      side_s2_q <= side_s1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_WIDTH-1:0] re_re_q;
  logic signed [PRODUCT_WIDTH-1:0] im_im_q;
  logic signed [PRODUCT_WIDTH-1:0] re_im_q;
  logic signed [PRODUCT_WIDTH-1:0] im_re_q;
  side_t                           side_s3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      re_re_q   <= PRODUCT_WIDTH'(data_s2_q.re * twiddle_q.re);
      im_im_q   <= PRODUCT_WIDTH'(data_s2_q.im * twiddle_q.im);
      re_im_q   <= PRODUCT_WIDTH'(data_s2_q.re * twiddle_q.im);
      im_re_q   <= PRODUCT_WIDTH'(data_s2_q.im * twiddle_q.re);
      side_s3_q <= side_s2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS
  // ---------------------------------------------------------------------------
  // Both twiddle rails are at most 32767, so neither sum leaves PRODUCT_WIDTH.
  logic signed [PRODUCT_WIDTH-1:0] sum_re_q;
  logic signed [PRODUCT_WIDTH-1:0] sum_im_q;
  side_t                           side_s4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_re_q  <= re_re_q - im_im_q;
      sum_im_q  <= re_im_q + im_re_q;
      side_s4_q <= side_s3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUANTIZATION
  // ---------------------------------------------------------------------------
  data_t rounded;
  logic  saturated_re;
  logic  saturated_im;

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH),
      .OUT_WIDTH(DATA_WIDTH),
      .SHIFT    (FRACTION_BITS)
  ) u_round_re (
      .value_i    (sum_re_q),
      .value_o    (rounded.re),
      .saturated_o(saturated_re)
  );

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH),
      .OUT_WIDTH(DATA_WIDTH),
      .SHIFT    (FRACTION_BITS)
  ) u_round_im (
      .value_i    (sum_im_q),
      .value_o    (rounded.im),
      .saturated_o(saturated_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= valid_q[3] && side_s4_q.mark[MARK_WIDTH-1] && (saturated_re || saturated_im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      out_o       <= rounded;
      out_index_o <= side_s4_q.index;
      out_mark_o  <= side_s4_q.mark;
    end
  end

  assign out_valid_o = valid_q[4];

endmodule
