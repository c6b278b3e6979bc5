// Sample ingest: energy blockage detector, DC removal and fast AGC.
module bgl_ingest
  import bgl_pkg::*;
#(
    parameter int unsigned WINDOW_LOG2 = 6
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ingest_cfg_t                 cfg_i,
    input  logic                        sample_valid_i,
    input  adc_sample_t                 sample_i,
    input  logic                        acq_ingest_reload_i,
    input  logic                        acq_ingest_trial_i,
    input  logic                        fs_ingest_dc_hold_i,
    input  logic signed [FCW_WIDTH-1:0] acq_ingest_fcw_i,
    input  logic signed [FCW_WIDTH-1:0] crec_ingest_integrator_i,
    output logic                        ingest_derot_valid_o,
    output sample_t                     ingest_derot_sample_o,
    output logic                        ingest_acq_blocked_o,
    output logic        [          3:0] saturate_o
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
  localparam int unsigned CARRIER_WIDTH = FCW_WIDTH + 1;
  localparam int unsigned NEAR_DC_LOG2 = 32;  // hold band 2^(32 - shift) FCW units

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
  // DC-free sample, a loop delay of two samples.
  logic signed [    SAMPLE_WIDTH-1:0] removed_a1                        [RAILS];
  logic                               tag_a1;
  logic        [           RAILS-1:0] removed_saturated;
  logic        [           RAILS-1:0] dc_saturated;
  logic                               dc_enable;
  logic                               dc_step;
  logic        [                 3:0] gear_q;
  logic        [GEAR_COUNT_WIDTH-1:0] gear_count_q;
  logic                               gear_done;
  logic                               gear_live;
  logic        [                 3:0] gear_next;
  logic        [                 3:0] dc_shift_q;  // applied loop shift
  logic signed [   CARRIER_WIDTH-1:0] carrier_q;
  logic        [   CARRIER_WIDTH-1:0] near_mask;
  logic        [   CARRIER_WIDTH-1:0] carrier_high;
  logic                               near_dc_q;
  logic                               dc_hold;

  // Carrier near DC. The hold over a unique word and header is taken only
  // with the carrier within 2^(32 - dc_shift) FCW units of DC, 2 pi times
  // the corner of the loop at the register's shift. Further out the loop
  // rejects the line of the repeated symbols, and learning them keeps the
  // estimate noise of the payload data diluted. The band does not follow the
  // gears, because a wider band in the lower gears would hold a carrier that
  // the loop at the register's shift rejects.
  assign near_mask    = {CARRIER_WIDTH{1'b1}} << (NEAR_DC_LOG2 - 32'(cfg_i.dc_shift));
  assign carrier_high = carrier_q & near_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
      near_dc_q <= 1'b1;
    end else begin
      carrier_q <= CARRIER_WIDTH'(acq_ingest_fcw_i) + CARRIER_WIDTH'(crec_ingest_integrator_i);
      near_dc_q <= (carrier_high == '0) || (carrier_high == near_mask);
    end
  end

  assign dc_hold   = fs_ingest_dc_hold_i && near_dc_q;
  assign dc_enable = !tag_a1 && !dc_hold && (dc_shift_q != '0);
  assign dc_step   = sample_valid_i && dc_enable;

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
  // smaller of the gear and dc_shift.
  assign gear_live = (gear_q != 4'(GEAR_LAST));
  assign gear_done = (gear_count_q == GEAR_COUNT_WIDTH'((32'd1 << gear_q) - 1));
  assign gear_next = (dc_step && gear_live && gear_done) ? gear_q + 1'b1 : gear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q       <= 4'(GEAR_FIRST);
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
                  >>> dc_shift_q;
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
        saturate_o[1] <= blockage_saturated;
        saturate_o[2] <= output_live && (|scaled_saturated);
        saturate_o[3] <= gain_round_saturated || (!tag_g[5] && normal_saturated)
                       || (!tag_g[6] && step_saturated) || (!tag_g[7] && gain_clamped);
      end
    end
  end

endmodule
