// Derotator: NCO with an interpolated quarter-wave sine table and a complex mixer.
module bgl_derotator
  import bgl_pkg::*;
#(
    // a symbol's decision reaches ingest this many sample valids and then cycles after its
    // centre sample entered
    parameter int unsigned DECISION_DELAY_SAMPLES = 35,
    parameter int unsigned DECISION_DELAY_CYCLES  = 39
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic signed [FCW_WIDTH-1:0] fcw_i,
    input  logic                        sample_valid_i,
    input  sample_t                     sample_i,
    output logic                        derot_mf_valid_o,
    output sample_t                     derot_mf_sample_o,
    output phase_t                      derot_ingest_phase_o,
    output logic        [          3:0] saturate_o
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned TABLE_PHASE_WIDTH = 20;  // quadrant, address and fraction
  localparam int unsigned QUARTER_WIDTH = TABLE_PHASE_WIDTH - 2;
  localparam int unsigned FRACTION_WIDTH = 10;
  localparam int unsigned ADDR_WIDTH = QUARTER_WIDTH - FRACTION_WIDTH + 1;
  localparam int unsigned VALUE_WIDTH = 15;
  localparam int unsigned DELTA_WIDTH = 8;
  localparam int unsigned PRODUCT_WIDTH = DELTA_WIDTH + FRACTION_WIDTH;
  localparam int unsigned INTERP_WIDTH = VALUE_WIDTH + FRACTION_WIDTH + 1;
  localparam int unsigned TRIG_WIDTH = 16;
  localparam int unsigned MIX_WIDTH = SAMPLE_WIDTH + TRIG_WIDTH;
  localparam int unsigned MIX_SHIFT = TRIG_WIDTH - 1;
  localparam int unsigned SINE = 0;
  localparam int unsigned COSINE = 1;
  localparam int unsigned LEAD_WIDTH = 20;  // top bits of the phase and FCW in the lead
  localparam int unsigned LEAD_STAGES = 3;
  localparam int unsigned WINDOW_CYCLES = DECISION_DELAY_CYCLES - LEAD_STAGES - 1;
  localparam int unsigned WINDOW_COUNT_WIDTH = $clog2(WINDOW_CYCLES + 1);
  localparam int unsigned LAG_WIDTH = $clog2(DECISION_DELAY_SAMPLES + WINDOW_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // VALID PIPELINE
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], sample_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // PHASE ACCUMULATOR
  // ---------------------------------------------------------------------------
  logic    [        FCW_WIDTH-1:0] phase_q;
  logic    [TABLE_PHASE_WIDTH-1:0] phase_s1;
  sample_t                         sample_q [STAGES-1];

  // A new FCW moves the phase of the sample after the one it arrives with.
  // Only the top 20 phase bits reach the table. This is the NCO phase
  // truncation, a modular quantity with nothing to saturate, and its spurs
  // are part of the measured spur level.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (sample_valid_i) begin
      phase_q <= phase_q + fcw_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      phase_s1    <= phase_q[FCW_WIDTH-1-:TABLE_PHASE_WIDTH];
      sample_q[0] <= sample_i;
    end
  end

  for (genvar stage = 1; stage < STAGES - 1; stage++) begin : g_sample_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[stage-1]) begin
        sample_q[stage] <= sample_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SINE AND COSINE
  // ---------------------------------------------------------------------------
  logic        [           1:0][    ADDR_WIDTH-1:0] table_addr_s2;
  logic        [           1:0][FRACTION_WIDTH-1:0] fraction_s2;
  logic        [           1:0]                     negative_s2;
  logic        [           1:0][   VALUE_WIDTH-1:0] value_s3;
  logic        [           1:0][   DELTA_WIDTH-1:0] delta_s3;
  logic        [           1:0][FRACTION_WIDTH-1:0] fraction_s3;
  logic        [           1:0]                     negative_s3;
  logic        [           1:0][   VALUE_WIDTH-1:0] value_s4;
  logic        [           1:0][ PRODUCT_WIDTH-1:0] product_s4;
  logic        [           1:0]                     negative_s4;
  logic        [           1:0][  INTERP_WIDTH-1:0] interp_s5;
  logic        [           1:0]                     negative_s5;
  logic signed [TRIG_WIDTH-1:0]                     trig_s6        [2];
  logic        [           1:0]                     trig_saturated;

  for (genvar wave = 0; wave < 2; wave++) begin : g_wave
    logic        [              1:0] quadrant;
    logic        [QUARTER_WIDTH-1:0] position;
    logic        [  QUARTER_WIDTH:0] folded;
    logic        [  VALUE_WIDTH-1:0] table_value;
    logic        [  DELTA_WIDTH-1:0] table_delta;
    logic signed [   INTERP_WIDTH:0] interp_signed;
    logic signed [   TRIG_WIDTH-1:0] trig;

    assign quadrant = phase_s1[TABLE_PHASE_WIDTH-1-:2] + 2'(wave);
    assign position = phase_s1[QUARTER_WIDTH-1:0];
    assign folded   = quadrant[0] ? (QUARTER_WIDTH + 1)'(1 << QUARTER_WIDTH) - (QUARTER_WIDTH + 1)'(position)
                                  : (QUARTER_WIDTH + 1)'(position);

    // fold into the first quadrant
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        table_addr_s2[wave] <= folded[QUARTER_WIDTH-:ADDR_WIDTH];
        fraction_s2[wave]   <= folded[FRACTION_WIDTH-1:0];
        negative_s2[wave]   <= quadrant[1];
      end
    end

    // table read
    bgl_derot_table u_table (
        .addr_i (table_addr_s2[wave]),
        .value_o(table_value),
        .delta_o(table_delta)
    );

    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        value_s3[wave]    <= table_value;
        delta_s3[wave]    <= table_delta;
        fraction_s3[wave] <= fraction_s2[wave];
        negative_s3[wave] <= negative_s2[wave];
      end
    end

    // linear interpolation
    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        value_s4[wave]    <= value_s3[wave];
        product_s4[wave]  <= delta_s3[wave] * fraction_s3[wave];
        negative_s4[wave] <= negative_s3[wave];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[3]) begin
        interp_s5[wave]   <= {value_s4[wave], FRACTION_WIDTH'(0)} + INTERP_WIDTH'(product_s4[wave]);
        negative_s5[wave] <= negative_s4[wave];
      end
    end

    // sign, then round to Q1.15
    assign interp_signed = negative_s5[wave] ? -$signed(
        {1'b0, interp_s5[wave]}
    ) : $signed(
        {1'b0, interp_s5[wave]}
    );

    bgl_round_sat #(
        .IN_WIDTH (INTERP_WIDTH + 1),
        .OUT_WIDTH(TRIG_WIDTH),
        .SHIFT    (FRACTION_WIDTH)
    ) u_trig_round (
        .value_i    (interp_signed),
        .value_o    (trig),
        .saturated_o(trig_saturated[wave])
    );

    always_ff @(posedge clk_i) begin
      if (valid_q[4]) begin
        trig_s6[wave] <= trig;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MIXER
  // ---------------------------------------------------------------------------
  // (re + j im)(cos - j sin)
  logic signed [MIX_WIDTH-1:0] re_cos_s7;
  logic signed [MIX_WIDTH-1:0] im_sin_s7;
  logic signed [MIX_WIDTH-1:0] im_cos_s7;
  logic signed [MIX_WIDTH-1:0] re_sin_s7;
  logic signed [  MIX_WIDTH:0] mix_re;
  logic signed [  MIX_WIDTH:0] mix_im;
  cplx_t                       mix_out;
  logic                        mix_re_saturated;
  logic                        mix_im_saturated;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      re_cos_s7 <= sample_q[5].iq.re * trig_s6[COSINE];
      im_sin_s7 <= sample_q[5].iq.im * trig_s6[SINE];
      im_cos_s7 <= sample_q[5].iq.im * trig_s6[COSINE];
      re_sin_s7 <= sample_q[5].iq.re * trig_s6[SINE];
    end
  end

  assign mix_re = (MIX_WIDTH + 1)'(re_cos_s7) + (MIX_WIDTH + 1)'(im_sin_s7);
  assign mix_im = (MIX_WIDTH + 1)'(im_cos_s7) - (MIX_WIDTH + 1)'(re_sin_s7);

  bgl_round_sat #(
      .IN_WIDTH (MIX_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (MIX_SHIFT)
  ) u_mix_re_round (
      .value_i    (mix_re),
      .value_o    (mix_out.re),
      .saturated_o(mix_re_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (MIX_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (MIX_SHIFT)
  ) u_mix_im_round (
      .value_i    (mix_im),
      .value_o    (mix_out.im),
      .saturated_o(mix_im_saturated)
  );

  // ---------------------------------------------------------------------------
  // PHASE FOR INGEST
  // ---------------------------------------------------------------------------
  // Ingest adds this phase to a decided symbol's direction when the decision
  // arrives, so it is the phase of that symbol's centre sample: the present
  // phase less the FCW times the samples that entered since. Those are
  // DECISION_DELAY_SAMPLES and then the valids of the last WINDOW_CYCLES
  // cycles before the lead. The lead is exact while the FCW holds, and an FCW
  // move leaves its error for one delay.
  logic   [     WINDOW_CYCLES-1:0] window_q;
  logic   [WINDOW_COUNT_WIDTH-1:0] window_count_q;
  logic   [        LEAD_WIDTH-1:0] lead_phase_l1;
  logic   [        LEAD_WIDTH-1:0] lead_fcw_l1;
  logic   [         LAG_WIDTH-1:0] lead_lag_l1;
  logic   [        LEAD_WIDTH-1:0] lead_phase_l2;
  logic   [        LEAD_WIDTH-1:0] lead_product_l2;
  phase_t                          lead_phase_l3;

  // the low bits only carry into the kept ones
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [        LEAD_WIDTH-1:0] lead_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  // valids in the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      window_count_q <= '0;
    end else begin
      window_q <= {window_q[WINDOW_CYCLES-2:0], sample_valid_i};
      window_count_q <= window_count_q + WINDOW_COUNT_WIDTH'(sample_valid_i) -
          WINDOW_COUNT_WIDTH'(window_q[WINDOW_CYCLES-1]);
    end
  end

  // phase lead, modulo the top bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_phase_l1   <= '0;
      lead_fcw_l1     <= '0;
      lead_lag_l1     <= '0;
      lead_phase_l2   <= '0;
      lead_product_l2 <= '0;
      lead_phase_l3   <= '0;
    end else begin
      lead_phase_l1   <= phase_q[FCW_WIDTH-1-:LEAD_WIDTH];
      lead_fcw_l1     <= fcw_i[FCW_WIDTH-1-:LEAD_WIDTH];
      lead_lag_l1     <= LAG_WIDTH'(DECISION_DELAY_SAMPLES) + LAG_WIDTH'(window_count_q);
      lead_phase_l2   <= lead_phase_l1;
      lead_product_l2 <= LEAD_WIDTH'(lead_fcw_l1 * lead_lag_l1);
      lead_phase_l3   <= lead_difference[LEAD_WIDTH-1-:PHASE_WIDTH];
    end
  end

  assign lead_difference      = lead_phase_l2 - lead_product_l2;
  assign derot_ingest_phase_o = lead_phase_l3;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic blocked_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      blocked_s7 <= sample_q[5].blocked;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derot_mf_valid_o  <= 1'b0;
      derot_mf_sample_o <= '0;
      saturate_o        <= '0;
    end else begin
      derot_mf_valid_o <= valid_q[6];
      saturate_o       <= '0;
      if (valid_q[6]) begin
        derot_mf_sample_o.blocked <= blocked_s7;
        derot_mf_sample_o.iq      <= mix_out;
        saturate_o[0]             <= mix_re_saturated;
        saturate_o[1]             <= mix_im_saturated;
      end
      if (valid_q[4]) begin
        saturate_o[2] <= |trig_saturated;
      end
    end
  end

endmodule
