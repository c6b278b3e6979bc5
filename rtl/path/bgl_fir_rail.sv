// One real rail of the folded 65-tap matched filter.
module bgl_fir_rail #(
    parameter int unsigned SAMPLE_WIDTH = 16,
    parameter int unsigned COEFF_WIDTH  = 15
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic        [            32:0][COEFF_WIDTH-1:0] coeff_i,
    input  logic                                            sample_valid_i,
    input  logic signed [SAMPLE_WIDTH-1:0]                  sample_i,
    output logic                                            rail_mf_valid_o,
    output logic signed [SAMPLE_WIDTH-1:0]                  rail_mf_sample_o,
    output logic                                            saturate_o
);

  localparam int unsigned TAPS = 65;
  localparam int unsigned FOLDED = 33;
  localparam int unsigned CENTRE = FOLDED - 1;
  localparam int unsigned PREADD_WIDTH = SAMPLE_WIDTH + 1;
  // The generator keeps the sum of |coefficient| below 2^16, so every
  // partial sum of a full-scale input fits in 32 bits.
  localparam int unsigned SUM_WIDTH = 32;
  localparam int unsigned SUM_SHIFT = 15;
  localparam int unsigned LEVEL1 = 11;
  localparam int unsigned LEVEL2 = 4;
  localparam int unsigned STAGES = 5;
  localparam int unsigned FILL_WIDTH = $clog2(TAPS);

  // ---------------------------------------------------------------------------
  // VALID PIPELINE
  // ---------------------------------------------------------------------------
  // live marks outputs whose window holds no sample from before reset, so
  // stale delay-line contents raise no saturation flag
  logic [    STAGES-1:0] valid_q;
  logic [    STAGES-1:0] live_q;
  logic [FILL_WIDTH-1:0] fill_q;
  logic                  filled;

  assign filled = (fill_q == FILL_WIDTH'(TAPS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      live_q  <= '0;
      fill_q  <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], sample_valid_i};
      live_q  <= {live_q[STAGES-2:0], sample_valid_i && filled};
      if (sample_valid_i && !filled) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DELAY LINE AND PRE-ADDERS
  // ---------------------------------------------------------------------------
  // delay_q[k] holds x[n-1-k] while sample_i is x[n]
  logic signed [SAMPLE_WIDTH-1:0] delay_q  [TAPS-1];
  logic signed [SAMPLE_WIDTH-1:0] window   [  TAPS];
  logic signed [PREADD_WIDTH-1:0] preadd_s1[FOLDED];

  assign window[0] = sample_i;
  for (genvar tap = 1; tap < TAPS; tap++) begin : g_window
    assign window[tap] = delay_q[tap-1];
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      delay_q[0] <= sample_i;
      for (int tap = 1; tap < TAPS - 1; tap++) begin
        delay_q[tap] <= delay_q[tap-1];
      end
    end
  end

  for (genvar tap = 0; tap < CENTRE; tap++) begin : g_preadd
    always_ff @(posedge clk_i) begin
      if (sample_valid_i) begin
        preadd_s1[tap] <= PREADD_WIDTH'(window[tap]) + PREADD_WIDTH'(window[TAPS-1-tap]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      preadd_s1[CENTRE] <= PREADD_WIDTH'(window[CENTRE]);
    end
  end

  // ---------------------------------------------------------------------------
  // MULTIPLIERS
  // ---------------------------------------------------------------------------
  logic signed [SUM_WIDTH-1:0] product_s2[FOLDED];

  for (genvar tap = 0; tap < FOLDED; tap++) begin : g_product
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        product_s2[tap] <= preadd_s1[tap] * $signed(coeff_i[tap]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADDER TREE
  // ---------------------------------------------------------------------------
  // three inputs per node, so each stage holds two adds
  logic signed [SUM_WIDTH-1:0] sum_s3[LEVEL1];
  logic signed [SUM_WIDTH-1:0] sum_s4[LEVEL2];
  logic signed [SUM_WIDTH-1:0] sum_s5[2];

  for (genvar node = 0; node < LEVEL1; node++) begin : g_level1
    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        sum_s3[node] <= product_s2[3*node] + product_s2[3*node+1] + product_s2[3*node+2];
      end
    end
  end

  for (genvar node = 0; node < LEVEL2 - 1; node++) begin : g_level2
    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        sum_s4[node] <= sum_s3[3*node] + sum_s3[3*node+1] + sum_s3[3*node+2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_s4[LEVEL2-1] <= sum_s3[LEVEL1-2] + sum_s3[LEVEL1-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      sum_s5[0] <= sum_s4[0] + sum_s4[1] + sum_s4[2];
      sum_s5[1] <= sum_s4[3];
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  logic signed [     SUM_WIDTH:0] total;
  logic signed [SAMPLE_WIDTH-1:0] rounded;
  logic                           rounded_saturated;

  assign total = (SUM_WIDTH + 1)'(sum_s5[0]) + (SUM_WIDTH + 1)'(sum_s5[1]);

  bgl_round_sat #(
      .IN_WIDTH (SUM_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (SUM_SHIFT)
  ) u_round (
      .value_i    (total),
      .value_o    (rounded),
      .saturated_o(rounded_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_mf_valid_o  <= 1'b0;
      rail_mf_sample_o <= '0;
      saturate_o       <= 1'b0;
    end else begin
      rail_mf_valid_o <= valid_q[4];
      saturate_o      <= valid_q[4] && live_q[4] && rounded_saturated;
      if (valid_q[4]) begin
        rail_mf_sample_o <= rounded;
      end
    end
  end

endmodule
