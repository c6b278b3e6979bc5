// Level-normalized and limited M-th power of the matched-filter output.
module bgl_freq_power
  import bgl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        sample_valid_i,
    input  cplx_t       sample_i,
    input  logic        latch_i,         // take the level and M for a new search
    input  logic  [1:0] m_log2_i,
    output logic        gain_ready_o,    // the gain of the present search is set
    output logic        power_valid_o,
    output cplx_t       power_o,
    output cplx_t       fourth_o,        // fourth power beside an eighth power_o
    output logic  [1:0] saturate_o       // [0] normalizer, [1] squares
);

  localparam int unsigned LEVEL_BLOCK_LOG2 = 8;
  localparam int unsigned ABS_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned LEVEL_WIDTH = ABS_WIDTH + 1 + LEVEL_BLOCK_LOG2;
  localparam int unsigned EXP_WIDTH = 4;
  // The target is an octave above the limiter's typical size, so that a level at the bottom of the
  // gain's octave still clips most M-th power samples. Lower, the line read at the two ends of the
  // octave differed by up to a factor of two, enough to flip a two-frame warm search.
  localparam int unsigned TARGET_LOG2 = 11;  // mean |re|+|im| after normalizing
  localparam int unsigned NORM_SHIFT = 4;
  localparam int unsigned NORM_WIDTH = SAMPLE_WIDTH + 15;
  localparam int unsigned SQUARE1_SHIFT = 12;
  localparam int unsigned SQUARE_SHIFT = 8;
  localparam int unsigned LIMIT_GAIN = 2;
  localparam int unsigned GAIN_WIDTH = SAMPLE_WIDTH + LIMIT_GAIN;
  localparam logic signed [GAIN_WIDTH-1:0] LIMIT = GAIN_WIDTH'(1023);

  // ---------------------------------------------------------------------------
  // LEVEL
  // ---------------------------------------------------------------------------
  // The mean of |re|+|im| over 256 samples sets a power-of-two gain. A search
  // start begins a new block and takes its gain when that block completes, so
  // that samples from before a return or an FCW move never set it. The first
  // block after reset holds the stale matched-filter outputs of the flush and
  // sets no gain.
  logic                        abs_valid_q;
  logic [         ABS_WIDTH:0] abs_sum_q;
  logic [LEVEL_BLOCK_LOG2-1:0] level_count_q;
  logic [     LEVEL_WIDTH-1:0] level_sum_q;
  logic [     LEVEL_WIDTH-1:0] level_next;
  logic                        level_done_q;
  logic [     LEVEL_WIDTH-1:0] level_block_q;
  logic [       EXP_WIDTH-1:0] level_exponent;
  logic [       EXP_WIDTH-1:0] norm_shift_q;
  logic [                 1:0] m_log2_q;
  logic                        level_seen_q;  // a block has completed since reset
  logic                        latch_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q <= 1'b0;
    end else begin
      abs_valid_q <= sample_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      abs_sum_q <= (ABS_WIDTH + 1)'(sample_i.re[SAMPLE_WIDTH-1] ? -ABS_WIDTH'(sample_i.re) :
                                                                  ABS_WIDTH'(sample_i.re)) +
          (ABS_WIDTH + 1)'(sample_i.im[SAMPLE_WIDTH-1] ? -ABS_WIDTH'(sample_i.im) :
                                                         ABS_WIDTH'(sample_i.im));
    end
  end

  assign level_next = level_sum_q + LEVEL_WIDTH'(abs_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_count_q <= '0;
      level_sum_q   <= '0;
      level_done_q  <= 1'b0;
      level_block_q <= '0;
    end else begin
      level_done_q <= abs_valid_q && (level_count_q == '1) && !latch_i;
      if (latch_i) begin
        level_count_q <= '0;
        level_sum_q   <= '0;
      end else if (abs_valid_q) begin
        level_count_q <= level_count_q + 1'b1;
        level_sum_q   <= (level_count_q == '1) ? '0 : level_next;
        if (level_count_q == '1) begin
          level_block_q <= level_next;
        end
      end
    end
  end

  // exponent e = floor(log2(sum)) - 8, clamped to 0..15
  always_comb begin
    level_exponent = '0;
    for (int i = LEVEL_BLOCK_LOG2; i < LEVEL_WIDTH; i++) begin
      if (level_block_q[i]) begin
        level_exponent = (i - LEVEL_BLOCK_LOG2 > 15) ? 4'd15 : EXP_WIDTH'(i - LEVEL_BLOCK_LOG2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_shift_q    <= EXP_WIDTH'(15 - TARGET_LOG2);
      m_log2_q        <= 2'd2;
      level_seen_q    <= 1'b0;
      latch_pending_q <= 1'b0;
      gain_ready_o    <= 1'b0;
    end else begin
      if (level_done_q) begin
        level_seen_q <= 1'b1;
      end
      if (latch_i) begin
        m_log2_q        <= (m_log2_i == 2'd0) ? 2'd2 : m_log2_i;
        latch_pending_q <= 1'b1;
        gain_ready_o    <= 1'b0;
      end else if (latch_pending_q && level_done_q && level_seen_q) begin
        norm_shift_q    <= 4'd15 - level_exponent;
        latch_pending_q <= 1'b0;
        gain_ready_o    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NORMALIZER
  // ---------------------------------------------------------------------------
  logic                         shift_valid_q;
  logic signed [NORM_WIDTH-1:0] shifted_re_q;
  logic signed [NORM_WIDTH-1:0] shifted_im_q;
  cplx_t                        normalized;
  logic                         normalized_sat_re;
  logic                         normalized_sat_im;
  logic                         norm_valid_q;
  cplx_t                        norm_q;
  logic                         norm_saturate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q   <= 1'b0;
      norm_valid_q    <= 1'b0;
      norm_saturate_q <= 1'b0;
    end else begin
      shift_valid_q   <= sample_valid_i;
      norm_valid_q    <= shift_valid_q;
      norm_saturate_q <= shift_valid_q && (normalized_sat_re || normalized_sat_im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      shifted_re_q <= NORM_WIDTH'(sample_i.re) <<< norm_shift_q;
      shifted_im_q <= NORM_WIDTH'(sample_i.im) <<< norm_shift_q;
    end
    if (shift_valid_q) begin
      norm_q <= normalized;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (NORM_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (NORM_SHIFT)
  ) u_norm_re (
      .value_i    (shifted_re_q),
      .value_o    (normalized.re),
      .saturated_o(normalized_sat_re)
  );

  bgl_round_sat #(
      .IN_WIDTH (NORM_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (NORM_SHIFT)
  ) u_norm_im (
      .value_i    (shifted_im_q),
      .value_o    (normalized.im),
      .saturated_o(normalized_sat_im)
  );

  // ---------------------------------------------------------------------------
  // SQUARES
  // ---------------------------------------------------------------------------
  logic  square2_valid;
  cplx_t square2;
  logic  square2_saturate;
  logic  square4_valid;
  cplx_t square4;
  logic  square4_saturate;
  logic  square8_valid;
  cplx_t square8;
  logic  square8_saturate;

  bgl_freq_square #(
      .SHIFT(SQUARE1_SHIFT)
  ) u_square2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bypass_i   (1'b0),
      .in_valid_i (norm_valid_q),
      .in_i       (norm_q),
      .out_valid_o(square2_valid),
      .out_o      (square2),
      .saturate_o (square2_saturate)
  );

  bgl_freq_square #(
      .SHIFT(SQUARE_SHIFT)
  ) u_square4 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bypass_i   (m_log2_q < 2'd2),
      .in_valid_i (square2_valid),
      .in_i       (square2),
      .out_valid_o(square4_valid),
      .out_o      (square4),
      .saturate_o (square4_saturate)
  );

  bgl_freq_square #(
      .SHIFT(SQUARE_SHIFT)
  ) u_square8 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bypass_i   (m_log2_q < 2'd3),
      .in_valid_i (square4_valid),
      .in_i       (square4),
      .out_valid_o(square8_valid),
      .out_o      (square8),
      .saturate_o (square8_saturate)
  );

  // ---------------------------------------------------------------------------
  // FOURTH POWER DELAY
  // ---------------------------------------------------------------------------
  // An alternating search runs the eighth power and takes its M = 4 frames from
  // this copy of the fourth power, delayed like the last squaring stage.
  logic  [1:0] fourth_valid_q;
  cplx_t [2:0] fourth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fourth_valid_q <= '0;
    end else begin
      fourth_valid_q <= {fourth_valid_q[0], square4_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (square4_valid) begin
      fourth_q[0] <= square4;
    end
    if (fourth_valid_q[0]) begin
      fourth_q[1] <= fourth_q[0];
    end
    if (fourth_valid_q[1]) begin
      fourth_q[2] <= fourth_q[1];
    end
  end

  // ---------------------------------------------------------------------------
  // LIMITER
  // ---------------------------------------------------------------------------
  // The M-th power is clipped on each rail well below its typical size. This
  // is intended limiting, which raises the line against the pattern noise of
  // the pulse-shaped signal, so it is not counted as a saturation.
  function automatic logic signed [GAIN_WIDTH-1:0] clip(logic signed [SAMPLE_WIDTH-1:0] rail);
    logic signed [GAIN_WIDTH-1:0] gained;
    gained = GAIN_WIDTH'(rail) <<< LIMIT_GAIN;
    if (gained > LIMIT) begin
      return LIMIT;
    end else if (gained < -LIMIT) begin
      return -LIMIT;
    end
    return gained;
  endfunction

  logic signed [GAIN_WIDTH-1:0] clipped_re;
  logic signed [GAIN_WIDTH-1:0] clipped_im;
  logic signed [GAIN_WIDTH-1:0] fourth_clipped_re;
  logic signed [GAIN_WIDTH-1:0] fourth_clipped_im;
  cplx_t                        limited;
  cplx_t                        fourth_limited;
  logic                         limited_sat_re;
  logic                         limited_sat_im;
  logic                         fourth_sat_re;
  logic                         fourth_sat_im;
  logic                         limit_saturate_q;

  assign clipped_re = clip(square8.re);
  assign clipped_im = clip(square8.im);
  assign fourth_clipped_re = clip(fourth_q[2].re);
  assign fourth_clipped_im = clip(fourth_q[2].im);

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (0)
  ) u_limit_re (
      .value_i    (clipped_re),
      .value_o    (limited.re),
      .saturated_o(limited_sat_re)
  );

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (0)
  ) u_limit_im (
      .value_i    (clipped_im),
      .value_o    (limited.im),
      .saturated_o(limited_sat_im)
  );

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (0)
  ) u_fourth_re (
      .value_i    (fourth_clipped_re),
      .value_o    (fourth_limited.re),
      .saturated_o(fourth_sat_re)
  );

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (0)
  ) u_fourth_im (
      .value_i    (fourth_clipped_im),
      .value_o    (fourth_limited.im),
      .saturated_o(fourth_sat_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_o    <= 1'b0;
      limit_saturate_q <= 1'b0;
      saturate_o       <= '0;
    end else begin
      power_valid_o <= square8_valid;
      limit_saturate_q <= square8_valid &&
          (limited_sat_re || limited_sat_im || fourth_sat_re || fourth_sat_im);
      saturate_o <= {
        square2_saturate || square4_saturate || square8_saturate || limit_saturate_q,
        norm_saturate_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (square8_valid) begin
      power_o  <= limited;
      fourth_o <= fourth_limited;
    end
  end

endmodule
