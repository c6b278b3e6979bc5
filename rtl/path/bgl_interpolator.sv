// Symbol strobe and cubic Farrow interpolation at the tracked timing phase.
module bgl_interpolator
  import bgl_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                sample_valid_i,
    input  sample_t             sample_i,
    input  timing_phase_t       timing_phase_i,
    output logic                interp_crec_valid_o,
    output symbol_t             interp_crec_symbol_o,
    output logic          [3:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned TAPS = 4;
  localparam int unsigned FRACTION = 16;
  localparam int unsigned TIMING_WIDTH = FRACTION + 2;  // Q2.16 modulo four samples
  localparam int unsigned SUM_WIDTH = TIMING_WIDTH + 2;
  localparam int unsigned RAIL_LATENCY = 12;
  localparam int unsigned NOMINAL_INTERVAL = 4;
  // slew limit of one sample per symbol keeps symbols three samples apart
  localparam logic signed [TIMING_WIDTH-1:0] MAX_STEP = TIMING_WIDTH'(1 << FRACTION);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  sample_t                        tap_q         [TAPS-1];
  logic                           emit;
  logic        [             2:0] since_q;
  logic        [             2:0] interval_q;
  logic        [TIMING_WIDTH-1:0] applied_q;

  logic                           slew_valid_s1;
  logic signed [TIMING_WIDTH-1:0] step_s1;
  logic signed [TIMING_WIDTH-1:0] difference;
  logic signed [   SUM_WIDTH-1:0] slewed;
  logic signed [             3:0] slewed_whole;

  logic signed [SAMPLE_WIDTH-1:0] taps_re       [  TAPS];
  logic signed [SAMPLE_WIDTH-1:0] taps_im       [  TAPS];
  logic signed [SAMPLE_WIDTH-1:0] offset;
  logic        [RAIL_LATENCY-1:0] blocked_q;
  logic                           re_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // equal to re_valid, compared by the bound checker
  logic                           im_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [             1:0] re_saturate;
  logic        [             1:0] im_saturate;
  seq_t                           seq_q;

  // ---------------------------------------------------------------------------
  // DELAY LINE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      tap_q[0] <= sample_i;
      for (int unsigned i = 1; i < TAPS - 1; i++) begin
        tap_q[i] <= tap_q[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SYMBOL STROBE
  // ---------------------------------------------------------------------------
  // A symbol at sample position m + mu is interpolated from samples m-1 to m+2,
  // so it is emitted when sample m+2 arrives. The interval to the next one is
  // four samples plus the change of the whole part of the applied phase, which
  // skips a strobe when the phase wraps up through four and inserts one when
  // it wraps down through zero.
  assign emit = sample_valid_i && ((since_q + 3'd1) == interval_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (sample_valid_i) begin
      since_q <= emit ? 3'd0 : since_q + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // SLEW
  // ---------------------------------------------------------------------------
  // The next phase is settled two cycles after a strobe, before the third
  // sample after it can arrive.
  assign difference = timing_phase_i - applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slew_valid_s1 <= 1'b0;
    end else begin
      slew_valid_s1 <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      if (difference > MAX_STEP) begin
        step_s1 <= MAX_STEP;
      end else if (difference < -MAX_STEP) begin
        step_s1 <= -MAX_STEP;
      end else begin
        step_s1 <= difference;
      end
    end
  end

  assign slewed = SUM_WIDTH'({1'b0, applied_q}) + SUM_WIDTH'(step_s1);
  assign slewed_whole = slewed[SUM_WIDTH-1:FRACTION];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q  <= '0;
      interval_q <= 3'd3;
    end else if (slew_valid_s1) begin
      applied_q <= slewed[TIMING_WIDTH-1:0];
      interval_q <= 3'(4'(NOMINAL_INTERVAL) + slewed_whole - 4'(applied_q[TIMING_WIDTH-1:FRACTION]));
    end
  end

  // ---------------------------------------------------------------------------
  // FARROW
  // ---------------------------------------------------------------------------
  // offset from the interval centre, mu - 1/2, is the fraction with its top
  // bit inverted
  assign offset = {~applied_q[FRACTION-1], applied_q[FRACTION-2:0]};

  always_comb begin
    taps_re[3] = sample_i.iq.re;
    taps_im[3] = sample_i.iq.im;
    for (int unsigned i = 0; i < TAPS - 1; i++) begin
      taps_re[TAPS-2-i] = tap_q[i].iq.re;
      taps_im[TAPS-2-i] = tap_q[i].iq.im;
    end
  end

  bgl_farrow_rail u_rail_re (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (emit),
      .taps_i    (taps_re),
      .offset_i  (offset),
      .valid_o   (re_valid),
      .value_o   (interp_crec_symbol_o.iq.re),
      .saturate_o(re_saturate)
  );

  bgl_farrow_rail u_rail_im (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (emit),
      .taps_i    (taps_im),
      .offset_i  (offset),
      .valid_o   (im_valid),
      .value_o   (interp_crec_symbol_o.iq.im),
      .saturate_o(im_saturate)
  );

  // ---------------------------------------------------------------------------
  // TAGS
  // ---------------------------------------------------------------------------
  // a symbol is blocked if any sample under the interpolator span is
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      blocked_q <= {
        blocked_q[RAIL_LATENCY-2:0],
        emit && (sample_i.blocked || tap_q[0].blocked || tap_q[1].blocked || tap_q[2].blocked)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (re_valid) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  assign interp_crec_valid_o          = re_valid;
  assign interp_crec_symbol_o.seq     = seq_q;
  assign interp_crec_symbol_o.blocked = blocked_q[RAIL_LATENCY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {2'b00, re_saturate[1] || im_saturate[1], re_saturate[0] || im_saturate[0]};
    end
  end

endmodule
