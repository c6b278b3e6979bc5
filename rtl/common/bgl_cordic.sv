// Pipelined vectoring CORDIC from cartesian to gain-corrected magnitude and phase.
module bgl_cordic
  import bgl_pkg::*;
#(
    parameter int unsigned USER_WIDTH = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  cplx_t                    in_i,
    input  logic  [  USER_WIDTH-1:0] in_user_i,
    output logic                     out_valid_o,
    output logic  [SAMPLE_WIDTH-1:0] out_magnitude_o,
    output logic  [ PHASE_WIDTH-1:0] out_phase_o,
    output logic  [  USER_WIDTH-1:0] out_user_o,
    output logic                     saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned ROTATION_STAGES = ITERATIONS / 2;  // two iterations per stage
  localparam int unsigned XY_FRACTION = 6;
  localparam int unsigned XY_WIDTH = SAMPLE_WIDTH + 2 + XY_FRACTION;  // gain 1.65 and sqrt(2)
  localparam int unsigned Z_FRACTION = 6;
  localparam int unsigned Z_WIDTH = PHASE_WIDTH + 1 + Z_FRACTION;  // +-2*pi, 2*pi = 2**22
  localparam int unsigned GAIN_GUARD = 8;
  localparam int unsigned GAIN_WIDTH = XY_WIDTH + GAIN_GUARD;
  localparam int unsigned OUT_WIDTH = SAMPLE_WIDTH + 1;

  localparam logic signed [Z_WIDTH-1:0] QUARTER_TURN = Z_WIDTH'(1) <<< (Z_WIDTH - 3);

  // atan(2**-i) in turns * 2**22
  localparam logic signed [Z_WIDTH-1:0] ATAN[ITERATIONS] = '{
      Z_WIDTH'(524288),
      Z_WIDTH'(309505),
      Z_WIDTH'(163534),
      Z_WIDTH'(83012),
      Z_WIDTH'(41667),
      Z_WIDTH'(20854),
      Z_WIDTH'(10430),
      Z_WIDTH'(5215),
      Z_WIDTH'(2608),
      Z_WIDTH'(1304),
      Z_WIDTH'(652),
      Z_WIDTH'(326),
      Z_WIDTH'(163),
      Z_WIDTH'(81),
      Z_WIDTH'(41),
      Z_WIDTH'(20)
  };

  typedef struct packed {
    logic signed [XY_WIDTH-1:0] x;
    logic signed [XY_WIDTH-1:0] y;
    logic signed [Z_WIDTH-1:0]  z;
    logic [USER_WIDTH-1:0]      user;
  } vector_t;

  typedef struct packed {
    logic signed [GAIN_WIDTH-1:0] positive;
    logic signed [GAIN_WIDTH-1:0] negative;
    logic signed [GAIN_WIDTH-1:0] small_mixed;
    logic signed [GAIN_WIDTH-1:0] small_negative;
    logic signed [Z_WIDTH-1:0]    z;
    logic [USER_WIDTH-1:0]        user;
  } gain_terms_t;

  typedef struct packed {
    logic signed [GAIN_WIDTH-1:0] magnitude;
    logic signed [Z_WIDTH-1:0]    z;
    logic [USER_WIDTH-1:0]        user;
  } gain_sum_t;

  function automatic vector_t micro_rotate(vector_t in, int unsigned i);
    vector_t out;
    out = in;
    if (in.y >= 0) begin
      out.x = in.x + (in.y >>> i);
      out.y = in.y - (in.x >>> i);
      out.z = in.z + ATAN[i];
    end else begin
      out.x = in.x - (in.y >>> i);
      out.y = in.y + (in.x >>> i);
      out.z = in.z - ATAN[i];
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // QUADRANT PRE-ROTATION
  // ---------------------------------------------------------------------------
  logic        [ROTATION_STAGES+3:0] valid_q;
  vector_t                           vector_q     [ROTATION_STAGES+1];
  vector_t                           input_vector;
  logic signed [       XY_WIDTH-1:0] input_re;
  logic signed [       XY_WIDTH-1:0] input_im;

  assign input_re = XY_WIDTH'(in_i.re) <<< XY_FRACTION;
  assign input_im = XY_WIDTH'(in_i.im) <<< XY_FRACTION;

  // left half plane is turned by a quarter so the iterations converge
  always_comb begin
    input_vector.user = in_user_i;
    if (in_i.re >= 0) begin
      input_vector.x = input_re;
      input_vector.y = input_im;
      input_vector.z = '0;
    end else if (in_i.im >= 0) begin
      input_vector.x = input_im;
      input_vector.y = -input_re;
      input_vector.z = QUARTER_TURN;
    end else begin
      input_vector.x = -input_im;
      input_vector.y = input_re;
      input_vector.z = -QUARTER_TURN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ROTATION_STAGES+2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      vector_q[0] <= input_vector;
    end
  end

  // ---------------------------------------------------------------------------
  // ROTATIONS
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < ROTATION_STAGES; stage++) begin : g_rotation
    always_ff @(posedge clk_i) begin
      if (valid_q[stage]) begin
        vector_q[stage+1] <= micro_rotate(micro_rotate(vector_q[stage], 2 * stage), 2 * stage + 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GAIN CORRECTION
  // ---------------------------------------------------------------------------
  // 1/1.64676 = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-13 - 2^-14 + 2^-16 - 2^-20, within 2.3e-7
  gain_terms_t                  terms_q;
  gain_sum_t                    sum_q;
  logic signed [GAIN_WIDTH-1:0] scaled_x;

  assign scaled_x = GAIN_WIDTH'(vector_q[ROTATION_STAGES].x) <<< GAIN_GUARD;

  always_ff @(posedge clk_i) begin
    if (valid_q[ROTATION_STAGES]) begin
      terms_q.positive       <= (scaled_x >>> 1) + (scaled_x >>> 3);
      terms_q.negative       <= (scaled_x >>> 6) + (scaled_x >>> 9);
      terms_q.small_mixed    <= (scaled_x >>> 16) - (scaled_x >>> 20);
      terms_q.small_negative <= (scaled_x >>> 13) + (scaled_x >>> 14);
      terms_q.z              <= vector_q[ROTATION_STAGES].z;
      terms_q.user           <= vector_q[ROTATION_STAGES].user;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[ROTATION_STAGES+1]) begin
      sum_q.magnitude <= (terms_q.positive - terms_q.negative) +
          (terms_q.small_mixed - terms_q.small_negative);
      sum_q.z <= terms_q.z;
      sum_q.user <= terms_q.user;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // bit 16 of the magnitude is zero (|v| * 1.0 <= 46341) and of the phase is dropped modulo 2*pi
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [OUT_WIDTH-1:0] magnitude_rounded;
  logic signed [OUT_WIDTH-1:0] phase_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        magnitude_saturated;
  logic                        phase_saturated;

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDTH),
      .OUT_WIDTH(OUT_WIDTH),
      .SHIFT    (XY_FRACTION + GAIN_GUARD)
  ) u_round_magnitude (
      .value_i    (sum_q.magnitude),
      .value_o    (magnitude_rounded),
      .saturated_o(magnitude_saturated)
  );

  // the phase is modular, so the 17-bit result is taken modulo 2**16
  bgl_round_sat #(
      .IN_WIDTH (Z_WIDTH),
      .OUT_WIDTH(OUT_WIDTH),
      .SHIFT    (Z_FRACTION)
  ) u_round_phase (
      .value_i    (sum_q.z),
      .value_o    (phase_rounded),
      .saturated_o(phase_saturated)
  );

  assign out_valid_o = valid_q[ROTATION_STAGES+3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= valid_q[ROTATION_STAGES+2] && (magnitude_saturated || phase_saturated);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[ROTATION_STAGES+2]) begin
      out_magnitude_o <= magnitude_rounded[SAMPLE_WIDTH-1:0];
      out_phase_o     <= phase_rounded[PHASE_WIDTH-1:0];
      out_user_o      <= sum_q.user;
    end
  end

endmodule
