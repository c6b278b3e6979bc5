// Offset store checks: trust, prediction latency and hold, register writes, stale age and sticky stale.
module bgl_offset_store_sva
  import bgl_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 limit_ready,
    input logic         [       TICK_WIDTH-1:0] stale_age,
    input logic         [                 15:0] limit_freq_error,
    input logic         [                 15:0] limit_drift_error,
    input logic                                 limit_done,
    input logic         [        FCW_WIDTH-2:0] limit_half_window,
    input logic         [                  3:0] update_log2_i,
    input logic         [STORE_INDEX_WIDTH-1:0] carrier_select_i,
    input logic                                 tick_i,
    input logic         [STORE_INDEX_WIDTH-1:0] acq_store_carrier_i,
    input logic                                 acq_store_confirm_i,
    input logic                                 acq_store_track_i,
    input logic                                 acq_store_restart_i,
    input logic                                 acq_store_timing_gear_i,
    input logic                                 acq_store_crec_gear_i,
    input logic                                 timing_store_lock_i,
    input logic                                 crec_store_lock_i,
    input logic                                 trust_q,
    input logic                                 update_start,
    input logic                                 update_write,
    input logic                                 update_anchor_q,
    input logic         [STORE_INDEX_WIDTH-1:0] update_entry_q,
    input logic signed  [        FCW_WIDTH-1:0] update_measured_q,
    input logic signed  [        FCW_WIDTH-1:0] acq_store_total_fcw_i,
    input logic         [                  3:0] saturate_o,
    input logic                                 acq_store_predict_i,
    input logic                                 store_acq_predict_done_o,
    input logic                                 store_acq_hit_o,
    input logic signed  [        FCW_WIDTH-1:0] store_acq_fcw_o,
    input mod_set_t                             store_acq_orders_o,
    input logic         [        FCW_WIDTH-1:0] store_acq_bound_o,
    input logic                                 regs_write,
    input logic         [STORE_INDEX_WIDTH-1:0] regs_entry,
    input store_word_e                          regs_word,
    input logic         [                 31:0] regs_store_wdata_i,
    input logic         [                  3:0] regs_store_wstrb_i,
    input logic         [       TICK_WIDTH-1:0] tick_count_i,
    input store_entry_t [    STORE_ENTRIES-1:0] entries_q,
    input logic         [    STORE_ENTRIES-1:0] stale_q,
    input logic         [                  4:0] update_stage_q,
    input logic         [                 31:0] store_regs_rdata_o
);

  localparam int unsigned PREDICT_LIMIT = 40;

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  // the simulator settles random initial values at time 0, before any reset
  default disable iff (!rst_ni || !armed);

  // PREDICTION
  // The latency counts from the request or, in the first cycles after reset,
  // from the first stale age, for which the read waits.
  logic       pending_q;
  logic [5:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      waited_q  <= '0;
    end else if (acq_store_predict_i) begin
      pending_q <= 1'b1;
      waited_q  <= '0;
    end else if (store_acq_predict_done_o) begin
      pending_q <= 1'b0;
    end else if (pending_q && limit_ready && waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  assert property (store_acq_predict_done_o |-> pending_q && !acq_store_predict_i);
  assert property (pending_q |-> waited_q < 6'(PREDICT_LIMIT));
  assert property (store_acq_predict_done_o |=> !store_acq_predict_done_o);
  assert property (!store_acq_predict_done_o |-> $stable(
      {store_acq_hit_o, store_acq_fcw_o, store_acq_orders_o, store_acq_bound_o}
  ));

  // REGISTER WRITES
  assert property (regs_write && regs_word == STORE_WORD_FCW && regs_store_wstrb_i == 4'hF |=>
                   entries_q[$past(
      regs_entry
  )].fcw == $past(
      regs_store_wdata_i
  ) && entries_q[$past(
      regs_entry
  )].stamp == $past(
      tick_count_i
  ) && !stale_q[$past(
      regs_entry
  )]);
  assert property (regs_write && regs_word == STORE_WORD_DRIFT && regs_store_wstrb_i == 4'hF |=>
                   entries_q[$past(
      regs_entry
  )].drift == $past(
      regs_store_wdata_i
  ) && entries_q[$past(
      regs_entry
  )].stamp == $past(
      tick_count_i
  ));
  assert property (regs_write && regs_word == STORE_WORD_INFO && regs_store_wstrb_i[0] |=>
                   entries_q[$past(
      regs_entry
  )].valid == $past(
      regs_store_wdata_i[0]
  ) && entries_q[$past(
      regs_entry
  )].orders == $past(
      regs_store_wdata_i[3:1]
  ));

  // TRUST
  // The checker keeps its own confirm flag and its own count of trusted ticks
  // since trust began or the last update started.
  logic [STORE_INDEX_WIDTH-1:0] carrier_q;
  logic timing_held;
  logic crec_held;
  logic timing_held_q;
  logic crec_held_q;
  logic withdraw;
  logic confirm_seen_q;
  logic [16:0] trusted_ticks_q;
  logic first_pending_q;
  logic anchor_expected_q;  // the update in flight must re-anchor
  logic skip;  // a whole interval ends while an update is in flight

  assign timing_held = acq_store_timing_gear_i && timing_store_lock_i;
  assign crec_held = acq_store_crec_gear_i && crec_store_lock_i;
  assign withdraw = acq_store_restart_i || carrier_select_i != acq_store_carrier_i ||
      acq_store_carrier_i != carrier_q ||
      (timing_held_q && !timing_held) || (crec_held_q && !crec_held);
  assign skip = tick_i && trust_q && trusted_ticks_q + 17'd1 >= (17'd1 << update_log2_i) &&
      update_stage_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q         <= '0;
      timing_held_q     <= 1'b0;
      crec_held_q       <= 1'b0;
      confirm_seen_q    <= 1'b0;
      trusted_ticks_q   <= '0;
      first_pending_q   <= 1'b0;
      anchor_expected_q <= 1'b0;
    end else begin
      carrier_q     <= acq_store_carrier_i;
      timing_held_q <= timing_held;
      crec_held_q   <= crec_held;
      if (withdraw) begin
        confirm_seen_q <= 1'b0;
      end else if (acq_store_confirm_i) begin
        confirm_seen_q <= 1'b1;
      end
      if (!trust_q || update_start) begin
        trusted_ticks_q <= '0;
      end else if (tick_i && trusted_ticks_q != '1) begin
        trusted_ticks_q <= trusted_ticks_q + 1'b1;
      end
      // A skip or a loss of trust while an update is in flight binds the next
      // update to start, not the one in flight, which keeps the kind it started with.
      if (!trust_q || skip) begin
        first_pending_q <= 1'b1;
      end else if (update_start) begin
        first_pending_q <= 1'b0;
      end
      if (update_start) begin
        anchor_expected_q <= first_pending_q;
      end
    end
  end

  // trust needs a confirm since the last withdrawal and both loops held in their tracking gears
  assert property (trust_q |-> $past(
      acq_store_track_i && timing_held && crec_held && !withdraw && confirm_seen_q
  ));

  // trust still holds in the cycle of the tick that ends the interval
  assert property (update_start |-> acq_store_track_i && timing_held && crec_held && !withdraw &&
                   confirm_seen_q);

  // an update starts only at the end of a whole interval of trust
  assert property (update_start |-> trust_q && tick_i &&
                   trusted_ticks_q + 17'd1 >= (17'd1 << update_log2_i));

  // the first write after trust begins or after a skipped interval re-anchors: frequency
  // measured, drift kept
  assert property (update_write && anchor_expected_q |-> update_anchor_q);
  logic                                anchor_check_q;
  logic        [STORE_INDEX_WIDTH-1:0] anchor_entry_q;
  logic signed [        FCW_WIDTH-1:0] anchor_fcw_q;
  logic signed [        FCW_WIDTH-1:0] anchor_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_check_q <= 1'b0;
      anchor_entry_q <= '0;
      anchor_fcw_q   <= '0;
      anchor_drift_q <= '0;
    end else begin
      anchor_check_q <= update_write && update_anchor_q;
      anchor_entry_q <= update_entry_q;
      anchor_fcw_q   <= update_measured_q;
      anchor_drift_q <= entries_q[update_entry_q].valid ? entries_q[update_entry_q].drift : '0;
    end
  end

  assert property (anchor_check_q |-> entries_q[anchor_entry_q].fcw == anchor_fcw_q &&
                   entries_q[anchor_entry_q].drift == anchor_drift_q);

  // DRIFT HOLD
  // the two steps after a re-anchor keep the drift
  logic        [                  1:0] held_steps_q;
  logic                                hold_check_q;
  logic        [STORE_INDEX_WIDTH-1:0] hold_entry_q;
  logic signed [        FCW_WIDTH-1:0] hold_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_steps_q <= '0;
      hold_check_q <= 1'b0;
      hold_entry_q <= '0;
      hold_drift_q <= '0;
    end else begin
      hold_check_q <= update_write && !update_anchor_q && held_steps_q != '0;
      hold_entry_q <= update_entry_q;
      hold_drift_q <= entries_q[update_entry_q].drift;
      if (update_write && update_anchor_q) begin
        held_steps_q <= 2'd2;
      end else if (update_write && held_steps_q != '0) begin
        held_steps_q <= held_steps_q - 1'b1;
      end
    end
  end

  assert property (hold_check_q |-> entries_q[hold_entry_q].drift == hold_drift_q);

  // STAMP
  // The count moves at the end of the tick's cycle, so the count of the
  // update's tick is the one of the cycle after it, whatever ticks follow.
  logic                  start_seen_q;
  logic [TICK_WIDTH-1:0] stamp_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q <= 1'b0;
      stamp_tick_q <= '0;
    end else begin
      start_seen_q <= update_start;
      if (start_seen_q) begin
        stamp_tick_q <= tick_count_i;
      end
    end
  end

  // the frequency is the one measured at the tick, and the stamp is the tick's count
  assert property (update_start |=> update_measured_q == $past(acq_store_total_fcw_i));
  assert property (update_write |=> entries_q[$past(update_entry_q)].stamp == $past(stamp_tick_q));

  // a saturation flag belongs to an alpha-beta write
  assert property (saturate_o[0] |-> $past(update_write && !update_anchor_q));
  assert property (saturate_o[3:1] == '0);

  // STALE AND PIPELINE
  for (genvar e = 0; e < STORE_ENTRIES; e++) begin : g_entry
    // learned fields change only with a register write or an update of the entry
    assert property ($changed(
        {entries_q[e].fcw, entries_q[e].drift, entries_q[e].rate, entries_q[e].stamp}
    ) |-> $past(
        (regs_write && regs_entry == STORE_INDEX_WIDTH'(e)) ||
        (update_write && update_entry_q == STORE_INDEX_WIDTH'(e))
    ));
    // an order leaves the set only with an INFO write
    assert property ((($past(
        entries_q[e].orders
    ) & ~entries_q[e].orders) != '0) |-> $past(
        regs_write && regs_entry == STORE_INDEX_WIDTH'(e) && regs_word == STORE_WORD_INFO
    ));
    assert property ($rose(
        entries_q[e].valid
    ) |-> $past(
        (regs_write && regs_entry == STORE_INDEX_WIDTH'(e)) ||
        (update_write && update_entry_q == STORE_INDEX_WIDTH'(e))
    ));
    // stale falls only with a write, which stamps the entry: a register write with the present
    // count and an update with the count of its tick
    assert property ($fell(
        stale_q[e]
    ) && $past(
        regs_write && regs_entry == STORE_INDEX_WIDTH'(e)
    ) |-> entries_q[e].stamp == $past(
        tick_count_i
    ));
    assert property ($fell(
        stale_q[e]
    ) && !$past(
        regs_write && regs_entry == STORE_INDEX_WIDTH'(e)
    ) |-> entries_q[e].stamp == $past(
        stamp_tick_q
    ));
    assert property ($rose(
        stale_q[e]
    ) |-> $past(
        limit_ready && (tick_count_i - entries_q[e].stamp) >= stale_age
    ));
  end

  // The stale age is the first age at which fe + (de * age) >> 16 reaches
  // half the window, or the largest age when the bound never reaches it.
  function automatic logic [48:0] bound_at(logic [15:0] freq_error, logic [15:0] drift_error,
                                           logic [32:0] age);
    return 49'(freq_error) + ((49'(drift_error) * 49'(age)) >> DRIFT_FRAC_BITS);
  endfunction

  logic limit_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_check_q <= 1'b0;
    end else begin
      limit_check_q <= limit_done;
    end
  end

  assert property (limit_check_q |-> (stale_age == '1 || bound_at(
      limit_freq_error, limit_drift_error, 33'(stale_age)
  ) >= 49'($past(
      limit_half_window
  ))) && (stale_age == '0 || bound_at(
      limit_freq_error, limit_drift_error, 33'(stale_age) - 33'd1
  ) < 49'($past(
      limit_half_window
  ))));
  assert property (!limit_check_q |-> $stable(
      {limit_ready, stale_age, limit_freq_error, limit_drift_error}
  ));

  assert property ($onehot0(update_stage_q));

  // KNOWN VALUES
  assert property (!$isunknown(
      {
        store_acq_predict_done_o,
        store_acq_hit_o,
        store_acq_fcw_o,
        store_acq_orders_o,
        store_acq_bound_o,
        stale_age,
        limit_ready,
        store_regs_rdata_o,
        stale_q,
        saturate_o
      }
  ));

endmodule

bind bgl_offset_store bgl_offset_store_sva u_bgl_offset_store_sva (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .limit_ready             (limit_ready),
    .stale_age               (stale_age),
    .limit_freq_error        (limit_freq_error),
    .limit_drift_error       (limit_drift_error),
    .limit_done              (u_limit.divide_done),
    .limit_half_window       (u_limit.half_window_q),
    .update_log2_i           (cfg_i.store_update_log2),
    .carrier_select_i        (cfg_i.carrier_select),
    .tick_i                  (tick_i),
    .acq_store_carrier_i     (acq_store_carrier_i),
    .acq_store_confirm_i     (acq_store_confirm_i),
    .acq_store_track_i       (acq_store_track_i),
    .acq_store_restart_i     (acq_store_restart_i),
    .acq_store_timing_gear_i (acq_store_timing_gear_i),
    .acq_store_crec_gear_i   (acq_store_crec_gear_i),
    .timing_store_lock_i     (timing_store_lock_i),
    .crec_store_lock_i       (crec_store_lock_i),
    .trust_q                 (trust_q),
    .update_start            (update_start),
    .update_write            (update_write),
    .update_anchor_q         (update_anchor_q),
    .update_entry_q          (update_entry_q),
    .update_measured_q       (update_measured_q),
    .acq_store_total_fcw_i   (acq_store_total_fcw_i),
    .saturate_o              (saturate_o),
    .acq_store_predict_i     (acq_store_predict_i),
    .store_acq_predict_done_o(store_acq_predict_done_o),
    .store_acq_hit_o         (store_acq_hit_o),
    .store_acq_fcw_o         (store_acq_fcw_o),
    .store_acq_orders_o      (store_acq_orders_o),
    .store_acq_bound_o       (store_acq_bound_o),
    .regs_write              (regs_write),
    .regs_entry              (regs_entry),
    .regs_word               (regs_word),
    .regs_store_wdata_i      (regs_store_wdata_i),
    .regs_store_wstrb_i      (regs_store_wstrb_i),
    .tick_count_i            (tick_count_i),
    .entries_q               (entries_q),
    .stale_q                 (stale_q),
    .update_stage_q          (update_stage_q),
    .store_regs_rdata_o      (store_regs_rdata_o)
);
