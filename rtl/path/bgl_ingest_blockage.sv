// Blockage detector: window energy against a slowly tracking reference, with hysteresis.
module bgl_ingest_blockage
  import bgl_pkg::*;
#(
    parameter int unsigned WINDOW_LOG2 = 6,
    parameter int unsigned DC_WIDTH    = 32,
    parameter int unsigned DC_FRACTION = 20
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [           15:0] enter_threshold_i,
    input  logic        [           15:0] exit_threshold_i,
    input  logic        [            3:0] ref_shift_i,
    input  logic                          sample_valid_i,
    input  adc_sample_t                   sample_i,
    input  logic signed [   DC_WIDTH-1:0] dc_re_i,            // running DC estimate
    input  logic signed [   DC_WIDTH-1:0] dc_im_i,
    input  logic                          reload_i,
    output logic        [2*ADC_WIDTH-1:0] delayed_o,          // raw sample two windows back
    output logic                          tag_o,              // blocked tag for the sample path
    output logic                          saturated_o
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned WINDOW = 1 << WINDOW_LOG2;

  // sample offsets from the input register
  localparam int unsigned OLD_POWER_OFFSET = WINDOW + 4;
  localparam int unsigned DETECT_OFFSET = 6;
  localparam int unsigned DECISION_OFFSET = 8;
  localparam int unsigned COUNT_LIMIT = OLD_POWER_OFFSET;
  localparam int unsigned SAMPLE_COUNT_WIDTH = $clog2(COUNT_LIMIT + 1);

  localparam int unsigned WORD_WIDTH = 4 * ADC_WIDTH;  // raw and DC-free sample
  localparam int unsigned SQUARE_WIDTH = 2 * ADC_WIDTH;
  localparam int unsigned POWER_WIDTH = 2 * ADC_WIDTH;
  localparam int unsigned ENERGY_WIDTH = POWER_WIDTH + WINDOW_LOG2;
  localparam int unsigned RATIO_WIDTH = 16;  // Q0.16
  localparam int unsigned HALF_WIDTH = ENERGY_WIDTH / 2;
  localparam int unsigned PARTIAL_WIDTH = RATIO_WIDTH + ENERGY_WIDTH - HALF_WIDTH;
  localparam int unsigned UPPER_WIDTH = PARTIAL_WIDTH + 1;
  localparam int unsigned REFERENCE_STEP_SHIFT = 15;
  localparam int unsigned TAG_SPAN = 2 * WINDOW;  // samples a blocked decision tags
  localparam int unsigned CLEAR_WIDTH = WINDOW_LOG2 + 2;
  localparam int unsigned FIRST_WINDOWS = 8;  // window end that sets the first reference
  localparam int unsigned FIRST_COUNT_WIDTH = $clog2(FIRST_WINDOWS);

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

  logic signed [DC_WIDTH-1:0] dc_q[RAILS];

  assign dc_q[0] = dc_re_i;
  assign dc_q[1] = dc_im_i;

  // ---------------------------------------------------------------------------
  // WINDOW ENERGY
  // ---------------------------------------------------------------------------
  // The energy is taken in whole ADC LSBs against the running DC estimate.
  // The RAM holds the last WINDOW raw samples with their rounded DC-free
  // values, so the sample leaving the window subtracts exactly what it added.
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

  // confirmation delay
  logic [2*ADC_WIDTH-1:0] confirm_delayed_s4;

  bgl_ram_1r1w #(
      .WIDTH(2 * ADC_WIDTH),
      .DEPTH(WINDOW)
  ) u_confirm_ram (
      .clk_i       (clk_i),
      .write_i     (sample_valid_i),
      .write_addr_i(pointer_q),
      .write_data_i(delayed_s3[2*ADC_WIDTH+:2*ADC_WIDTH]),
      .read_i      (sample_valid_i),
      .read_addr_i (pointer_q),
      .read_data_o (confirm_delayed_s4)
  );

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
  logic        [       WINDOW-1:0] below_history_q;  // entry comparisons of the last window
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
      enter_high_s7 <= enter_threshold_i * reference_q[ENERGY_WIDTH-1:HALF_WIDTH];
      enter_low_s7  <= enter_threshold_i * reference_q[HALF_WIDTH-1:0];
      exit_high_s7  <= exit_threshold_i * reference_q[ENERGY_WIDTH-1:HALF_WIDTH];
      exit_low_s7   <= exit_threshold_i * reference_q[HALF_WIDTH-1:0];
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
  // An entry needs the window that ended WINDOW samples earlier below the entry
  // threshold as well. The tag still starts with that earlier window, because
  // the sample path waits TAG_SPAN samples for the decision.
  assign blocked_next = !compare_s8 ? blocked_q :
      blocked_q ? !above_exit : below_enter && below_history_q[WINDOW-1];
  assign decision = !reload_i && blocked_next;

  // reference step 2^-ref_shift per window
  bgl_round_sat #(
      .IN_WIDTH (ENERGY_WIDTH + 1 + REFERENCE_STEP_SHIFT),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (REFERENCE_STEP_SHIFT)
  ) u_reference_step_round (
      .value_i((ENERGY_WIDTH + 1 + REFERENCE_STEP_SHIFT)'(difference_s8) <<<
               (REFERENCE_STEP_SHIFT - 32'(ref_shift_i))),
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

  logic [FIRST_COUNT_WIDTH-1:0] first_count_q;
  logic                         first_window;

  // The first reference waits for the DC loop's start-up gears, so that a
  // start-up offset that the loop removes is not learned into it.
  assign first_window = (first_count_q == FIRST_COUNT_WIDTH'(FIRST_WINDOWS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_count_q <= '0;
    end else if (sample_valid_i && window_end_s8 && !reference_valid_q && !first_window) begin
      first_count_q <= first_count_q + 1'b1;
    end
  end

  // decision and reference update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q           <= 1'b0;
      clear_q             <= '0;
      below_history_q     <= '0;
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
        reference_load_s9   <= window_end_s8 && !reference_valid_q && first_window;
        below_history_q     <= {below_history_q[WINDOW-2:0], compare_s8 && below_enter};
        if (decision_live) begin
          blocked_q <= decision;
          clear_q <= decision ? '0 : (clear_q == CLEAR_WIDTH'(TAG_SPAN)) ? clear_q : clear_q + 1'b1;
        end
        if (reference_load_s9) begin
          reference_q       <= energy_s9;
          reference_valid_q <= 1'b1;
        end else if (reference_update_s9) begin
          reference_q <= ENERGY_WIDTH'(reference_next);
        end
      end

      // comparisons in flight used the old reference and are dropped
      if (reload_i) begin
        blocked_q           <= 1'b0;
        below_history_q     <= '0;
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
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // A blocked decision tags its own window and the one before it, which
  // confirmed the entry. The last decision that can tag a sample comes
  // TAG_SPAN - 1 samples after it, so the sample path waits for that decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_o <= 1'b1;
    end else if (sample_valid_i) begin
      tag_o <= (clear_q != CLEAR_WIDTH'(TAG_SPAN));
    end
  end

  assign delayed_o = confirm_delayed_s4;
  assign saturated_o = (|energy_saturated) || reference_step_saturated
                     || (reference_update_s9 && reference_saturated);

endmodule
