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
    input  logic              crec_ingest_lock_i,
    input  logic              crec_ingest_decision_valid_i,
    input  phase_t            crec_ingest_decision_phase_i,
    input  phase_t            derot_ingest_phase_i,
    output logic              ingest_derot_valid_o,
    output sample_t           ingest_derot_sample_o,
    output logic              ingest_acq_blocked_o,
    output logic        [3:0] saturate_o
);

  // Every register of the sample path advances on sample_valid_i, so all
  // delays and loop delays below are counted in samples whatever the rate.
  localparam int unsigned RAILS = 2;

  // sample offsets from the input register
  localparam int unsigned OUTPUT_OFFSET = (2 << WINDOW_LOG2) + 12;
  localparam int unsigned COUNT_LIMIT = OUTPUT_OFFSET;
  localparam int unsigned SAMPLE_COUNT_WIDTH = $clog2(COUNT_LIMIT + 1);
  localparam int unsigned OUTPUT_DELAY = 5;  // RAM read to DC removal

  localparam int unsigned DC_WIDTH = 32;  // Q12.20 ADC LSBs
  localparam int unsigned DC_FRACTION = 20;
  localparam int unsigned REMOVED_FRACTION = 3;  // DC-free sample, Q12.3 ADC LSBs
  localparam int unsigned DC_STEP_WIDTH = SAMPLE_WIDTH + DC_FRACTION - REMOVED_FRACTION;
  localparam int unsigned GEAR_FIRST = 2;  // DC loop shift after reset
  localparam int unsigned GEAR_LAST = 15;
  localparam int unsigned GEAR_COUNT_WIDTH = GEAR_LAST - 1;  // 2^14 steps in gear 14
  localparam int unsigned DECISION_GEAR = 10;  // gear ceiling when the decision steps start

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
  // BLOCKAGE DETECTOR
  // ---------------------------------------------------------------------------
  logic signed [   DC_WIDTH-1:0] dc_q               [RAILS];
  logic        [2*ADC_WIDTH-1:0] blockage_delayed;
  logic                          tag_a0;
  logic                          blockage_saturated;

  bgl_ingest_blockage #(
      .WINDOW_LOG2(WINDOW_LOG2),
      .DC_WIDTH   (DC_WIDTH),
      .DC_FRACTION(DC_FRACTION)
  ) u_blockage (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enter_threshold_i(cfg_i.enter_threshold),
      .exit_threshold_i (cfg_i.exit_threshold),
      .ref_shift_i      (cfg_i.ref_shift),
      .sample_valid_i   (sample_valid_i),
      .sample_i         (sample_i),
      .dc_re_i          (dc_q[0]),
      .dc_im_i          (dc_q[1]),
      .reload_i         (acq_ingest_reload_i),
      .delayed_o        (blockage_delayed),
      .tag_o            (tag_a0),
      .saturated_o      (blockage_saturated)
  );

  // ---------------------------------------------------------------------------
  // TAG ALIGNMENT
  // ---------------------------------------------------------------------------
  // The raw sample leaves the detector two windows late and waits here for
  // the last decision that can tag it.
  logic signed [ADC_WIDTH-1:0] aligned_q[OUTPUT_DELAY][RAILS];

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      aligned_q[0][0] <= blockage_delayed[0+:ADC_WIDTH];
      aligned_q[0][1] <= blockage_delayed[ADC_WIDTH+:ADC_WIDTH];
      for (int stage = 1; stage < OUTPUT_DELAY; stage++) begin
        aligned_q[stage] <= aligned_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DC REMOVAL
  // ---------------------------------------------------------------------------
  // The loop runs on the aligned samples, so it holds for exactly the tagged
  // ones. It subtracts the full estimate and steps by 2^-shift of the
  // DC-free sample, a loop delay of two samples. A decided symbol steps it
  // back by its own share of the input mean (DECISION STEP below).
  logic signed [    SAMPLE_WIDTH-1:0] removed_a1                        [RAILS];
  logic                               tag_a1;
  logic        [           RAILS-1:0] removed_saturated;
  logic        [           RAILS-1:0] dc_saturated;
  logic                               dc_enable;
  logic                               dc_step;
  logic                               dc_update;
  logic        [                 3:0] gear_q;
  logic        [GEAR_COUNT_WIDTH-1:0] gear_count_q;
  logic                               gear_done;
  logic                               gear_live;
  logic                               gear_back;
  logic        [                 3:0] gear_next;
  logic        [                 3:0] dc_shift_q;  // applied loop shift
  logic                               decision_apply;
  logic signed [        DC_WIDTH-1:0] decision_step                     [RAILS];

  assign dc_enable = !tag_a1 && (dc_shift_q != '0);
  assign dc_step   = sample_valid_i && dc_enable;
  assign dc_update = dc_step || decision_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_a1 <= 1'b1;
    end else if (sample_valid_i) begin
      tag_a1 <= tag_a0;
    end
  end

  // Gear shift from reset. The loop takes 2^g steps at shift g and then
  // moves to g + 1, so the estimate starts as a running mean and removes a
  // start-up offset before the first search. The applied shift is the
  // smaller of the gear and dc_shift. The first decision step after reset
  // drops the gear back to 10, so that the signal mean learned in the gears
  // before the first carrier lock leaves within a few thousand samples. Later
  // steps never drop it, because a drop at each return from a gap would throw
  // away the accuracy reached, and a chance lock off the carrier would then
  // step the estimate at the fast shift.
  assign gear_live = (gear_q != 4'(GEAR_LAST));
  assign gear_done = (gear_count_q == GEAR_COUNT_WIDTH'((32'd1 << gear_q) - 1));

  always_comb begin
    gear_next = gear_q;
    if (gear_back) begin
      gear_next = 4'(DECISION_GEAR);
    end else if (dc_step && gear_live && gear_done) begin
      gear_next = gear_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q       <= 4'(GEAR_FIRST);
      gear_count_q <= '0;
    end else if (gear_back) begin
      gear_q       <= gear_next;
      gear_count_q <= '0;
    end else if (dc_step && gear_live) begin
      gear_q       <= gear_next;
      gear_count_q <= gear_done ? '0 : gear_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_shift_q <= 4'(GEAR_FIRST);
    end else begin
      dc_shift_q <= (gear_next < cfg_i.dc_shift) ? gear_next : cfg_i.dc_shift;
    end
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_dc
    logic signed [DC_WIDTH:0] difference;
    logic signed [SAMPLE_WIDTH-1:0] removed;
    logic signed [DC_STEP_WIDTH-1:0] step;
    logic signed [DC_WIDTH+2:0] sum;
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
                  >>> dc_shift_q;
    assign sum = (DC_WIDTH + 3)'(dc_q[rail]) + (dc_step ? (DC_WIDTH + 3)'(step) : '0) -
        (decision_apply ? (DC_WIDTH + 3)'(decision_step[rail]) : '0);

    bgl_round_sat #(
        .IN_WIDTH (DC_WIDTH + 3),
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
      end else if (dc_update) begin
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
  // DECISION STEP
  // ---------------------------------------------------------------------------
  // A symbol a adds A a to the mean of its four samples (A the signal
  // amplitude), which the sample steps learn. Each decided symbol therefore
  // steps the estimate back by 4 A e^(j beta) 2^-shift, beta being its
  // direction here. A is the input RMS, agc_target / (8 g) with the gain
  // g = (1 + f) 2^int(L), so the step in Q12.20 is
  // amplitude * cos(beta) * 2^(4 - int(L) - shift) with
  // amplitude = agc_target / (1 + f).
  localparam int unsigned INVERSE_ADDR_WIDTH = 6;
  localparam int unsigned INVERSE_WIDTH = 16;  // 1 / (1 + f), Q0.16
  localparam int unsigned AMPLITUDE_WIDTH = 16;
  localparam int unsigned TRIG_WIDTH = 16;  // Q1.15
  localparam int unsigned ROM_ADDR_WIDTH = 8;
  localparam int unsigned DECISION_STAGES = 7;
  localparam int unsigned FACTOR_WIDTH = INVERSE_WIDTH + 1;  // signed multiplier operands
  localparam int unsigned PRODUCT_WIDTH_DD = 2 * FACTOR_WIDTH;
  localparam int unsigned DECISION_LEFT_BASE = 30;  // left shift 30 - shift - (int(L) + 4)
  localparam int unsigned DECISION_LEFT_MAX = 29;
  localparam int unsigned DECISION_SHIFT = 22;
  localparam int unsigned DECISION_WIDE_WIDTH = PRODUCT_WIDTH_DD + DECISION_LEFT_MAX;

  logic [INVERSE_WIDTH-1:0] inverse;
  logic [INVERSE_WIDTH-1:0] inverse_q;
  logic [3:0] inverse_exponent_q;
  logic signed [AMPLITUDE_WIDTH-1:0] amplitude;
  logic amplitude_saturated;
  logic signed [AMPLITUDE_WIDTH-1:0] amplitude_q;
  logic [3:0] amplitude_exponent_q;
  logic decision_enable;
  logic decision_seen_q;  // a decision step since reset
  logic [DECISION_STAGES-1:1] decision_valid_q;
  logic [ROM_ADDR_WIDTH+1:0] direction_d1;  // quadrant and table step
  logic [ROM_ADDR_WIDTH-1:0] rom_address;
  logic signed [TRIG_WIDTH-1:0] rom_value;
  logic signed [TRIG_WIDTH-1:0] rom_q;
  logic negate_q;
  logic signed [TRIG_WIDTH-1:0] trig_q;
  logic multiply_rail;
  logic signed [FACTOR_WIDTH-1:0] factor_a;
  logic signed [FACTOR_WIDTH-1:0] factor_b;
  logic signed [PRODUCT_WIDTH_DD-1:0] product_q;
  logic product_amplitude_q;  // product_q holds target * inverse
  logic [3:0] product_exponent_q;
  logic [4:0] left_q;
  logic signed [DC_WIDTH-1:0] rounded;
  logic rounded_saturated;
  logic [RAILS-1:0] decision_saturated;

  // Decisions step the loop whenever the carrier is locked, at any carrier
  // frequency, because each is turned by the derotator phase of its own
  // symbol. None is taken during a trial, whose samples take no DC step.
  assign decision_enable = crec_ingest_lock_i && !acq_ingest_trial_i && (dc_shift_q != '0);
  assign decision_apply = decision_valid_q[DECISION_STAGES-1] && decision_enable;
  assign gear_back = decision_apply && !decision_seen_q && (gear_q > 4'(DECISION_GEAR));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= '0;
    end else begin
      decision_valid_q <= {
        decision_valid_q[DECISION_STAGES-2:1], crec_ingest_decision_valid_i && decision_enable
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_seen_q <= 1'b0;
    end else if (decision_apply) begin
      decision_seen_q <= 1'b1;
    end
  end

  // Direction in the ingest domain. The table is read at the midpoints of its
  // steps, so the phase is truncated to the quadrant and step, and its low
  // bits only carry into them.
  /* verilator lint_off UNUSEDSIGNAL */
  phase_t direction;
  /* verilator lint_on UNUSEDSIGNAL */

  assign direction = crec_ingest_decision_phase_i + derot_ingest_phase_i;

  always_ff @(posedge clk_i) begin
    if (crec_ingest_decision_valid_i) begin
      direction_d1 <= direction[PHASE_WIDTH-1-:ROM_ADDR_WIDTH+2];
    end
  end

  // Quarter-wave read, the real rail and then the imaginary one. cos(beta) is
  // +-cos or +-sin of the angle within the quadrant, and sin(beta) the other
  // one, so one table serves both.
  logic [1:0] quadrant;
  logic       read_imaginary;

  assign quadrant = direction_d1[ROM_ADDR_WIDTH+:2];
  assign read_imaginary = decision_valid_q[2];
  assign rom_address = (quadrant[0] ^ read_imaginary) ? ~direction_d1[ROM_ADDR_WIDTH-1:0] :
      direction_d1[ROM_ADDR_WIDTH-1:0];

  bgl_cos_rom u_cos_rom (
      .addr_i(rom_address),
      .cos_o (rom_value)
  );

  always_ff @(posedge clk_i) begin
    if (decision_valid_q[1] || decision_valid_q[2]) begin
      rom_q    <= rom_value;
      negate_q <= read_imaginary ? quadrant[1] : (quadrant[1] ^ quadrant[0]);
    end
  end

  // sign by quadrant
  always_ff @(posedge clk_i) begin
    if (decision_valid_q[2] || decision_valid_q[3]) begin
      trig_q <= negate_q ? -rom_q : rom_q;
    end
  end

  // Shared multiplier. A decision takes it for two cycles, the real rail and
  // then the imaginary one, and in every other cycle it forms the amplitude
  // from the target and the inverse mantissa. Decisions are at least three
  // cycles apart, and the amplitude moves only with the AGC gain.
  bgl_ingest_inverse_rom u_inverse_rom (
      .addr_i   (gain_round_g1[MANTISSA_FRACTION-1-:INVERSE_ADDR_WIDTH]),
      .inverse_o(inverse)
  );

  assign multiply_rail = decision_valid_q[3] || decision_valid_q[4];

  always_comb begin
    if (multiply_rail) begin
      factor_a = FACTOR_WIDTH'(amplitude_q);
      factor_b = FACTOR_WIDTH'(trig_q);
    end else begin
      factor_a = $signed({2'b00, target_q});
      factor_b = $signed({1'b0, inverse_q});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inverse_q           <= '0;
      inverse_exponent_q  <= 4'(EXPONENT_BIAS);
      product_amplitude_q <= 1'b0;
    end else begin
      inverse_q <= inverse;
      inverse_exponent_q  <= 4'(gain_round_g1[GAIN_ROUND_WIDTH-1:MANTISSA_FRACTION] + 5'(EXPONENT_BIAS));
      product_amplitude_q <= !multiply_rail;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= factor_a * factor_b;
    if (!multiply_rail) begin
      product_exponent_q <= inverse_exponent_q;
    end
    if (decision_valid_q[3]) begin
      left_q <= 5'(DECISION_LEFT_BASE - 32'(dc_shift_q) - 32'(amplitude_exponent_q));
    end
  end

  // amplitude, held while a decision uses it
  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH_DD),
      .OUT_WIDTH(AMPLITUDE_WIDTH),
      .SHIFT    (INVERSE_WIDTH)
  ) u_amplitude_round (
      .value_i    (product_q),
      .value_o    (amplitude),
      .saturated_o(amplitude_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amplitude_q          <= '0;
      amplitude_exponent_q <= 4'(EXPONENT_BIAS);
    end else if (product_amplitude_q && !decision_valid_q[3]) begin
      amplitude_q          <= amplitude;
      amplitude_exponent_q <= product_exponent_q;
    end
  end

  // step of each rail, rounded in turn
  bgl_round_sat #(
      .IN_WIDTH (DECISION_WIDE_WIDTH),
      .OUT_WIDTH(DC_WIDTH),
      .SHIFT    (DECISION_SHIFT)
  ) u_decision_round (
      .value_i    (DECISION_WIDE_WIDTH'(product_q) <<< left_q),
      .value_o    (rounded),
      .saturated_o(rounded_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (decision_valid_q[4]) begin
      decision_step[0]      <= rounded;
      decision_saturated[0] <= rounded_saturated;
    end
    if (decision_valid_q[5]) begin
      decision_step[1]      <= rounded;
      decision_saturated[1] <= rounded_saturated;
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
      saturate_o[0] <= (sample_valid_i && output_live && ((|removed_saturated) ||
          (dc_enable && (|dc_saturated)))) || (decision_apply && ((|dc_saturated) ||
          (|decision_saturated) || (amplitude_saturated && product_amplitude_q)));
      if (sample_valid_i) begin
        saturate_o[1] <= blockage_saturated;
        saturate_o[2] <= output_live && (|scaled_saturated);
        saturate_o[3] <= gain_round_saturated || (!tag_g[5] && normal_saturated)
                       || (!tag_g[6] && step_saturated) || (!tag_g[7] && gain_clamped);
      end
    end
  end

endmodule
