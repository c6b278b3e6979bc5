// One real rail of the cubic Lagrange Farrow interpolator.
module bgl_farrow_rail
  import bgl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic signed [SAMPLE_WIDTH-1:0] taps_i    [4],
    input  logic signed [SAMPLE_WIDTH-1:0] offset_i,
    output logic                           valid_o,
    output logic signed [SAMPLE_WIDTH-1:0] value_o,
    output logic        [             1:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  // The taps sit at -3/2, -1/2, +1/2 and +3/2 around the interval centre, and
  // offset_i is the instant x from the centre in Q0.16, x in [-1/2, 1/2). With
  // s and d the sums and differences of the inner and outer tap pairs,
  //   y = E0/16 + (x/24) * (O1 + 2x * (3*E2 + 2x * O3))
  //   E0 = 9*s_inner - s_outer, E2 = s_outer - s_inner,
  //   O1 = 27*d_inner - d_outer, O3 = d_outer - 3*d_inner.
  localparam int unsigned LATENCY = 12;
  localparam int unsigned W = SAMPLE_WIDTH;
  localparam logic signed [W-1:0] ONE_OVER_24 = 16'sd21845;  // 2**19 / 24

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic        [LATENCY-1:0] valid_q;

  logic signed [        W:0] s_inner_s1;
  logic signed [        W:0] s_outer_s1;
  logic signed [        W:0] d_inner_s1;
  logic signed [        W:0] d_outer_s1;
  logic signed [    2*W-1:0] scaled_product_s1;

  logic signed [      W+1:0] e2_s2;
  logic signed [      W+4:0] e0_s2;
  logic signed [      W+3:0] o3_s2;
  logic signed [      W+5:0] o1_part_s2;
  logic signed [      W+1:0] o1_rest_s2;
  logic signed [      W-1:0] scaled_s2;
  logic signed [      W-1:0] scaled_rounded;
  logic                      scaled_saturated;

  logic signed [      W-1:0] o3_s3;
  logic signed [      W-1:0] o3_rounded;
  logic                      o3_saturated;
  logic signed [      W+3:0] e2x3_s3;
  logic signed [      W+6:0] o1_s3;

  logic signed [    2*W-1:0] product3_s4;
  logic signed [      W+4:0] product3_rounded;
  logic                      product3_saturated;
  logic signed [      W+5:0] q_s5;
  logic signed [      W-1:0] q_rounded;
  logic                      q_saturated;
  logic signed [      W-1:0] q_s6;
  logic signed [    2*W-1:0] product2_s7;
  logic signed [      W+5:0] product2_rounded;
  logic                      product2_saturated;
  logic signed [      W+6:0] r_s8;
  logic signed [      W-1:0] r_rounded;
  logic                      r_saturated;
  logic signed [      W-1:0] r_s9;
  logic signed [    2*W-1:0] product1_s10;
  logic signed [      W+7:0] product1_rounded;
  logic                      product1_saturated;
  logic signed [      W+8:0] y_s11;
  logic signed [      W-1:0] y_rounded;
  logic                      y_saturated;

  // offset and E0 ride along until used
  logic signed [      W-1:0] offset_q           [ 1:6];
  logic signed [      W+4:0] e0_q               [3:10];
  logic signed [      W-1:0] scaled_q           [ 3:9];
  logic signed [      W+6:0] o1_q               [ 4:7];
  logic signed [      W+3:0] e2x3_s4;

  logic                      internal_saturated;

  // ---------------------------------------------------------------------------
  // VALID PIPELINE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // ---------------------------------------------------------------------------
  // COEFFICIENTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s_inner_s1        <= taps_i[1] + taps_i[2];
      s_outer_s1        <= taps_i[0] + taps_i[3];
      d_inner_s1        <= taps_i[2] - taps_i[1];
      d_outer_s1        <= taps_i[3] - taps_i[0];
      scaled_product_s1 <= offset_i * ONE_OVER_24;
      offset_q[1]       <= offset_i;
    end
    if (valid_q[0]) begin
      e2_s2       <= s_outer_s1 - s_inner_s1;
      e0_s2       <= ((W + 5)'(s_inner_s1) <<< 3) + (W + 5)'(s_inner_s1) - (W + 5)'(s_outer_s1);
      o3_s2       <= (W + 4)'(d_outer_s1) - (W + 4)'(d_inner_s1) - ((W + 4)'(d_inner_s1) <<< 1);
      o1_part_s2  <= ((W + 6)'(d_inner_s1) <<< 5) - ((W + 6)'(d_inner_s1) <<< 2);
      o1_rest_s2  <= (W + 2)'(d_inner_s1) + (W + 2)'(d_outer_s1);
      scaled_s2   <= scaled_rounded;
      offset_q[2] <= offset_q[1];
    end
    if (valid_q[1]) begin
      o3_s3       <= o3_rounded;
      e2x3_s3     <= (W + 4)'(e2_s2) + ((W + 4)'(e2_s2) <<< 1);
      o1_s3       <= (W + 7)'(o1_part_s2) - (W + 7)'(o1_rest_s2);
      e0_q[3]     <= e0_s2;
      scaled_q[3] <= scaled_s2;
      offset_q[3] <= offset_q[2];
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (2 * W),
      .OUT_WIDTH(W),
      .SHIFT    (15)
  ) u_scaled_round (
      .value_i    (scaled_product_s1),
      .value_o    (scaled_rounded),
      .saturated_o(scaled_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (W + 4),
      .OUT_WIDTH(W),
      .SHIFT    (3)
  ) u_o3_round (
      .value_i    (o3_s2),
      .value_o    (o3_rounded),
      .saturated_o(o3_saturated)
  );

  // ---------------------------------------------------------------------------
  // HORNER STEPS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      product3_s4 <= offset_q[3] * o3_s3;
      e2x3_s4     <= e2x3_s3;
      o1_q[4]     <= o1_s3;
      e0_q[4]     <= e0_q[3];
      scaled_q[4] <= scaled_q[3];
      offset_q[4] <= offset_q[3];
    end
    if (valid_q[3]) begin
      q_s5        <= (W + 6)'(e2x3_s4) + (W + 6)'(product3_rounded);
      o1_q[5]     <= o1_q[4];
      e0_q[5]     <= e0_q[4];
      scaled_q[5] <= scaled_q[4];
      offset_q[5] <= offset_q[4];
    end
    if (valid_q[4]) begin
      q_s6        <= q_rounded;
      o1_q[6]     <= o1_q[5];
      e0_q[6]     <= e0_q[5];
      scaled_q[6] <= scaled_q[5];
      offset_q[6] <= offset_q[5];
    end
    if (valid_q[5]) begin
      product2_s7 <= offset_q[6] * q_s6;
      o1_q[7]     <= o1_q[6];
      e0_q[7]     <= e0_q[6];
      scaled_q[7] <= scaled_q[6];
    end
    if (valid_q[6]) begin
      r_s8        <= (W + 7)'(o1_q[7]) + (W + 7)'(product2_rounded);
      e0_q[8]     <= e0_q[7];
      scaled_q[8] <= scaled_q[7];
    end
    if (valid_q[7]) begin
      r_s9        <= r_rounded;
      e0_q[9]     <= e0_q[8];
      scaled_q[9] <= scaled_q[8];
    end
    if (valid_q[8]) begin
      product1_s10 <= scaled_q[9] * r_s9;
      e0_q[10]     <= e0_q[9];
    end
    if (valid_q[9]) begin
      y_s11 <= (W + 9)'(e0_q[10]) + (W + 9)'(product1_rounded);
    end
    if (valid_q[10]) begin
      value_o <= y_rounded;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (2 * W),
      .OUT_WIDTH(W + 5),
      .SHIFT    (12)
  ) u_product3_round (
      .value_i    (product3_s4),
      .value_o    (product3_rounded),
      .saturated_o(product3_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (W + 6),
      .OUT_WIDTH(W),
      .SHIFT    (5)
  ) u_q_round (
      .value_i    (q_s5),
      .value_o    (q_rounded),
      .saturated_o(q_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (2 * W),
      .OUT_WIDTH(W + 6),
      .SHIFT    (10)
  ) u_product2_round (
      .value_i    (product2_s7),
      .value_o    (product2_rounded),
      .saturated_o(product2_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (W + 7),
      .OUT_WIDTH(W),
      .SHIFT    (7)
  ) u_r_round (
      .value_i    (r_s8),
      .value_o    (r_rounded),
      .saturated_o(r_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (2 * W),
      .OUT_WIDTH(W + 8),
      .SHIFT    (9)
  ) u_product1_round (
      .value_i    (product1_s10),
      .value_o    (product1_rounded),
      .saturated_o(product1_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (W + 9),
      .OUT_WIDTH(W),
      .SHIFT    (4)
  ) u_y_round (
      .value_i    (y_s11),
      .value_o    (y_rounded),
      .saturated_o(y_saturated)
  );

  // ---------------------------------------------------------------------------
  // SATURATION FLAGS
  // ---------------------------------------------------------------------------
  assign internal_saturated = (valid_q[0] && scaled_saturated)
                            || (valid_q[1] && o3_saturated)
                            || (valid_q[3] && product3_saturated)
                            || (valid_q[4] && q_saturated)
                            || (valid_q[6] && product2_saturated)
                            || (valid_q[7] && r_saturated)
                            || (valid_q[9] && product1_saturated);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {valid_q[10] && y_saturated, internal_saturated};
    end
  end

endmodule
