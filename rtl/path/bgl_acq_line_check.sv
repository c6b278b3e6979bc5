// Carrier line check from the angle of the lag-one autocorrelation of the matched-filter output.
module bgl_acq_line_check
  import bgl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         sample_valid_i,
    input  sample_t                      sample_i,
    input  logic                         run_i,                 // cold search, settling or tracking
    input  logic                         search_i,              // cold search
    input  logic                         clear_i,               // new line or search
    input  logic         [          1:0] m_log2_i,
    input  logic signed  [FCW_WIDTH-1:0] carrier_integrator_i,
    output logic                         verdict_valid_o,
    output logic                         verdict_strobe_o,      // first cycle of each verdict
    output logic                         off_o,
    output logic                         search_valid_o,
    output check_angle_t                 search_recent_o,       // last 2,048 samples read
    output check_angle_t                 search_early_o         // the 2,048 before them
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned BLOCK_SAMPLES = 4096;
  localparam int unsigned BLOCK_WIDTH = $clog2(BLOCK_SAMPLES);
  localparam int unsigned SKIP_SAMPLES = 128;  // matched-filter coefficient switch
  localparam int unsigned SKIP_WIDTH = $clog2(SKIP_SAMPLES + 1);
  localparam int unsigned QUARTER_LOG2 = 9;  // a cold search is read in quarters of 512 samples
  localparam int unsigned HALF_QUARTERS = 4;
  localparam int unsigned HISTORY_QUARTERS = 2 * HALF_QUARTERS;
  localparam int unsigned SEARCH_MIN_QUARTERS = 5;  // first reading of a cold search
  localparam int unsigned QUARTER_COUNT_WIDTH = $clog2(HISTORY_QUARTERS + 1);
  localparam int unsigned HALF_SUM_WIDTH = CHECK_ANGLE_WIDTH + $clog2(HALF_QUARTERS);
  localparam int unsigned OPERAND_SHIFT = 6;
  localparam int unsigned OPERAND_WIDTH = SAMPLE_WIDTH - OPERAND_SHIFT + 1;  // magnitude at most 512
  localparam int unsigned PRODUCT_WIDTH = 2 * OPERAND_WIDTH;
  localparam int unsigned PAIR_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned SUM_WIDTH = PAIR_WIDTH + BLOCK_WIDTH;
  localparam int unsigned SHIFT_WIDTH = $clog2(SUM_WIDTH);
  localparam int unsigned SHIFT_MAX = SUM_WIDTH - 2;
  localparam int unsigned VECTOR_WIDTH = 17;  // normalized sum, magnitude at most 2**15
  localparam int unsigned VECTOR_SHIFT = SUM_WIDTH - VECTOR_WIDTH + 1;
  localparam int unsigned XY_FRACTION = 3;
  localparam int unsigned XY_WIDTH = VECTOR_WIDTH + 1 + XY_FRACTION;  // gain 1.65 and sqrt(2)
  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned STEP_WIDTH = $clog2(ITERATIONS);
  localparam int unsigned ANGLE_WIDTH = CHECK_ANGLE_WIDTH;
  localparam int unsigned DIFFERENCE_WIDTH = FCW_WIDTH + 1;  // 2*pi = 2**33
  localparam int unsigned ANGLE_SHIFT = DIFFERENCE_WIDTH - ANGLE_WIDTH;

  // Rs/2 in the angle, 4,096 phase LSBs, at the integrator resolution
  localparam logic signed [DIFFERENCE_WIDTH-1:0] HALF_RS = DIFFERENCE_WIDTH'(1) <<< 29;
  localparam logic [ANGLE_WIDTH-1:0] HALF_TURN = ANGLE_WIDTH'(1) << (ANGLE_WIDTH - 1);

  // round(atan(2**-i) / (2*pi) * 2**20)
  localparam logic [ANGLE_WIDTH-1:0] ATAN[ITERATIONS] = '{
      ANGLE_WIDTH'(131072),
      ANGLE_WIDTH'(77376),
      ANGLE_WIDTH'(40884),
      ANGLE_WIDTH'(20753),
      ANGLE_WIDTH'(10417),
      ANGLE_WIDTH'(5213),
      ANGLE_WIDTH'(2607),
      ANGLE_WIDTH'(1304),
      ANGLE_WIDTH'(652),
      ANGLE_WIDTH'(326),
      ANGLE_WIDTH'(163),
      ANGLE_WIDTH'(81),
      ANGLE_WIDTH'(41),
      ANGLE_WIDTH'(20),
      ANGLE_WIDTH'(10),
      ANGLE_WIDTH'(5)
  };

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_NORMALIZE,  // common left shift of both sums
    CHECK_ROTATE,     // vectoring CORDIC, one micro-rotation per cycle
    CHECK_COMPARE,
    CHECK_DECIDE
  } check_state_e;

  typedef struct packed {
    logic signed [OPERAND_WIDTH-1:0] re;
    logic signed [OPERAND_WIDTH-1:0] im;
  } operand_t;

  typedef struct packed {
    logic signed [PRODUCT_WIDTH-1:0] re_re;
    logic signed [PRODUCT_WIDTH-1:0] im_im;
    logic signed [PRODUCT_WIDTH-1:0] im_re;
    logic signed [PRODUCT_WIDTH-1:0] re_im;
  } products_t;

  typedef struct packed {
    logic signed [PAIR_WIDTH-1:0] re;
    logic signed [PAIR_WIDTH-1:0] im;
  } pair_t;

  typedef struct packed {
    logic signed [SUM_WIDTH-1:0] re;
    logic signed [SUM_WIDTH-1:0] im;
  } sum_t;

  // ---------------------------------------------------------------------------
  // SAMPLE SELECTION
  // ---------------------------------------------------------------------------
  // A sample is counted while run_i is high, unblocked and past the skip, and a
  // product is formed only when the sample before it was counted too.
  logic     [ SKIP_WIDTH-1:0] skip_count_q;
  logic     [BLOCK_WIDTH-1:0] block_count_q;
  logic                       signal_seen_q;  // a clear sample since reset
  logic                       blocked;
  logic                       skip_done;
  logic                       sample_counted;
  logic                       block_end;
  logic                       search_mark;
  logic                       snapshot;
  operand_t                   operand;
  operand_t                   previous_q;
  logic                       previous_counted_q;
  logic                       pair_start;

  // Ingest tags its first samples after reset blocked while its detector fills. Those carry the
  // signal, so they count, and the first search after reset gets a reading as early as any other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_seen_q <= 1'b0;
    end else if (sample_valid_i && !sample_i.blocked) begin
      signal_seen_q <= 1'b1;
    end
  end

  assign blocked = sample_i.blocked && signal_seen_q;
  assign skip_done = (skip_count_q == SKIP_WIDTH'(SKIP_SAMPLES));
  assign sample_counted = sample_valid_i && run_i && !blocked && skip_done && !clear_i;
  assign block_end = sample_counted && (block_count_q == BLOCK_WIDTH'(BLOCK_SAMPLES - 1));
  assign pair_start = sample_counted && previous_counted_q;

  // A cold search is read quarter by quarter for as long as it runs, so that the reading covers
  // the end of the search, where its line is.
  assign search_mark = sample_counted && search_i && (block_count_q[QUARTER_LOG2-1:0] == '1);
  assign snapshot = block_end || search_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_count_q       <= '0;
      block_count_q      <= '0;
      previous_counted_q <= 1'b0;
    end else if (clear_i) begin
      skip_count_q       <= '0;
      block_count_q      <= '0;
      previous_counted_q <= 1'b0;
    end else if (sample_valid_i) begin
      previous_counted_q <= sample_counted;
      if (run_i && !skip_done) begin
        skip_count_q <= skip_count_q + 1'b1;
      end
      if (sample_counted) begin
        block_count_q <= block_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  // The products take the samples rounded to 11 bits. The matched-filter output
  // lies near the AGC target (8,192), so the rounding noise is some 50 dB below
  // it, and the multipliers shrink to less than half.
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic operand_re_saturated;
  logic operand_im_saturated;
  /* verilator lint_on UNUSEDSIGNAL */

  bgl_round_sat #(
      .IN_WIDTH (SAMPLE_WIDTH),
      .OUT_WIDTH(OPERAND_WIDTH),
      .SHIFT    (OPERAND_SHIFT)
  ) u_round_operand_re (
      .value_i    (sample_i.iq.re),
      .value_o    (operand.re),
      .saturated_o(operand_re_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (SAMPLE_WIDTH),
      .OUT_WIDTH(OPERAND_WIDTH),
      .SHIFT    (OPERAND_SHIFT)
  ) u_round_operand_im (
      .value_i    (sample_i.iq.im),
      .value_o    (operand.im),
      .saturated_o(operand_im_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      previous_q <= operand;
    end
  end

  // ---------------------------------------------------------------------------
  // LAG-ONE PRODUCT
  // ---------------------------------------------------------------------------
  // y[n] conj(y[n-1]): operands, four products, then their sums
  logic      pair_valid_s1;
  logic      snapshot_s1;
  logic      search_mark_s1;
  operand_t  current_s1;
  operand_t  previous_s1;
  logic      pair_valid_s2;
  logic      snapshot_s2;
  logic      search_mark_s2;
  products_t products_s2;
  logic      pair_valid_s3;
  logic      snapshot_s3;
  logic      search_mark_s3;
  pair_t     pair_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_s1  <= 1'b0;
      snapshot_s1    <= 1'b0;
      search_mark_s1 <= 1'b0;
      pair_valid_s2  <= 1'b0;
      snapshot_s2    <= 1'b0;
      search_mark_s2 <= 1'b0;
      pair_valid_s3  <= 1'b0;
      snapshot_s3    <= 1'b0;
      search_mark_s3 <= 1'b0;
    end else if (clear_i) begin
      pair_valid_s1  <= 1'b0;
      snapshot_s1    <= 1'b0;
      search_mark_s1 <= 1'b0;
      pair_valid_s2  <= 1'b0;
      snapshot_s2    <= 1'b0;
      search_mark_s2 <= 1'b0;
      pair_valid_s3  <= 1'b0;
      snapshot_s3    <= 1'b0;
      search_mark_s3 <= 1'b0;
    end else begin
      pair_valid_s1  <= pair_start;
      snapshot_s1    <= snapshot;
      search_mark_s1 <= search_mark;
      pair_valid_s2  <= pair_valid_s1;
      snapshot_s2    <= snapshot_s1;
      search_mark_s2 <= search_mark_s1;
      pair_valid_s3  <= pair_valid_s2;
      snapshot_s3    <= snapshot_s2;
      search_mark_s3 <= search_mark_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_start) begin
      current_s1  <= operand;
      previous_s1 <= previous_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_s1) begin
      products_s2.re_re <= PRODUCT_WIDTH'(current_s1.re * previous_s1.re);
      products_s2.im_im <= PRODUCT_WIDTH'(current_s1.im * previous_s1.im);
      products_s2.im_re <= PRODUCT_WIDTH'(current_s1.im * previous_s1.re);
      products_s2.re_im <= PRODUCT_WIDTH'(current_s1.re * previous_s1.im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_s2) begin
      pair_s3.re <= PAIR_WIDTH'(products_s2.re_re) + PAIR_WIDTH'(products_s2.im_im);
      pair_s3.im <= PAIR_WIDTH'(products_s2.im_re) - PAIR_WIDTH'(products_s2.re_im);
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK SUM
  // ---------------------------------------------------------------------------
  sum_t sum_q;
  sum_t sum_next;

  always_comb begin
    sum_next = sum_q;
    if (pair_valid_s3) begin
      sum_next.re = sum_q.re + SUM_WIDTH'(pair_s3.re);
      sum_next.im = sum_q.im + SUM_WIDTH'(pair_s3.im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (clear_i || snapshot_s3) begin
      sum_q <= '0;
    end else if (pair_valid_s3) begin
      sum_q <= sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // VERDICT SEQUENCE
  // ---------------------------------------------------------------------------
  check_state_e                        state_q;
  sum_t                                block_q;
  logic         [     SHIFT_WIDTH-1:0] shift_q;
  logic         [      STEP_WIDTH-1:0] step_q;
  logic signed  [       FCW_WIDTH-1:0] integrator_q;
  logic         [                 1:0] m_log2_q;
  logic                                search_q;  // the block belongs to a cold search
  logic signed  [        XY_WIDTH-1:0] x_q;
  logic signed  [        XY_WIDTH-1:0] y_q;
  logic         [     ANGLE_WIDTH-1:0] z_q;
  logic signed  [DIFFERENCE_WIDTH-1:0] difference_q;
  logic                                normalized;
  logic                                last_step;
  logic signed  [    VECTOR_WIDTH-1:0] vector_re;
  logic signed  [    VECTOR_WIDTH-1:0] vector_im;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                                vector_re_saturated;
  logic                                vector_im_saturated;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed  [        XY_WIDTH-1:0] start_x;
  logic signed  [        XY_WIDTH-1:0] start_y;
  logic signed  [        XY_WIDTH-1:0] x_shifted;
  logic signed  [        XY_WIDTH-1:0] y_shifted;
  logic signed  [DIFFERENCE_WIDTH-1:0] threshold;
  logic                                verdict_strobe;
  logic                                search_strobe;

  // done once either sum has lost its redundant sign bit
  assign normalized = (block_q.re[SUM_WIDTH-1] != block_q.re[SUM_WIDTH-2]) ||
      (block_q.im[SUM_WIDTH-1] != block_q.im[SUM_WIDTH-2]) ||
      (shift_q == SHIFT_WIDTH'(SHIFT_MAX));

  // The normalized sums lie within 2**34, so the rounded vector lies within
  // 2**15 and never saturates.
  bgl_round_sat #(
      .IN_WIDTH (SUM_WIDTH),
      .OUT_WIDTH(VECTOR_WIDTH),
      .SHIFT    (VECTOR_SHIFT)
  ) u_round_re (
      .value_i    (block_q.re),
      .value_o    (vector_re),
      .saturated_o(vector_re_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (SUM_WIDTH),
      .OUT_WIDTH(VECTOR_WIDTH),
      .SHIFT    (VECTOR_SHIFT)
  ) u_round_im (
      .value_i    (block_q.im),
      .value_o    (vector_im),
      .saturated_o(vector_im_saturated)
  );

  assign start_x = XY_WIDTH'(vector_re) <<< XY_FRACTION;
  assign start_y = XY_WIDTH'(vector_im) <<< XY_FRACTION;
  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> step_q;
  assign last_step = (step_q == STEP_WIDTH'(ITERATIONS - 1));

  // M of 0 acts as 2
  assign threshold = (m_log2_q == 2'd0) ? (HALF_RS >>> 1) : (HALF_RS >>> m_log2_q);
  assign verdict_strobe = (state_q == CHECK_DECIDE) && !search_q;
  assign search_strobe = (state_q == CHECK_DECIDE) && search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHECK_IDLE;
      shift_q <= '0;
      step_q  <= '0;
    end else if (clear_i) begin
      state_q <= CHECK_IDLE;
    end else begin
      unique case (state_q)
        CHECK_IDLE: begin
          if (snapshot_s3) begin
            state_q <= CHECK_NORMALIZE;
            shift_q <= '0;
          end
        end
        CHECK_NORMALIZE: begin
          if (normalized) begin
            state_q <= CHECK_ROTATE;
            step_q  <= '0;
          end else begin
            shift_q <= shift_q + 1'b1;
          end
        end
        CHECK_ROTATE: begin
          step_q <= step_q + 1'b1;
          if (last_step) begin
            state_q <= CHECK_COMPARE;
          end
        end
        CHECK_COMPARE: begin
          state_q <= CHECK_DECIDE;
        end
        default: begin
          state_q <= CHECK_IDLE;
        end
      endcase
    end
  end

  // block snapshot and normalization
  always_ff @(posedge clk_i) begin
    if (state_q == CHECK_IDLE && snapshot_s3) begin
      block_q      <= sum_next;
      integrator_q <= carrier_integrator_i;
      m_log2_q     <= m_log2_i;
      search_q     <= search_mark_s3;
    end else if (state_q == CHECK_NORMALIZE && !normalized) begin
      block_q.re <= block_q.re <<< 1;
      block_q.im <= block_q.im <<< 1;
    end
  end

  // Vectoring from the right half-plane, so the left one is turned by pi first.
  // A vector on the axis stays, so an all-zero block reads an angle of 0.
  always_ff @(posedge clk_i) begin
    if (state_q == CHECK_NORMALIZE && normalized) begin
      if (vector_re < 0) begin
        x_q <= -start_x;
        y_q <= -start_y;
        z_q <= HALF_TURN;
      end else begin
        x_q <= start_x;
        y_q <= start_y;
        z_q <= '0;
      end
    end else if (state_q == CHECK_ROTATE) begin
      if (y_q < 0) begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - ATAN[step_q];
      end else if (y_q > 0) begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + ATAN[step_q];
      end
    end
  end

  // angle against the integrator, modulo 2*pi at the integrator resolution
  always_ff @(posedge clk_i) begin
    if (state_q == CHECK_COMPARE) begin
      difference_q <= {z_q, ANGLE_SHIFT'(0)} - DIFFERENCE_WIDTH'(integrator_q);
    end
  end

  // ---------------------------------------------------------------------------
  // VERDICT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      off_o           <= 1'b0;
    end else if (clear_i) begin
      verdict_valid_o <= 1'b0;
      off_o           <= 1'b0;
    end else if (verdict_strobe) begin
      verdict_valid_o <= 1'b1;
      off_o           <= (difference_q > threshold) || (difference_q < -threshold);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_strobe_o <= 1'b0;
    end else begin
      verdict_strobe_o <= verdict_strobe && !clear_i;
    end
  end

  // ---------------------------------------------------------------------------
  // SEARCH READING
  // ---------------------------------------------------------------------------
  // During a cold search the FCW stands at base_fcw, so the angle reads the carrier's offset
  // from it. Each half is the mean angle of four quarters. Until eight quarters are in, the early
  // half stays on the first four, so the two halves overlap.
  check_angle_t                           quarter_angle_q [HISTORY_QUARTERS];
  logic         [QUARTER_COUNT_WIDTH-1:0] quarter_count_q;
  logic                                   quarter_taken_q;
  logic signed  [     HALF_SUM_WIDTH-1:0] recent_sum;
  logic signed  [     HALF_SUM_WIDTH-1:0] early_sum;
  logic                                   history_full;
  logic                                   early_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarter_count_q <= '0;
      quarter_taken_q <= 1'b0;
    end else if (clear_i) begin
      quarter_count_q <= '0;
      quarter_taken_q <= 1'b0;
    end else begin
      quarter_taken_q <= search_strobe;
      if (search_strobe && (quarter_count_q != QUARTER_COUNT_WIDTH'(HISTORY_QUARTERS))) begin
        quarter_count_q <= quarter_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_strobe) begin
      quarter_angle_q[0] <= z_q;
      for (int unsigned index = 1; index < HISTORY_QUARTERS; index++) begin
        quarter_angle_q[index] <= quarter_angle_q[index-1];
      end
    end
  end

  always_comb begin
    recent_sum = '0;
    early_sum  = '0;
    for (int unsigned index = 0; index < HALF_QUARTERS; index++) begin
      recent_sum = recent_sum + HALF_SUM_WIDTH'(signed'(quarter_angle_q[index]));
      early_sum  = early_sum + HALF_SUM_WIDTH'(signed'(quarter_angle_q[index+HALF_QUARTERS]));
    end
  end

  assign history_full = (quarter_count_q == QUARTER_COUNT_WIDTH'(HISTORY_QUARTERS));
  assign early_first  = (quarter_count_q == QUARTER_COUNT_WIDTH'(HALF_QUARTERS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_o  <= 1'b0;
      search_recent_o <= '0;
      search_early_o  <= '0;
    end else if (clear_i) begin
      search_valid_o  <= 1'b0;
      search_recent_o <= '0;
      search_early_o  <= '0;
    end else if (quarter_taken_q) begin
      search_valid_o  <= (quarter_count_q >= QUARTER_COUNT_WIDTH'(SEARCH_MIN_QUARTERS));
      search_recent_o <= check_angle_t'(recent_sum >>> $clog2(HALF_QUARTERS));
      if (history_full) begin
        search_early_o <= check_angle_t'(early_sum >>> $clog2(HALF_QUARTERS));
      end else if (early_first) begin
        search_early_o <= check_angle_t'(recent_sum >>> $clog2(HALF_QUARTERS));
      end
    end
  end

endmodule
