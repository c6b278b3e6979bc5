// Second-order tracker of timing phase and rate driven by the block estimates.
module bgl_timing_tracker
  import bgl_pkg::*;
#(
    parameter int unsigned ESTIMATE_WIDTH = 20  // Q2.18 modulo four samples
) (
    input logic clk_i,
    input logic rst_ni,
    input loop_gain_t acq_kp_i,
    input loop_gain_t acq_ki_i,
    input loop_gain_t track_kp_i,
    input loop_gain_t track_ki_i,
    input logic [2:0] segment_log2_i,
    input logic gear_i,
    input rolloff_e rolloff_i,
    input logic squared_i,  // squared envelope at 0.05 and 0.10
    input logic restart_i,
    input logic prior_allow_i,  // with restart_i: the held phase may be weighted
    input logic measure_i,  // with restart_i: measure the rate from the slope
    input logic rate_load_i,
    input timing_rate_t rate_i,
    input logic [31:0] rate_clamp_i,  // Q6.26, magnitude of the measured rate
    input logic [1:0] span_log2_i,  // slope over 512 << span_log2_i symbols
    input logic symbol_i,
    input logic drop_i,  // a symbol left out of its segment
    input logic estimate_valid_i,
    input logic [ESTIMATE_WIDTH-1:0] estimate_i,
    input logic [1:0] window_class_i,  // 64, 128 or 256 symbols and longer
    input logic window_full_i,
    output timing_phase_t phase_o,
    output logic lock_o,
    output timing_rate_t rate_o,
    output logic [1:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  // Phase and rate are Q6.26 samples, so the unwrapped phase spans 64 samples
  // and wraps silently beyond that; only differences of it are ever used.
  localparam int unsigned TRACK_WIDTH = 32;
  localparam int unsigned TRACK_FRACTION = 26;
  localparam int unsigned ESTIMATE_SHIFT = TRACK_FRACTION - (ESTIMATE_WIDTH - 2);
  localparam int unsigned ERROR_WIDTH = 16;  // Q4.12 samples
  localparam int unsigned ERROR_SHIFT = TRACK_FRACTION - 12;
  localparam int unsigned PRODUCT_WIDTH = ERROR_WIDTH + 5;
  localparam int unsigned PHASE_SHIFT_MAX = 31;
  localparam int unsigned RATE_SHIFT_MAX = 37;  // gain shift plus segment length
  localparam int unsigned PHASE_STEP_WIDTH = PRODUCT_WIDTH + PHASE_SHIFT_MAX;
  localparam int unsigned RATE_STEP_WIDTH = PRODUCT_WIDTH + RATE_SHIFT_MAX;
  localparam int unsigned OUT_SHIFT = TRACK_FRACTION - 16;
  localparam int unsigned OUT_IN_WIDTH = TRACK_FRACTION + 3;
  localparam int unsigned SPAN_LOG2_BASE = 9;  // shortest slope span, 512 symbols
  localparam int unsigned SPAN_LOG2_MAX = SPAN_LOG2_BASE + 3;
  localparam int unsigned SPAN_COUNT_WIDTH = 10;  // up to 1,023 estimates after the first
  localparam int unsigned SEGMENT_LOG2_MIN = 3;
  localparam int unsigned SEGMENT_LOG2_MAX = 6;
  localparam int unsigned TERM_FRACTION = 16;
  localparam int unsigned TERM_WIDTH = TERM_FRACTION + 6;  // Q6.16 samples
  localparam int unsigned SLOPE_LOG2_MIN = 2 * SPAN_LOG2_BASE - SEGMENT_LOG2_MAX;
  localparam int unsigned SLOPE_LOG2_MAX = 2 * SPAN_LOG2_MAX - SEGMENT_LOG2_MIN;
  localparam int unsigned SLOPE_IN_WIDTH = TRACK_WIDTH + SLOPE_LOG2_MAX - SLOPE_LOG2_MIN;
  localparam int unsigned SLOPE_SHIFT = SLOPE_LOG2_MAX - (TRACK_FRACTION - TERM_FRACTION);

  // lock: LOCK_COUNT estimates within LOCK_TOLERANCE, lost after LOCK_COUNT
  // estimates outside UNLOCK_TOLERANCE
  localparam logic signed [TRACK_WIDTH-1:0] QUARTER_SAMPLE = 32'sd1 <<< (TRACK_FRACTION - 2);
  localparam logic signed [TRACK_WIDTH-1:0] LOCK_TOLERANCE = QUARTER_SAMPLE;
  localparam logic signed [TRACK_WIDTH-1:0] UNLOCK_TOLERANCE = 2 * QUARTER_SAMPLE;
  localparam logic signed [ESTIMATE_WIDTH-1:0] STEP_TOLERANCE = 1 <<< (ESTIMATE_WIDTH - 4);
  localparam int unsigned LOCK_COUNT = 2;
  localparam int unsigned LOCK_COUNT_WIDTH = $clog2(LOCK_COUNT + 1);
  localparam logic [3:0] PRIOR_MANTISSA = 4'd8;  // 8 * 2**-3 is one
  localparam logic [4:0] PRIOR_SHIFT_BASE = 5'd3;

  // per roll-off weighting of the held phase while the window expands
  typedef struct packed {
    logic [1:0]                    weight_shift_64;   // estimate weight 2**-value, window 64 to 127
    logic [1:0]                    weight_shift_128;  // window 128 to 255
    logic [1:0]                    weight_shift_256;  // window 256 to 511
    logic [1:0]                    agree_class;       // shortest window class that may agree
    logic signed [TRACK_WIDTH-1:0] agree_tolerance;   // estimate against the held phase
    logic signed [TRACK_WIDTH-1:0] leave_tolerance;   // lock lost outside this
  } prior_rule_t;

  // The squared envelope at 0.05 and 0.10 spreads three to four times as much
  // as the magnitude, so it keeps its own, lighter weights and wider tolerances.
  function automatic prior_rule_t prior_rule(rolloff_e rolloff, logic squared);
    unique case (rolloff)
      ROLLOFF_005: begin
        if (squared) begin
          return '{2'd3, 2'd3, 2'd2, 2'd1, 3 * QUARTER_SAMPLE, 4 * QUARTER_SAMPLE};
        end
        return '{2'd1, 2'd0, 2'd0, 2'd0, QUARTER_SAMPLE, 2 * QUARTER_SAMPLE};
      end
      ROLLOFF_010: begin
        if (squared) begin
          return '{2'd3, 2'd1, 2'd1, 2'd0, 2 * QUARTER_SAMPLE, 3 * QUARTER_SAMPLE};
        end
        return '{2'd1, 2'd0, 2'd0, 2'd0, QUARTER_SAMPLE, 2 * QUARTER_SAMPLE};
      end
      ROLLOFF_020: return '{2'd1, 2'd0, 2'd0, 2'd0, QUARTER_SAMPLE, 2 * QUARTER_SAMPLE};
      default:     return '{2'd0, 2'd0, 2'd0, 2'd0, QUARTER_SAMPLE, 2 * QUARTER_SAMPLE};
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic         [     TRACK_WIDTH-1:0] phase_q;
  logic signed  [     TRACK_WIDTH-1:0] rate_q;
  logic         [     TRACK_WIDTH-1:0] reference_q;
  logic                                reference_valid_q;
  logic                                phase_valid_q;
  logic         [     TRACK_WIDTH-1:0] prior_q;
  logic                                prior_active_q;
  prior_rule_t                         rule;

  logic                                valid_s1;
  logic signed  [  ESTIMATE_WIDTH-1:0] difference_s1;
  logic         [     TRACK_WIDTH-1:0] reference_s1;
  logic         [     TRACK_WIDTH-1:0] unwrap_base;
  logic signed  [  ESTIMATE_WIDTH-1:0] step_difference_s1;
  logic                                consecutive_s1;
  logic         [                 1:0] class_s1;
  logic                                full_s1;
  logic                                valid_s2;
  logic         [     TRACK_WIDTH-1:0] unwrapped_s2;
  logic                                jump_s2;
  logic                                step_inside_s2;
  logic         [                 1:0] class_s2;
  logic                                full_s2;
  logic                                use_prior;
  logic                                valid_s3;
  logic signed  [     TRACK_WIDTH-1:0] error_s3;
  logic signed  [     TRACK_WIDTH-1:0] prior_error_s3;
  logic                                jump_s3;
  logic                                step_inside_s3;
  logic                                prior_s3;
  logic         [                 1:0] class_s3;
  logic                                full_s3;
  logic                                valid_s4;
  logic signed  [     ERROR_WIDTH-1:0] error_s4;
  logic                                inside_s4;
  logic                                outside_s4;
  logic                                prior_inside_s4;
  logic                                prior_s4;
  logic         [                 1:0] weight_shift_s4;
  logic                                jump_s4;
  logic                                valid_s5;
  logic signed  [   PRODUCT_WIDTH-1:0] phase_product_s5;
  logic signed  [   PRODUCT_WIDTH-1:0] rate_product_s5;
  logic         [                 4:0] phase_shift_s5;
  logic         [                 5:0] rate_shift_s5;
  logic                                prior_s5;
  logic                                valid_s6;
  logic signed  [     TRACK_WIDTH-1:0] phase_step_s6;
  logic signed  [     TRACK_WIDTH-1:0] rate_step_s6;
  logic                                prior_s6;
  logic                                jump_s5;
  logic                                jump_s6;
  logic         [     TRACK_WIDTH-1:0] jump_phase_s3;
  logic         [     TRACK_WIDTH-1:0] jump_phase_s4;
  logic         [     TRACK_WIDTH-1:0] jump_phase_s5;
  logic         [     TRACK_WIDTH-1:0] jump_phase_s6;

  logic signed  [     TRACK_WIDTH-1:0] error_selected;
  logic signed  [     ERROR_WIDTH-1:0] error_rounded;
  logic                                error_saturated;
  loop_gain_t                          kp;
  loop_gain_t                          ki;
  logic signed  [PHASE_STEP_WIDTH-1:0] phase_step_wide;
  logic signed  [ RATE_STEP_WIDTH-1:0] rate_step_wide;
  logic signed  [     TRACK_WIDTH-1:0] phase_step;
  logic signed  [     TRACK_WIDTH-1:0] rate_step;
  logic                                phase_step_saturated;
  logic                                rate_step_saturated;
  logic signed  [       TRACK_WIDTH:0] rate_sum;
  logic signed  [     TRACK_WIDTH-1:0] rate_next;
  timing_rate_t                        rate_limited;
  logic                                rate_saturated;
  logic         [     TRACK_WIDTH-1:0] phase_advance;
  logic signed  [    OUT_IN_WIDTH-1:0] phase_out_wide;
  logic                                phase_out_saturated;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above Q2.16 are the modulo carry
  logic signed  [                19:0] phase_out_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                measure_q;
  logic                                first_taken_q;
  logic         [     TRACK_WIDTH-1:0] first_q;
  logic         [SPAN_COUNT_WIDTH-1:0] span_index_q;
  logic         [                 1:0] span_log2_q;
  logic         [                 3:0] half_log2;
  logic         [SPAN_COUNT_WIDTH-1:0] half_count;
  logic         [SPAN_COUNT_WIDTH-1:0] span_index_last;
  logic                                slope_estimate;
  logic                                term_valid_q;
  logic                                term_second_q;
  logic                                term_last_q;
  logic signed  [     TRACK_WIDTH-1:0] term_difference_q;
  logic signed  [      TERM_WIDTH-1:0] term;
  logic                                term_saturated;
  logic signed  [     TRACK_WIDTH-1:0] slope_sum_q;
  logic                                slope_sum_valid_q;
  logic         [                 4:0] slope_log2;
  logic signed  [  SLOPE_IN_WIDTH-1:0] slope_wide;
  logic signed  [     TRACK_WIDTH-1:0] slope;
  logic                                slope_saturated;
  logic                                slope_valid_q;
  logic signed  [     TRACK_WIDTH-1:0] slope_q;
  logic                                slope_rounding_saturated_q;
  logic                                rate_set;
  logic signed  [     TRACK_WIDTH-1:0] rate_set_value;
  logic                                loop_rate_write;
  logic                                rate_write;
  timing_rate_t                        rate_written;

  logic                                lock_q;
  logic         [LOCK_COUNT_WIDTH-1:0] agree_count_q;
  logic         [LOCK_COUNT_WIDTH-1:0] disagree_count_q;
  logic                                lock_by_prior;
  logic                                lock_by_steps;
  logic                                reject_prior;

  assign rule = prior_rule(rolloff_i, squared_i);

  // ---------------------------------------------------------------------------
  // UNWRAP
  // ---------------------------------------------------------------------------
  // The first estimate after a restart is unwrapped against the tracker phase,
  // later ones against the previous estimate. While the held phase is in use
  // every estimate is unwrapped against it instead, because a chain of noisy
  // short windows can otherwise walk a whole cycle away from it. The step
  // between consecutive estimates is taken apart for the lock detector.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      jump_s2  <= 1'b0;
    end else begin
      valid_s1 <= estimate_valid_i && !restart_i;
      valid_s2 <= valid_s1 && !restart_i;
      jump_s2  <= !phase_valid_q;
    end
  end

  assign unwrap_base = prior_active_q ? prior_q : reference_valid_q ? reference_q : phase_q;

  always_ff @(posedge clk_i) begin
    if (estimate_valid_i) begin
      reference_s1 <= unwrap_base;
      difference_s1 <= estimate_i - unwrap_base[TRACK_FRACTION+1-:ESTIMATE_WIDTH];
      step_difference_s1 <= estimate_i - reference_q[TRACK_FRACTION+1-:ESTIMATE_WIDTH];
      consecutive_s1 <= reference_valid_q;
      class_s1 <= window_class_i;
      full_s1 <= window_full_i;
    end
    if (valid_s1) begin
      unwrapped_s2 <= reference_s1 + TRACK_WIDTH'(32'(difference_s1) <<< ESTIMATE_SHIFT);
      step_inside_s2 <= consecutive_s1 && (step_difference_s1 < STEP_TOLERANCE) &&
          (step_difference_s1 > -STEP_TOLERANCE);
      class_s2 <= class_s1;
      full_s2 <= full_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q       <= '0;
      reference_valid_q <= 1'b0;
    end else if (restart_i) begin
      reference_valid_q <= 1'b0;
    end else if (valid_s2) begin
      reference_q       <= unwrapped_s2;
      reference_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR
  // ---------------------------------------------------------------------------
  // While the window expands after a restart in the acquisition gear, the
  // estimate is weighed against the phase held at the restart and carried on
  // at the held rate, not against the tracker phase.
  assign use_prior = prior_active_q && !gear_i && !full_s2 && !jump_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
      jump_s3  <= 1'b0;
      prior_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      jump_s4  <= 1'b0;
      prior_s4 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !restart_i;
      jump_s3  <= jump_s2;
      prior_s3 <= use_prior;
      valid_s4 <= valid_s3 && !restart_i;
      jump_s4  <= jump_s3;
      prior_s4 <= prior_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      error_s3       <= unwrapped_s2 - phase_q;
      prior_error_s3 <= unwrapped_s2 - prior_q;
      jump_phase_s3  <= unwrapped_s2;
      step_inside_s3 <= step_inside_s2;
      class_s3       <= class_s2;
      full_s3        <= full_s2;
    end
    if (valid_s3) begin
      error_s4 <= error_rounded;
      // the acquisition gear agrees on consecutive estimates, the tracking gear on the phase
      inside_s4 <= gear_i ? (error_s3 < LOCK_TOLERANCE) && (error_s3 > -LOCK_TOLERANCE)
                          : step_inside_s3;
      outside_s4 <= full_s3 ? (error_s3 >= UNLOCK_TOLERANCE) || (error_s3 <= -UNLOCK_TOLERANCE)
                            : (error_s3 >= rule.leave_tolerance) ||
                              (error_s3 <= -rule.leave_tolerance);
      prior_inside_s4 <= prior_s3 && (class_s3 >= rule.agree_class) &&
          (prior_error_s3 < rule.agree_tolerance) && (prior_error_s3 > -rule.agree_tolerance);
      unique case (class_s3)
        2'd0: weight_shift_s4 <= rule.weight_shift_64;
        2'd1: weight_shift_s4 <= rule.weight_shift_128;
        default: weight_shift_s4 <= rule.weight_shift_256;
      endcase
      jump_phase_s4 <= jump_phase_s3;
    end
  end

  assign error_selected = prior_s3 ? prior_error_s3 : error_s3;

  bgl_round_sat #(
      .IN_WIDTH (TRACK_WIDTH),
      .OUT_WIDTH(ERROR_WIDTH),
      .SHIFT    (ERROR_SHIFT)
  ) u_error_round (
      .value_i    (error_selected),
      .value_o    (error_rounded),
      .saturated_o(error_saturated)
  );

  // ---------------------------------------------------------------------------
  // LOOP GAINS
  // ---------------------------------------------------------------------------
  // A gain is mantissa * 2**-shift. The rate gain is further divided by the
  // segment length, so both gears keep their loop shape at every block length.
  // Against the held phase the weight is a power of two and the rate is held.
  assign kp = gear_i ? track_kp_i : acq_kp_i;
  assign ki = gear_i ? track_ki_i : acq_ki_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
      jump_s5  <= 1'b0;
      prior_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      jump_s6  <= 1'b0;
      prior_s6 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4 && !restart_i;
      jump_s5  <= jump_s4 || reject_prior;
      prior_s5 <= prior_s4 && !reject_prior;
      valid_s6 <= valid_s5 && !restart_i;
      jump_s6  <= jump_s5;
      prior_s6 <= prior_s5;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      if (prior_s4) begin
        phase_product_s5 <= error_s4 * $signed({1'b0, PRIOR_MANTISSA});
        rate_product_s5  <= '0;
        phase_shift_s5   <= PRIOR_SHIFT_BASE + 5'(weight_shift_s4);
      end else begin
        phase_product_s5 <= error_s4 * $signed({1'b0, kp.mantissa});
        rate_product_s5  <= error_s4 * $signed({1'b0, ki.mantissa});
        phase_shift_s5   <= kp.shift;
      end
      rate_shift_s5 <= 6'(ki.shift) + 6'(segment_log2_i);
      jump_phase_s5 <= jump_phase_s4;
    end
    if (valid_s5) begin
      phase_step_s6 <= phase_step;
      rate_step_s6  <= rate_step;
      jump_phase_s6 <= jump_phase_s5;
    end
  end

  // left-align by the gain shift, then one rounding at a fixed position
  assign phase_step_wide = PHASE_STEP_WIDTH'(phase_product_s5) <<< (6'(PHASE_SHIFT_MAX) - 6'(phase_shift_s5));
  assign rate_step_wide = RATE_STEP_WIDTH'(rate_product_s5) <<< (6'(RATE_SHIFT_MAX) - rate_shift_s5);

  bgl_round_sat #(
      .IN_WIDTH (PHASE_STEP_WIDTH),
      .OUT_WIDTH(TRACK_WIDTH),
      .SHIFT    (PHASE_SHIFT_MAX - ERROR_SHIFT)
  ) u_phase_step_round (
      .value_i    (phase_step_wide),
      .value_o    (phase_step),
      .saturated_o(phase_step_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (RATE_STEP_WIDTH),
      .OUT_WIDTH(TRACK_WIDTH),
      .SHIFT    (RATE_SHIFT_MAX - ERROR_SHIFT)
  ) u_rate_step_round (
      .value_i    (rate_step_wide),
      .value_o    (rate_step),
      .saturated_o(rate_step_saturated)
  );

  // ---------------------------------------------------------------------------
  // PHASE AND RATE
  // ---------------------------------------------------------------------------
  // The phase advances by the rate once per symbol slot, also while the
  // estimator is held, so a gap is bridged at the held rate. The held phase
  // is taken at each restart and advances the same way.
  assign rate_sum = {rate_q[TRACK_WIDTH-1], rate_q} + {rate_step_s6[TRACK_WIDTH-1], rate_step_s6};

  // The rate saturates at the 20 bits that the offset store keeps, +-1,953 ppm.
  bgl_round_sat #(
      .IN_WIDTH (TRACK_WIDTH + 1),
      .OUT_WIDTH(TIMING_RATE_WIDTH),
      .SHIFT    (0)
  ) u_rate_sat (
      .value_i    (rate_sum),
      .value_o    (rate_limited),
      .saturated_o(rate_saturated)
  );

  assign rate_next = TRACK_WIDTH'(rate_limited);

  assign phase_advance = symbol_i ? rate_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= '0;
      rate_q        <= '0;
      phase_valid_q <= 1'b0;
    end else begin
      if (valid_s6 && jump_s6 && !restart_i) begin
        phase_q       <= jump_phase_s6 + phase_advance;
        phase_valid_q <= 1'b1;
      end else if (valid_s6 && prior_s6 && !restart_i) begin
        phase_q <= prior_q + phase_advance + phase_step_s6;
      end else if (valid_s6 && !restart_i) begin
        phase_q <= phase_q + phase_advance + phase_step_s6;
        rate_q  <= rate_next;
      end else if (symbol_i) begin
        phase_q <= phase_q + phase_advance;
      end

      // a measured or loaded rate replaces any loop step of the same cycle
      if (rate_set) begin
        rate_q <= rate_set_value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q        <= '0;
      prior_active_q <= 1'b0;
    end else begin
      if (restart_i) begin
        prior_q <= phase_q + phase_advance;
      end else if (symbol_i) begin
        prior_q <= prior_q + phase_advance;
      end

      // retired by a full window, the tracking gear or a lock on consecutive estimates
      if (restart_i) begin
        prior_active_q <= phase_valid_q && prior_allow_i;
      end else if ((valid_s2 && (gear_i || full_s2)) || reject_prior) begin
        prior_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COLD RATE
  // ---------------------------------------------------------------------------
  // After a cold restart the rate is measured over the first 2m estimates of
  // a full window, m = N/S for a span of N symbols. The mean of the second m
  // less the mean of the first m is N times the rate, so the slope is the
  // mean of m two-point slopes N apart and costs one shift. Every term is
  // taken against the first estimate, so the sum stays small. A restart, or
  // a symbol dropped after the first estimate, abandons the measurement,
  // because the segments then no longer count the symbols in between.
  assign half_log2 = 4'(SPAN_LOG2_BASE) + 4'(span_log2_q) - 4'(segment_log2_i);
  assign half_count = SPAN_COUNT_WIDTH'(1) << half_log2;
  assign span_index_last = (half_count << 1) - 1'b1;
  assign slope_estimate = valid_s2 && measure_q && full_s2 && !restart_i && !(drop_i && first_taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_q         <= 1'b0;
      first_taken_q     <= 1'b0;
      first_q           <= '0;
      span_index_q      <= '0;
      span_log2_q       <= '0;
      term_valid_q      <= 1'b0;
      term_second_q     <= 1'b0;
      term_last_q       <= 1'b0;
      term_difference_q <= '0;
    end else begin
      term_valid_q <= 1'b0;
      term_last_q  <= 1'b0;
      if (restart_i) begin
        measure_q     <= measure_i;
        first_taken_q <= 1'b0;
      end else if (drop_i && first_taken_q) begin
        measure_q <= 1'b0;
      end else if (slope_estimate && !first_taken_q) begin
        first_taken_q <= 1'b1;
        first_q       <= unwrapped_s2;
        span_index_q  <= SPAN_COUNT_WIDTH'(1);
        span_log2_q   <= span_log2_i;
      end else if (slope_estimate) begin
        term_valid_q      <= 1'b1;
        term_second_q     <= span_index_q >= half_count;
        term_last_q       <= span_index_q == span_index_last;
        term_difference_q <= unwrapped_s2 - first_q;
        span_index_q      <= span_index_q + 1'b1;
        if (span_index_q == span_index_last) begin
          measure_q <= 1'b0;
        end
      end
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (TRACK_WIDTH),
      .OUT_WIDTH(TERM_WIDTH),
      .SHIFT    (TRACK_FRACTION - TERM_FRACTION)
  ) u_term_round (
      .value_i    (term_difference_q),
      .value_o    (term),
      .saturated_o(term_saturated)
  );

  // At most 1,023 terms of 22 bits, so the sum cannot overflow 32 bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_sum_q       <= '0;
      slope_sum_valid_q <= 1'b0;
    end else begin
      slope_sum_valid_q <= term_valid_q && term_last_q && !restart_i;
      if (slope_estimate && !first_taken_q) begin
        slope_sum_q <= '0;
      end else if (term_valid_q) begin
        slope_sum_q <= term_second_q ? slope_sum_q + TRACK_WIDTH'(term) : slope_sum_q - TRACK_WIDTH'(term);
      end
    end
  end

  // The span is taken with the first estimate, so a register write never
  // splits a measurement. Left-align by m N, then one rounding.
  assign slope_log2 = 5'(half_log2) + 5'(SPAN_LOG2_BASE) + 5'(span_log2_q);
  assign slope_wide = SLOPE_IN_WIDTH'(slope_sum_q) <<< (5'(SLOPE_LOG2_MAX) - slope_log2);

  bgl_round_sat #(
      .IN_WIDTH (SLOPE_IN_WIDTH),
      .OUT_WIDTH(TRACK_WIDTH),
      .SHIFT    (SLOPE_SHIFT)
  ) u_slope_round (
      .value_i    (slope_wide),
      .value_o    (slope),
      .saturated_o(slope_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_valid_q              <= 1'b0;
      slope_q                    <= '0;
      slope_rounding_saturated_q <= 1'b0;
    end else begin
      slope_valid_q <= slope_sum_valid_q && !restart_i;
      slope_rounding_saturated_q <= (slope_sum_valid_q && slope_saturated) ||
          (term_valid_q && term_saturated);
      if (slope_sum_valid_q) begin
        slope_q <= slope;
      end
    end
  end

  // the clamp is a limit of the register, not a requantization
  always_comb begin
    rate_set       = 1'b0;
    rate_set_value = TRACK_WIDTH'(rate_i);
    if (restart_i) begin
      rate_set = rate_load_i;
    end else if (slope_valid_q) begin
      rate_set = 1'b1;
      if (slope_q > $signed(rate_clamp_i)) begin
        rate_set_value = $signed(rate_clamp_i);
      end else if (slope_q < -$signed(rate_clamp_i)) begin
        rate_set_value = -$signed(rate_clamp_i);
      end else begin
        rate_set_value = slope_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOCK DETECTOR
  // ---------------------------------------------------------------------------
  // Lock comes from one estimate that agrees with the held phase, or from
  // LOCK_COUNT consecutive agreeing estimates. In the second case, when the
  // held phase disagrees, it is dropped and the tracker jumps to the estimate.
  assign lock_by_prior = !jump_s4 && prior_inside_s4;
  assign lock_by_steps = !jump_s4 && inside_s4 && (agree_count_q == LOCK_COUNT_WIDTH'(LOCK_COUNT - 1));
  assign reject_prior  = valid_s4 && !restart_i && !lock_q && prior_s4 && !lock_by_prior && lock_by_steps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q           <= 1'b0;
      agree_count_q    <= '0;
      disagree_count_q <= '0;
    end else if (restart_i) begin
      lock_q           <= 1'b0;
      agree_count_q    <= '0;
      disagree_count_q <= '0;
    end else if (valid_s4) begin
      if (lock_q) begin
        agree_count_q <= '0;
        if (!outside_s4 && !jump_s4) begin
          disagree_count_q <= '0;
        end else if (disagree_count_q == LOCK_COUNT_WIDTH'(LOCK_COUNT - 1)) begin
          lock_q           <= 1'b0;
          disagree_count_q <= '0;
        end else begin
          disagree_count_q <= disagree_count_q + 1'b1;
        end
      end else begin
        disagree_count_q <= '0;
        if (lock_by_prior || lock_by_steps) begin
          lock_q        <= 1'b1;
          agree_count_q <= '0;
        end else if (!inside_s4 || jump_s4) begin
          agree_count_q <= '0;
        end else begin
          agree_count_q <= agree_count_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // round the phase modulo four samples to Q2.16; the top bit of the rounded
  // value is the carry out of the modulo and is dropped
  assign phase_out_wide = {1'b0, phase_q[TRACK_FRACTION+1:0]};

  bgl_round_sat #(
      .IN_WIDTH (OUT_IN_WIDTH),
      .OUT_WIDTH(20),
      .SHIFT    (OUT_SHIFT)
  ) u_phase_out_round (
      .value_i    (phase_out_wide),
      .value_o    (phase_out_rounded),
      .saturated_o(phase_out_saturated)
  );

  assign loop_rate_write = valid_s6 && !restart_i && !jump_s6 && !prior_s6;
  assign rate_write = rate_set || loop_rate_write;
  assign rate_written = rate_set ? timing_rate_t'(rate_set_value) : rate_limited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_o    <= '0;
      lock_o     <= 1'b0;
      rate_o     <= '0;
      saturate_o <= '0;
    end else begin
      phase_o <= phase_out_rounded[17:0];
      lock_o  <= lock_q;
      if (rate_write) begin
        rate_o <= rate_written;
      end
      saturate_o <= {
        (valid_s6 && rate_saturated) || phase_out_saturated,
        (valid_s3 && error_saturated) || (valid_s5 && (phase_step_saturated || rate_step_saturated))
            || slope_rounding_saturated_q
      };
    end
  end

endmodule
