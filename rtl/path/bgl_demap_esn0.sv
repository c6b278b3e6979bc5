// Serial M2M4 Es/N0 in dB from the sums of r^2 and r^4 over one section.
module bgl_demap_esn0
  import bgl_pkg::*;
#(
    parameter int unsigned SUM2_WIDTH = 31,
    parameter int unsigned SUM4_WIDTH = 47,
    parameter int unsigned SYMBOLS_WIDTH = 15
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic        [   SUM2_WIDTH-1:0] sum2_i,
    input  logic        [   SUM4_WIDTH-1:0] sum4_i,
    input  logic        [SYMBOLS_WIDTH-1:0] count_i,
    output logic                            busy_o,
    output logic                            esn0_valid_o,
    output logic signed [   ESN0_WIDTH-1:0] esn0_o,
    output logic                            saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned WORK_WIDTH = 48;
  localparam int unsigned MANTISSA_WIDTH = 16;  // normalized to [2**14, 2**15]
  localparam int unsigned MANTISSA_SHIFT = WORK_WIDTH - 15;
  localparam int unsigned EXPONENT_WIDTH = 8;
  localparam int unsigned PRODUCT_WIDTH = 2 * MANTISSA_WIDTH;
  localparam int unsigned SCALED_WIDTH = PRODUCT_WIDTH;  // c * 2**u, u <= 16
  localparam int unsigned SCALED_FRACTION = 16;
  localparam int unsigned ROOT_EXTRA = 2;  // fraction bits of the root before rounding
  localparam int unsigned ROOT_WIDTH = MANTISSA_WIDTH + ROOT_EXTRA;
  localparam int unsigned RADICAND_WIDTH = 2 * ROOT_WIDTH;
  localparam int unsigned REMAINDER_WIDTH = ROOT_WIDTH + 2;  // at most twice the root
  localparam int unsigned LOG_FRACTION = 11;
  localparam int unsigned MAX_LEFT_SHIFT = 16;
  localparam int unsigned MAX_RIGHT_SHIFT = 31;
  // 10*log10(2) * 256 * 2**15 / 2**11
  localparam logic signed [15:0] DB_SCALE = 16'sd12330;
  localparam logic signed [ESN0_WIDTH-1:0] ESN0_MIN = {1'b1, {(ESN0_WIDTH - 1) {1'b0}}};
  localparam logic signed [ESN0_WIDTH-1:0] ESN0_MAX = {1'b0, {(ESN0_WIDTH - 1) {1'b1}}};

  typedef logic signed [EXPONENT_WIDTH-1:0] exponent_t;

  typedef enum logic [4:0] {
    ESN0_IDLE,
    ESN0_SUM2_ZEROS,
    ESN0_SUM2_SHIFT,
    ESN0_SUM2_ROUND,
    ESN0_SUM4_ZEROS,
    ESN0_SUM4_SHIFT,
    ESN0_SUM4_ROUND,
    ESN0_MULTIPLY,
    ESN0_PRODUCT_ZEROS,
    ESN0_PRODUCT_SHIFT,
    ESN0_PRODUCT_ROUND,
    ESN0_ALIGN,
    ESN0_SUBTRACT,
    ESN0_ROOT_STEP,
    ESN0_ROOT_ROUND,
    ESN0_DIFFERENCE,
    ESN0_SIGNAL_ZEROS,
    ESN0_SIGNAL_SHIFT,
    ESN0_SIGNAL_LOG,
    ESN0_NOISE_ZEROS,
    ESN0_NOISE_SHIFT,
    ESN0_NOISE_LOG,
    ESN0_SCALE,
    ESN0_OUTPUT
  } esn0_state_e;

  function automatic logic [5:0] leading_zeros(logic [WORK_WIDTH-1:0] value);
    logic [5:0] zeros;
    zeros = 6'(WORK_WIDTH);
    for (int unsigned i = 0; i < WORK_WIDTH; i++) begin
      if (value[i]) begin
        zeros = 6'(WORK_WIDTH - 1 - i);
      end
    end
    return zeros;
  endfunction

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  esn0_state_e                       state_q;
  logic        [     SUM4_WIDTH-1:0] sum4_q;
  logic        [  SYMBOLS_WIDTH-1:0] count_q;
  logic        [     WORK_WIDTH-1:0] work_q;
  logic        [                5:0] zeros_q;
  logic        [ MANTISSA_WIDTH-1:0] sum2_mantissa_q;
  exponent_t                         sum2_exponent_q;
  logic        [ MANTISSA_WIDTH-1:0] sum4_mantissa_q;
  exponent_t                         sum4_exponent_q;
  logic        [  PRODUCT_WIDTH-1:0] sum2_square_q;
  logic        [ MANTISSA_WIDTH-1:0] product_mantissa_q;
  exponent_t                         product_exponent_q;
  logic        [   SCALED_WIDTH-1:0] scaled_q;
  logic        [ RADICAND_WIDTH-1:0] radicand_q;
  logic        [REMAINDER_WIDTH-1:0] remainder_q;
  logic        [     ROOT_WIDTH-1:0] root_q;
  logic        [                4:0] iteration_q;
  logic        [ MANTISSA_WIDTH-1:0] signal_q;
  logic        [ MANTISSA_WIDTH-1:0] noise_q;
  logic        [ MANTISSA_WIDTH-1:0] signal_log_q;
  logic signed [  PRODUCT_WIDTH-1:0] db_product_q;

  logic        [                5:0] work_zeros;
  logic        [     WORK_WIDTH-1:0] work_shifted;
  // the mantissa is at most 2**15 and the rounded root at most 46341, so their top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   MANTISSA_WIDTH:0] work_mantissa;
  logic signed [   MANTISSA_WIDTH:0] root_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              work_mantissa_saturated;
  exponent_t                         work_exponent;
  logic        [   LOG_FRACTION-1:0] log_fraction;
  logic        [ MANTISSA_WIDTH-1:0] work_log;

  exponent_t                         align_shift;
  logic        [                4:0] right_shift;
  logic signed [   MANTISSA_WIDTH:0] right_scaled;
  logic                              right_scaled_saturated;
  logic signed [     SCALED_WIDTH:0] difference;

  logic        [REMAINDER_WIDTH+1:0] remainder_shifted;
  logic        [REMAINDER_WIDTH+1:0] remainder_trial;
  logic                              root_saturated;
  logic signed [ MANTISSA_WIDTH+1:0] noise_difference;
  logic signed [ MANTISSA_WIDTH-1:0] log_difference;
  logic signed [     ESN0_WIDTH-1:0] db_rounded;
  logic                              db_saturated;

  // ---------------------------------------------------------------------------
  // NORMALIZER AND LOG2
  // ---------------------------------------------------------------------------
  // work_q holds the value with its leading one moved to bit 47; the exponent is the weight of
  // the mantissa LSB
  assign work_zeros    = leading_zeros(work_q);
  assign work_shifted  = work_q << zeros_q;
  assign work_exponent = exponent_t'(MANTISSA_SHIFT) - exponent_t'(zeros_q);

  bgl_round_sat #(
      .IN_WIDTH (WORK_WIDTH + 1),
      .OUT_WIDTH(MANTISSA_WIDTH + 1),
      .SHIFT    (MANTISSA_SHIFT)
  ) u_round_mantissa (
      .value_i    ({1'b0, work_q}),
      .value_o    (work_mantissa),
      .saturated_o(work_mantissa_saturated)
  );

  // ROM address is registered in work_q, so the read has its own cycle
  bgl_demap_log2_rom u_log2_rom (
      .addr_i(work_q[WORK_WIDTH-2-:8]),
      .log2_o(log_fraction)
  );

  // a 16-bit value was loaded at bit 32, so its integer log2 is 15 - zeros
  assign work_log = {(5'd15 - 5'(zeros_q)), log_fraction};

  // ---------------------------------------------------------------------------
  // ALIGNMENT: c * 2**u WITH u = e_c + e_4 - 2 * e_2
  // ---------------------------------------------------------------------------
  assign align_shift = product_exponent_q + sum4_exponent_q - (sum2_exponent_q <<< 1);
  assign right_shift = (-align_shift > exponent_t'(MAX_RIGHT_SHIFT)) ? 5'(MAX_RIGHT_SHIFT) :
      5'(-align_shift);

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH + 1),
      .OUT_WIDTH(MANTISSA_WIDTH + 1),
      .SHIFT    (SCALED_FRACTION)
  ) u_round_scaled (
      .value_i    ({1'b0, product_mantissa_q, {SCALED_FRACTION{1'b0}}} >> right_shift),
      .value_o    (right_scaled),
      .saturated_o(right_scaled_saturated)
  );

  assign difference = {sum2_square_q, 1'b0} - (SCALED_WIDTH + 1)'(scaled_q);

  // ---------------------------------------------------------------------------
  // SQUARE ROOT, ONE BIT PER CYCLE
  // ---------------------------------------------------------------------------
  assign remainder_shifted = {remainder_q, radicand_q[RADICAND_WIDTH-1-:2]};
  assign remainder_trial = (REMAINDER_WIDTH + 2)'({root_q, 2'b01});

  bgl_round_sat #(
      .IN_WIDTH (ROOT_WIDTH + 1),
      .OUT_WIDTH(MANTISSA_WIDTH + 1),
      .SHIFT    (ROOT_EXTRA)
  ) u_round_root (
      .value_i    ({1'b0, root_q}),
      .value_o    (root_rounded),
      .saturated_o(root_saturated)
  );

  assign noise_difference = (MANTISSA_WIDTH + 2)'(sum2_mantissa_q) -
      (MANTISSA_WIDTH + 2)'(signal_q);

  // ---------------------------------------------------------------------------
  // DECIBELS
  // ---------------------------------------------------------------------------
  assign log_difference = signal_log_q - work_log;

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH),
      .OUT_WIDTH(ESN0_WIDTH),
      .SHIFT    (15)
  ) u_round_db (
      .value_i    (db_product_q),
      .value_o    (db_rounded),
      .saturated_o(db_saturated)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  assign busy_o = (state_q != ESN0_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ESN0_IDLE;
      esn0_valid_o <= 1'b0;
      esn0_o       <= '0;
      saturate_o   <= 1'b0;
      iteration_q  <= '0;
    end else begin
      esn0_valid_o <= 1'b0;
      saturate_o   <= 1'b0;
      unique case (state_q)
        ESN0_IDLE: begin
          if (start_i) begin
            if ((count_i == '0) || (sum2_i == '0)) begin
              esn0_valid_o <= 1'b1;
              esn0_o       <= ESN0_MIN;
            end else begin
              state_q <= ESN0_SUM2_ZEROS;
            end
          end
        end

        // mantissas of S2, S4 and N * b
        ESN0_SUM2_ZEROS:    state_q <= ESN0_SUM2_SHIFT;
        ESN0_SUM2_SHIFT:    state_q <= ESN0_SUM2_ROUND;
        ESN0_SUM2_ROUND: begin
          saturate_o <= work_mantissa_saturated;
          state_q    <= ESN0_SUM4_ZEROS;
        end
        ESN0_SUM4_ZEROS:    state_q <= ESN0_SUM4_SHIFT;
        ESN0_SUM4_SHIFT:    state_q <= ESN0_SUM4_ROUND;
        ESN0_SUM4_ROUND: begin
          saturate_o <= work_mantissa_saturated;
          state_q    <= ESN0_MULTIPLY;
        end
        ESN0_MULTIPLY:      state_q <= ESN0_PRODUCT_ZEROS;
        ESN0_PRODUCT_ZEROS: state_q <= ESN0_PRODUCT_SHIFT;
        ESN0_PRODUCT_SHIFT: state_q <= ESN0_PRODUCT_ROUND;
        ESN0_PRODUCT_ROUND: begin
          saturate_o <= work_mantissa_saturated;
          state_q    <= ESN0_ALIGN;
        end
        ESN0_ALIGN: begin
          saturate_o <= (align_shift < 0) && right_scaled_saturated;
          state_q    <= ESN0_SUBTRACT;
        end

        // X' = 2 a^2 - c 2^u; no signal power left means the lowest estimate
        ESN0_SUBTRACT: begin
          if (difference <= 0) begin
            esn0_valid_o <= 1'b1;
            esn0_o       <= ESN0_MIN;
            state_q      <= ESN0_IDLE;
          end else begin
            iteration_q <= '0;
            state_q     <= ESN0_ROOT_STEP;
          end
        end
        ESN0_ROOT_STEP: begin
          iteration_q <= iteration_q + 1'b1;
          if (iteration_q == 5'(ROOT_WIDTH - 1)) begin
            state_q <= ESN0_ROOT_ROUND;
          end
        end
        ESN0_ROOT_ROUND: begin
          saturate_o <= root_saturated;
          state_q    <= ESN0_DIFFERENCE;
        end

        // no noise power left means the highest estimate
        ESN0_DIFFERENCE: begin
          if (noise_difference <= 0) begin
            esn0_valid_o <= 1'b1;
            esn0_o       <= ESN0_MAX;
            state_q      <= ESN0_IDLE;
          end else begin
            state_q <= ESN0_SIGNAL_ZEROS;
          end
        end
        ESN0_SIGNAL_ZEROS: state_q <= ESN0_SIGNAL_SHIFT;
        ESN0_SIGNAL_SHIFT: state_q <= ESN0_SIGNAL_LOG;
        ESN0_SIGNAL_LOG:   state_q <= ESN0_NOISE_ZEROS;
        ESN0_NOISE_ZEROS:  state_q <= ESN0_NOISE_SHIFT;
        ESN0_NOISE_SHIFT:  state_q <= ESN0_NOISE_LOG;
        ESN0_NOISE_LOG:    state_q <= ESN0_SCALE;
        ESN0_SCALE:        state_q <= ESN0_OUTPUT;
        ESN0_OUTPUT: begin
          esn0_valid_o <= 1'b1;
          esn0_o       <= db_rounded;
          saturate_o   <= db_saturated;
          state_q      <= ESN0_IDLE;
        end
        default:           state_q <= ESN0_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ESN0_IDLE: begin
        if (start_i) begin
          work_q  <= WORK_WIDTH'(sum2_i);
          sum4_q  <= sum4_i;
          count_q <= count_i;
        end
      end
      ESN0_SUM2_ZEROS, ESN0_SUM4_ZEROS, ESN0_PRODUCT_ZEROS, ESN0_SIGNAL_ZEROS,
          ESN0_NOISE_ZEROS: begin
        zeros_q <= work_zeros;
      end
      ESN0_SUM2_SHIFT, ESN0_SUM4_SHIFT, ESN0_PRODUCT_SHIFT, ESN0_SIGNAL_SHIFT,
          ESN0_NOISE_SHIFT: begin
        work_q <= work_shifted;
      end
      ESN0_SUM2_ROUND: begin
        sum2_mantissa_q <= MANTISSA_WIDTH'(work_mantissa);
        sum2_exponent_q <= work_exponent;
        work_q          <= WORK_WIDTH'(sum4_q);
      end
      ESN0_SUM4_ROUND: begin
        sum4_mantissa_q <= MANTISSA_WIDTH'(work_mantissa);
        sum4_exponent_q <= work_exponent;
      end
      ESN0_MULTIPLY: begin
        sum2_square_q <= sum2_mantissa_q * sum2_mantissa_q;
        work_q        <= WORK_WIDTH'(PRODUCT_WIDTH'(count_q) * PRODUCT_WIDTH'(sum4_mantissa_q));
      end
      ESN0_PRODUCT_ROUND: begin
        product_mantissa_q <= MANTISSA_WIDTH'(work_mantissa);
        product_exponent_q <= work_exponent;
      end
      ESN0_ALIGN: begin
        // beyond the left limit c * 2**u is at least 2 a^2 whatever c is
        if (align_shift > exponent_t'(MAX_LEFT_SHIFT)) begin
          scaled_q <= '1;
        end else if (align_shift >= 0) begin
          scaled_q <= SCALED_WIDTH'(product_mantissa_q) << align_shift;
        end else begin
          scaled_q <= SCALED_WIDTH'(right_scaled);
        end
      end
      ESN0_SUBTRACT: begin
        radicand_q  <= RADICAND_WIDTH'(difference) << (2 * ROOT_EXTRA);
        remainder_q <= '0;
        root_q      <= '0;
      end
      ESN0_ROOT_STEP: begin
        radicand_q <= radicand_q << 2;
        if (remainder_shifted >= remainder_trial) begin
          remainder_q <= REMAINDER_WIDTH'(remainder_shifted - remainder_trial);
          root_q      <= {root_q[ROOT_WIDTH-2:0], 1'b1};
        end else begin
          remainder_q <= REMAINDER_WIDTH'(remainder_shifted);
          root_q      <= {root_q[ROOT_WIDTH-2:0], 1'b0};
        end
      end
      ESN0_ROOT_ROUND: begin
        signal_q <= MANTISSA_WIDTH'(root_rounded);
      end
      ESN0_DIFFERENCE: begin
        noise_q <= MANTISSA_WIDTH'(noise_difference);
        work_q  <= {signal_q, {(WORK_WIDTH - MANTISSA_WIDTH) {1'b0}}};
      end
      ESN0_SIGNAL_LOG: begin
        signal_log_q <= work_log;
        work_q       <= {noise_q, {(WORK_WIDTH - MANTISSA_WIDTH) {1'b0}}};
      end
      ESN0_NOISE_LOG: begin
        db_product_q <= PRODUCT_WIDTH'(log_difference) * PRODUCT_WIDTH'(DB_SCALE);
      end
      default: begin
      end
    endcase
  end

endmodule
