// Feedforward M-th power seed of the carrier loop and its lock detector.
module bgl_crec_seed
  import bgl_pkg::*;
#(
    parameter int unsigned GENERATION_WIDTH = 4,
    parameter int unsigned NCO_FRACTION = 14
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic        [                 4:0] seed_log2_i,
    input  logic        [                15:0] lock_threshold_i,
    input  logic        [                 3:0] lock_enter_i,
    input  logic        [                 3:0] lock_leave_i,
    input  logic                               reseed_i,
    input  logic                               warm_i,
    input  logic        [       FCW_WIDTH-1:0] rate_bound_i,
    input  logic                               lock_clear_i,
    // symbols at loop stage 2
    input  logic                               symbol_valid_i,
    input  logic                               symbol_seed_start_i,
    input  logic                               symbol_freeze_i,
    input  mod_e                               symbol_modulation_i,
    input  logic                               symbol_lock_hold_i,
    input  logic        [     PHASE_WIDTH-1:0] symbol_psi_i,
    input  logic        [    SAMPLE_WIDTH-1:0] symbol_magnitude_i,
    output logic                               seed_apply_o,
    output logic                               loop_run_o,
    output logic signed [       FCW_WIDTH-1:0] correction_o,
    output logic signed [       FCW_WIDTH-1:0] rate_o,
    // block averages through the shared CORDIC
    output logic                               request_valid_o,
    output cplx_t                              request_o,
    output logic                               request_block_o,
    output logic        [GENERATION_WIDTH-1:0] request_generation_o,
    input  logic                               request_taken_i,
    input  logic                               result_valid_i,
    input  logic                               result_block_i,
    input  logic        [GENERATION_WIDTH-1:0] result_generation_i,
    input  logic        [     PHASE_WIDTH-1:0] result_phase_i,
    output logic                               lock_o,
    output logic                               lock_steady_o,
    output logic                               saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned SEED_MAX_LOG2 = 5;
  localparam int unsigned SEED_APPLY_SYMBOLS = 8;  // symbols from the last seed symbol to the jump
  localparam int unsigned SEED_COUNT_WIDTH = SEED_MAX_LOG2 + 1;
  localparam int unsigned SEED_TERM_WIDTH = SAMPLE_WIDTH;
  localparam int unsigned SEED_SUM_WIDTH = SEED_TERM_WIDTH + SEED_MAX_LOG2 + 1;
  localparam int unsigned SEED_SCALED_WIDTH = SEED_SUM_WIDTH + SEED_MAX_LOG2;
  localparam int unsigned TRIG_WIDTH = 16;  // cosine and sine, Q1.15
  localparam int unsigned TRIG_PRODUCT_WIDTH = SAMPLE_WIDTH + 1 + TRIG_WIDTH;
  localparam int unsigned LOCK_WINDOW_LOG2 = 5;

  typedef logic [GENERATION_WIDTH-1:0] generation_t;

  typedef struct packed {
    logic                    take;        // seed term
    logic                    lock;        // lock detector term
    logic                    first;
    logic                    last;
    logic                    block;
    generation_t             generation;
    logic [1:0]              log2m;
    logic [1:0]              quadrant;
    logic [7:0]              address;
    logic [SAMPLE_WIDTH-1:0] magnitude;
  } term_address_t;

  typedef struct packed {
    logic                         take;
    logic                         lock;
    logic                         first;
    logic                         last;
    logic                         block;
    generation_t                  generation;
    logic [1:0]                   log2m;
    logic [1:0]                   quadrant;
    logic signed [TRIG_WIDTH-1:0] cos_direct;
    logic signed [TRIG_WIDTH-1:0] cos_mirror;
    logic [SAMPLE_WIDTH-1:0]      magnitude;
  } term_rom_t;

  typedef struct packed {
    logic                         take;
    logic                         lock;
    logic                         first;
    logic                         last;
    logic                         block;
    generation_t                  generation;
    logic [1:0]                   log2m;
    logic signed [TRIG_WIDTH-1:0] cosine;
    logic signed [TRIG_WIDTH-1:0] sine;
    logic [SAMPLE_WIDTH-1:0]      magnitude;
  } term_trig_t;

  typedef struct packed {
    logic                                 take;
    logic                                 first;
    logic                                 last;
    logic                                 block;
    generation_t                          generation;
    logic [1:0]                           log2m;
    logic signed [TRIG_PRODUCT_WIDTH-1:0] re;
    logic signed [TRIG_PRODUCT_WIDTH-1:0] im;
  } term_product_t;

  typedef struct packed {
    logic                              take;
    logic                              first;
    logic                              last;
    logic                              block;
    generation_t                       generation;
    logic [1:0]                        log2m;
    logic signed [SEED_TERM_WIDTH-1:0] re;
    logic signed [SEED_TERM_WIDTH-1:0] im;
  } term_t;

  typedef enum logic [2:0] {
    SEED_ARMED,    // waiting for the first symbol after a reseed
    SEED_IDLE,     // waiting for a clean symbol after an interrupted block
    SEED_COLLECT,  // two blocks of 1 << seed_log2 symbols
    SEED_WAIT,     // block angles in the CORDIC
    SEED_TRACK     // decision-directed loop running
  } seed_state_e;

  function automatic logic [1:0] modulation_log2m(mod_e modulation);
    return (modulation == MOD_RSVD) ? 2'd3 : 2'(modulation) + 2'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  seed_state_e                        seed_state_q;
  seed_state_e                        seed_state_d;
  logic        [SEED_COUNT_WIDTH-1:0] seed_count_q;
  logic        [SEED_COUNT_WIDTH-1:0] seed_count_d;
  logic        [SEED_COUNT_WIDTH-1:0] seed_index;
  logic        [SEED_COUNT_WIDTH-1:0] seed_last_index;
  logic        [                 2:0] seed_log2_q;
  logic        [                 2:0] seed_log2_cfg;
  logic        [                 2:0] seed_log2_now;
  generation_t                        seed_generation_q;
  logic                               seed_take;
  logic                               seed_attempt;
  logic                               seed_apply;
  logic                               seed_ready_q;
  logic                               seed_warm_q;
  logic signed [       FCW_WIDTH-1:0] seed_correction_q;
  logic signed [       FCW_WIDTH-1:0] seed_rate_q;
  logic                               loop_run;
  logic                               seed_request_q;
  logic                               seed_request_block_q;
  generation_t                        seed_request_generation_q;
  cplx_t                              seed_average_q;

  // ---------------------------------------------------------------------------
  // SEED CONTROL
  // ---------------------------------------------------------------------------
  assign seed_log2_cfg   = (seed_log2_i > 5'(SEED_MAX_LOG2)) ? 3'(SEED_MAX_LOG2) : seed_log2_i[2:0];
  assign seed_log2_now   = seed_attempt ? seed_log2_cfg : seed_log2_q;
  // an attempt starts at index 0, which is never the last of two blocks, so the latched length
  // serves for the compare
  assign seed_last_index = SEED_COUNT_WIDTH'((2 << seed_log2_q) - 1);

  always_comb begin
    seed_state_d = seed_state_q;
    seed_count_d = seed_count_q;
    seed_take    = 1'b0;
    seed_attempt = 1'b0;
    seed_apply   = 1'b0;
    seed_index   = seed_count_q;

    if (symbol_valid_i) begin
      unique case (seed_state_q)
        SEED_ARMED: begin
          if (symbol_seed_start_i) begin
            if (symbol_freeze_i) begin
              seed_state_d = SEED_IDLE;
            end else begin
              seed_attempt = 1'b1;
            end
          end
        end
        SEED_IDLE: begin
          seed_attempt = !symbol_freeze_i;
        end
        SEED_COLLECT: begin
          if (symbol_freeze_i) begin
            seed_state_d = SEED_IDLE;
          end else begin
            seed_take = 1'b1;
          end
        end
        SEED_WAIT: begin
          // every symbol counts here, because the NCO moves on all of them
          seed_count_d = seed_count_q + 1'b1;
          if (seed_count_d == SEED_COUNT_WIDTH'(SEED_APPLY_SYMBOLS)) begin
            if (seed_ready_q) begin
              seed_apply   = 1'b1;
              seed_state_d = SEED_TRACK;
            end else begin
              seed_state_d = SEED_IDLE;
            end
          end
        end
        default: begin
        end
      endcase

      if (seed_attempt) begin
        seed_take  = 1'b1;
        seed_index = '0;
      end

      if (seed_take) begin
        if (seed_index == seed_last_index) begin
          seed_state_d = SEED_WAIT;
          seed_count_d = '0;
        end else begin
          seed_state_d = SEED_COLLECT;
          seed_count_d = seed_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_state_q      <= SEED_ARMED;
      seed_count_q      <= '0;
      seed_log2_q       <= '0;
      seed_generation_q <= '0;
      seed_warm_q       <= 1'b0;
    end else if (reseed_i) begin
      seed_state_q      <= SEED_ARMED;
      seed_count_q      <= '0;
      seed_generation_q <= seed_generation_q + 1'b1;
      seed_warm_q       <= warm_i;
    end else if (symbol_valid_i) begin
      seed_state_q <= seed_state_d;
      seed_count_q <= seed_count_d;
      if (seed_attempt) begin
        seed_log2_q       <= seed_log2_cfg;
        seed_generation_q <= seed_generation_q + 1'b1;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // SEED AND LOCK TERMS
  // ---------------------------------------------------------------------------
  // r * exp(j*M*psi) for the seed and cos(M*psi) for the lock detector
  term_address_t                       term_address_q;
  term_rom_t                           term_rom_q;
  term_trig_t                          term_trig_q;
  term_product_t                       term_product_q;
  term_t                               term_q;
  logic          [                4:0] term_valid_q;
  // bits below the ROM address are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    PHASE_WIDTH-1:0] m_psi;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed   [     TRIG_WIDTH-1:0] rom_direct;
  logic signed   [     TRIG_WIDTH-1:0] rom_mirror;
  logic signed   [SEED_TERM_WIDTH-1:0] term_re;
  logic signed   [SEED_TERM_WIDTH-1:0] term_im;
  logic                                term_re_saturated;
  logic                                term_im_saturated;

  assign m_psi = symbol_psi_i << modulation_log2m(symbol_modulation_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= '0;
    end else begin
      term_valid_q <= {term_valid_q[3:0], symbol_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      term_address_q.take <= seed_take;
      term_address_q.lock <= loop_run && !symbol_lock_hold_i;
      term_address_q.first      <= seed_take && (seed_index[SEED_MAX_LOG2-1:0] &
          SEED_MAX_LOG2'((1 << seed_log2_now) - 1)) == '0;
      term_address_q.last       <= seed_take && (seed_index[SEED_MAX_LOG2-1:0] &
          SEED_MAX_LOG2'((1 << seed_log2_now) - 1)) == SEED_MAX_LOG2'((1 << seed_log2_now) - 1);
      term_address_q.block <= (seed_index >> seed_log2_now) != '0;
      term_address_q.generation <= seed_attempt ? seed_generation_q + 1'b1 : seed_generation_q;
      term_address_q.log2m <= modulation_log2m(symbol_modulation_i);
      term_address_q.quadrant <= m_psi[PHASE_WIDTH-1-:2];
      term_address_q.address <= m_psi[PHASE_WIDTH-3-:8];
      term_address_q.magnitude <= symbol_magnitude_i;
    end
  end

  // ROM read
  bgl_cos_rom u_cos_rom_direct (
      .addr_i(term_address_q.address),
      .cos_o (rom_direct)
  );

  bgl_cos_rom u_cos_rom_mirror (
      .addr_i(~term_address_q.address),
      .cos_o (rom_mirror)
  );

  always_ff @(posedge clk_i) begin
    if (term_valid_q[0]) begin
      term_rom_q.take       <= term_address_q.take;
      term_rom_q.lock       <= term_address_q.lock;
      term_rom_q.first      <= term_address_q.first;
      term_rom_q.last       <= term_address_q.last;
      term_rom_q.block      <= term_address_q.block;
      term_rom_q.generation <= term_address_q.generation;
      term_rom_q.log2m      <= term_address_q.log2m;
      term_rom_q.quadrant   <= term_address_q.quadrant;
      term_rom_q.cos_direct <= rom_direct;
      term_rom_q.cos_mirror <= rom_mirror;
      term_rom_q.magnitude  <= term_address_q.magnitude;
    end
  end

  // quadrant
  always_ff @(posedge clk_i) begin
    if (term_valid_q[1]) begin
      term_trig_q.take       <= term_rom_q.take;
      term_trig_q.lock       <= term_rom_q.lock;
      term_trig_q.first      <= term_rom_q.first;
      term_trig_q.last       <= term_rom_q.last;
      term_trig_q.block      <= term_rom_q.block;
      term_trig_q.generation <= term_rom_q.generation;
      term_trig_q.log2m      <= term_rom_q.log2m;
      term_trig_q.magnitude  <= term_rom_q.magnitude;
      unique case (term_rom_q.quadrant)
        2'd0: begin
          term_trig_q.cosine <= term_rom_q.cos_direct;
          term_trig_q.sine   <= term_rom_q.cos_mirror;
        end
        2'd1: begin
          term_trig_q.cosine <= -term_rom_q.cos_mirror;
          term_trig_q.sine   <= term_rom_q.cos_direct;
        end
        2'd2: begin
          term_trig_q.cosine <= -term_rom_q.cos_direct;
          term_trig_q.sine   <= -term_rom_q.cos_mirror;
        end
        default: begin
          term_trig_q.cosine <= term_rom_q.cos_mirror;
          term_trig_q.sine   <= -term_rom_q.cos_direct;
        end
      endcase
    end
  end

  // magnitude weighting
  always_ff @(posedge clk_i) begin
    if (term_valid_q[2]) begin
      term_product_q.take       <= term_trig_q.take;
      term_product_q.first      <= term_trig_q.first;
      term_product_q.last       <= term_trig_q.last;
      term_product_q.block      <= term_trig_q.block;
      term_product_q.generation <= term_trig_q.generation;
      term_product_q.log2m      <= term_trig_q.log2m;
      term_product_q.re         <= signed'({1'b0, term_trig_q.magnitude}) * term_trig_q.cosine;
      term_product_q.im         <= signed'({1'b0, term_trig_q.magnitude}) * term_trig_q.sine;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (TRIG_PRODUCT_WIDTH),
      .OUT_WIDTH(SEED_TERM_WIDTH),
      .SHIFT    (TRIG_WIDTH)
  ) u_round_term_re (
      .value_i    (term_product_q.re),
      .value_o    (term_re),
      .saturated_o(term_re_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (TRIG_PRODUCT_WIDTH),
      .OUT_WIDTH(SEED_TERM_WIDTH),
      .SHIFT    (TRIG_WIDTH)
  ) u_round_term_im (
      .value_i    (term_product_q.im),
      .value_o    (term_im),
      .saturated_o(term_im_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (term_valid_q[3]) begin
      term_q.take       <= term_product_q.take;
      term_q.first      <= term_product_q.first;
      term_q.last       <= term_product_q.last;
      term_q.block      <= term_product_q.block;
      term_q.generation <= term_product_q.generation;
      term_q.log2m      <= term_product_q.log2m;
      term_q.re         <= term_re;
      term_q.im         <= term_im;
    end
  end

  // ---------------------------------------------------------------------------
  // SEED ACCUMULATION AND BLOCK AVERAGE
  // ---------------------------------------------------------------------------
  logic signed [   SEED_SUM_WIDTH-1:0] seed_sum_re_q;
  logic signed [   SEED_SUM_WIDTH-1:0] seed_sum_im_q;
  logic signed [   SEED_SUM_WIDTH-1:0] seed_sum_re_next;
  logic signed [   SEED_SUM_WIDTH-1:0] seed_sum_im_next;
  logic                                seed_block_done_q;
  logic                                seed_done_block_q;
  generation_t                         seed_done_generation_q;
  logic        [                  1:0] seed_log2m_q;
  logic                                seed_term_take;
  logic signed [SEED_SCALED_WIDTH-1:0] seed_scaled_re;
  logic signed [SEED_SCALED_WIDTH-1:0] seed_scaled_im;
  logic signed [     SAMPLE_WIDTH-1:0] seed_average_re;
  logic signed [     SAMPLE_WIDTH-1:0] seed_average_im;
  logic                                seed_average_re_saturated;
  logic                                seed_average_im_saturated;

  assign seed_term_take = term_valid_q[4] && term_q.take &&
      (term_q.generation == seed_generation_q);
  assign seed_sum_re_next = term_q.first ? SEED_SUM_WIDTH'(term_q.re) :
      seed_sum_re_q + SEED_SUM_WIDTH'(term_q.re);
  assign seed_sum_im_next = term_q.first ? SEED_SUM_WIDTH'(term_q.im) :
      seed_sum_im_q + SEED_SUM_WIDTH'(term_q.im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_block_done_q <= 1'b0;
    end else begin
      seed_block_done_q <= seed_term_take && term_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_term_take) begin
      seed_sum_re_q          <= seed_sum_re_next;
      seed_sum_im_q          <= seed_sum_im_next;
      seed_done_block_q      <= term_q.block;
      seed_done_generation_q <= term_q.generation;
      seed_log2m_q           <= term_q.log2m;
    end
  end

  // average over the block; the shift is the block length
  assign seed_scaled_re = SEED_SCALED_WIDTH'(seed_sum_re_q) <<< (3'(SEED_MAX_LOG2) - seed_log2_q);
  assign seed_scaled_im = SEED_SCALED_WIDTH'(seed_sum_im_q) <<< (3'(SEED_MAX_LOG2) - seed_log2_q);

  bgl_round_sat #(
      .IN_WIDTH (SEED_SCALED_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (SEED_MAX_LOG2)
  ) u_round_average_re (
      .value_i    (seed_scaled_re),
      .value_o    (seed_average_re),
      .saturated_o(seed_average_re_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (SEED_SCALED_WIDTH),
      .OUT_WIDTH(SAMPLE_WIDTH),
      .SHIFT    (SEED_MAX_LOG2)
  ) u_round_average_im (
      .value_i    (seed_scaled_im),
      .value_o    (seed_average_im),
      .saturated_o(seed_average_im_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_request_q            <= 1'b0;
      seed_request_block_q      <= 1'b0;
      seed_request_generation_q <= '0;
      seed_average_q            <= '0;
    end else if (seed_block_done_q) begin
      seed_request_q            <= 1'b1;
      seed_request_block_q      <= seed_done_block_q;
      seed_request_generation_q <= seed_done_generation_q;
      seed_average_q.re         <= seed_average_re;
      seed_average_q.im         <= seed_average_im;
    end else if (request_taken_i) begin
      seed_request_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // WARM RATE LIMIT
  // ---------------------------------------------------------------------------
  // The warm form clamps the block change of the M-th power angle instead of the rate, so the
  // phase jump and the integrator both take the clamped rate. One LSB of the change is
  // 2**NCO_FRACTION / (M * N) FCW units of rate, and the limit is rounded down so that the rate
  // stays inside the bound.
  localparam int unsigned LIMIT_WIDTH = PHASE_WIDTH - 1;

  logic [  FCW_WIDTH-1:0] seed_limit_wide;
  logic [LIMIT_WIDTH-1:0] seed_limit_q;

  assign seed_limit_wide = rate_bound_i >> (NCO_FRACTION - 32'(seed_log2_q) - 32'(seed_log2m_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_limit_q <= '0;
    end else if (seed_block_done_q) begin
      seed_limit_q <= (seed_limit_wide > FCW_WIDTH'({LIMIT_WIDTH{1'b1}})) ? '1 :
          seed_limit_wide[LIMIT_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // SEED PHASE AND RATE
  // ---------------------------------------------------------------------------
  // Angles are of the M-th power, so dividing by M is a shift. The rate is the block-to-block
  // change over the block length. The phase jump moves the NCO from the middle of block 1 to the
  // symbol after the one it is applied on, SEED_APPLY_SYMBOLS after block 1 ends.
  logic                          seed_result;
  logic        [PHASE_WIDTH-1:0] seed_phase0_q;
  logic                          seed_angle_valid_q;
  generation_t                   seed_angle_generation_q;
  logic signed [  FCW_WIDTH-1:0] seed_angle_q;
  logic signed [  FCW_WIDTH-1:0] seed_block_change_q;
  logic                          seed_partial_valid_q;
  generation_t                   seed_partial_generation_q;
  logic signed [  FCW_WIDTH-1:0] seed_partial_q;
  logic signed [  FCW_WIDTH-1:0] seed_block_rate_q;
  logic signed [PHASE_WIDTH-1:0] seed_change;
  logic signed [PHASE_WIDTH-1:0] seed_change_limited;
  logic signed [PHASE_WIDTH-1:0] seed_limit_high;
  logic signed [PHASE_WIDTH-1:0] seed_limit_low;

  assign seed_result = result_valid_i && (result_generation_i == seed_generation_q);
  assign seed_change = signed'(result_phase_i - seed_phase0_q);
  assign seed_limit_high = signed'({1'b0, seed_limit_q});
  assign seed_limit_low = -seed_limit_high;

  always_comb begin
    seed_change_limited = seed_change;
    if (seed_warm_q && seed_change > seed_limit_high) begin
      seed_change_limited = seed_limit_high;
    end else if (seed_warm_q && seed_change < seed_limit_low) begin
      seed_change_limited = seed_limit_low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_angle_valid_q   <= 1'b0;
      seed_partial_valid_q <= 1'b0;
      seed_ready_q         <= 1'b0;
    end else begin
      seed_angle_valid_q   <= seed_result && result_block_i;
      seed_partial_valid_q <= seed_angle_valid_q;
      if (seed_attempt || reseed_i) begin
        seed_ready_q <= 1'b0;
      end else if (seed_partial_valid_q && (seed_partial_generation_q == seed_generation_q)) begin
        seed_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_result && !result_block_i) begin
      seed_phase0_q <= result_phase_i;
    end
    if (seed_result && result_block_i) begin
      seed_angle_generation_q <= result_generation_i;
      seed_angle_q <= (FCW_WIDTH'(signed'(result_phase_i)) <<< NCO_FRACTION) >>> seed_log2m_q;
      seed_block_change_q <= (FCW_WIDTH'(seed_change_limited) <<< NCO_FRACTION) >>> seed_log2m_q;
    end
    if (seed_angle_valid_q) begin
      seed_partial_generation_q <= seed_angle_generation_q;
      seed_partial_q            <= seed_angle_q + (seed_block_change_q >>> 1);
      seed_block_rate_q         <= seed_block_change_q >>> seed_log2_q;
    end
    if (seed_partial_valid_q) begin
      seed_correction_q <= seed_partial_q + ((seed_block_rate_q <<< $clog2(
          SEED_APPLY_SYMBOLS
      )) + (seed_block_rate_q >>> 1));
      seed_rate_q <= seed_block_rate_q;
    end
  end

  // ---------------------------------------------------------------------------
  // LOCK DETECTOR
  // ---------------------------------------------------------------------------
  // cos(M * error) from the seed table, summed from the seed jump on
  bgl_crec_lock #(
      .TERM_WIDTH (TRIG_WIDTH),
      .WINDOW_LOG2(LOCK_WINDOW_LOG2)
  ) u_lock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .threshold_i (lock_threshold_i),
      .enter_i     (lock_enter_i),
      .leave_i     (lock_leave_i),
      .clear_i     ((seed_state_q != SEED_TRACK) || lock_clear_i),
      .term_valid_i(term_valid_q[2] && term_trig_q.lock),
      .term_i      (term_trig_q.cosine),
      .lock_o      (lock_o),
      .steady_o    (lock_steady_o)
  );


  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign loop_run             = (seed_state_q == SEED_TRACK) && !symbol_freeze_i;
  assign loop_run_o           = loop_run;
  assign seed_apply_o         = seed_apply;
  assign correction_o         = seed_correction_q;
  assign rate_o               = seed_rate_q;
  assign request_valid_o      = seed_request_q;
  assign request_o            = seed_average_q;
  assign request_block_o      = seed_request_block_q;
  assign request_generation_o = seed_request_generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= (term_valid_q[3] && term_product_q.take &&
                     (term_re_saturated || term_im_saturated)) ||
          (seed_block_done_q && (seed_average_re_saturated || seed_average_im_saturated));
    end
  end

endmodule
