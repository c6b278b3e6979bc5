// Carrier recovery in the phase domain with a feedforward seed and a decision-directed loop.
module bgl_carrier_rec
  import bgl_pkg::*;
#(
    // symbols between a reseed and the first symbol the seed may use
    parameter int unsigned SEED_DELAY_SYMBOLS = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  carrier_cfg_t                    cfg_i,
    input  logic                            symbol_valid_i,
    input  symbol_t                         symbol_i,
    input  logic                            fs_crec_desc_valid_i,
    input  section_desc_t                   fs_crec_desc_i,
    input  logic                            acq_crec_reseed_i,
    input  logic                            acq_crec_gear_i,
    input  logic                            acq_crec_hold_i,
    input  logic                            acq_crec_lock_clear_i,
    input  mod_e                            acq_crec_m_hunt_i,
    input  logic                            acq_crec_seed_warm_i,
    input  logic            [FCW_WIDTH-1:0] acq_crec_rate_bound_i,
    input  logic                            acq_crec_step_valid_i,
    input  logic signed     [FCW_WIDTH-1:0] acq_crec_step_i,
    output logic                            crec_demap_valid_o,
    output carrier_symbol_t                 crec_demap_symbol_o,
    output logic                            crec_acq_lock_o,
    output logic                            crec_acq_steady_o,
    output logic signed     [FCW_WIDTH-1:0] crec_acq_integrator_o,
    output phase_t                          crec_fs_phase_o,
    output logic                            crec_fs_hold_o,
    output logic                            crec_ingest_decision_valid_o,
    output phase_t                          crec_ingest_decision_phase_o,
    output logic            [          3:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned NCO_WIDTH = 30;  // 2*pi = 2**30, so the integrator is in FCW units
  localparam int unsigned NCO_FRACTION = NCO_WIDTH - PHASE_WIDTH;
  localparam int unsigned ERROR_WIDTH = PHASE_WIDTH - 1;  // BPSK error is the widest
  localparam int unsigned PRODUCT_WIDTH = ERROR_WIDTH + 5;
  localparam int unsigned GAIN_SHIFT_MAX = 31;
  localparam int unsigned GAIN_FRACTION = GAIN_SHIFT_MAX - NCO_FRACTION;
  localparam int unsigned GAIN_WIDE_WIDTH = PRODUCT_WIDTH + GAIN_SHIFT_MAX;
  localparam int unsigned INTEGRATOR_SUM_WIDTH = FCW_WIDTH + 2;
  localparam int unsigned LOOP_WIDTH = FCW_WIDTH - 1;  // +-1 cycle per symbol, sign-extended

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_WIDTH = $bits(section_desc_t);

  localparam int unsigned SEED_GENERATION_WIDTH = 4;
  localparam int unsigned SEED_DELAY_WIDTH = $clog2(SEED_DELAY_SYMBOLS + 1) + 1;

  typedef logic [NCO_WIDTH-1:0] nco_phase_t;
  typedef logic [SEED_GENERATION_WIDTH-1:0] generation_t;

  // travels with each CORDIC operation
  typedef struct packed {
    seq_t        seq;
    logic        blocked;
    logic        freeze;           // hold or blocked: no loop update
    logic        gear;             // 0 acquisition, 1 tracking
    logic        unconfirmed;
    section_e    section;
    mod_e        modulation;
    logic        order_unknown;    // fallback M = 8, lock detector held
    logic [2:0]  rotation;         // pi/4 steps added to the NCO at this symbol
    logic        seed_start;       // first symbol after a reseed
    logic        step;             // takes the pending FCW step
    logic        seed_op;          // a seed block average, not a symbol
    logic        seed_block;
    generation_t seed_generation;
  } tag_t;

  typedef struct packed {
    tag_t                            tag;
    logic [PHASE_WIDTH-1:0]          psi;
    logic [SAMPLE_WIDTH-1:0]         magnitude;
    logic signed [PRODUCT_WIDTH-1:0] product_p;
    logic signed [PRODUCT_WIDTH-1:0] product_i;
    nco_phase_t                      nco_predicted;
    logic signed [FCW_WIDTH:0]       integrator_stepped;
  } loop_stage1_t;

  typedef struct packed {
    nco_phase_t                  nco_predicted;
    logic signed [FCW_WIDTH:0]   integrator_stepped;
    logic signed [FCW_WIDTH-1:0] proportional;
    logic signed [FCW_WIDTH-1:0] increment;
  } loop_stage2_t;

  // phase error modulo 2*pi/M, taken from the low bits
  function automatic logic signed [ERROR_WIDTH-1:0] wrap_error(logic [PHASE_WIDTH-2:0] phase,
                                                               mod_e modulation);
    unique case (modulation)
      MOD_BPSK: return ERROR_WIDTH'(signed'(phase[PHASE_WIDTH-2:0]));
      MOD_QPSK: return ERROR_WIDTH'(signed'(phase[PHASE_WIDTH-3:0]));
      default:  return ERROR_WIDTH'(signed'(phase[PHASE_WIDTH-4:0]));
    endcase
  endfunction

  function automatic logic [1:0] modulation_log2m(mod_e modulation);
    unique case (modulation)
      MOD_BPSK: return 2'd1;
      MOD_QPSK: return 2'd2;
      default:  return 2'd3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  // the FIFO's ready and count are only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     desc_fifo_ready;
  logic          [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     desc_head_valid;
  logic          [          DESC_WIDTH-1:0] desc_head_bits;
  section_desc_t                            desc_head;
  logic                                     desc_apply;

  section_e                                 section_q;
  mod_e                                     modulation_q;
  logic                                     order_unknown_q;
  logic                                     unconfirmed_q;
  logic                                     reseed_pending_q;
  logic          [    SEED_DELAY_WIDTH-1:0] reseed_wait_q;
  logic                                     reseed_due;
  logic                                     step_pending_q;
  logic signed   [           FCW_WIDTH-1:0] step_value_q;
  mod_e                                     hunt_modulation;
  tag_t                                     entry_tag;
  logic                                     entry_confirm;
  logic                                     track_gear_q;  // the tracking gear asked for is taken
  logic                                     loop_gear;

  logic                                     cordic_in_valid;
  cplx_t                                    cordic_in;
  tag_t                                     cordic_in_tag;
  logic                                     cordic_out_valid;
  logic          [        SAMPLE_WIDTH-1:0] cordic_magnitude;
  logic          [         PHASE_WIDTH-1:0] cordic_phase;
  tag_t                                     cordic_out_tag;
  logic                                     cordic_saturate;

  nco_phase_t                               nco_q;
  logic          [         PHASE_WIDTH-1:0] nco_rounded_q;
  logic signed   [           FCW_WIDTH-1:0] integrator_q;

  logic                                     loop_symbol;
  loop_stage1_t                             stage1;
  loop_stage1_t                             stage1_q;
  logic                                     stage1_valid_q;
  logic                                     stage1_kill_q;
  loop_stage2_t                             stage2_q;
  logic                                     stage2_valid_q;
  logic                                     stage2_kill_q;

  logic                                     seed_apply;
  logic signed   [           FCW_WIDTH-1:0] seed_correction;
  logic signed   [           FCW_WIDTH-1:0] seed_rate;
  logic                                     loop_run;
  logic                                     seed_request;
  logic                                     seed_request_block;
  generation_t                              seed_request_generation;
  cplx_t                                    seed_average;
  logic                                     seed_saturate;

  // ---------------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------------
  bgl_fifo #(
      .WIDTH(DESC_WIDTH),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fs_crec_desc_valid_i),
      .in_ready_o (desc_fifo_ready),
      .in_data_i  (fs_crec_desc_i),
      .out_valid_o(desc_head_valid),
      .out_ready_i(desc_apply),
      .out_data_o (desc_head_bits),
      .count_o    (desc_count)
  );

  assign desc_head = section_desc_t'(desc_head_bits);
  assign desc_apply = symbol_valid_i && desc_head_valid && seq_reached(
      symbol_i.seq, desc_head.start_seq
  );

  // ---------------------------------------------------------------------------
  // SYMBOL ENTRY
  // ---------------------------------------------------------------------------
  assign hunt_modulation = (acq_crec_m_hunt_i == MOD_RSVD) ? MOD_8PSK : acq_crec_m_hunt_i;

  always_comb begin
    entry_tag               = '0;
    entry_tag.seq           = symbol_i.seq;
    entry_tag.blocked       = symbol_i.blocked;
    entry_tag.freeze        = symbol_i.blocked || acq_crec_hold_i;
    entry_tag.section       = section_q;
    entry_tag.modulation    = (section_q == SEC_HUNT) ? hunt_modulation : modulation_q;
    entry_tag.order_unknown = (section_q != SEC_HUNT) && order_unknown_q;
    entry_tag.seed_start    = reseed_due;
    entry_tag.step          = (step_pending_q || acq_crec_step_valid_i) && !acq_crec_reseed_i;
    entry_confirm           = 1'b0;

    if (desc_apply) begin
      entry_tag.section  = desc_head.section;
      entry_tag.rotation = desc_head.rotation;
      entry_confirm      = desc_head.confirm;
      unique case (desc_head.section)
        SEC_HUNT: begin
          entry_tag.modulation    = hunt_modulation;
          entry_tag.order_unknown = 1'b0;
        end
        SEC_UW: begin
          entry_tag.modulation    = modulation_q;
          entry_tag.order_unknown = order_unknown_q;
        end
        SEC_HEADER: begin
          entry_tag.modulation    = MOD_BPSK;
          entry_tag.order_unknown = 1'b0;
        end
        default: begin
          entry_tag.modulation = (desc_head.modulation == MOD_RSVD) ? MOD_8PSK :
              desc_head.modulation;
          entry_tag.order_unknown = desc_head.modulation == MOD_RSVD;
        end
      endcase
    end

    entry_tag.unconfirmed = acq_crec_reseed_i || (unconfirmed_q && !entry_confirm);
  end

  // The seed waits until the symbols derotated before the reseed have passed, so that an FCW
  // moved together with the reseed does not reach the seed blocks.
  assign reseed_due = (reseed_pending_q && reseed_wait_q == '0 && !acq_crec_reseed_i) ||
      (acq_crec_reseed_i && SEED_DELAY_SYMBOLS == 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      section_q        <= SEC_HUNT;
      modulation_q     <= MOD_BPSK;
      order_unknown_q  <= 1'b0;
      unconfirmed_q    <= 1'b1;
      reseed_pending_q <= 1'b1;
      reseed_wait_q    <= '0;
      step_pending_q   <= 1'b0;
      step_value_q     <= '0;
    end else begin
      if (symbol_valid_i) begin
        section_q       <= entry_tag.section;
        modulation_q    <= entry_tag.modulation;
        order_unknown_q <= entry_tag.order_unknown;
      end

      if (acq_crec_reseed_i) begin
        unconfirmed_q <= 1'b1;
      end else if (symbol_valid_i && entry_confirm) begin
        unconfirmed_q <= 1'b0;
      end

      if (acq_crec_reseed_i) begin
        reseed_pending_q <= !(symbol_valid_i && SEED_DELAY_SYMBOLS == 0);
        reseed_wait_q    <= (symbol_valid_i && SEED_DELAY_SYMBOLS != 0) ?
            SEED_DELAY_WIDTH'(SEED_DELAY_SYMBOLS - 1) : SEED_DELAY_WIDTH'(SEED_DELAY_SYMBOLS);
      end else if (symbol_valid_i && reseed_pending_q) begin
        if (reseed_wait_q == '0) begin
          reseed_pending_q <= 1'b0;
        end else begin
          reseed_wait_q <= reseed_wait_q - 1'b1;
        end
      end

      // a reseed clears the integrator, so a step not yet taken is dropped with it
      if (symbol_valid_i || acq_crec_reseed_i) begin
        step_pending_q <= 1'b0;
      end else if (acq_crec_step_valid_i) begin
        step_pending_q <= 1'b1;
      end

      if (acq_crec_step_valid_i) begin
        step_value_q <= acq_crec_step_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  // A seed block average borrows the CORDIC in a cycle without a symbol. Symbols are at least
  // three cycles apart, so a request waits at most one cycle.
  logic seed_issue;

  assign seed_issue      = seed_request && !symbol_valid_i;
  assign cordic_in_valid = symbol_valid_i || seed_issue;

  always_comb begin
    cordic_in     = symbol_i.iq;
    cordic_in_tag = entry_tag;
    if (!symbol_valid_i) begin
      cordic_in                     = seed_average;
      cordic_in_tag                 = '0;
      cordic_in_tag.seed_op         = 1'b1;
      cordic_in_tag.seed_block      = seed_request_block;
      cordic_in_tag.seed_generation = seed_request_generation;
    end
  end

  bgl_cordic #(
      .USER_WIDTH($bits(tag_t))
  ) u_cordic (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (cordic_in_valid),
      .in_i           (cordic_in),
      .in_user_i      (cordic_in_tag),
      .out_valid_o    (cordic_out_valid),
      .out_magnitude_o(cordic_magnitude),
      .out_phase_o    (cordic_phase),
      .out_user_o     (cordic_out_tag),
      .saturate_o     (cordic_saturate)
  );

  // ---------------------------------------------------------------------------
  // LOOP STAGE 1: NCO SUBTRACT, ERROR, GAIN MANTISSA
  // ---------------------------------------------------------------------------
  // The loop closes in three cycles: stage 1 reads the NCO and the integrator, stage 3 writes
  // them, and the next symbol reaches stage 1 three or more cycles later.
  logic        [PHASE_WIDTH-1:0] nco_rounded_rotated;
  nco_phase_t                    nco_rotated;
  logic signed [  FCW_WIDTH-1:0] loop_step;
  logic signed [ERROR_WIDTH-1:0] loop_error;
  logic        [            3:0] mantissa_p;
  logic        [            3:0] mantissa_i;

  assign loop_symbol = cordic_out_valid && !cordic_out_tag.seed_op;

  // The gear is read as the symbol enters the loop, not at entry, so the symbols still in the
  // CORDIC when the gear is taken do not move the integrator at acquisition gain.
  assign loop_gear   = acq_crec_gear_i && track_gear_q;

  always_comb begin
    nco_rounded_rotated = nco_rounded_q + {cordic_out_tag.rotation, {(PHASE_WIDTH - 3) {1'b0}}};
    nco_rotated = nco_q + {cordic_out_tag.rotation, {(NCO_WIDTH - 3) {1'b0}}};
    loop_step = cordic_out_tag.step ? step_value_q : '0;
    mantissa_p = loop_gear ? cfg_i.track_kp.mantissa : cfg_i.acq_kp.mantissa;
    mantissa_i = loop_gear ? cfg_i.track_ki.mantissa : cfg_i.acq_ki.mantissa;

    stage1.tag = cordic_out_tag;
    stage1.tag.gear = loop_gear;
    stage1.magnitude = cordic_magnitude;
    stage1.psi = cordic_phase - nco_rounded_rotated;
    loop_error = wrap_error(stage1.psi[PHASE_WIDTH-2:0], cordic_out_tag.modulation);
    stage1.product_p = PRODUCT_WIDTH'(loop_error) * signed'({1'b0, mantissa_p});
    stage1.product_i = PRODUCT_WIDTH'(loop_error) * signed'({1'b0, mantissa_i});

    // the FCW step leaves the total frequency unchanged from this symbol's increment on
    stage1.nco_predicted = nco_rotated + nco_phase_t'(integrator_q) - nco_phase_t'(loop_step);
    stage1.integrator_stepped = (FCW_WIDTH + 1)'(integrator_q) - (FCW_WIDTH + 1)'(loop_step);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_kill_q  <= 1'b0;
    end else begin
      stage1_valid_q <= loop_symbol;
      stage1_kill_q  <= acq_crec_reseed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_symbol) begin
      stage1_q <= stage1;
    end
  end

  // ---------------------------------------------------------------------------
  // SEED AND LOCK DETECTOR
  // ---------------------------------------------------------------------------
  bgl_crec_seed #(
      .GENERATION_WIDTH(SEED_GENERATION_WIDTH),
      .NCO_FRACTION    (NCO_FRACTION)
  ) u_seed (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seed_log2_i         (cfg_i.seed_log2),
      .lock_threshold_i    (cfg_i.lock_threshold),
      .lock_enter_i        (cfg_i.lock_enter),
      .lock_leave_i        (cfg_i.lock_leave),
      .reseed_i            (acq_crec_reseed_i),
      .warm_i              (acq_crec_seed_warm_i),
      .rate_bound_i        (acq_crec_rate_bound_i),
      .lock_clear_i        (acq_crec_lock_clear_i),
      .symbol_valid_i      (stage1_valid_q),
      .symbol_seed_start_i (stage1_q.tag.seed_start),
      .symbol_freeze_i     (stage1_q.tag.freeze),
      .symbol_modulation_i (stage1_q.tag.modulation),
      .symbol_lock_hold_i  (stage1_q.tag.order_unknown),
      .symbol_psi_i        (stage1_q.psi),
      .symbol_magnitude_i  (stage1_q.magnitude),
      .seed_apply_o        (seed_apply),
      .loop_run_o          (loop_run),
      .correction_o        (seed_correction),
      .rate_o              (seed_rate),
      .request_valid_o     (seed_request),
      .request_o           (seed_average),
      .request_block_o     (seed_request_block),
      .request_generation_o(seed_request_generation),
      .request_taken_i     (seed_issue),
      .result_valid_i      (cordic_out_valid && cordic_out_tag.seed_op),
      .result_block_i      (cordic_out_tag.seed_block),
      .result_generation_i (cordic_out_tag.seed_generation),
      .result_phase_i      (cordic_phase),
      .lock_o              (crec_acq_lock_o),
      .lock_steady_o       (crec_acq_steady_o),
      .saturate_o          (seed_saturate)
  );

  // ---------------------------------------------------------------------------
  // TRACKING GEAR
  // ---------------------------------------------------------------------------
  // The gear asked for on acq_crec_gear_i is taken once three 32-symbol windows in a row each
  // had a mean M*e within +-pi/8 and their sum of M*e lies within +-2*pi, and it is given back
  // after two windows in a row with a mean beyond +-pi/4. The sum over a window is the
  // integrator's move over it divided by Ki, so one window at low Es/N0 cannot tell a loop that
  // still pulls in from a settled one.
  // A verdict is kept until the next window ends, because the request follows the lock window
  // that covers the same symbols by a few cycles.
  localparam int unsigned SETTLE_WINDOW_LOG2 = 5;
  localparam int unsigned SETTLE_SUM_WIDTH = PHASE_WIDTH + SETTLE_WINDOW_LOG2;
  localparam int unsigned SPAN_SUM_WIDTH = SETTLE_SUM_WIDTH + 2;  // three windows
  localparam logic signed [SPAN_SUM_WIDTH-1:0] SPAN_LIMIT = SPAN_SUM_WIDTH'(1 << PHASE_WIDTH);
  localparam logic signed [SETTLE_SUM_WIDTH-1:0] NEAR_LIMIT =
      SETTLE_SUM_WIDTH'(1 << (PHASE_WIDTH + 1));
  localparam logic signed [SETTLE_SUM_WIDTH-1:0] FAR_LIMIT =
      SETTLE_SUM_WIDTH'(1 << (PHASE_WIDTH + 2));

  logic        [SETTLE_WINDOW_LOG2-1:0] settle_count_q;
  logic signed [  SETTLE_SUM_WIDTH-1:0] settle_sum_q;
  logic signed [  SETTLE_SUM_WIDTH-1:0] settle_sum_next;
  logic signed [  SETTLE_SUM_WIDTH-1:0] settle_last_q;  // sum of the window before
  logic signed [    SPAN_SUM_WIDTH-1:0] span_sum_q;  // this window and the two before
  logic signed [    SPAN_SUM_WIDTH-1:0] span_sum_next;
  logic signed [       PHASE_WIDTH-1:0] settle_error;
  logic                                 settle_term;
  logic                                 settle_window_done;
  logic                                 window_near;
  logic                                 window_far;
  logic        [                   1:0] near_q;  // the two windows before were near
  logic                                 far_q;  // the window before was far
  logic                                 settled;
  logic                                 settled_q;  // verdict of the latest window
  logic                                 gear_take;
  logic                                 gear_give_back;

  // M*e is psi shifted by log2 M, taken modulo 2*pi
  assign settle_error = signed'(stage1_q.psi << modulation_log2m(stage1_q.tag.modulation));
  assign settle_term = stage1_valid_q && loop_run && !stage1_q.tag.order_unknown;
  assign settle_sum_next = settle_sum_q + SETTLE_SUM_WIDTH'(settle_error);
  assign span_sum_next = span_sum_q + SPAN_SUM_WIDTH'(settle_error);
  assign settle_window_done = settle_term && (settle_count_q == '1);

  assign window_near = (settle_sum_next <= NEAR_LIMIT) && (settle_sum_next >= -NEAR_LIMIT);
  assign window_far = (settle_sum_next > FAR_LIMIT) || (settle_sum_next < -FAR_LIMIT);
  assign settled = window_near && (near_q == 2'b11) && (span_sum_next <= SPAN_LIMIT) &&
      (span_sum_next >= -SPAN_LIMIT);

  // the span restarts each window from the sums of this window and the one before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count_q <= '0;
      settle_sum_q   <= '0;
      settle_last_q  <= '0;
      span_sum_q     <= '0;
    end else if (acq_crec_reseed_i) begin
      settle_count_q <= '0;
      settle_sum_q   <= '0;
      settle_last_q  <= '0;
      span_sum_q     <= '0;
    end else if (settle_term) begin
      settle_count_q <= settle_count_q + 1'b1;
      if (settle_window_done) begin
        settle_sum_q  <= '0;
        settle_last_q <= settle_sum_next;
        span_sum_q    <= SPAN_SUM_WIDTH'(settle_sum_next) + SPAN_SUM_WIDTH'(settle_last_q);
      end else begin
        settle_sum_q <= settle_sum_next;
        span_sum_q   <= span_sum_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      near_q    <= '0;
      far_q     <= 1'b0;
    end else if (acq_crec_reseed_i) begin
      settled_q <= 1'b0;
      near_q    <= '0;
      far_q     <= 1'b0;
    end else if (settle_window_done) begin
      settled_q <= settled;
      near_q    <= {near_q[0], window_near};
      far_q     <= window_far;
    end
  end

  assign gear_take = settle_window_done ? settled : settled_q;
  assign gear_give_back = settle_window_done && window_far && far_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_gear_q <= 1'b0;
    end else if (acq_crec_reseed_i || !acq_crec_gear_i || gear_give_back) begin
      track_gear_q <= 1'b0;
    end else if (gear_take) begin
      track_gear_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOP STAGE 2: GAIN SHIFT
  // ---------------------------------------------------------------------------
  logic        [                4:0] shift_p;
  logic        [                4:0] shift_i;
  logic signed [GAIN_WIDE_WIDTH-1:0] wide_p;
  logic signed [GAIN_WIDE_WIDTH-1:0] wide_i;
  logic signed [     LOOP_WIDTH-1:0] loop_p;
  logic signed [     LOOP_WIDTH-1:0] loop_i;
  logic                              loop_p_saturated;
  logic                              loop_i_saturated;

  assign shift_p = stage1_q.tag.gear ? cfg_i.track_kp.shift : cfg_i.acq_kp.shift;
  assign shift_i = stage1_q.tag.gear ? cfg_i.track_ki.shift : cfg_i.acq_ki.shift;
  assign wide_p  = GAIN_WIDE_WIDTH'(stage1_q.product_p) <<< (5'(GAIN_SHIFT_MAX) - shift_p);
  assign wide_i  = GAIN_WIDE_WIDTH'(stage1_q.product_i) <<< (5'(GAIN_SHIFT_MAX) - shift_i);

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDE_WIDTH),
      .OUT_WIDTH(LOOP_WIDTH),
      .SHIFT    (GAIN_FRACTION)
  ) u_round_p (
      .value_i    (wide_p),
      .value_o    (loop_p),
      .saturated_o(loop_p_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (GAIN_WIDE_WIDTH),
      .OUT_WIDTH(LOOP_WIDTH),
      .SHIFT    (GAIN_FRACTION)
  ) u_round_i (
      .value_i    (wide_i),
      .value_o    (loop_i),
      .saturated_o(loop_i_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
      stage2_kill_q  <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
      stage2_kill_q  <= stage1_kill_q || acq_crec_reseed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_q.nco_predicted      <= stage1_q.nco_predicted;
      stage2_q.integrator_stepped <= stage1_q.integrator_stepped;
      if (seed_apply) begin
        stage2_q.proportional <= seed_correction;
        stage2_q.increment    <= seed_rate;
      end else if (loop_run) begin
        stage2_q.proportional <= FCW_WIDTH'(loop_p);
        stage2_q.increment    <= FCW_WIDTH'(loop_i);
      end else begin
        stage2_q.proportional <= '0;
        stage2_q.increment    <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOOP STAGE 3: NCO AND INTEGRATOR UPDATE
  // ---------------------------------------------------------------------------
  nco_phase_t                             nco_next;
  // bit 16 is dropped, the phase being modular
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [           PHASE_WIDTH:0] nco_next_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   nco_saturated;
  logic signed [INTEGRATOR_SUM_WIDTH-1:0] integrator_sum;
  logic signed [          LOOP_WIDTH-1:0] integrator_next;
  logic                                   integrator_saturated;
  logic                                   loop_write;

  assign nco_next = stage2_q.nco_predicted + nco_phase_t'(stage2_q.proportional);
  assign integrator_sum = INTEGRATOR_SUM_WIDTH'(stage2_q.integrator_stepped) +
      INTEGRATOR_SUM_WIDTH'(stage2_q.increment);
  assign loop_write = stage2_valid_q && !stage2_kill_q && !acq_crec_reseed_i;

  bgl_round_sat #(
      .IN_WIDTH (NCO_WIDTH),
      .OUT_WIDTH(PHASE_WIDTH + 1),
      .SHIFT    (NCO_FRACTION)
  ) u_round_nco (
      .value_i    (nco_next),
      .value_o    (nco_next_rounded),
      .saturated_o(nco_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (INTEGRATOR_SUM_WIDTH),
      .OUT_WIDTH(LOOP_WIDTH),
      .SHIFT    (0)
  ) u_saturate_integrator (
      .value_i    (integrator_sum),
      .value_o    (integrator_next),
      .saturated_o(integrator_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q         <= '0;
      nco_rounded_q <= '0;
      integrator_q  <= '0;
    end else if (acq_crec_reseed_i) begin
      integrator_q <= '0;
    end else if (loop_write) begin
      nco_q         <= nco_next;
      nco_rounded_q <= nco_next_rounded[PHASE_WIDTH-1:0];
      integrator_q  <= FCW_WIDTH'(integrator_next);
    end
  end

  assign crec_acq_integrator_o = integrator_q;
  assign crec_fs_phase_o = nco_rounded_q;

  // ---------------------------------------------------------------------------
  // FRAME SYNC HOLD
  // ---------------------------------------------------------------------------
  // Frame sync is held from a reseed until the seed has set the loop phase, because the rotation
  // of a UW taken before the seed's jump turns every later symbol by up to pi/M. The hold rises
  // with the reseed, in the cycle of the restart pulse that comes with it, so frame sync sees one
  // restart.
  logic loop_seeded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_seeded_q <= 1'b0;
    end else if (acq_crec_reseed_i) begin
      loop_seeded_q <= 1'b0;
    end else if (seed_apply) begin
      loop_seeded_q <= 1'b1;
    end
  end

  assign crec_fs_hold_o = acq_crec_reseed_i || !loop_seeded_q;

  // ---------------------------------------------------------------------------
  // DECISIONS FOR THE DC LOOP
  // ---------------------------------------------------------------------------
  // The decided point lies at the measured phase less the error, before the
  // loop's NCO and rotation are taken off, so it does not depend on the M-fold
  // ambiguity. Blocked and held symbols are left out, and nothing is sent
  // without carrier lock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crec_ingest_decision_valid_o <= 1'b0;
    end else begin
      crec_ingest_decision_valid_o <= loop_symbol && !cordic_out_tag.freeze && crec_acq_lock_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_symbol) begin
      crec_ingest_decision_phase_o <= cordic_phase - PHASE_WIDTH'(loop_error);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crec_demap_valid_o <= 1'b0;
      saturate_o         <= '0;
    end else begin
      crec_demap_valid_o <= stage1_valid_q;
      saturate_o[0]      <= cordic_saturate;
      saturate_o[1]      <= stage1_valid_q && loop_run && (loop_p_saturated || loop_i_saturated);
      saturate_o[2]      <= loop_write && (integrator_saturated || nco_saturated);
      saturate_o[3]      <= seed_saturate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      crec_demap_symbol_o.seq         <= stage1_q.tag.seq;
      crec_demap_symbol_o.blocked     <= stage1_q.tag.blocked;
      crec_demap_symbol_o.unconfirmed <= stage1_q.tag.unconfirmed;
      crec_demap_symbol_o.section     <= stage1_q.tag.section;
      crec_demap_symbol_o.modulation  <= stage1_q.tag.modulation;
      crec_demap_symbol_o.phase       <= stage1_q.psi;
      crec_demap_symbol_o.magnitude   <= stage1_q.magnitude;
    end
  end

endmodule
