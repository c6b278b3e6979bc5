// Offset store of one path: frequency, drift and timing rate per carrier, learned from trusted locks.
module bgl_offset_store
  import bgl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  acq_cfg_t                             cfg_i,
    input  logic                                 tick_i,
    input  logic         [       TICK_WIDTH-1:0] tick_count_i,
    input  logic         [STORE_INDEX_WIDTH-1:0] acq_store_carrier_i,
    input  logic                                 acq_store_confirm_i,
    input  mod_e                                 acq_store_confirm_mod_i,
    input  logic                                 acq_store_track_i,
    input  logic                                 acq_store_restart_i,
    input  logic                                 acq_store_timing_gear_i,
    input  logic                                 acq_store_crec_gear_i,
    input  logic                                 timing_store_lock_i,
    input  logic                                 crec_store_lock_i,
    input  logic signed  [        FCW_WIDTH-1:0] acq_store_total_fcw_i,
    input  timing_rate_t                         timing_store_rate_i,
    input  logic                                 acq_store_predict_i,
    output logic                                 store_acq_predict_done_o,
    output logic                                 store_acq_hit_o,
    output logic signed  [        FCW_WIDTH-1:0] store_acq_fcw_o,
    output timing_rate_t                         store_acq_rate_o,
    output mod_set_t                             store_acq_orders_o,
    output logic         [        FCW_WIDTH-1:0] store_acq_bound_o,
    input  logic                                 regs_store_write_i,
    input  logic         [                  5:0] regs_store_addr_i,
    input  logic         [                 31:0] regs_store_wdata_i,
    input  logic         [                  3:0] regs_store_wstrb_i,
    input  logic         [                  5:0] regs_store_raddr_i,
    output logic         [                 31:0] store_regs_rdata_o,
    output logic         [                  3:0] saturate_o
);

  localparam int unsigned UPDATE_COUNT_WIDTH = 16;
  localparam int unsigned UPDATE_STAGES = 5;
  localparam int unsigned MUL_STEPS = TICK_WIDTH;
  localparam int unsigned MUL_COUNT_WIDTH = $clog2(MUL_STEPS + 1);
  localparam int unsigned RESIDUAL_WIDTH = FCW_WIDTH + 1;
  localparam int unsigned TERM_WIDTH = RESIDUAL_WIDTH + DRIFT_FRAC_BITS;
  localparam int unsigned CLAMP_WIDTH = FCW_WIDTH + 2;  // drift term after its clamp
  localparam int unsigned ERROR_WIDTH = 16;  // STORE_ERROR fields
  localparam int unsigned HOLD_WIDTH = 2;
  localparam logic [HOLD_WIDTH-1:0] DRIFT_HOLD_STEPS = 2'd2;
  localparam int unsigned INFO_ORDERS_LSB = 1;
  localparam int unsigned INFO_STALE_BIT = 8;
  localparam int unsigned INFO_RATE_LSB = 12;
  localparam logic signed [TERM_WIDTH-1:0] TERM_MAX = TERM_WIDTH'(signed'({
    1'b0, {(CLAMP_WIDTH - 1) {1'b1}}
  }));
  localparam logic signed [CLAMP_WIDTH:0] DRIFT_MAX = (CLAMP_WIDTH + 1)'(signed'({
    1'b0, {(FCW_WIDTH - 1) {1'b1}}
  }));

  // only the store, error bound and carrier fields are used here
  logic unused_cfg;

  assign unused_cfg = ^{
      cfg_i.enable,
      cfg_i.restart,
      cfg_i.rolloff,
      cfg_i.base_fcw,
      cfg_i.short_gap_ticks,
      cfg_i.phase_gap_ticks,
      cfg_i.retry_ticks,
      cfg_i.trial_delay_ticks,
      cfg_i.trial_period_ticks,
      cfg_i.warm_window[0]
  };

  store_entry_t [    STORE_ENTRIES-1:0] entries_q;
  logic         [    STORE_ENTRIES-1:0] stale_q;

  // ---------------------------------------------------------------------------
  // REGISTER WRITE
  // ---------------------------------------------------------------------------
  logic         [STORE_INDEX_WIDTH-1:0] regs_entry;
  store_word_e                          regs_word;
  logic                                 regs_write;  // a write that changes the entry

  assign regs_entry = regs_store_addr_i[5:2];
  assign regs_word  = store_word_e'(regs_store_addr_i[1:0]);
  assign regs_write = regs_store_write_i && (regs_word != STORE_WORD_STAMP);

  function automatic logic [31:0] merge_bytes(logic [31:0] old_word, logic [31:0] new_word,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int k = 0; k < 4; k++) begin
      merged[8*k+:8] = strobe[k] ? new_word[8*k+:8] : old_word[8*k+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // TRUST
  // ---------------------------------------------------------------------------
  // A confirm opens trust, and a restart, a carrier change or a loop leaving
  // its lock or tracking gear withdraws it until the next confirm. The entry
  // is learned only while trusted, tracking and both loops hold.
  logic [STORE_INDEX_WIDTH-1:0] carrier_q;
  logic timing_held;
  logic crec_held;
  logic timing_held_q;
  logic crec_held_q;
  logic same_carrier;
  logic trust_withdraw;
  logic confirmed_q;  // confirm since the last withdrawal
  logic trust_now;  // trust in this cycle, the tick's own included
  logic trust_q;

  assign timing_held = acq_store_timing_gear_i && timing_store_lock_i;
  assign crec_held = acq_store_crec_gear_i && crec_store_lock_i;
  assign same_carrier = (cfg_i.carrier_select == acq_store_carrier_i);
  assign trust_withdraw = acq_store_restart_i || !same_carrier || (acq_store_carrier_i != carrier_q) ||
      (timing_held_q && !timing_held) || (crec_held_q && !crec_held);
  assign trust_now = confirmed_q && !trust_withdraw && acq_store_track_i && timing_held && crec_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q     <= '0;
      timing_held_q <= 1'b0;
      crec_held_q   <= 1'b0;
      confirmed_q   <= 1'b0;
      trust_q       <= 1'b0;
    end else begin
      carrier_q     <= acq_store_carrier_i;
      timing_held_q <= timing_held;
      crec_held_q   <= crec_held;

      if (trust_withdraw) begin
        confirmed_q <= 1'b0;
      end else if (acq_store_confirm_i) begin
        confirmed_q <= 1'b1;
      end

      trust_q <= trust_now;
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKING UPDATE
  // ---------------------------------------------------------------------------
  // Every 2**U ticks of trust the entry runs through five stages: read,
  // prediction over the interval, residual, new frequency and drift term, new
  // drift. All shifts are arithmetic and round toward minus infinity. The
  // first write after trust begins re-anchors the entry instead, so the time
  // since its last write is never taken as one interval. The tick that ends an
  // interval belongs to it, so a withdrawal in the tick's own cycle drops the
  // update.
  logic [UPDATE_COUNT_WIDTH-1:0] update_ticks_q;
  logic                          update_due;
  logic [UPDATE_COUNT_WIDTH-1:0] update_last;

  assign update_last = UPDATE_COUNT_WIDTH'((1 << cfg_i.store_update_log2) - 1);
  assign update_due  = trust_q && trust_now && tick_i && (update_ticks_q == update_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_ticks_q <= '0;
    end else begin
      if (!trust_q || update_due) begin
        update_ticks_q <= '0;
      end else if (tick_i) begin
        update_ticks_q <= update_ticks_q + 1'b1;
      end
    end
  end

  logic         [    UPDATE_STAGES-1:0] update_stage_q;  // one update in flight at a time
  logic                                 update_killed_q;
  logic                                 update_anchor_q;  // re-anchor, no alpha-beta step
  logic         [STORE_INDEX_WIDTH-1:0] update_entry_q;
  logic         [                  3:0] update_log2_q;
  logic         [                  3:0] update_alpha_q;
  logic         [                  4:0] update_beta_q;  // beta + U
  mod_e                                 update_order_q;
  timing_rate_t                         update_rate_q;
  logic         [       TICK_WIDTH-1:0] update_stamp_q;
  logic signed  [        FCW_WIDTH-1:0] update_fcw_q;
  logic signed  [        FCW_WIDTH-1:0] update_drift_q;
  logic signed  [        FCW_WIDTH-1:0] update_measured_q;
  logic signed  [        FCW_WIDTH-1:0] update_predicted_q;
  logic signed  [   RESIDUAL_WIDTH-1:0] update_residual_q;
  logic signed  [        FCW_WIDTH-1:0] update_new_fcw_q;
  logic signed  [      CLAMP_WIDTH-1:0] update_term_q;
  logic                                 update_term_clamped_q;
  logic signed  [        FCW_WIDTH-1:0] update_new_drift_q;
  logic                                 update_saturated_q;
  logic                                 update_start;
  logic                                 update_write;
  logic                                 update_conflict;
  logic                                 anchored_q;  // written since trust began
  logic                                 anchor_lost;
  logic                                 update_skipped_q;  // an interval fell due in flight
  logic         [       HOLD_WIDTH-1:0] drift_hold_q;  // steps left that keep the drift
  logic                                 update_hold_q;

  assign update_start = update_due && (update_stage_q == '0);
  assign update_write = update_stage_q[UPDATE_STAGES-1] && !update_killed_q && !update_conflict;

  // a register write of the entry from its read to its update drops the update
  assign update_conflict = (update_stage_q != '0) && regs_write && (regs_entry == update_entry_q);

  // A register write of the learned entry or a dropped update also makes the
  // next write a re-anchor, because the entry no longer holds the last update.
  assign anchor_lost = !trust_q || (regs_write && regs_entry == acq_store_carrier_i) ||
      update_conflict || (update_stage_q[UPDATE_STAGES-1] && update_killed_q);

  // An interval that falls due while an update is in flight is skipped, and the
  // write after it re-anchors, because the entry then misses an interval.
  //
  // The two steps after a re-anchor move the frequency and keep the drift. Their
  // residuals are taken against a frequency that still holds one or two raw
  // integrator samples, so they carry the sample noise and almost none of the
  // drift, and a drift moved by them after every return walks off the carrier's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchored_q       <= 1'b0;
      update_skipped_q <= 1'b0;
      drift_hold_q     <= '0;
    end else begin
      if (anchor_lost) begin
        anchored_q <= 1'b0;
      end else if (update_write) begin
        anchored_q <= !update_skipped_q && !update_due;
      end

      if (update_write && update_anchor_q) begin
        drift_hold_q <= DRIFT_HOLD_STEPS;
      end else if (update_write && drift_hold_q != '0) begin
        drift_hold_q <= drift_hold_q - 1'b1;
      end

      if (update_start) begin
        update_skipped_q <= 1'b0;
      end else if (update_due) begin
        update_skipped_q <= 1'b1;
      end
    end
  end

  // predicted frequency over the interval, drift * 2**U >>> 16
  logic signed [     FCW_WIDTH-1:0] drift_interval;
  logic signed [RESIDUAL_WIDTH-1:0] residual;
  logic signed [    TERM_WIDTH-1:0] drift_term_wide;
  logic signed [    TERM_WIDTH-1:0] drift_term;
  logic signed [   CLAMP_WIDTH-1:0] drift_term_clamped;
  logic                             drift_term_over;
  logic signed [     CLAMP_WIDTH:0] drift_sum;
  logic signed [     FCW_WIDTH-1:0] drift_sum_sat;
  logic                             drift_sum_over;

  assign drift_interval = update_drift_q >>> (5'd16 - {1'b0, update_log2_q});
  assign residual = RESIDUAL_WIDTH'(update_measured_q) - RESIDUAL_WIDTH'(update_predicted_q);

  // (r << 16) >>> (beta + U), clamped to a width where the drift sum still saturates correctly
  assign drift_term_wide = TERM_WIDTH'(update_residual_q) <<< DRIFT_FRAC_BITS;
  assign drift_term = drift_term_wide >>> update_beta_q;

  always_comb begin
    drift_term_clamped = CLAMP_WIDTH'(drift_term);
    drift_term_over    = 1'b0;
    if (drift_term > TERM_MAX) begin
      drift_term_clamped = CLAMP_WIDTH'(TERM_MAX);
      drift_term_over    = 1'b1;
    end else if (drift_term < -TERM_MAX) begin
      drift_term_clamped = CLAMP_WIDTH'(-TERM_MAX);
      drift_term_over    = 1'b1;
    end
  end

  assign drift_sum = (CLAMP_WIDTH + 1)'(update_drift_q) + (CLAMP_WIDTH + 1)'(update_term_q);

  always_comb begin
    drift_sum_sat  = FCW_WIDTH'(drift_sum);
    drift_sum_over = 1'b0;
    if (drift_sum > DRIFT_MAX) begin
      drift_sum_sat  = FCW_WIDTH'(DRIFT_MAX);
      drift_sum_over = 1'b1;
    end else if (drift_sum < -DRIFT_MAX - 1) begin
      drift_sum_sat  = FCW_WIDTH'(-DRIFT_MAX - 1);
      drift_sum_over = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_stage_q        <= '0;
      update_killed_q       <= 1'b0;
      update_anchor_q       <= 1'b0;
      update_hold_q         <= 1'b0;
      update_entry_q        <= '0;
      update_log2_q         <= '0;
      update_alpha_q        <= '0;
      update_beta_q         <= '0;
      update_order_q        <= MOD_BPSK;
      update_rate_q         <= '0;
      update_stamp_q        <= '0;
      update_fcw_q          <= '0;
      update_drift_q        <= '0;
      update_measured_q     <= '0;
      update_predicted_q    <= '0;
      update_residual_q     <= '0;
      update_new_fcw_q      <= '0;
      update_term_q         <= '0;
      update_term_clamped_q <= 1'b0;
      update_new_drift_q    <= '0;
      update_saturated_q    <= 1'b0;
    end else begin
      update_stage_q <= {update_stage_q[UPDATE_STAGES-2:0], update_start};

      if (update_start) begin
        update_killed_q <= regs_write && regs_entry == acq_store_carrier_i;
      end else if (update_conflict) begin
        update_killed_q <= 1'b1;
      end

      // read
      if (update_start) begin
        update_anchor_q   <= !anchored_q || !entries_q[acq_store_carrier_i].valid;
        update_hold_q     <= drift_hold_q != '0;
        update_entry_q    <= acq_store_carrier_i;
        update_log2_q     <= cfg_i.store_update_log2;
        update_alpha_q    <= cfg_i.store_alpha_shift;
        update_beta_q     <= {1'b0, cfg_i.store_beta_shift} + {1'b0, cfg_i.store_update_log2};
        update_order_q    <= acq_store_confirm_mod_i;
        update_rate_q     <= timing_store_rate_i;
        update_fcw_q      <= entries_q[acq_store_carrier_i].fcw;
        update_drift_q    <= entries_q[acq_store_carrier_i].drift;
        update_measured_q <= acq_store_total_fcw_i;
      end

      // Prediction. The stamp is taken here, one cycle after the tick, because
      // the count holds that tick from this cycle and no later tick can have
      // moved it yet.
      if (update_stage_q[0]) begin
        update_stamp_q     <= tick_count_i;
        update_predicted_q <= update_fcw_q + drift_interval;
      end

      // residual
      if (update_stage_q[1]) begin
        update_residual_q <= residual;
      end

      // new frequency, drift term
      if (update_stage_q[2]) begin
        update_new_fcw_q <= FCW_WIDTH'(RESIDUAL_WIDTH'(update_predicted_q) +
                                       (update_residual_q >>> update_alpha_q));
        update_term_q <= drift_term_clamped;
        update_term_clamped_q <= drift_term_over;
      end

      // new drift
      if (update_stage_q[3]) begin
        update_new_drift_q <= update_hold_q ? update_drift_q : drift_sum_sat;
        update_saturated_q <= !update_hold_q && (update_term_clamped_q || drift_sum_over);
      end
    end
  end

  // a drift update that saturated, counted when it is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {3'b000, update_write && !update_anchor_q && update_saturated_q};
    end
  end

  // ---------------------------------------------------------------------------
  // STALE LIMIT
  // ---------------------------------------------------------------------------
  logic                   limit_ready;
  logic [ TICK_WIDTH-1:0] stale_age;
  logic [ERROR_WIDTH-1:0] limit_freq_error;
  logic [ERROR_WIDTH-1:0] limit_drift_error;

  bgl_store_limit #(
      .ERROR_WIDTH(ERROR_WIDTH)
  ) u_limit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .half_window_i(cfg_i.warm_window[FCW_WIDTH-1:1]),
      .freq_error_i (cfg_i.store_freq_error),
      .drift_error_i(cfg_i.store_drift_error),
      .limit_ready_o(limit_ready),
      .limit_o      (stale_age),
      .freq_error_o (limit_freq_error),
      .drift_error_o(limit_drift_error)
  );

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  // A register write wins over a confirm or tracking write of the same entry
  // in the same cycle, and the hardware write of that cycle is dropped.
  logic [STORE_ENTRIES-1:0] stale_now;

  always_comb begin
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      stale_now[e] = limit_ready && ((tick_count_i - entries_q[e].stamp) >= stale_age);
    end
  end

  // the order set bit of a header's modulation, the reserved code taken as 8PSK
  function automatic mod_set_t order_bit(mod_e order);
    mod_set_t orders;
    orders = '0;
    unique case (order)
      MOD_BPSK: orders.bpsk = 1'b1;
      MOD_QPSK: orders.qpsk = 1'b1;
      default:  orders.psk8 = 1'b1;
    endcase
    return orders;
  endfunction

  mod_set_t confirm_orders;
  mod_set_t update_orders;  // bits that a tracking write adds
  mod_set_t info_orders;
  logic     update_confirm;  // a confirm of the written entry in the write's cycle

  assign confirm_orders = order_bit(acq_store_confirm_mod_i);
  assign update_confirm = acq_store_confirm_i && (acq_store_carrier_i == update_entry_q);
  assign update_orders = order_bit(update_order_q) | (update_confirm ? confirm_orders : '0);
  assign info_orders = regs_store_wdata_i[INFO_ORDERS_LSB+:$bits(mod_set_t)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      stale_q   <= '0;
    end else begin
      for (int e = 0; e < STORE_ENTRIES; e++) begin
        if (regs_write && regs_entry == STORE_INDEX_WIDTH'(e)) begin
          unique case (regs_word)
            STORE_WORD_FCW: begin
              entries_q[e].fcw <= merge_bytes(
                  entries_q[e].fcw, regs_store_wdata_i, regs_store_wstrb_i
              );
              entries_q[e].stamp <= tick_count_i;
              stale_q[e] <= 1'b0;
            end
            STORE_WORD_DRIFT: begin
              entries_q[e].drift <= merge_bytes(
                  entries_q[e].drift, regs_store_wdata_i, regs_store_wstrb_i
              );
              entries_q[e].stamp <= tick_count_i;
              stale_q[e] <= 1'b0;
            end
            default: begin
              if (regs_store_wstrb_i[0]) begin
                entries_q[e].valid  <= regs_store_wdata_i[0];
                entries_q[e].orders <= info_orders;
              end
              stale_q[e] <= stale_q[e] || stale_now[e];
            end
          endcase
        end else if (update_write && update_entry_q == STORE_INDEX_WIDTH'(e)) begin
          entries_q[e].valid <= 1'b1;
          entries_q[e].orders <= entries_q[e].orders | update_orders;
          entries_q[e].rate <= update_rate_q;
          entries_q[e].stamp <= update_stamp_q;
          stale_q[e] <= 1'b0;
          if (update_anchor_q) begin
            entries_q[e].fcw   <= update_measured_q;
            entries_q[e].drift <= entries_q[e].valid ? entries_q[e].drift : '0;
          end else begin
            entries_q[e].fcw   <= update_new_fcw_q;
            entries_q[e].drift <= update_new_drift_q;
          end
        end else begin
          if (acq_store_confirm_i && acq_store_carrier_i == STORE_INDEX_WIDTH'(e)) begin
            entries_q[e].orders <= entries_q[e].orders | confirm_orders;
          end
          stale_q[e] <= stale_q[e] || stale_now[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PREDICTION
  // ---------------------------------------------------------------------------
  // fcw + (drift * age) >>> 16 and the bound fe + (de * age) >> 16, with age
  // saturated at the stale age. Both products are built one age bit per cycle,
  // LSB first, each in a high half that takes the multiplicand and a low half
  // that keeps the bits shifted out. The age itself shifts out of the drift
  // product's low half.
  logic                               predict_read_q;
  logic                               predict_run_q;
  logic         [MUL_COUNT_WIDTH-1:0] predict_steps_q;
  logic                               predict_sum_q;
  logic                               predict_valid_q;  // entry valid and not stale
  logic                               predict_stale_q;  // sticky stale, age at the limit
  mod_set_t                           predict_orders_q;
  timing_rate_t                       predict_rate_q;
  logic signed  [      FCW_WIDTH-1:0] predict_fcw_q;
  logic signed  [      FCW_WIDTH-1:0] predict_drift_q;
  logic         [     TICK_WIDTH-1:0] predict_age_q;
  logic         [    ERROR_WIDTH-1:0] predict_freq_error_q;
  logic         [    ERROR_WIDTH-1:0] predict_drift_error_q;
  logic signed  [        FCW_WIDTH:0] product_high_q;
  logic         [     TICK_WIDTH-1:0] product_low_q;
  logic         [      ERROR_WIDTH:0] bound_high_q;
  logic         [DRIFT_FRAC_BITS-1:0] bound_low_q;  // product bits that reach [31:16]
  logic                               age_at_limit;
  logic signed  [        FCW_WIDTH:0] product_sum;
  logic signed  [      FCW_WIDTH-1:0] product_scaled;
  logic         [      ERROR_WIDTH:0] bound_sum;
  logic         [      FCW_WIDTH-1:0] bound_scaled;

  assign age_at_limit = predict_age_q >= stale_age;
  assign product_sum = product_high_q + (product_low_q[0] ? (FCW_WIDTH + 1)'(predict_drift_q) : '0);
  assign bound_sum = bound_high_q + (product_low_q[0] ? {1'b0, predict_drift_error_q} : '0);

  // bits [47:16] of the 64-bit product; the sum with the FCW wraps as the NCO does
  assign product_scaled = {
    product_high_q[DRIFT_FRAC_BITS-1:0], product_low_q[TICK_WIDTH-1-:DRIFT_FRAC_BITS]
  };

  // bits [47:16] of the 48-bit bound product
  assign bound_scaled = {bound_high_q[ERROR_WIDTH-1:0], bound_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_read_q           <= 1'b0;
      predict_run_q            <= 1'b0;
      predict_steps_q          <= '0;
      predict_sum_q            <= 1'b0;
      predict_valid_q          <= 1'b0;
      predict_stale_q          <= 1'b0;
      predict_orders_q         <= '0;
      predict_rate_q           <= '0;
      predict_fcw_q            <= '0;
      predict_drift_q          <= '0;
      predict_age_q            <= '0;
      predict_freq_error_q     <= '0;
      predict_drift_error_q    <= '0;
      product_high_q           <= '0;
      product_low_q            <= '0;
      bound_high_q             <= '0;
      bound_low_q              <= '0;
      store_acq_predict_done_o <= 1'b0;
      store_acq_hit_o          <= 1'b0;
      store_acq_fcw_o          <= '0;
      store_acq_orders_o       <= '0;
      store_acq_bound_o        <= '0;
      store_acq_rate_o         <= '0;
    end else begin
      store_acq_predict_done_o <= 1'b0;

      // Read the entry and its age; a new request abandons one in progress.
      // Until the first stale age after reset is known the read waits.
      predict_read_q <= acq_store_predict_i || (predict_read_q && !limit_ready);
      if (acq_store_predict_i) begin
        predict_run_q    <= 1'b0;
        predict_sum_q    <= 1'b0;
        predict_valid_q  <= entries_q[acq_store_carrier_i].valid;
        predict_stale_q  <= stale_q[acq_store_carrier_i];
        predict_orders_q <= entries_q[acq_store_carrier_i].orders;
        predict_rate_q   <= entries_q[acq_store_carrier_i].rate;
        predict_fcw_q    <= entries_q[acq_store_carrier_i].fcw;
        predict_drift_q  <= entries_q[acq_store_carrier_i].drift;
        predict_age_q    <= tick_count_i - entries_q[acq_store_carrier_i].stamp;
      end

      // saturate the age, take the errors that the stale age was computed from
      if (predict_read_q && !acq_store_predict_i && limit_ready) begin
        predict_run_q         <= 1'b1;
        predict_steps_q       <= MUL_COUNT_WIDTH'(MUL_STEPS);
        predict_valid_q       <= predict_valid_q && !predict_stale_q && !age_at_limit;
        predict_freq_error_q  <= limit_freq_error;
        predict_drift_error_q <= limit_drift_error;
        product_high_q        <= '0;
        product_low_q         <= (predict_stale_q || age_at_limit) ? stale_age : predict_age_q;
        bound_high_q          <= '0;
        bound_low_q           <= '0;
      end

      // one age bit per cycle
      if (predict_run_q && !acq_store_predict_i) begin
        product_high_q  <= product_sum >>> 1;
        product_low_q   <= {product_sum[0], product_low_q[TICK_WIDTH-1:1]};
        bound_high_q    <= bound_sum >> 1;
        bound_low_q     <= {bound_sum[0], bound_low_q[DRIFT_FRAC_BITS-1:1]};
        predict_steps_q <= predict_steps_q - 1'b1;
        if (predict_steps_q == MUL_COUNT_WIDTH'(1)) begin
          predict_run_q <= 1'b0;
          predict_sum_q <= 1'b1;
        end
      end

      // Add the FCW and the frequency error and hold the result until the next
      // one. The bound cannot overflow, because at an age up to the stale age
      // it stays at or below the larger of half the window and fe.
      if (predict_sum_q && !acq_store_predict_i) begin
        predict_sum_q            <= 1'b0;
        store_acq_predict_done_o <= 1'b1;
        store_acq_hit_o          <= predict_valid_q;
        store_acq_fcw_o          <= predict_fcw_q + product_scaled;
        store_acq_orders_o       <= predict_orders_q;
        store_acq_bound_o        <= bound_scaled + FCW_WIDTH'(predict_freq_error_q);
        store_acq_rate_o         <= predict_rate_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTER READ
  // ---------------------------------------------------------------------------
  store_entry_t read_entry;

  assign read_entry = entries_q[regs_store_raddr_i[5:2]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_regs_rdata_o <= '0;
    end else begin
      unique case (store_word_e'(regs_store_raddr_i[1:0]))
        STORE_WORD_FCW:   store_regs_rdata_o <= read_entry.fcw;
        STORE_WORD_DRIFT: store_regs_rdata_o <= read_entry.drift;
        STORE_WORD_STAMP: store_regs_rdata_o <= read_entry.stamp;
        default: begin
          store_regs_rdata_o                                    <= '0;
          store_regs_rdata_o[0]                                 <= read_entry.valid;
          store_regs_rdata_o[INFO_ORDERS_LSB+:$bits(mod_set_t)] <= read_entry.orders;
          store_regs_rdata_o[INFO_STALE_BIT]                    <= stale_q[regs_store_raddr_i[5:2]];
          store_regs_rdata_o[INFO_RATE_LSB+:TIMING_RATE_WIDTH]  <= read_entry.rate;
        end
      endcase
    end
  end

endmodule
