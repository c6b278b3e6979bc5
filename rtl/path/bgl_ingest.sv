// Sample ingest: energy blockage detector, DC removal and fast AGC.
module bgl_ingest
  import bgl_pkg::*;
#(
    parameter int unsigned WINDOW_LOG2 = 6
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  ingest_cfg_t       cfg_i,
    input  logic              sample_valid_i,
    input  adc_sample_t       sample_i,
    input  logic              acq_ingest_reload_i,
    input  logic              acq_ingest_trial_i,
    output logic              ingest_derot_valid_o,
    output sample_t           ingest_derot_sample_o,
    output logic              ingest_acq_blocked_o,
    output logic        [3:0] saturate_o
);

  // Every register of the sample path advances on sample_valid_i, so all
  // delays and loop delays below are counted in samples whatever the rate.
  localparam int unsigned RAILS = 2;
  localparam int unsigned WINDOW = 1 << WINDOW_LOG2;

  // sample offsets from the input register
  localparam int unsigned OLD_POWER_OFFSET = WINDOW + 4;
  localparam int unsigned DETECT_OFFSET = 6;
  localparam int unsigned DECISION_OFFSET = 8;
  localparam int unsigned OUTPUT_OFFSET = WINDOW + 12;
  localparam int unsigned COUNT_LIMIT = WINDOW + 12;
  localparam int unsigned SAMPLE_COUNT_WIDTH = $clog2(COUNT_LIMIT + 1);
  localparam int unsigned OUTPUT_DELAY = 6;  // RAM read to DC removal

  localparam int unsigned DC_WIDTH = 32;  // Q12.20 ADC LSBs
  localparam int unsigned DC_FRACTION = 20;
  localparam int unsigned REMOVED_FRACTION = 3;  // DC-free sample, Q12.3 ADC LSBs
  localparam int unsigned DC_STEP_WIDTH = SAMPLE_WIDTH + DC_FRACTION - REMOVED_FRACTION;
  localparam int unsigned WORD_WIDTH = 4 * ADC_WIDTH;  // raw and DC-free sample

  localparam int unsigned SQUARE_WIDTH = 2 * ADC_WIDTH;
  localparam int unsigned POWER_WIDTH = 2 * ADC_WIDTH;
  localparam int unsigned ENERGY_WIDTH = POWER_WIDTH + WINDOW_LOG2;
  localparam int unsigned RATIO_WIDTH = 16;  // Q0.16
  localparam int unsigned HALF_WIDTH = ENERGY_WIDTH / 2;
  localparam int unsigned PARTIAL_WIDTH = RATIO_WIDTH + ENERGY_WIDTH - HALF_WIDTH;
  localparam int unsigned UPPER_WIDTH = PARTIAL_WIDTH + 1;
  localparam int unsigned REFERENCE_STEP_SHIFT = 15;
  localparam int unsigned CLEAR_WIDTH = WINDOW_LOG2 + 1;

  localparam int unsigned GAIN_WIDTH = 32;  // log2 gain, Q5.27
  localparam int unsigned GAIN_FRACTION = 27;
  localparam int unsigned MANTISSA_FRACTION = 15;
  localparam int unsigned GAIN_ROUND_WIDTH = GAIN_WIDTH - (GAIN_FRACTION - MANTISSA_FRACTION);
  localparam int unsigned EXPONENT_BIAS = 4;  // gains from 2^-4 to 2^12
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + MANTISSA_FRACTION + 2;
  localparam int unsigned SCALED_WIDTH = PRODUCT_WIDTH + 15;
  localparam int unsigned OUTPUT_SHIFT = MANTISSA_FRACTION + EXPONENT_BIAS;
  localparam int unsigned TARGET_WIDTH = 15;
  localparam int unsigned ERROR_WIDTH = 2 * SAMPLE_WIDTH + 1;
  localparam int unsigned NORMAL_WIDTH = 17;  // power error over 2^2k, Q3.14
  localparam int unsigned STEP_WIDTH = 24;
  localparam int unsigned STEP_SHIFT = 9;
  localparam int unsigned TARGET_MSB_FLOOR = 8;
  localparam logic signed [GAIN_WIDTH:0] GAIN_MIN = -(33'sd1 <<< (GAIN_FRACTION + 2));
  localparam logic signed [GAIN_WIDTH:0] GAIN_MAX = (33'sd12 <<< GAIN_FRACTION) - (33'sd1 <<< 12);

  // ---------------------------------------------------------------------------
  // SAMPLE COUNT
  // ---------------------------------------------------------------------------
  logic [SAMPLE_COUNT_WIDTH-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (sample_valid_i && (count_q != SAMPLE_COUNT_WIDTH'(COUNT_LIMIT))) begin
      count_q <= count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW ENERGY
  // ---------------------------------------------------------------------------
  // The energy is taken in whole ADC LSBs against the running DC estimate.
  // The RAM holds the last WINDOW raw samples with their rounded DC-free
  // values, so the sample leaving the window subtracts exactly what it added.
  logic signed [    DC_WIDTH-1:0] dc_q             [RAILS];
  logic signed [   ADC_WIDTH-1:0] input_s1         [RAILS];
  logic signed [   ADC_WIDTH-1:0] input_s2         [RAILS];
  logic signed [   ADC_WIDTH-1:0] energy_sample_s2 [RAILS];
  logic        [ WINDOW_LOG2-1:0] pointer_q;
  logic        [  WORD_WIDTH-1:0] delayed_s3;
  logic signed [   ADC_WIDTH-1:0] energy_new_s3    [RAILS];
  logic signed [   ADC_WIDTH-1:0] energy_old       [RAILS];
  logic signed [SQUARE_WIDTH-1:0] square_new_s4    [RAILS];
  logic signed [SQUARE_WIDTH-1:0] square_old_s4    [RAILS];
  logic        [ POWER_WIDTH-1:0] power_new_s5;
  logic        [ POWER_WIDTH-1:0] power_old_s5;
  logic        [ENERGY_WIDTH-1:0] energy_q;
  logic        [       RAILS-1:0] energy_saturated;

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_energy
    logic signed [DC_WIDTH:0] difference;
    logic signed [ADC_WIDTH-1:0] energy_sample;

    assign difference = (DC_WIDTH + 1)'($signed(
        {input_s1[rail], DC_FRACTION'(0)}
    )) - (DC_WIDTH + 1)'(dc_q[rail]);

    bgl_round_sat #(
        .IN_WIDTH (DC_WIDTH + 1),
        .OUT_WIDTH(ADC_WIDTH),
        .SHIFT    (DC_FRACTION)
    ) u_energy_round (
        .value_i    (difference),
        .value_o    (energy_sample),
        .saturated_o(energy_saturated[rail])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        input_s1[rail]         <= '0;
        input_s2[rail]         <= '0;
        energy_sample_s2[rail] <= '0;
        energy_new_s3[rail]    <= '0;
        square_new_s4[rail]    <= '0;
        square_old_s4[rail]    <= '0;
      end else if (sample_valid_i) begin
        input_s1[rail]         <= (rail == 0) ? sample_i.re : sample_i.im;
        input_s2[rail]         <= input_s1[rail];
        energy_sample_s2[rail] <= energy_sample;
        energy_new_s3[rail]    <= energy_sample_s2[rail];
        square_new_s4[rail]    <= energy_new_s3[rail] * energy_new_s3[rail];
        square_old_s4[rail]    <= energy_old[rail] * energy_old[rail];
      end
    end

    assign energy_old[rail] = delayed_s3[rail*ADC_WIDTH+:ADC_WIDTH];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (sample_valid_i) begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  // read during write returns the word written WINDOW samples earlier
  bgl_ram_1r1w #(
      .WIDTH(WORD_WIDTH),
      .DEPTH(WINDOW)
  ) u_window_ram (
      .clk_i       (clk_i),
      .write_i     (sample_valid_i),
      .write_addr_i(pointer_q),
      .write_data_i({input_s2[1], input_s2[0], energy_sample_s2[1], energy_sample_s2[0]}),
      .read_i      (sample_valid_i),
      .read_addr_i (pointer_q),
      .read_data_o (delayed_s3)
  );

  // until the window has filled, the RAM holds no samples to subtract
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_new_s5 <= '0;
      power_old_s5 <= '0;
      energy_q     <= '0;
    end else if (sample_valid_i) begin
      power_new_s5 <= POWER_WIDTH'(square_new_s4[0]) + POWER_WIDTH'(square_new_s4[1]);
      power_old_s5 <= (count_q >= SAMPLE_COUNT_WIDTH'(OLD_POWER_OFFSET))
                    ? POWER_WIDTH'(square_old_s4[0]) + POWER_WIDTH'(square_old_s4[1]) : '0;
      energy_q <= energy_q + ENERGY_WIDTH'(power_new_s5) - ENERGY_WIDTH'(power_old_s5);
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCKAGE DETECTOR
  // ---------------------------------------------------------------------------
  // Thresholds are ratio * reference, formed exactly from two partial
  // products per ratio: upper = ratio * reference / 2^15 and a flag for the
  // rest. A new reference applies from the fourth sample after its window end.
  logic                            blocked_q;
  logic        [  WINDOW_LOG2-1:0] phase_q;
  logic        [ ENERGY_WIDTH-1:0] reference_q;
  logic                            reference_valid_q;
  logic        [ ENERGY_WIDTH-1:0] energy_s7;
  logic        [PARTIAL_WIDTH-1:0] enter_high_s7;
  logic        [PARTIAL_WIDTH-1:0] enter_low_s7;
  logic        [PARTIAL_WIDTH-1:0] exit_high_s7;
  logic        [PARTIAL_WIDTH-1:0] exit_low_s7;
  logic                            compare_s7;
  logic                            window_end_s7;
  logic        [ ENERGY_WIDTH-1:0] energy_s8;
  logic        [  UPPER_WIDTH-1:0] enter_upper_s8;
  logic                            enter_rest_s8;
  logic        [  UPPER_WIDTH-1:0] exit_upper_s8;
  logic                            compare_s8;
  logic                            window_end_s8;
  logic signed [   ENERGY_WIDTH:0] difference_s8;
  logic        [ ENERGY_WIDTH-1:0] energy_s9;
  logic signed [   ENERGY_WIDTH:0] reference_step_s9;
  logic                            reference_update_s9;
  logic                            reference_load_s9;
  logic        [  CLEAR_WIDTH-1:0] clear_q;
  logic        [  UPPER_WIDTH-1:0] energy_doubled;
  logic                            below_enter;
  logic                            above_exit;
  logic                            blocked_next;
  logic                            decision;
  logic signed [   ENERGY_WIDTH:0] reference_step;
  logic                            reference_step_saturated;
  logic signed [ ENERGY_WIDTH+1:0] reference_sum;
  // the sign bit of the next reference is always clear, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   ENERGY_WIDTH:0] reference_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            reference_saturated;
  logic                            detect_live;
  logic                            decision_live;

  assign detect_live   = (count_q >= SAMPLE_COUNT_WIDTH'(DETECT_OFFSET));
  assign decision_live = (count_q >= SAMPLE_COUNT_WIDTH'(DECISION_OFFSET));

  // window phase of the sample entering the detector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (sample_valid_i && detect_live) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // partial products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_s7     <= '0;
      enter_high_s7 <= '0;
      enter_low_s7  <= '0;
      exit_high_s7  <= '0;
      exit_low_s7   <= '0;
      window_end_s7 <= 1'b0;
    end else if (sample_valid_i) begin
      energy_s7     <= energy_q;
      enter_high_s7 <= cfg_i.enter_threshold * reference_q[ENERGY_WIDTH-1:HALF_WIDTH];
      enter_low_s7  <= cfg_i.enter_threshold * reference_q[HALF_WIDTH-1:0];
      exit_high_s7  <= cfg_i.exit_threshold * reference_q[ENERGY_WIDTH-1:HALF_WIDTH];
      exit_low_s7   <= cfg_i.exit_threshold * reference_q[HALF_WIDTH-1:0];
      window_end_s7 <= detect_live && (phase_q == WINDOW_LOG2'(WINDOW - 1));
    end
  end

  // thresholds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_s8      <= '0;
      enter_upper_s8 <= '0;
      enter_rest_s8  <= 1'b0;
      exit_upper_s8  <= '0;
      window_end_s8  <= 1'b0;
      difference_s8  <= '0;
    end else if (sample_valid_i) begin
      energy_s8 <= energy_s7;
      enter_upper_s8 <= UPPER_WIDTH'(enter_high_s7)
                      + UPPER_WIDTH'(enter_low_s7[PARTIAL_WIDTH-1:HALF_WIDTH]);
      enter_rest_s8 <= (enter_low_s7[HALF_WIDTH-1:0] != '0);
      exit_upper_s8 <= UPPER_WIDTH'(exit_high_s7)
                     + UPPER_WIDTH'(exit_low_s7[PARTIAL_WIDTH-1:HALF_WIDTH]);
      window_end_s8 <= window_end_s7;
      difference_s8 <= $signed({1'b0, energy_s7}) - $signed({1'b0, reference_q});
    end
  end

  // The low half of the exit product only matters for equality, which does
  // not leave the blocked state.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_WIDTH-1:0] unused_exit_low;
  assign unused_exit_low = exit_low_s7[HALF_WIDTH-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // energy * 2^16 against ratio * reference, both scaled by 2^-15
  assign energy_doubled = UPPER_WIDTH'({energy_s8, 1'b0});
  assign below_enter = (energy_doubled < enter_upper_s8)
                    || ((energy_doubled == enter_upper_s8) && enter_rest_s8);
  assign above_exit = (energy_doubled > exit_upper_s8);
  assign blocked_next = !compare_s8 ? blocked_q : blocked_q ? !above_exit : below_enter;
  assign decision = !acq_ingest_reload_i && blocked_next;

  // reference step 2^-ref_shift per window
  bgl_round_sat #(
      .IN_WIDTH (ENERGY_WIDTH + 1 + REFERENCE_STEP_SHIFT),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (REFERENCE_STEP_SHIFT)
  ) u_reference_step_round (
      .value_i((ENERGY_WIDTH + 1 + REFERENCE_STEP_SHIFT)'(difference_s8) <<<
               (REFERENCE_STEP_SHIFT - 32'(cfg_i.ref_shift))),
      .value_o(reference_step),
      .saturated_o(reference_step_saturated)
  );

  assign reference_sum = (ENERGY_WIDTH + 2)'($signed(
      {1'b0, reference_q}
  )) + (ENERGY_WIDTH + 2)'(reference_step_s9);

  // the sum lies between the old reference and the energy, so it never saturates
  bgl_round_sat #(
      .IN_WIDTH (ENERGY_WIDTH + 2),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (0)
  ) u_reference_sat (
      .value_i    (reference_sum),
      .value_o    (reference_next),
      .saturated_o(reference_saturated)
  );

  // decision and reference update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q           <= 1'b0;
      clear_q             <= '0;
      compare_s7          <= 1'b0;
      compare_s8          <= 1'b0;
      energy_s9           <= '0;
      reference_step_s9   <= '0;
      reference_update_s9 <= 1'b0;
      reference_load_s9   <= 1'b0;
      reference_q         <= '0;
      reference_valid_q   <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        compare_s7          <= reference_valid_q;
        compare_s8          <= compare_s7;
        energy_s9           <= energy_s8;
        reference_step_s9   <= reference_step;
        reference_update_s9 <= window_end_s8 && compare_s8 && !decision;
        reference_load_s9   <= window_end_s8 && !reference_valid_q;
        if (decision_live) begin
          blocked_q <= decision;
          clear_q   <= decision ? '0 : (clear_q == CLEAR_WIDTH'(WINDOW)) ? clear_q : clear_q + 1'b1;
        end
        if (reference_load_s9) begin
          reference_q       <= energy_s9;
          reference_valid_q <= 1'b1;
        end else if (reference_update_s9) begin
          reference_q <= ENERGY_WIDTH'(reference_next);
        end
      end

      // comparisons in flight used the old reference and are dropped
      if (acq_ingest_reload_i) begin
        blocked_q           <= 1'b0;
        compare_s7          <= 1'b0;
        compare_s8          <= 1'b0;
        reference_update_s9 <= 1'b0;
        reference_load_s9   <= 1'b0;
        reference_q         <= energy_q;
        reference_valid_q   <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TAG ALIGNMENT
  // ---------------------------------------------------------------------------
  // A sample is blocked when any window holding it was judged blocked. Its
  // last such window ends WINDOW - 1 samples later, so the sample path waits
  // for that decision.
  logic signed [ADC_WIDTH-1:0] aligned_q[OUTPUT_DELAY][RAILS];
  logic                        tag_a0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_a0 <= 1'b1;
    end else if (sample_valid_i) begin
      tag_a0 <= (clear_q != CLEAR_WIDTH'(WINDOW));
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      aligned_q[0][0] <= delayed_s3[2*ADC_WIDTH+:ADC_WIDTH];
      aligned_q[0][1] <= delayed_s3[3*ADC_WIDTH+:ADC_WIDTH];
      for (int stage = 1; stage < OUTPUT_DELAY; stage++) begin
        aligned_q[stage] <= aligned_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DC REMOVAL
  // ---------------------------------------------------------------------------
  // The loop runs on the aligned samples, so it holds for exactly the tagged
  // ones. It subtracts the full estimate and steps by 2^-dc_shift of the
  // DC-free sample, a loop delay of two samples.
  logic signed [SAMPLE_WIDTH-1:0] removed_a1        [RAILS];
  logic                           tag_a1;
  logic        [       RAILS-1:0] removed_saturated;
  logic        [       RAILS-1:0] dc_saturated;
  logic                           dc_enable;

  assign dc_enable = !tag_a1 && (cfg_i.dc_shift != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_a1 <= 1'b1;
    end else if (sample_valid_i) begin
      tag_a1 <= tag_a0;
    end
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_dc
    logic signed [DC_WIDTH:0] difference;
    logic signed [SAMPLE_WIDTH-1:0] removed;
    logic signed [DC_STEP_WIDTH-1:0] step;
    logic signed [DC_WIDTH+1:0] sum;
    logic signed [DC_WIDTH-1:0] dc_next;

    assign difference = (DC_WIDTH + 1)'($signed(
        {aligned_q[OUTPUT_DELAY-1][rail], DC_FRACTION'(0)}
    )) - (DC_WIDTH + 1)'(dc_q[rail]);

    bgl_round_sat #(
        .IN_WIDTH (DC_WIDTH + 1),
        .OUT_WIDTH(SAMPLE_WIDTH),
        .SHIFT    (DC_FRACTION - REMOVED_FRACTION)
    ) u_removed_round (
        .value_i    (difference),
        .value_o    (removed),
        .saturated_o(removed_saturated[rail])
    );

    always_ff @(posedge clk_i) begin
      if (sample_valid_i) begin
        removed_a1[rail] <= removed;
      end
    end

    // the sample has three fraction bits, so no step bit is lost for any shift
    assign step = (DC_STEP_WIDTH'(removed_a1[rail]) <<< (DC_FRACTION - REMOVED_FRACTION))
                  >>> cfg_i.dc_shift;
    assign sum = (DC_WIDTH + 2)'(dc_q[rail]) + (DC_WIDTH + 2)'(step);

    bgl_round_sat #(
        .IN_WIDTH (DC_WIDTH + 2),
        .OUT_WIDTH(DC_WIDTH),
        .SHIFT    (0)
    ) u_dc_sat (
        .value_i    (sum),
        .value_o    (dc_next),
        .saturated_o(dc_saturated[rail])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dc_q[rail] <= '0;
      end else if (sample_valid_i && dc_enable) begin
        dc_q[rail] <= dc_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  // The gain is 2^L with L in Q5.27, applied as a shift and a mantissa 1 + f
  // (f the fraction of L). The loop compares the output power with target^2
  // and steps L by (target^2 - power) / 2^2k * 2^-(agc_shift + 7), where
  // 2^k <= target < 2^(k+1). Its delay is eight samples from L to L.
  logic        [    TARGET_WIDTH-1:0] target_q;
  logic        [  2*TARGET_WIDTH-1:0] target_square_q;
  logic        [                 3:0] error_shift_q;
  logic signed [      GAIN_WIDTH-1:0] gain_q;
  logic signed [    SAMPLE_WIDTH-1:0] sample_g1            [RAILS];
  logic signed [GAIN_ROUND_WIDTH-1:0] gain_round_g1;
  logic signed [   PRODUCT_WIDTH-1:0] product_g2           [RAILS];
  logic        [                 3:0] exponent_g2;
  logic signed [  2*SAMPLE_WIDTH-1:0] square_g4            [RAILS];
  logic signed [     ERROR_WIDTH-1:0] error_g5;
  logic signed [    NORMAL_WIDTH-1:0] normal_g6;
  logic signed [      STEP_WIDTH-1:0] step_g7;
  logic        [                 7:1] tag_g;
  logic signed [GAIN_ROUND_WIDTH-1:0] gain_round;
  logic                               gain_round_saturated;
  cplx_t                              scaled;
  logic        [           RAILS-1:0] scaled_saturated;
  logic signed [    NORMAL_WIDTH-1:0] normal;
  logic                               normal_saturated;
  logic signed [      STEP_WIDTH-1:0] step;
  logic                               step_saturated;
  logic signed [        GAIN_WIDTH:0] gain_sum;
  logic                               gain_clamped;
  logic                               output_live;
  logic        [                 3:0] target_msb;

  // target and its normalisation, from configuration
  always_comb begin
    target_msb = 4'(TARGET_MSB_FLOOR);
    for (int bit_index = TARGET_MSB_FLOOR + 1; bit_index < TARGET_WIDTH; bit_index++) begin
      if (target_q[bit_index]) begin
        target_msb = 4'(bit_index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q        <= '0;
      target_square_q <= '0;
      error_shift_q   <= '0;
    end else begin
      target_q        <= cfg_i.agc_target[TARGET_WIDTH] ? '1 : cfg_i.agc_target[TARGET_WIDTH-1:0];
      target_square_q <= target_q * target_q;
      error_shift_q   <= 4'(30 - 2 * int'(target_msb));
    end
  end

  // gain mantissa and exponent
  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(GAIN_ROUND_WIDTH),
      .SHIFT    (GAIN_FRACTION - MANTISSA_FRACTION)
  ) u_gain_round (
      .value_i    (gain_q),
      .value_o    (gain_round),
      .saturated_o(gain_round_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_g         <= '1;
      gain_round_g1 <= '0;
      exponent_g2   <= '0;
    end else if (sample_valid_i) begin
      tag_g         <= {tag_g[6:1], tag_a1};
      gain_round_g1 <= gain_round;
      exponent_g2   <= 4'(gain_round_g1[GAIN_ROUND_WIDTH-1:MANTISSA_FRACTION] + 5'(EXPONENT_BIAS));
    end
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_agc
    logic signed [SCALED_WIDTH-1:0] shifted;
    logic signed [SAMPLE_WIDTH-1:0] scaled_rail;

    always_ff @(posedge clk_i) begin
      if (sample_valid_i) begin
        sample_g1[rail] <= removed_a1[rail];
        product_g2[rail] <= sample_g1[rail] * $signed(
            {2'b01, gain_round_g1[MANTISSA_FRACTION-1:0]}
        );
      end
    end

    assign shifted = SCALED_WIDTH'(product_g2[rail]) <<< exponent_g2;

    bgl_round_sat #(
        .IN_WIDTH (SCALED_WIDTH),
        .OUT_WIDTH(SAMPLE_WIDTH),
        .SHIFT    (OUTPUT_SHIFT)
    ) u_scaled_round (
        .value_i    (shifted),
        .value_o    (scaled_rail),
        .saturated_o(scaled_saturated[rail])
    );

    if (rail == 0) begin : g_re
      assign scaled.re = scaled_rail;
    end else begin : g_im
      assign scaled.im = scaled_rail;
    end
  end

  // output power error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_g4[0] <= '0;
      square_g4[1] <= '0;
      error_g5     <= '0;
      normal_g6    <= '0;
      step_g7      <= '0;
    end else if (sample_valid_i) begin
      square_g4[0] <= ingest_derot_sample_o.iq.re * ingest_derot_sample_o.iq.re;
      square_g4[1] <= ingest_derot_sample_o.iq.im * ingest_derot_sample_o.iq.im;
      error_g5 <= $signed(
          {3'b000, target_square_q}
      ) - (ERROR_WIDTH'(square_g4[0]) + ERROR_WIDTH'(square_g4[1]));
      normal_g6 <= normal;
      step_g7 <= step;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (ERROR_WIDTH + 14),
      .OUT_WIDTH(NORMAL_WIDTH),
      .SHIFT    (16)
  ) u_normal_round (
      .value_i    ((ERROR_WIDTH + 14)'(error_g5) <<< error_shift_q),
      .value_o    (normal),
      .saturated_o(normal_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (NORMAL_WIDTH + 15),
      .OUT_WIDTH(STEP_WIDTH),
      .SHIFT    (STEP_SHIFT)
  ) u_step_round (
      .value_i    ((NORMAL_WIDTH + 15)'(normal_g6) <<< (4'd15 - cfg_i.agc_shift)),
      .value_o    (step),
      .saturated_o(step_saturated)
  );

  // gain update, held while the sample is blocked
  assign gain_sum     = (GAIN_WIDTH + 1)'(gain_q) + (GAIN_WIDTH + 1)'(step_g7);
  assign gain_clamped = (gain_sum < GAIN_MIN) || (gain_sum > GAIN_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else if (sample_valid_i && !tag_g[7]) begin
      if (gain_sum < GAIN_MIN) begin
        gain_q <= GAIN_WIDTH'(GAIN_MIN);
      end else if (gain_sum > GAIN_MAX) begin
        gain_q <= GAIN_WIDTH'(GAIN_MAX);
      end else begin
        gain_q <= GAIN_WIDTH'(gain_sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // During an acquisition trial the samples go on untagged, so that timing,
  // carrier recovery and frame sync can lock on a return below the exit
  // threshold. The detector, its reference and the loop holds still follow
  // the tag, and the controller still sees it, until a reload.
  assign output_live = (count_q >= SAMPLE_COUNT_WIDTH'(OUTPUT_OFFSET));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_derot_valid_o          <= 1'b0;
      ingest_derot_sample_o.iq      <= '0;
      ingest_derot_sample_o.blocked <= 1'b1;
      ingest_acq_blocked_o          <= 1'b1;
    end else begin
      ingest_derot_valid_o <= sample_valid_i && output_live;
      if (sample_valid_i) begin
        ingest_derot_sample_o.iq      <= scaled;
        ingest_derot_sample_o.blocked <= tag_g[2] && !acq_ingest_trial_i;
        ingest_acq_blocked_o          <= tag_g[2];
      end
    end
  end

  // saturation flags, one pulse per sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= '0;
      if (sample_valid_i) begin
        saturate_o[0] <= output_live && ((|removed_saturated) || (dc_enable && (|dc_saturated)));
        saturate_o[1] <= (|energy_saturated) || reference_step_saturated
                       || (reference_update_s9 && reference_saturated);
        saturate_o[2] <= output_live && (|scaled_saturated);
        saturate_o[3] <= gain_round_saturated || (!tag_g[5] && normal_saturated)
                       || (!tag_g[6] && step_saturated) || (!tag_g[7] && gain_clamped);
      end
    end
  end

endmodule
