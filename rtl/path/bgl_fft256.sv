// Streaming 256-point radix-2^2 single-path delay-feedback FFT, one sample per cycle.
module bgl_fft256
  import bgl_pkg::*;
#(
    parameter int unsigned DATA_WIDTH = SAMPLE_WIDTH  // rails after the first stage
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        sample_valid_i,
    input  cplx_t       sample_i,
    input  logic        frame_mark_i,    // sampled with the first sample of a frame
    output logic        frame_next_o,    // the next input sample opens a frame
    output logic        fft_valid_o,
    output cplx_t       fft_bin_o,
    output logic  [7:0] fft_index_o,     // frequency index k, 128..255 negative
    output logic        fft_mark_o,      // mark of the frame the bin belongs to
    output logic  [1:0] saturate_o       // [0] butterfly stages, [1] twiddles
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned POINTS = 256;
  localparam int unsigned MARK_WIDTH = 2;  // {real frame, search mark}
  localparam int unsigned NARROW_SHIFT = SAMPLE_WIDTH - DATA_WIDTH;

  typedef struct packed {
    logic signed [DATA_WIDTH-1:0] im;
    logic signed [DATA_WIDTH-1:0] re;
  } data_t;

  if (DATA_WIDTH > SAMPLE_WIDTH) begin : g_width_check
    $error("bgl_fft256: DATA_WIDTH must not exceed SAMPLE_WIDTH");
  end

  // ---------------------------------------------------------------------------
  // INPUT FRAMING
  // ---------------------------------------------------------------------------
  logic [7:0] in_index_q;
  logic       in_mark_q;
  logic       in_mark;

  assign frame_next_o = (in_index_q == '0);
  assign in_mark = frame_next_o ? frame_mark_i : in_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_index_q <= '0;
      in_mark_q  <= 1'b0;
    end else if (sample_valid_i) begin
      in_index_q <= in_index_q + 1'b1;
      in_mark_q  <= in_mark;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  logic  [  STAGES:0]                 stage_valid;
  data_t [  STAGES:1]                 stage_data;
  logic  [  STAGES:0][           7:0] stage_index;
  logic  [  STAGES:0][MARK_WIDTH-1:0] stage_mark;
  logic  [STAGES-1:0]                 round_saturate;
  logic  [STAGES-2:0]                 twiddle_saturate;

  assign stage_valid[0] = sample_valid_i;
  assign stage_index[0] = in_index_q;
  assign stage_mark[0]  = {1'b1, in_mark};

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned DELAY1 = (POINTS / 2) >> (2 * s);
    localparam int unsigned DELAY2 = (POINTS / 4) >> (2 * s);
    localparam int unsigned IN_WIDTH = (s == 0) ? SAMPLE_WIDTH : DATA_WIDTH;
    localparam int unsigned BF1_WIDTH = IN_WIDTH + 1;
    localparam int unsigned BF2_WIDTH = IN_WIDTH + 2;
    localparam int unsigned ROUND_SHIFT = (s == 0) ? NARROW_SHIFT + 1 : 1;

    logic signed [  IN_WIDTH-1:0] in_re;
    logic signed [  IN_WIDTH-1:0] in_im;
    logic                         bf1_valid;
    logic signed [ BF1_WIDTH-1:0] bf1_re;
    logic signed [ BF1_WIDTH-1:0] bf1_im;
    logic        [           7:0] bf1_index;
    logic        [MARK_WIDTH-1:0] bf1_mark;
    logic                         bf2_valid;
    logic signed [ BF2_WIDTH-1:0] bf2_re;
    logic signed [ BF2_WIDTH-1:0] bf2_im;
    logic        [           7:0] bf2_index;
    logic        [MARK_WIDTH-1:0] bf2_mark;
    data_t                        rounded;
    logic                         saturated_re;
    logic                         saturated_im;
    logic                         round_valid_q;
    logic                         round_saturate_q;
    data_t                        round_data_q;
    logic        [           7:0] round_index_q;
    logic        [MARK_WIDTH-1:0] round_mark_q;

    if (s == 0) begin : g_input
      assign in_re = sample_i.re;
      assign in_im = sample_i.im;
    end else begin : g_inner
      assign in_re = stage_data[s].re;
      assign in_im = stage_data[s].im;
    end

    bgl_fft256_bf #(
        .DELAY   (DELAY1),
        .IN_WIDTH(IN_WIDTH),
        .ROTATE  (1'b0)
    ) u_bf1 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_valid[s]),
        .in_re_i    (in_re),
        .in_im_i    (in_im),
        .in_index_i (stage_index[s]),
        .in_mark_i  (stage_mark[s]),
        .out_valid_o(bf1_valid),
        .out_re_o   (bf1_re),
        .out_im_o   (bf1_im),
        .out_index_o(bf1_index),
        .out_mark_o (bf1_mark)
    );

    bgl_fft256_bf #(
        .DELAY   (DELAY2),
        .IN_WIDTH(BF1_WIDTH),
        .ROTATE  (1'b1)
    ) u_bf2 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (bf1_valid),
        .in_re_i    (bf1_re),
        .in_im_i    (bf1_im),
        .in_index_i (bf1_index),
        .in_mark_i  (bf1_mark),
        .out_valid_o(bf2_valid),
        .out_re_o   (bf2_re),
        .out_im_o   (bf2_im),
        .out_index_o(bf2_index),
        .out_mark_o (bf2_mark)
    );

    // Scale by 1/2 per radix-2^2 stage, which keeps white noise at its level.
    // A narrow FFT also drops the input bits below DATA_WIDTH here. Saturation
    // counts only for real frames, because the delay lines hold unknown values
    // after reset.
    bgl_round_sat #(
        .IN_WIDTH (BF2_WIDTH),
        .OUT_WIDTH(DATA_WIDTH),
        .SHIFT    (ROUND_SHIFT)
    ) u_round_re (
        .value_i    (bf2_re),
        .value_o    (rounded.re),
        .saturated_o(saturated_re)
    );

    bgl_round_sat #(
        .IN_WIDTH (BF2_WIDTH),
        .OUT_WIDTH(DATA_WIDTH),
        .SHIFT    (ROUND_SHIFT)
    ) u_round_im (
        .value_i    (bf2_im),
        .value_o    (rounded.im),
        .saturated_o(saturated_im)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_valid_q    <= 1'b0;
        round_saturate_q <= 1'b0;
      end else begin
        round_valid_q    <= bf2_valid;
        round_saturate_q <= bf2_valid && bf2_mark[MARK_WIDTH-1] && (saturated_re || saturated_im);
      end
    end

    assign round_saturate[s] = round_saturate_q;

    always_ff @(posedge clk_i) begin
      if (bf2_valid) begin
        round_data_q  <= rounded;
        round_index_q <= bf2_index;
        round_mark_q  <= bf2_mark;
      end
    end

    if (s < STAGES - 1) begin : g_twiddle
      bgl_fft256_twiddle_mul #(
          .STAGE (s),
          .data_t(data_t)
      ) u_twiddle (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (round_valid_q),
          .in_i       (round_data_q),
          .in_index_i (round_index_q),
          .in_mark_i  (round_mark_q),
          .out_valid_o(stage_valid[s+1]),
          .out_o      (stage_data[s+1]),
          .out_index_o(stage_index[s+1]),
          .out_mark_o (stage_mark[s+1]),
          .saturate_o (twiddle_saturate[s])
      );
    end else begin : g_last
      assign stage_valid[s+1] = round_valid_q;
      assign stage_data[s+1]  = round_data_q;
      assign stage_index[s+1] = round_index_q;
      assign stage_mark[s+1]  = round_mark_q;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // Bins leave in bit-reversed order, so the stream position reversed is k.
  logic [7:0] bin_index;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      bin_index[i] = stage_index[STAGES][7-i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_valid_o <= 1'b0;
      saturate_o  <= '0;
    end else begin
      fft_valid_o <= stage_valid[STAGES];
      saturate_o  <= {|twiddle_saturate, |round_saturate};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[STAGES]) begin
      // the dropped bits come back as zeros, so the bins keep their scale
      fft_bin_o.re <= SAMPLE_WIDTH'(stage_data[STAGES].re) <<< NARROW_SHIFT;
      fft_bin_o.im <= SAMPLE_WIDTH'(stage_data[STAGES].im) <<< NARROW_SHIFT;
      fft_index_o  <= bin_index;
      fft_mark_o   <= stage_mark[STAGES][0];
    end
  end

endmodule
