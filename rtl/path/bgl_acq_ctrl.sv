// Acquisition sequencer of one path: searches, FCW, loop gears, holds and restarts.
module bgl_acq_ctrl
  import bgl_pkg::*;
#(
    // sample valids and then cycles from an FCW move to its step
    parameter int unsigned STEP_DELAY_SAMPLES = 0,
    parameter int unsigned STEP_DELAY_CYCLES  = 0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  acq_cfg_t                             cfg_i,
    input  logic         [                  1:0] m_acq_log2_i,
    input  logic         [        FCW_WIDTH-1:0] warm_window_i,
    input  logic                                 tick_i,
    input  logic                                 sample_valid_i,
    input  logic                                 blocked_i,
    input  logic                                 search_done_i,
    input  logic                                 search_found_i,
    input  logic signed  [        FCW_WIDTH-1:0] search_offset_i,
    input  logic                                 timing_lock_i,
    input  logic                                 carrier_lock_i,
    input  logic signed  [        FCW_WIDTH-1:0] carrier_integrator_i,
    input  logic                                 frame_locked_i,
    input  logic                                 frame_uw_found_i,
    input  logic                                 frame_confirm_i,
    input  mod_e                                 frame_confirm_mod_i,
    input  logic                                 store_acq_predict_done_i,
    input  logic                                 store_acq_hit_i,
    input  logic signed  [        FCW_WIDTH-1:0] store_acq_fcw_i,
    input  mod_e                                 store_acq_order_i,
    input  timing_rate_t                         store_acq_rate_i,
    input  mod_set_t                             store_acq_orders_i,
    input  logic         [        FCW_WIDTH-1:0] store_acq_bound_i,
    input  logic         [                  1:0] search_m_log2_i,
    output logic         [STORE_INDEX_WIDTH-1:0] acq_store_carrier_o,
    output logic                                 acq_store_confirm_o,
    output mod_e                                 acq_store_confirm_mod_o,
    output logic                                 acq_store_track_o,
    output logic                                 acq_store_restart_o,
    output logic signed  [        FCW_WIDTH-1:0] acq_store_total_fcw_o,
    output logic                                 acq_store_predict_o,
    output logic                                 acq_ingest_reload_o,
    output logic                                 acq_ingest_trial_o,
    output logic signed  [        FCW_WIDTH-1:0] acq_derot_fcw_o,
    output rolloff_e                             acq_mf_rolloff_o,
    output logic                                 acq_search_start_o,
    output logic                                 acq_search_warm_o,
    output logic         [                  1:0] acq_search_m_log2_o,
    output logic                                 acq_search_alternate_o,
    output logic                                 acq_timing_restart_o,
    output logic                                 acq_timing_gear_o,
    output logic                                 acq_timing_hold_o,
    output logic                                 acq_timing_prior_o,
    output logic                                 acq_timing_measure_o,
    output logic                                 acq_timing_rate_load_o,
    output timing_rate_t                         acq_timing_rate_o,
    output logic                                 acq_crec_reseed_o,
    output logic                                 acq_crec_gear_o,
    output logic                                 acq_crec_hold_o,
    output logic                                 acq_crec_lock_clear_o,
    output mod_e                                 acq_crec_m_hunt_o,
    output logic                                 acq_crec_seed_warm_o,
    output logic         [        FCW_WIDTH-1:0] acq_crec_rate_bound_o,
    output logic                                 acq_crec_step_valid_o,
    output logic signed  [        FCW_WIDTH-1:0] acq_crec_step_o,
    output logic                                 acq_fs_restart_o,
    output acq_state_e                           acq_stat_state_o,
    output path_events_t                         acq_stat_events_o
);

  localparam int unsigned GAP_WIDTH = 24;
  localparam int unsigned TIMER_WIDTH = 16;
  localparam logic signed [FCW_WIDTH:0] WINDOW_FCW = (FCW_WIDTH + 1)'(1 << 27);  // Rs/8
  localparam int unsigned LINE_SPACING_LOG2 = 30;  // Rs in the M domain is 2**30 / M
  // After a gap past the timing prior the symbols run at a random timing phase until the first
  // estimate of the new window (64 symbols, 34 cycles of estimate latency, the slew and the
  // interpolator), and a seed taken from them can miss the line by more than the loop pulls in.
  // The carrier is therefore held for 80 symbols of samples after such a warm start.
  localparam int unsigned SEED_WAIT_SAMPLES = 320;
  localparam int unsigned SEED_WAIT_WIDTH = $clog2(SEED_WAIT_SAMPLES + 1);

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  logic [1:0] m_acq_log2;
  logic [1:0] stored_m_log2;
  logic       unused_uw_found;

  // an unset M_acq field acquires with the default of 4
  assign m_acq_log2 = (m_acq_log2_i == 2'd0) ? 2'd2 : m_acq_log2_i;

  // warm search and hunting after it use the order stored with the entry
  assign stored_m_log2 = (store_acq_order_i == MOD_BPSK) ? 2'd1 :
      (store_acq_order_i == MOD_QPSK) ? 2'd2 : 2'd3;

  // the retry window is counted in ticks, no symbol strobe reaches this unit
  assign unused_uw_found = frame_uw_found_i;

  // the error bound and the tracker gains belong to the offset store
  logic unused_cfg;

  assign unused_cfg = ^{
      cfg_i.warm_window,
      cfg_i.store_freq_error,
      cfg_i.store_drift_error,
      cfg_i.store_update_log2,
      cfg_i.store_alpha_shift,
      cfg_i.store_beta_shift
  };

  // Ingest tags its first samples blocked until its detector has judged full windows. That is
  // no blockage of the carrier, so the tag counts only once it has been clear.
  logic signal_seen_q;
  logic blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_seen_q <= 1'b0;
    end else if (!blocked_i) begin
      signal_seen_q <= 1'b1;
    end
  end

  assign blocked = blocked_i && signal_seen_q;

  // Carrier recovery clears its lock two cycles after a reseed. A lock that
  // has not been seen low since the last reseed belongs to the old seed, and
  // taking it would end a trial with a reload before any real lock.
  logic carrier_lock_stale_q;
  logic carrier_locked;
  logic reseed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_lock_stale_q <= 1'b0;
    end else if (reseed) begin
      carrier_lock_stale_q <= 1'b1;
    end else if (!carrier_lock_i) begin
      carrier_lock_stale_q <= 1'b0;
    end
  end

  assign carrier_locked = carrier_lock_i && !carrier_lock_stale_q;

  // Timing clears its lock two cycles after a restart in the same way.
  logic timing_lock_stale_q;
  logic timing_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_lock_stale_q <= 1'b0;
    end else if (acq_timing_restart_o) begin
      timing_lock_stale_q <= 1'b1;
    end else if (!timing_lock_i) begin
      timing_lock_stale_q <= 1'b0;
    end
  end

  assign timing_locked = timing_lock_i && !timing_lock_stale_q;

  // ---------------------------------------------------------------------------
  // TIMERS
  // ---------------------------------------------------------------------------
  acq_state_e state_q;
  logic [GAP_WIDTH-1:0] gap_ticks_q;  // length of the present blockage
  logic [TIMER_WIDTH-1:0] trial_ticks_q;  // since the last trial started
  logic [TIMER_WIDTH-1:0] retry_ticks_q;  // since the last FCW from a search, without frame lock
  logic trial_q;  // a trial runs through a blockage
  logic trial_started_q;
  logic resume_track_q;  // blocked while tracking
  logic resume_settle_q;  // blocked while settling
  logic enter_blocked;
  logic enter_change;  // a carrier change counts as a gap of no ticks
  logic trial_start;
  logic retry_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_ticks_q   <= '0;
      trial_ticks_q <= '0;
      retry_ticks_q <= '0;
    end else begin
      if (enter_blocked || enter_change) begin
        gap_ticks_q <= '0;
      end else if (tick_i && blocked && gap_ticks_q != '1) begin
        gap_ticks_q <= gap_ticks_q + 1'b1;
      end

      if (enter_blocked || trial_start) begin
        trial_ticks_q <= '0;
      end else if (tick_i && trial_ticks_q != '1) begin
        trial_ticks_q <= trial_ticks_q + 1'b1;
      end

      if (retry_clear) begin
        retry_ticks_q <= '0;
      end else if (tick_i && (state_q == ACQ_SETTLE || state_q == ACQ_TRACK) &&
                   retry_ticks_q != '1) begin
        retry_ticks_q <= retry_ticks_q + 1'b1;
      end
    end
  end

  // Limits are compared one cycle ahead of their use, and a flag is cleared
  // with its counter, so no compare sits in front of the sequencer.
  logic trial_due_q;
  logic trial_over_q;  // the present trial has had its period
  logic retry_expired_q;
  logic short_gap_q;
  logic phase_gap_q;  // the held timing phase is still worth weighting
  logic trial_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_due_q     <= 1'b0;
      trial_over_q    <= 1'b0;
      retry_expired_q <= 1'b0;
      short_gap_q     <= 1'b1;
      phase_gap_q     <= 1'b1;
    end else begin
      trial_due_q <= !enter_blocked && !trial_start && (cfg_i.trial_delay_ticks != '0) &&
          (gap_ticks_q >= cfg_i.trial_delay_ticks) &&
          (!trial_started_q || trial_ticks_q >= cfg_i.trial_period_ticks);
      trial_over_q <= !enter_blocked && !trial_start && (cfg_i.trial_period_ticks != '0) &&
          (trial_ticks_q >= cfg_i.trial_period_ticks);
      retry_expired_q <= !retry_clear && (cfg_i.retry_ticks != '0) &&
          (retry_ticks_q >= cfg_i.retry_ticks);
      short_gap_q <= enter_blocked || enter_change ||
          (gap_ticks_q <= GAP_WIDTH'(cfg_i.short_gap_ticks));
      phase_gap_q <= enter_blocked || enter_change || (gap_ticks_q <= cfg_i.phase_gap_ticks);
    end
  end

  assign trial_expired = trial_q && blocked && trial_over_q;

  // ---------------------------------------------------------------------------
  // ALTERNATIVE LINE
  // ---------------------------------------------------------------------------
  // The M-th power also has lines at M df +- Rs. With M = 8 one of them lies
  // inside the window, so a search may take it and land Rs/8 off. The retry
  // tries the other candidate, Rs/M nearer the window centre, if it is inside.
  logic signed [FCW_WIDTH-1:0] base_q;
  logic signed [FCW_WIDTH-1:0] cold_offset_q;
  logic        [          1:0] cold_m_log2_q;
  logic                        cold_result_q;  // the last FCW came from a cold search
  logic                        retry_done_q;
  logic signed [  FCW_WIDTH:0] line_step;
  logic signed [  FCW_WIDTH:0] other_offset;
  logic signed [FCW_WIDTH-1:0] other_fcw_q;
  logic                        other_inside_q;
  logic                        retry_possible;

  assign line_step = (FCW_WIDTH + 1)'(1 << LINE_SPACING_LOG2) >>> cold_m_log2_q;
  assign other_offset = cold_offset_q[FCW_WIDTH-1] ?
      (FCW_WIDTH + 1)'(cold_offset_q) + line_step : (FCW_WIDTH + 1)'(cold_offset_q) - line_step;

  // inputs are stable while tracking, where the retry is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_fcw_q    <= '0;
      other_inside_q <= 1'b0;
    end else begin
      other_fcw_q    <= base_q + FCW_WIDTH'(other_offset);
      other_inside_q <= (other_offset <= WINDOW_FCW) && (other_offset >= -WINDOW_FCW);
    end
  end

  assign retry_possible = cold_result_q && !retry_done_q && other_inside_q;

  // ---------------------------------------------------------------------------
  // SEARCH RESULT
  // ---------------------------------------------------------------------------
  // The result is registered with its FCW sum. A result that meets a new
  // search start, or arrives while the start is still out, belongs to the
  // search just abandoned and is dropped.
  logic                        search_done_q;
  logic                        search_found_q;
  logic signed [FCW_WIDTH-1:0] search_offset_q;
  logic signed [FCW_WIDTH-1:0] found_fcw_q;
  logic                        search_launch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_done_q   <= 1'b0;
      search_found_q  <= 1'b0;
      search_offset_q <= '0;
      found_fcw_q     <= '0;
    end else begin
      search_done_q <= search_done_i && !acq_search_start_o && !search_launch;
      if (search_done_i) begin
        search_found_q  <= search_found_i;
        search_offset_q <= search_offset_i;
        found_fcw_q     <= acq_derot_fcw_o + search_offset_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRANSITIONS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    GO_NONE,
    GO_IDLE,
    GO_COLD,
    GO_TRIAL,        // cold search through a blockage
    GO_PREDICT,      // ask the offset store for the entry of the return
    GO_WARM,
    GO_BLOCKED,
    GO_ABANDON,      // trial over, back to waiting in the blockage
    GO_RESUME,       // short gap, straight back to tracking or settling
    GO_COLD_FOUND,
    GO_WARM_FOUND,
    GO_WARM_FAILED,
    GO_RETRY,
    GO_TRACK,
    GO_LOCK_LOST,
    GO_CHANGE        // carrier select moved, hold and take the return path
  } action_e;

  action_e action;
  logic    cold_entry;
  logic    locked;
  logic    predict_pending_q;
  logic    same_carrier;

  assign same_carrier = (cfg_i.carrier_select == acq_store_carrier_o);

  assign locked = timing_lock_i && carrier_locked;

  always_comb begin
    action = GO_NONE;
    if (!cfg_i.enable) begin
      action = (state_q == ACQ_IDLE) ? GO_NONE : GO_IDLE;
    end else if (cfg_i.restart) begin
      action = GO_COLD;
    end else begin
      unique case (state_q)
        ACQ_IDLE: action = GO_COLD;
        ACQ_COLD: begin
          if (blocked && !trial_q) begin
            action = GO_BLOCKED;
          end else if (!same_carrier) begin
            action = GO_CHANGE;
          end else if (trial_expired) begin
            action = GO_ABANDON;
          end else if (search_done_q) begin
            if (search_found_q) begin
              action = GO_COLD_FOUND;
            end else begin
              action = (trial_q && blocked) ? GO_ABANDON : GO_COLD;
            end
          end
        end
        ACQ_WARM: begin
          if (blocked) begin
            action = GO_BLOCKED;
          end else if (!same_carrier) begin
            action = GO_CHANGE;
          end else if (search_done_q) begin
            action = search_found_q ? GO_WARM_FOUND : GO_WARM_FAILED;
          end
        end
        ACQ_SETTLE: begin
          if (blocked && !trial_q) begin
            action = GO_BLOCKED;
          end else if (!same_carrier) begin
            action = GO_CHANGE;
          end else if (trial_expired) begin
            action = GO_ABANDON;
          end else if (locked) begin
            action = GO_TRACK;
          end else if (retry_expired_q) begin
            action = (trial_q && blocked) ? GO_ABANDON : retry_possible ? GO_RETRY : GO_COLD;
          end
        end
        ACQ_TRACK: begin
          if (blocked && !trial_q) begin
            action = GO_BLOCKED;
          end else if (!same_carrier) begin
            action = GO_CHANGE;
          end else if (trial_expired) begin
            action = GO_ABANDON;
          end else if (!locked) begin
            action = GO_LOCK_LOST;
          end else if (retry_expired_q) begin
            action = retry_possible ? GO_RETRY : GO_COLD;
          end
        end
        ACQ_BLOCKED: begin
          if (!blocked) begin
            if (predict_pending_q) begin
              if (store_acq_predict_done_i && !acq_store_predict_o) begin
                action = store_acq_hit_i ? GO_WARM : GO_COLD;
              end
            end else if (!trial_started_q && (resume_track_q || resume_settle_q) && short_gap_q &&
                         same_carrier) begin
              action = GO_RESUME;
            end else begin
              action = GO_PREDICT;
            end
          end else if (trial_due_q) begin
            action = GO_TRIAL;
          end
        end
        default:  action = GO_IDLE;
      endcase
    end
  end

  assign enter_blocked = (action == GO_BLOCKED);
  assign enter_change = (action == GO_CHANGE);
  assign trial_start = (action == GO_TRIAL);
  // The retry window runs from the FCW of the last search or retry, and a
  // false lock that comes and goes does not restart it.
  assign retry_clear = search_launch || (action == GO_COLD_FOUND) || (action == GO_WARM_FOUND) ||
      (action == GO_RETRY) || frame_locked_i;
  assign cold_entry = (action == GO_COLD) || (action == GO_TRIAL) || (action == GO_WARM_FAILED);
  assign search_launch = cold_entry || (action == GO_WARM);

  // ---------------------------------------------------------------------------
  // SEED WAIT
  // ---------------------------------------------------------------------------
  // Every action that ends the wait early sets the hold itself.
  logic                       seed_wait_start;
  logic                       seed_wait_keep;
  logic                       seed_wait_end;
  logic [SEED_WAIT_WIDTH-1:0] seed_wait_q;

  assign seed_wait_start = (action == GO_WARM) && !phase_gap_q;
  assign seed_wait_keep = (action == GO_NONE) || (action == GO_WARM_FOUND) || (action == GO_TRACK) ||
      (action == GO_LOCK_LOST) || (action == GO_RETRY);
  assign seed_wait_end = seed_wait_keep && sample_valid_i && (seed_wait_q == SEED_WAIT_WIDTH'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_wait_q <= '0;
    end else if (seed_wait_start) begin
      seed_wait_q <= SEED_WAIT_WIDTH'(SEED_WAIT_SAMPLES);
    end else if (!seed_wait_keep) begin
      seed_wait_q <= '0;
    end else if (sample_valid_i && seed_wait_q != '0) begin
      seed_wait_q <= seed_wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // WARM WINDOW
  // ---------------------------------------------------------------------------
  // The carrier lock detector is held clear while the loop lies outside the window of a warm
  // search, because the search cannot take that line and a lock there, often one on a loop still
  // slipping, would be dropped with the failed search. The FCW stays at the prediction until the
  // warm result, so the integrator is the loop's distance from it.
  logic signed [FCW_WIDTH:0] window_high_q;
  logic signed [FCW_WIDTH:0] window_low_q;
  logic signed [FCW_WIDTH:0] integrator_wide;
  logic                      outside_window;

  // the search takes no bin past Rs/8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_high_q <= '0;
      window_low_q  <= '0;
    end else begin
      window_high_q <= (signed'({1'b0, warm_window_i}) > WINDOW_FCW) ? WINDOW_FCW :
          signed'({1'b0, warm_window_i});
      window_low_q <= -window_high_q;
    end
  end

  assign integrator_wide = (FCW_WIDTH + 1)'(carrier_integrator_i);
  assign outside_window  = (integrator_wide > window_high_q) || (integrator_wide < window_low_q);

  // ---------------------------------------------------------------------------
  // FCW AND STEP
  // ---------------------------------------------------------------------------
  logic signed [FCW_WIDTH-1:0] next_fcw;
  logic                        fcw_write;
  logic                        fcw_move;

  always_comb begin
    fcw_write = 1'b1;
    next_fcw  = acq_derot_fcw_o;
    unique case (action)
      GO_COLD, GO_TRIAL, GO_WARM_FAILED: next_fcw = cfg_i.base_fcw;
      GO_WARM:                           next_fcw = store_acq_fcw_i;
      GO_COLD_FOUND, GO_WARM_FOUND:      next_fcw = found_fcw_q;
      GO_RETRY:                          next_fcw = other_fcw_q;
      default:                           fcw_write = 1'b0;
    endcase
  end

  assign fcw_move = fcw_write && (next_fcw != acq_derot_fcw_o);
  assign reseed   = (action == GO_WARM) || (action == GO_COLD_FOUND) || (action == GO_RETRY);

  logic signed [FCW_WIDTH-1:0] credited_fcw;

  bgl_acq_step #(
      .STEP_DELAY_SAMPLES(STEP_DELAY_SAMPLES),
      .STEP_DELAY_CYCLES (STEP_DELAY_CYCLES)
  ) u_step (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .fcw_i         (acq_derot_fcw_o),
      .next_fcw_i    (next_fcw),
      .fcw_move_i    (fcw_move),
      .reseed_i      (reseed),
      .credited_fcw_o(credited_fcw),
      .step_valid_o  (acq_crec_step_valid_o),
      .step_o        (acq_crec_step_o)
  );

  // ---------------------------------------------------------------------------
  // OFFSET STORE
  // ---------------------------------------------------------------------------
  // The total frequency takes the FCW that the loop integrator is relative to,
  // so a step still on its way does not count twice. A UW and header confirm
  // the carrier only while the loops run on the line of the last search.
  logic confirm_open;
  logic confirm_pass;

  assign confirm_open = (state_q == ACQ_WARM || state_q == ACQ_SETTLE || state_q == ACQ_TRACK) &&
      same_carrier && (action == GO_NONE || action == GO_TRACK || action == GO_WARM_FOUND);
  assign confirm_pass = frame_confirm_i && confirm_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_pending_q       <= 1'b0;
      acq_store_carrier_o     <= '0;
      acq_store_confirm_o     <= 1'b0;
      acq_store_confirm_mod_o <= MOD_BPSK;
      acq_store_track_o       <= 1'b0;
      acq_store_restart_o     <= 1'b0;
      acq_store_total_fcw_o   <= '0;
      acq_store_predict_o     <= 1'b0;
    end else begin
      acq_store_confirm_o <= confirm_pass;
      acq_store_predict_o <= (action == GO_PREDICT);
      acq_store_track_o <= (state_q == ACQ_TRACK) && (action == GO_NONE);
      // A gap that resumes keeps the trust, because the held loops leave the integrator as it
      // was. Every other return takes the prediction, which withdraws it. A blockage that meets
      // a carrier change still withdraws it at once, as the change alone would.
      acq_store_restart_o <= (action != GO_NONE) && (action != GO_TRACK) &&
          (action != GO_WARM_FOUND) && (action != GO_RESUME) &&
          ((action != GO_BLOCKED) || !same_carrier);
      acq_store_total_fcw_o <= credited_fcw + carrier_integrator_i;
      if (confirm_pass) begin
        acq_store_confirm_mod_o <= frame_confirm_mod_i;
      end

      // the carrier is chosen at each search start and at each return
      if (action == GO_PREDICT || cold_entry) begin
        acq_store_carrier_o <= cfg_i.carrier_select;
      end

      if (action == GO_PREDICT) begin
        predict_pending_q <= 1'b1;
      end else if (blocked || action != GO_NONE) begin
        predict_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q                <= ACQ_IDLE;
      trial_q                <= 1'b0;
      trial_started_q        <= 1'b0;
      resume_track_q         <= 1'b0;
      resume_settle_q        <= 1'b0;
      base_q                 <= '0;
      cold_offset_q          <= '0;
      cold_m_log2_q          <= 2'd2;
      cold_result_q          <= 1'b0;
      retry_done_q           <= 1'b0;
      acq_ingest_reload_o    <= 1'b0;
      acq_derot_fcw_o        <= '0;
      acq_mf_rolloff_o       <= ROLLOFF_035;
      acq_search_start_o     <= 1'b0;
      acq_search_warm_o      <= 1'b0;
      acq_search_m_log2_o    <= 2'd2;
      acq_timing_restart_o   <= 1'b0;
      acq_timing_gear_o      <= 1'b0;
      acq_timing_hold_o      <= 1'b1;
      acq_timing_prior_o     <= 1'b0;
      acq_timing_measure_o   <= 1'b0;
      acq_timing_rate_load_o <= 1'b0;
      acq_timing_rate_o      <= '0;
      acq_crec_reseed_o      <= 1'b0;
      acq_crec_gear_o        <= 1'b0;
      acq_crec_hold_o        <= 1'b1;
      acq_crec_lock_clear_o  <= 1'b0;
      acq_crec_m_hunt_o      <= MOD_QPSK;
      acq_fs_restart_o       <= 1'b0;
      acq_stat_events_o      <= '0;
    end else begin
      // pulses
      acq_ingest_reload_o    <= 1'b0;
      acq_search_start_o     <= 1'b0;
      acq_timing_restart_o   <= 1'b0;
      acq_timing_prior_o     <= 1'b0;
      acq_timing_measure_o   <= 1'b0;
      acq_timing_rate_load_o <= 1'b0;
      acq_crec_reseed_o      <= 1'b0;
      acq_fs_restart_o       <= 1'b0;
      acq_stat_events_o      <= '0;

      if (fcw_write) begin
        acq_derot_fcw_o <= next_fcw;
      end

      if (!blocked) begin
        trial_q <= 1'b0;
      end

      // the roll-off follows the register only while idle
      if (state_q == ACQ_IDLE) begin
        acq_mf_rolloff_o <= cfg_i.rolloff;
      end

      // Each loop takes its tracking gear on its own lock while settling, and
      // already during a warm search, because the loops usually lock on the
      // prediction long before the search result and the acquisition gear
      // would cost symbol errors in the traffic meanwhile.
      if (state_q == ACQ_SETTLE && action == GO_NONE) begin
        acq_timing_gear_o <= timing_lock_i;
        acq_crec_gear_o   <= carrier_locked;
      end else if (state_q == ACQ_WARM && action == GO_NONE) begin
        acq_timing_gear_o <= timing_locked;
        acq_crec_gear_o   <= carrier_locked;
      end

      if (seed_wait_end) begin
        acq_crec_hold_o <= 1'b0;
      end

      acq_crec_lock_clear_o <= (state_q == ACQ_WARM) && outside_window;

      // cold search from the base FCW, also as a trial or after a failed warm search
      if (cold_entry) begin
        state_q                     <= ACQ_COLD;
        base_q                      <= cfg_i.base_fcw;
        cold_result_q               <= 1'b0;
        retry_done_q                <= 1'b0;
        resume_track_q              <= 1'b0;
        resume_settle_q             <= 1'b0;
        trial_q                     <= trial_start;
        acq_mf_rolloff_o            <= ROLLOFF_035;
        acq_search_start_o          <= 1'b1;
        acq_search_warm_o           <= 1'b0;
        acq_search_m_log2_o         <= m_acq_log2;
        acq_crec_m_hunt_o           <= mod_e'(m_acq_log2 - 2'd1);
        acq_timing_restart_o        <= 1'b1;
        acq_timing_measure_o        <= 1'b1;
        acq_timing_gear_o           <= 1'b0;
        acq_timing_hold_o           <= 1'b0;
        acq_crec_gear_o             <= 1'b0;
        acq_crec_hold_o             <= 1'b1;
        acq_fs_restart_o            <= 1'b1;
        acq_stat_events_o.warm_fail <= (action == GO_WARM_FAILED);
        if (trial_start) begin
          trial_started_q <= 1'b1;
        end
      end

      unique case (action)
        GO_IDLE: begin
          state_q           <= ACQ_IDLE;
          trial_q           <= 1'b0;
          cold_result_q     <= 1'b0;
          acq_timing_hold_o <= 1'b1;
          acq_crec_hold_o   <= 1'b1;
        end

        GO_WARM: begin
          state_q                <= ACQ_WARM;
          cold_result_q          <= 1'b0;
          acq_search_start_o     <= 1'b1;
          acq_search_warm_o      <= 1'b1;
          acq_search_m_log2_o    <= stored_m_log2;
          acq_crec_m_hunt_o      <= mod_e'(stored_m_log2 - 2'd1);
          acq_mf_rolloff_o       <= cfg_i.rolloff;
          acq_timing_restart_o   <= 1'b1;
          acq_timing_prior_o     <= phase_gap_q;
          acq_timing_rate_load_o <= 1'b1;
          acq_timing_rate_o      <= store_acq_rate_i;
          acq_timing_gear_o      <= 1'b0;
          acq_timing_hold_o      <= 1'b0;
          acq_crec_reseed_o      <= 1'b1;
          acq_crec_gear_o        <= 1'b0;
          acq_crec_hold_o        <= seed_wait_start;
          acq_fs_restart_o       <= 1'b1;
        end

        GO_BLOCKED: begin
          state_q                    <= ACQ_BLOCKED;
          trial_q                    <= 1'b0;
          trial_started_q            <= 1'b0;
          resume_track_q             <= (state_q == ACQ_TRACK);
          resume_settle_q            <= (state_q == ACQ_SETTLE);
          acq_timing_hold_o          <= 1'b1;
          acq_crec_hold_o            <= 1'b1;
          acq_stat_events_o.blockage <= 1'b1;
        end

        GO_ABANDON: begin
          state_q           <= ACQ_BLOCKED;
          trial_q           <= 1'b0;
          acq_timing_hold_o <= 1'b1;
          acq_crec_hold_o   <= 1'b1;
        end

        GO_CHANGE: begin
          state_q           <= ACQ_BLOCKED;
          trial_q           <= 1'b0;
          resume_track_q    <= 1'b0;
          resume_settle_q   <= 1'b0;
          acq_timing_hold_o <= 1'b1;
          acq_crec_hold_o   <= 1'b1;
        end

        // settling goes on with the gears it had
        GO_RESUME: begin
          state_q           <= resume_track_q ? ACQ_TRACK : ACQ_SETTLE;
          acq_timing_hold_o <= 1'b0;
          acq_crec_hold_o   <= 1'b0;
          if (resume_track_q) begin
            acq_timing_gear_o <= 1'b1;
            acq_crec_gear_o   <= 1'b1;
          end
        end

        GO_COLD_FOUND: begin
          state_q                    <= ACQ_SETTLE;
          acq_stat_events_o.cold_acq <= 1'b1;
          cold_offset_q              <= search_offset_q;
          cold_m_log2_q              <= acq_search_m_log2_o;
          cold_result_q              <= 1'b1;
          acq_mf_rolloff_o           <= cfg_i.rolloff;
          acq_crec_reseed_o          <= 1'b1;
          acq_crec_hold_o            <= 1'b0;
          // frame sync may have locked on the held carrier during the search; the re-seed
          // loses the ambiguity, so the next UW must be hunted, not counted as a slip
          acq_fs_restart_o           <= 1'b1;
        end

        GO_WARM_FOUND: begin
          state_q                    <= ACQ_SETTLE;
          acq_stat_events_o.warm_acq <= 1'b1;
        end

        GO_RETRY: begin
          state_q           <= ACQ_SETTLE;
          retry_done_q      <= 1'b1;
          acq_timing_gear_o <= 1'b1;
          acq_crec_reseed_o <= 1'b1;
          acq_crec_gear_o   <= 1'b0;
          acq_fs_restart_o  <= 1'b1;
        end

        GO_TRACK: begin
          state_q             <= ACQ_TRACK;
          acq_timing_gear_o   <= 1'b1;
          acq_crec_gear_o     <= 1'b1;
          acq_ingest_reload_o <= trial_q && blocked;
        end

        GO_LOCK_LOST: begin
          state_q           <= ACQ_SETTLE;
          acq_timing_gear_o <= timing_lock_i;
          acq_crec_gear_o   <= carrier_locked;
        end

        default: ;
      endcase
    end
  end

  // while a trial runs, ingest passes its samples on as unblocked
  assign acq_ingest_trial_o = trial_q;
  assign acq_stat_state_o = state_q;

  // INTERFACE PLACEHOLDER
  assign acq_search_alternate_o = 1'b0;
  assign acq_crec_seed_warm_o = 1'b0;
  assign acq_crec_rate_bound_o = '0;

endmodule
