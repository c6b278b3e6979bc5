// Blind symbol timing from the spectral line of the matched-filter envelope.
module bgl_timing_est
  import bgl_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  timing_cfg_t         cfg_i,
    input  logic                sample_valid_i,
    input  sample_t             sample_i,
    input  logic                acq_timing_restart_i,
    input  logic                acq_timing_gear_i,
    input  logic                acq_timing_hold_i,
    input  logic                acq_timing_prior_i,
    input  logic                acq_timing_measure_i,
    input  logic                acq_timing_rate_load_i,
    input  timing_rate_t        acq_timing_rate_i,
    input  rolloff_e            rolloff_i,
    output timing_phase_t       timing_interp_phase_o,
    output logic                timing_acq_lock_o,
    output timing_rate_t        timing_acq_rate_o,
    output logic          [3:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned SQUARE_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned POWER_SHIFT = 14;
  localparam int unsigned POWER_WIDTH = 19;  // |x|**2 / 2**14, never negative
  localparam int unsigned MAGNITUDE_WIDTH = SAMPLE_WIDTH;  // |re| or |im|, unsigned
  localparam int unsigned ENVELOPE_WIDTH = MAGNITUDE_WIDTH + 4;  // 8 |x| or |x|**2 / 2**14, signed
  localparam int unsigned SYMBOL_WIDTH = ENVELOPE_WIDTH + 1;
  localparam int unsigned SEGMENT_WIDTH = SYMBOL_WIDTH + 6;  // up to 64 symbols
  localparam int unsigned WINDOW_WIDTH = SEGMENT_WIDTH + 3;  // up to 8 segments
  localparam int unsigned SEGMENTS = 8;
  localparam int unsigned CORDIC_WIDTH = 32;
  localparam int unsigned ANGLE_WIDTH = 20;
  localparam int unsigned MIN_WINDOW_SEGMENTS = 8;  // 64 symbols at the shortest block
  // one ppm is 4e-6 samples per symbol, 268.4375 in Q6.26 (17180 / 64)
  localparam logic signed [15:0] PPM_SCALE = 16'sd17180;
  localparam int unsigned PPM_SHIFT = 6;
  localparam int unsigned CLAMP_PRODUCT_WIDTH = 25;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic        [                    1:0] index_q;

  logic                                  valid_s0;
  logic        [                    1:0] index_s0;
  logic                                  drop_s0;
  logic signed [       SAMPLE_WIDTH-1:0] re_s0;
  logic signed [       SAMPLE_WIDTH-1:0] im_s0;

  logic                                  valid_s1;
  logic        [                    1:0] index_s1;
  logic                                  drop_s1;
  logic signed [       SQUARE_WIDTH-1:0] re_square_s1;
  logic signed [       SQUARE_WIDTH-1:0] im_square_s1;

  logic signed [         SQUARE_WIDTH:0] power_sum;
  logic signed [        POWER_WIDTH-1:0] power_rounded;
  logic                                  power_saturated;
  logic                                  valid_s2;
  logic        [                    1:0] index_s2;
  logic                                  drop_s2;
  logic signed [        POWER_WIDTH-1:0] power_s2;

  logic        [    MAGNITUDE_WIDTH-1:0] magnitude_re_s1;
  logic        [    MAGNITUDE_WIDTH-1:0] magnitude_im_s1;
  logic        [    MAGNITUDE_WIDTH-1:0] larger_s2;
  logic        [    MAGNITUDE_WIDTH-1:0] smaller_s2;
  logic                                  valid_s3;
  logic        [                    1:0] index_s3;
  logic                                  drop_s3;
  logic signed [        POWER_WIDTH-1:0] power_s3;
  logic        [    MAGNITUDE_WIDTH+2:0] seven_larger_s3;
  logic        [    MAGNITUDE_WIDTH-1:0] larger_s3;
  logic        [    MAGNITUDE_WIDTH-1:0] smaller_s3;
  logic                                  blend_s3;
  logic                                  magnitude_s3;
  logic                                  squared_s3;
  logic                                  squared_s4;
  logic                                  valid_s4;
  logic        [                    1:0] index_s4;
  logic                                  drop_s4;
  logic signed [     ENVELOPE_WIDTH-1:0] envelope_s4;
  logic                                  discard_s4;

  logic signed [       SYMBOL_WIDTH-1:0] symbol_re_q;
  logic signed [       SYMBOL_WIDTH-1:0] symbol_im_q;
  logic                                  symbol_drop_q;
  logic                                  symbol_valid_s5;
  logic                                  symbol_keep_s5;
  logic signed [       SYMBOL_WIDTH-1:0] symbol_re_s5;
  logic signed [       SYMBOL_WIDTH-1:0] symbol_im_s5;

  logic        [                    2:0] block_log2_q;
  logic                                  squared_q;
  logic        [                    5:0] segment_last;
  logic        [                    5:0] segment_count_q;
  logic signed [      SEGMENT_WIDTH-1:0] segment_re_q;
  logic signed [      SEGMENT_WIDTH-1:0] segment_im_q;
  logic                                  segment_valid_s6;
  logic signed [      SEGMENT_WIDTH-1:0] segment_re_s6;
  logic signed [      SEGMENT_WIDTH-1:0] segment_im_s6;

  logic signed [      SEGMENT_WIDTH-1:0] ring_re_q         [SEGMENTS];
  logic signed [      SEGMENT_WIDTH-1:0] ring_im_q         [SEGMENTS];
  logic        [                    3:0] filled_q;
  logic        [                    3:0] needed;
  logic signed [       WINDOW_WIDTH-1:0] window_re_q;
  logic signed [       WINDOW_WIDTH-1:0] window_im_q;
  logic                                  estimate_start_s7;

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                                  cordic_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  cordic_done;
  logic        [        ANGLE_WIDTH-1:0] cordic_angle;
  logic                                  estimate_valid_q;
  logic        [        ANGLE_WIDTH-1:0] estimate_q;

  logic        [                    1:0] tracker_saturate;
  logic signed [CLAMP_PRODUCT_WIDTH-1:0] clamp_product_q;
  logic signed [                   31:0] clamp_rounded;
  logic                                  clamp_saturated;
  logic        [                   31:0] rate_clamp_q;
  logic        [                    9:0] window_symbols;
  logic        [                    1:0] window_class;

  // ---------------------------------------------------------------------------
  // SAMPLE GRID
  // ---------------------------------------------------------------------------
  // The sample index counts every valid from reset, the same count the
  // interpolator keeps, so the estimated phase refers to its grid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (sample_valid_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ENVELOPE
  // ---------------------------------------------------------------------------
  // Roll-off 0.35 takes the squared envelope. At 0.05 to 0.20 its line is too
  // weak to relock within the reacquisition budget (BPSK at 0.20 the worst),
  // so those take the magnitude, max(a, 7/8 a + 1/2 b) of the larger and
  // smaller rail magnitude, kept as eight times that value, which is exact.
  // The squared envelope can be forced at every roll-off. Both paths keep the
  // same stages, so the estimate latency does not depend on the choice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s0 <= sample_valid_i;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      index_s0 <= index_q;
      drop_s0  <= sample_i.blocked || acq_timing_hold_i;
      re_s0    <= sample_i.iq.re;
      im_s0    <= sample_i.iq.im;
    end
    if (valid_s0) begin
      index_s1     <= index_s0;
      drop_s1      <= drop_s0;
      re_square_s1 <= re_s0 * re_s0;
      im_square_s1 <= im_s0 * im_s0;
    end
    if (valid_s1) begin
      index_s2 <= index_s1;
      drop_s2  <= drop_s1;
      power_s2 <= power_rounded;
    end
    if (valid_s2) begin
      index_s3 <= index_s2;
      drop_s3  <= drop_s2;
      power_s3 <= power_s2;
    end
    if (valid_s3) begin
      index_s4 <= index_s3;
      drop_s4  <= drop_s3;
    end
  end

  // magnitude
  always_ff @(posedge clk_i) begin
    if (valid_s0) begin
      magnitude_re_s1 <= re_s0[SAMPLE_WIDTH-1] ? MAGNITUDE_WIDTH'(-re_s0) : MAGNITUDE_WIDTH'(re_s0);
      magnitude_im_s1 <= im_s0[SAMPLE_WIDTH-1] ? MAGNITUDE_WIDTH'(-im_s0) : MAGNITUDE_WIDTH'(im_s0);
    end
    if (valid_s1) begin
      if (magnitude_re_s1 >= magnitude_im_s1) begin
        larger_s2  <= magnitude_re_s1;
        smaller_s2 <= magnitude_im_s1;
      end else begin
        larger_s2  <= magnitude_im_s1;
        smaller_s2 <= magnitude_re_s1;
      end
    end
    if (valid_s2) begin
      seven_larger_s3 <= {larger_s2, 3'b000} - (MAGNITUDE_WIDTH + 3)'(larger_s2);
      larger_s3       <= larger_s2;
      smaller_s3      <= smaller_s2;
      blend_s3        <= {smaller_s2, 2'b00} >= (MAGNITUDE_WIDTH + 2)'(larger_s2);
      magnitude_s3    <= !squared_q && (rolloff_i != ROLLOFF_035);
      squared_s3      <= squared_q;
    end
    if (valid_s3) begin
      squared_s4 <= squared_s3;
      if (!magnitude_s3) begin
        envelope_s4 <= ENVELOPE_WIDTH'(power_s3);
      end else if (blend_s3) begin
        envelope_s4 <= ENVELOPE_WIDTH'(seven_larger_s3) + ENVELOPE_WIDTH'({smaller_s3, 2'b00});
      end else begin
        envelope_s4 <= ENVELOPE_WIDTH'({larger_s3, 3'b000});
      end
    end
  end

  assign power_sum = {re_square_s1[SQUARE_WIDTH-1], re_square_s1}
                   + {im_square_s1[SQUARE_WIDTH-1], im_square_s1};

  bgl_round_sat #(
      .IN_WIDTH (SQUARE_WIDTH + 1),
      .OUT_WIDTH(POWER_WIDTH),
      .SHIFT    (POWER_SHIFT)
  ) u_power_round (
      .value_i    (power_sum),
      .value_o    (power_rounded),
      .saturated_o(power_saturated)
  );

  // ---------------------------------------------------------------------------
  // SYMBOL SUM
  // ---------------------------------------------------------------------------
  // Multiplying by exp(-j*pi*n/2) is a sign and swap, so one symbol adds up to
  // (p0 - p2) + j*(p3 - p1). A symbol with any blocked or held sample, or one
  // cut by a restart, is dropped whole. So is a symbol with a sample taken
  // before the envelope changed, because the change is latched at a restart
  // while the first symbol of the new window is already in the envelope stages.
  assign discard_s4 = drop_s4 || (squared_s4 != squared_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_valid_s5 <= 1'b0;
      symbol_keep_s5  <= 1'b0;
      symbol_drop_q   <= 1'b0;
    end else begin
      symbol_valid_s5 <= valid_s4 && (index_s4 == 2'd3);
      symbol_keep_s5  <= valid_s4 && (index_s4 == 2'd3) && !symbol_drop_q && !discard_s4
                         && !acq_timing_restart_i;
      if (acq_timing_restart_i) begin
        symbol_drop_q <= !(valid_s4 && (index_s4 == 2'd3));
      end else if (valid_s4) begin
        symbol_drop_q <= (index_s4 == 2'd3) ? 1'b0 : (symbol_drop_q || discard_s4);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      unique case (index_s4)
        2'd0: symbol_re_q <= SYMBOL_WIDTH'(envelope_s4);
        2'd1: symbol_im_q <= -SYMBOL_WIDTH'(envelope_s4);
        2'd2: symbol_re_q <= symbol_re_q - SYMBOL_WIDTH'(envelope_s4);
        default: begin
          symbol_re_s5 <= symbol_re_q;
          symbol_im_s5 <= symbol_im_q + SYMBOL_WIDTH'(envelope_s4);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SEGMENT SUMS
  // ---------------------------------------------------------------------------
  // The block length and the envelope are taken only while the window is
  // empty, so a register write never splits a window. They take effect at the
  // next restart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_log2_q <= '0;
    end else if ((filled_q == '0) && (segment_count_q == '0) && !segment_valid_s6) begin
      block_log2_q <= {1'b0, cfg_i.block_log2};
    end
  end

  // the envelope also stays while the first symbol of a window is added
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squared_q <= 1'b0;
    end else if ((filled_q == '0) && (segment_count_q == '0) && !segment_valid_s6 && !symbol_keep_s5) begin
      squared_q <= cfg_i.squared_envelope;
    end
  end

  assign segment_last = 6'((8 << block_log2_q) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_count_q  <= '0;
      segment_valid_s6 <= 1'b0;
    end else begin
      segment_valid_s6 <= 1'b0;
      if (acq_timing_restart_i) begin
        segment_count_q <= '0;
      end else if (symbol_keep_s5) begin
        if (segment_count_q == segment_last) begin
          segment_count_q  <= '0;
          segment_valid_s6 <= 1'b1;
        end else begin
          segment_count_q <= segment_count_q + 1'b1;
        end
      end
    end
  end

  // a segment starts from its first symbol, so nothing depends on a clear
  always_ff @(posedge clk_i) begin
    if (symbol_keep_s5) begin
      if (segment_count_q == segment_last) begin
        segment_re_s6 <= segment_re_q + SEGMENT_WIDTH'(symbol_re_s5);
        segment_im_s6 <= segment_im_q + SEGMENT_WIDTH'(symbol_im_s5);
      end else if (segment_count_q == '0) begin
        segment_re_q <= SEGMENT_WIDTH'(symbol_re_s5);
        segment_im_q <= SEGMENT_WIDTH'(symbol_im_s5);
      end else begin
        segment_re_q <= segment_re_q + SEGMENT_WIDTH'(symbol_re_s5);
        segment_im_q <= segment_im_q + SEGMENT_WIDTH'(symbol_im_s5);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLIDING WINDOW
  // ---------------------------------------------------------------------------
  // After a restart the window grows one segment at a time up to eight. The
  // first estimate is taken once it spans 64 symbols, then one per segment.
  assign needed = 4'(MIN_WINDOW_SEGMENTS >> block_log2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q          <= '0;
      estimate_start_s7 <= 1'b0;
    end else begin
      estimate_start_s7 <= 1'b0;
      if (acq_timing_restart_i) begin
        filled_q <= '0;
      end else if (segment_valid_s6) begin
        if (filled_q != 4'(SEGMENTS)) begin
          filled_q <= filled_q + 1'b1;
        end
        estimate_start_s7 <= (filled_q + 1'b1 >= needed);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (segment_valid_s6) begin
      for (int unsigned i = SEGMENTS - 1; i > 0; i--) begin
        ring_re_q[i] <= ring_re_q[i-1];
        ring_im_q[i] <= ring_im_q[i-1];
      end
      ring_re_q[0] <= segment_re_s6;
      ring_im_q[0] <= segment_im_s6;
      if (filled_q == '0) begin
        window_re_q <= WINDOW_WIDTH'(segment_re_s6);
        window_im_q <= WINDOW_WIDTH'(segment_im_s6);
      end else if (filled_q == 4'(SEGMENTS)) begin
        window_re_q <= window_re_q + WINDOW_WIDTH'(segment_re_s6) - WINDOW_WIDTH'(ring_re_q[SEGMENTS-1]);
        window_im_q <= window_im_q + WINDOW_WIDTH'(segment_im_s6) - WINDOW_WIDTH'(ring_im_q[SEGMENTS-1]);
      end else begin
        window_re_q <= window_re_q + WINDOW_WIDTH'(segment_re_s6);
        window_im_q <= window_im_q + WINDOW_WIDTH'(segment_im_s6);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ANGLE
  // ---------------------------------------------------------------------------
  bgl_timing_cordic #(
      .DATA_WIDTH (CORDIC_WIDTH),
      .ANGLE_WIDTH(ANGLE_WIDTH),
      .ITERATIONS (18)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(acq_timing_restart_i),
      .start_i(estimate_start_s7 && !acq_timing_restart_i),
      .x_i    (CORDIC_WIDTH'(window_re_q)),
      .y_i    (CORDIC_WIDTH'(window_im_q)),
      .busy_o (cordic_busy),
      .done_o (cordic_done),
      .angle_o(cordic_angle)
  );

  // The line sits at angle -2*pi*tau/4 for a symbol instant tau samples into
  // the grid, so tau in Q2.18 is the negated angle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_valid_q <= 1'b0;
    end else begin
      estimate_valid_q <= cordic_done && !acq_timing_restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_done) begin
      estimate_q <= -cordic_angle;
    end
  end

  // ---------------------------------------------------------------------------
  // RATE CLAMP
  // ---------------------------------------------------------------------------
  // The register value settles two cycles after a write, long before a slope
  // can be taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_product_q <= '0;
      rate_clamp_q    <= '0;
    end else begin
      clamp_product_q <= $signed({1'b0, cfg_i.rate_clamp_ppm}) * PPM_SCALE;
      rate_clamp_q    <= clamp_rounded;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (CLAMP_PRODUCT_WIDTH),
      .OUT_WIDTH(32),
      .SHIFT    (PPM_SHIFT)
  ) u_clamp_round (
      .value_i    (clamp_product_q),
      .value_o    (clamp_rounded),
      .saturated_o(clamp_saturated)
  );

  // ---------------------------------------------------------------------------
  // TRACKER
  // ---------------------------------------------------------------------------
  // A segment outlasts the angle, so the fill still describes the window of
  // the estimate when it leaves the CORDIC.
  assign window_symbols = 10'(filled_q) << (3'd3 + block_log2_q);
  assign window_class   = (window_symbols >= 10'd256) ? 2'd2 : (window_symbols >= 10'd128) ? 2'd1 : 2'd0;

  bgl_timing_tracker #(
      .ESTIMATE_WIDTH(ANGLE_WIDTH)
  ) u_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .acq_kp_i        (cfg_i.acq_kp),
      .acq_ki_i        (cfg_i.acq_ki),
      .track_kp_i      (cfg_i.track_kp),
      .track_ki_i      (cfg_i.track_ki),
      .segment_log2_i  (block_log2_q + 3'd3),
      .gear_i          (acq_timing_gear_i),
      .rolloff_i       (rolloff_i),
      .squared_i       (squared_q),
      .restart_i       (acq_timing_restart_i),
      .prior_allow_i   (acq_timing_prior_i),
      .measure_i       (acq_timing_measure_i),
      .rate_load_i     (acq_timing_rate_load_i),
      .rate_i          (acq_timing_rate_i),
      .rate_clamp_i    (rate_clamp_q),
      .span_log2_i     (cfg_i.rate_span_log2),
      .symbol_i        (symbol_valid_s5),
      .drop_i          (symbol_valid_s5 && !symbol_keep_s5),
      .estimate_valid_i(estimate_valid_q),
      .estimate_i      (estimate_q),
      .window_class_i  (window_class),
      .window_full_i   (filled_q == 4'(SEGMENTS)),
      .phase_o         (timing_interp_phase_o),
      .lock_o          (timing_acq_lock_o),
      .rate_o          (timing_acq_rate_o),
      .saturate_o      (tracker_saturate)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {tracker_saturate, clamp_saturated, valid_s1 && power_saturated};
    end
  end

endmodule
