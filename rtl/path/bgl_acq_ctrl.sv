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
    input  logic                                 carrier_steady_i,
    input  logic signed  [        FCW_WIDTH-1:0] carrier_integrator_i,
    input  logic                                 frame_locked_i,
    input  logic                                 frame_uw_found_i,
    input  logic                                 frame_header_busy_i,
    input  logic                                 check_valid_i,
    input  logic                                 check_off_i,
    input  logic                                 check_strobe_i,
    input  logic                                 check_search_valid_i,
    input  check_angle_t                         check_search_recent_i,
    input  check_angle_t                         check_search_early_i,
    input  logic                                 frame_confirm_i,
    input  mod_e                                 frame_confirm_mod_i,
    input  logic                                 store_acq_predict_done_i,
    input  logic                                 store_acq_hit_i,
    input  logic signed  [        FCW_WIDTH-1:0] store_acq_fcw_i,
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
    output logic                                 acq_check_clear_o,
    output acq_state_e                           acq_stat_state_o,
    output path_events_t                         acq_stat_events_o
);

  localparam logic signed [FCW_WIDTH:0] WINDOW_FCW = (FCW_WIDTH + 1)'(1 << 27);  // Rs/8
  localparam int unsigned LINE_SPACING_LOG2 = 30;  // Rs in the M domain is 2**30 / M
  localparam logic [1:0] M8_LOG2 = 2'd3;

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  logic [1:0] m_acq_log2;
  logic [1:0] warm_m_log2;

  // an unset M_acq field acquires with the default of 4
  assign m_acq_log2 = (m_acq_log2_i == 2'd0) ? 2'd2 : m_acq_log2_i;

  // A warm start searches and hunts with M = 8 when the entry's headers carried 8PSK, the
  // search then taking M = 4 on the other frames, and otherwise with the highest order they
  // carried. An entry with no order at all takes M_acq.
  assign warm_m_log2 = store_acq_orders_i.psk8 ? M8_LOG2 :
      store_acq_orders_i.qpsk ? 2'd2 : store_acq_orders_i.bpsk ? 2'd1 : m_acq_log2;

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

  bgl_acq_stale_flag u_carrier_lock_stale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(reseed),
      .flag_i   (carrier_lock_i),
      .stale_o  (carrier_lock_stale_q)
  );

  assign carrier_locked = carrier_lock_i && !carrier_lock_stale_q;

  logic carrier_steady;

  assign carrier_steady = carrier_steady_i && carrier_locked;

  // Timing clears its lock two cycles after a restart in the same way.
  logic timing_lock_stale_q;
  logic timing_locked;

  bgl_acq_stale_flag u_timing_lock_stale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(acq_timing_restart_o),
      .flag_i   (timing_lock_i),
      .stale_o  (timing_lock_stale_q)
  );

  assign timing_locked = timing_lock_i && !timing_lock_stale_q;

  // Frame sync drops its lock a few cycles after a restart in the same way, and a
  // lock from the line before must not confirm the new one.
  logic frame_lock_stale_q;
  logic frame_locked;

  bgl_acq_stale_flag u_frame_lock_stale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(acq_fs_restart_o),
      .flag_i   (frame_locked_i),
      .stale_o  (frame_lock_stale_q)
  );

  assign frame_locked = frame_locked_i && !frame_lock_stale_q && !acq_fs_restart_o;

  // ---------------------------------------------------------------------------
  // PATH STATE
  // ---------------------------------------------------------------------------
  acq_state_e state_q;
  logic trial_q;  // a trial runs through a blockage
  logic trial_started_q;
  logic resume_track_q;  // blocked while tracking
  logic resume_settle_q;  // blocked while settling
  logic enter_blocked;
  logic enter_change;  // a carrier change counts as a gap of no ticks
  logic trial_start;
  logic retry_clear;

  // limits, registered in the timers
  logic trial_due_q;
  logic trial_over_q;  // the present trial has had its period
  logic retry_expired_q;
  logic line_over_q;  // the line timer has run out
  logic short_gap_q;
  logic phase_gap_q;  // the held timing phase is still worth weighting
  logic warm_lock_over_q;  // a warm line has not given both locks in time
  logic trial_expired;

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
  logic                        line_framed_q;  // frame lock seen on the present line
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

  assign retry_possible = cold_result_q && !retry_done_q && !line_framed_q && other_inside_q;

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
  logic signed [FCW_WIDTH-1:0] found_other_fcw_q;  // the other candidate of the found line
  logic                        found_swap_q;  // the search reading takes that candidate instead
  logic        [          1:0] found_m_log2_q;  // M of the frames that held the line
  logic                        found_m_change_q;  // differs from the hunting M
  logic        [          1:0] result_m_log2;
  logic                        search_launch;

  // a found line always names its M, and an unset one is taken as the search's own
  assign result_m_log2 = (search_m_log2_i == 2'd0) ? acq_search_m_log2_o : search_m_log2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_done_q    <= 1'b0;
      search_found_q   <= 1'b0;
      search_offset_q  <= '0;
      found_fcw_q      <= '0;
      found_m_log2_q   <= 2'd2;
      found_m_change_q <= 1'b0;
    end else begin
      search_done_q <= search_done_i && !acq_search_start_o && !search_launch;
      if (search_done_i) begin
        search_found_q   <= search_found_i;
        search_offset_q  <= search_offset_i;
        found_fcw_q      <= acq_derot_fcw_o + search_offset_i;
        found_m_log2_q   <= result_m_log2;
        found_m_change_q <= (mod_e'(result_m_log2 - 2'd1) != acq_crec_m_hunt_o);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINE CHECK
  // ---------------------------------------------------------------------------
  // The check clears its verdict a cycle after the line moves. A verdict not yet seen low since
  // then belongs to the line before.
  logic check_clear;
  logic check_stale_q;
  logic check_verdict;

  bgl_acq_stale_flag u_check_stale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(check_clear),
      .flag_i   (check_valid_i),
      .stale_o  (check_stale_q)
  );

  assign check_verdict = check_valid_i && !check_stale_q;

  // The first verdict of a line decides alone. A line that has had a verdict on the carrier is
  // left only on two off verdicts in a row, because a right line reads off about once in 1,000
  // blocks at M = 8 and a held line is judged every block.
  logic       check_on_seen_q;
  logic [1:0] check_off_run_q;  // off verdicts in a row, up to two
  logic       check_off_decided;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_on_seen_q <= 1'b0;
      check_off_run_q <= '0;
    end else if (check_clear) begin
      check_on_seen_q <= 1'b0;
      check_off_run_q <= '0;
    end else if (check_strobe_i && !check_stale_q) begin
      if (!check_off_i) begin
        check_on_seen_q <= 1'b1;
        check_off_run_q <= '0;
      end else if (check_off_run_q != 2'd2) begin
        check_off_run_q <= check_off_run_q + 1'b1;
      end
    end
  end

  assign check_off_decided = check_verdict && check_off_i &&
      (!check_on_seen_q || check_off_run_q == 2'd2);

  // ---------------------------------------------------------------------------
  // TRANSITIONS
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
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
    GO_CHANGE,       // carrier select moved, hold and take the return path
    GO_LINE_BACK,    // frame lock on the held loop during a cold search, back to its line
    GO_RESEED_LINE   // carrier lock lost on a line that had frame lock, seed again on it
  } action_e;

  action_e action;
  logic    line_back;  // the cold search may go back to the line it left
  logic    check_exit;  // the line check puts a locked line off the carrier
  logic    line_lost;  // frame lock seen on the line, carrier lock lost
  logic    reseed_timed_q;  // timing lock held since the last re-seed
  logic    cold_entry;
  logic    locked;
  logic    predict_pending_q;
  logic    same_carrier;

  logic signed [FCW_WIDTH-1:0] record_fcw_q;  // total frequency of the last steady tracking lock

  assign locked = timing_locked && carrier_locked;

  // Frame lock during a cold search from a line proves that line, since the held loop still
  // demodulates it. A trial holds no line.
  logic                        line_saved_q;
  logic signed [FCW_WIDTH-1:0] line_fcw_q;
  mod_e                        line_m_hunt_q;

  assign line_back = line_saved_q && !trial_q && frame_locked;

  // A line that frame sync holds or is about to judge is not left on the check.
  assign check_exit = check_off_decided && carrier_locked && !frame_locked_i && !frame_header_busy_i;

  always_comb begin
    action = GO_NONE;
    if (!cfg_i.enable) begin
      action = (state_q == ACQ_IDLE) ? GO_NONE : GO_IDLE;
    end else if (state_q == ACQ_IDLE) begin
      // the search waits for the first sample, so it takes the registers written before it
      action = sample_valid_i ? GO_COLD : GO_NONE;
    end else if (cfg_i.restart) begin
      action = GO_COLD;
    end else begin
      unique case (state_q)
        ACQ_COLD: begin
          if (blocked && !trial_q) begin
            action = GO_BLOCKED;
          end else if (!same_carrier) begin
            action = GO_CHANGE;
          end else if (trial_expired) begin
            action = GO_ABANDON;
          end else if (line_back) begin
            action = GO_LINE_BACK;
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
          end else if (check_exit) begin
            action = (trial_q && blocked) ? GO_ABANDON : retry_possible ? GO_RETRY : GO_COLD;
          end else if (locked) begin
            action = GO_TRACK;
          end else if (warm_lock_over_q) begin
            action = GO_WARM_FAILED;
          end else if (line_over_q && line_lost && !reseed_timed_q && !retry_expired_q &&
                       !(trial_q && blocked)) begin
            action = GO_RESEED_LINE;
          end else if (retry_expired_q || line_over_q) begin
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
          end else if (check_exit) begin
            action = retry_possible ? GO_RETRY : GO_COLD;
          end else if (retry_expired_q || line_over_q) begin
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
        default: action = GO_IDLE;
      endcase
    end
  end

  assign enter_blocked = (action == GO_BLOCKED);
  assign enter_change  = (action == GO_CHANGE);
  assign trial_start   = (action == GO_TRIAL);
  // The retry window and the line timer run from the FCW of the last search or
  // retry, and a false lock that comes and goes does not restart them.
  logic line_taken;
  logic line_exit;

  assign line_taken = search_launch || (action == GO_COLD_FOUND) || (action == GO_WARM_FOUND) ||
      (action == GO_RETRY);
  assign retry_clear = line_taken || frame_locked_i;
  // Only an exit to a cold search backs the timer off. The other M = 8 line gets the first line's
  // time, so a wrong line and its wrong alias are both left within the cold budget.
  assign line_exit = (line_over_q || check_exit) && (state_q == ACQ_SETTLE || state_q == ACQ_TRACK) &&
      (action == GO_COLD);
  assign cold_entry = (action == GO_COLD) || (action == GO_TRIAL) || (action == GO_WARM_FAILED);
  assign search_launch = cold_entry || (action == GO_WARM);

  // A warm line found with another M than the hunting one re-seeds the carrier at the found M,
  // unless frame sync has locked, whose header then gives the modulation.
  logic hunt_reseed;

  assign hunt_reseed = (action == GO_WARM_FOUND) && found_m_change_q && !frame_locked_i;

  // ---------------------------------------------------------------------------
  // COLD SEARCH ORDER
  // ---------------------------------------------------------------------------
  // After a return whose entry carried 8PSK, successive cold searches take M_acq and M = 8 in
  // turn until the next prediction, restart or disable. Only the first of them meets the cold
  // budget, so the turn begins with M = 8 when the last header accepted on the entry carried
  // 8PSK, the traffic most likely to be found at the return.
  logic cold_alternate_q;
  logic cold_eighth_q;  // the next cold search of the alternation takes M = 8
  logic cold_anew;  // restart or enable
  logic cold_return;  // a return whose prediction missed
  logic cold_lead_eighth;  // the turn begins with M = 8
  logic header_psk8_q;  // the last accepted header carried 8PSK
  logic [STORE_INDEX_WIDTH-1:0] header_entry_q;  // entry of that header
  logic [1:0] cold_m_log2;

  assign cold_anew = cfg_i.restart || (state_q == ACQ_IDLE);
  assign cold_return = (state_q == ACQ_BLOCKED) && (action == GO_COLD);
  assign cold_lead_eighth = store_acq_orders_i.psk8 && header_psk8_q &&
      (header_entry_q == acq_store_carrier_o);

  always_comb begin
    if (cold_anew) begin
      cold_m_log2 = m_acq_log2;
    end else if (cold_return) begin
      cold_m_log2 = cold_lead_eighth ? M8_LOG2 : m_acq_log2;
    end else begin
      cold_m_log2 = (cold_alternate_q && cold_eighth_q) ? M8_LOG2 : m_acq_log2;
    end
  end

  // a reserved modulation code counts as 8PSK, as in the order set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_psk8_q  <= 1'b0;
      header_entry_q <= '0;
    end else if ((cold_entry && cold_anew) || action == GO_IDLE) begin
      header_psk8_q <= 1'b0;
    end else if (acq_store_confirm_o) begin
      header_psk8_q  <= (acq_store_confirm_mod_o != MOD_BPSK) && (acq_store_confirm_mod_o != MOD_QPSK);
      header_entry_q <= acq_store_carrier_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_alternate_q <= 1'b0;
      cold_eighth_q    <= 1'b0;
    end else if ((cold_entry && cold_anew) || action == GO_IDLE) begin
      cold_alternate_q <= 1'b0;
      cold_eighth_q    <= 1'b0;
    end else if (cold_return) begin
      cold_alternate_q <= store_acq_orders_i.psk8;
      cold_eighth_q    <= store_acq_orders_i.psk8 && !cold_lead_eighth;
    end else if (action == GO_WARM) begin
      cold_alternate_q <= store_acq_orders_i.psk8;
      cold_eighth_q    <= cold_lead_eighth;
    end else if (cold_entry) begin
      cold_eighth_q <= cold_alternate_q && !cold_eighth_q;
    end
  end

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
      GO_COLD_FOUND:                     next_fcw = found_swap_q ? found_other_fcw_q : found_fcw_q;
      GO_WARM_FOUND:                     next_fcw = found_fcw_q;
      GO_RETRY:                          next_fcw = other_fcw_q;
      GO_LINE_BACK:                      next_fcw = line_fcw_q;
      GO_RESEED_LINE:                    next_fcw = record_fcw_q;
      default:                           fcw_write = 1'b0;
    endcase
  end

  assign fcw_move = fcw_write && (next_fcw != acq_derot_fcw_o);
  assign reseed   = (action == GO_WARM) || (action == GO_COLD_FOUND) || (action == GO_RETRY) ||
      (action == GO_RESEED_LINE) || hunt_reseed;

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
  // TIMERS AND OFFSET STORE
  // ---------------------------------------------------------------------------
  logic seed_wait_keep;
  logic seed_wait_end;
  logic tracking_lock;
  logic store_restart;
  logic line_kept;

  assign seed_wait_keep = (action == GO_NONE) || (action == GO_WARM_FOUND) || (action == GO_TRACK) ||
      (action == GO_LOCK_LOST) || (action == GO_RETRY) || (action == GO_RESEED_LINE);
  assign line_kept = (action == GO_NONE) || (action == GO_TRACK) ||
      ((action == GO_WARM_FOUND) && !hunt_reseed);

  assign tracking_lock = !blocked && locked && acq_timing_gear_o && acq_crec_gear_o &&
      (state_q == ACQ_WARM || state_q == ACQ_SETTLE || state_q == ACQ_TRACK);

  // A gap that resumes keeps the trust, because the held loops leave the integrator as it
  // was. Every other return takes the prediction, which withdraws it. A blockage that meets
  // a carrier change still withdraws it at once, as the change alone would.
  assign store_restart = (action != GO_NONE) && (action != GO_TRACK) &&
      ((action != GO_WARM_FOUND) || hunt_reseed) && (action != GO_RESUME) &&
      ((action != GO_BLOCKED) || !same_carrier);

  bgl_acq_timers u_timers (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg_i),
      .warm_window_i          (warm_window_i),
      .tick_i                 (tick_i),
      .sample_valid_i         (sample_valid_i),
      .blocked_i              (blocked),
      .state_i                (state_q),
      .trial_started_i        (trial_started_q),
      .tracking_lock_i        (tracking_lock),
      .carrier_integrator_i   (carrier_integrator_i),
      .credited_fcw_i         (credited_fcw),
      .frame_locked_i         (frame_locked_i),
      .frame_confirm_i        (frame_confirm_i),
      .frame_confirm_mod_i    (frame_confirm_mod_i),
      .wait_i                 (action == GO_NONE),
      .enter_blocked_i        (enter_blocked),
      .enter_change_i         (enter_change),
      .trial_start_i          (trial_start),
      .retry_clear_i          (retry_clear),
      .warm_start_i           (action == GO_WARM),
      .warm_result_i          (action == GO_WARM_FOUND),
      .seed_wait_keep_i       (seed_wait_keep),
      .predict_request_i      (action == GO_PREDICT),
      .cold_entry_i           (cold_entry),
      .line_kept_i            (line_kept),
      .store_restart_i        (store_restart),
      .trial_due_o            (trial_due_q),
      .trial_over_o           (trial_over_q),
      .retry_expired_o        (retry_expired_q),
      .short_gap_o            (short_gap_q),
      .phase_gap_o            (phase_gap_q),
      .seed_wait_end_o        (seed_wait_end),
      .warm_lock_over_o       (warm_lock_over_q),
      .same_carrier_o         (same_carrier),
      .predict_pending_o      (predict_pending_q),
      .acq_crec_lock_clear_o  (acq_crec_lock_clear_o),
      .acq_store_carrier_o    (acq_store_carrier_o),
      .acq_store_confirm_o    (acq_store_confirm_o),
      .acq_store_confirm_mod_o(acq_store_confirm_mod_o),
      .acq_store_track_o      (acq_store_track_o),
      .acq_store_restart_o    (acq_store_restart_o),
      .acq_store_total_fcw_o  (acq_store_total_fcw_o),
      .acq_store_predict_o    (acq_store_predict_o)
  );

  // ---------------------------------------------------------------------------
  // SEARCH READING
  // ---------------------------------------------------------------------------
  // The line check reads the carrier's offset from base_fcw in two halves at the end of the cold
  // search. A cold line is swapped at the result for the line Rs/M below or above it when both
  // halves lie within Rs/(2M) of that candidate and more than Rs/(2M) from the found line. A half
  // that is partly noise reads nearer 0 and fails, so a signal that comes on during the search
  // keeps its line. The bounds are registered ahead, so that the result meets only comparators.
  localparam int unsigned READING_WIDTH = FCW_WIDTH + 2;
  localparam int unsigned READING_SHIFT = FCW_WIDTH + 1 - CHECK_ANGLE_WIDTH;
  localparam int unsigned HALF_SPACING_LOG2 = LINE_SPACING_LOG2 - 1;
  localparam int unsigned BIN_SHIFT = 5;  // Rs/(64M), one M-th power bin
  localparam int unsigned HALVES = 2;

  typedef struct packed {
    logic signed [READING_WIDTH-1:0] up_low;  // reading - 3 Rs/(2M)
    logic signed [READING_WIDTH-1:0] up_high;  // reading - Rs/(2M)
    logic signed [READING_WIDTH-1:0] down_low;  // reading + Rs/(2M)
    logic signed [READING_WIDTH-1:0] down_high;  // reading + 3 Rs/(2M)
  } reading_bounds_t;

  logic search_reading_stale_q;
  logic search_reading;
  logic signed [READING_WIDTH-1:0] reading[HALVES];  // at the integrator resolution
  logic signed [READING_WIDTH-1:0] half_spacing;  // Rs/(2M) at the search's M
  logic signed [READING_WIDTH-1:0] spacing;  // Rs/M
  logic signed [READING_WIDTH-1:0] reach;  // Rs/8 and one bin
  reading_bounds_t bounds_q[HALVES];
  logic signed [FCW_WIDTH-1:0] base_other_q[2];  // base_fcw - Rs/M and + Rs/M
  logic signed [READING_WIDTH-1:0] down_lowest_q;  // Rs/M - Rs/8 less one bin
  logic signed [READING_WIDTH-1:0] up_highest_q;  // its negative
  logic signed [READING_WIDTH-1:0] result_offset;
  logic [HALVES-1:0] half_up;
  logic [HALVES-1:0] half_down;
  logic result_up;
  logic result_down;

  bgl_acq_stale_flag u_search_reading_stale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(check_clear),
      .flag_i   (check_search_valid_i),
      .stale_o  (search_reading_stale_q)
  );

  assign search_reading = check_search_valid_i && !search_reading_stale_q;
  assign reading[0] = READING_WIDTH'(signed'({check_search_recent_i, READING_SHIFT'(0)}));
  assign reading[1] = READING_WIDTH'(signed'({check_search_early_i, READING_SHIFT'(0)}));
  assign half_spacing = READING_WIDTH'(1 << HALF_SPACING_LOG2) >>> acq_search_m_log2_o;
  assign spacing = half_spacing <<< 1;
  assign reach = READING_WIDTH'(WINDOW_FCW) + (half_spacing >>> BIN_SHIFT);

  // The bounds follow the readings one cycle late, so a result in the cycle of a new reading is
  // judged on the one before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        bounds_q[half] <= '0;
      end
      base_other_q[0] <= '0;
      base_other_q[1] <= '0;
      down_lowest_q   <= '0;
      up_highest_q    <= '0;
    end else if (state_q == ACQ_COLD) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        bounds_q[half].up_low    <= reading[half] - spacing - half_spacing;
        bounds_q[half].up_high   <= reading[half] - half_spacing;
        bounds_q[half].down_low  <= reading[half] + half_spacing;
        bounds_q[half].down_high <= reading[half] + spacing + half_spacing;
      end
      base_other_q[0] <= acq_derot_fcw_o - FCW_WIDTH'(spacing);
      base_other_q[1] <= acq_derot_fcw_o + FCW_WIDTH'(spacing);
      down_lowest_q   <= spacing - reach;
      up_highest_q    <= reach - spacing;
    end
  end

  // The candidate is the side the readings name, so a line found just across base_fcw from the
  // carrier at the window edge still gets the carrier. The window test allows one bin because
  // the found offset is interpolated.
  assign result_offset = READING_WIDTH'(search_offset_i);

  always_comb begin
    for (int unsigned half = 0; half < HALVES; half++) begin
      half_up[half] = (result_offset >= bounds_q[half].up_low) &&
          (result_offset < bounds_q[half].up_high);
      half_down[half] = (result_offset > bounds_q[half].down_low) &&
          (result_offset <= bounds_q[half].down_high);
    end
  end

  assign result_up   = search_reading && (&half_up) && (result_offset <= up_highest_q);
  assign result_down = search_reading && (&half_down) && (result_offset >= down_lowest_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_other_fcw_q <= '0;
      found_swap_q      <= 1'b0;
    end else if (search_done_i) begin
      found_other_fcw_q <= base_other_q[result_up] + search_offset_i;
      found_swap_q      <= result_up || result_down;
    end
  end

  // ---------------------------------------------------------------------------
  // LINE TIMER
  // ---------------------------------------------------------------------------
  // Frame sync can lock on the held loop during a cold search, on a line about to be replaced.
  // Only a frame lock on a line the path holds clears the backoff, or a link with bursts longer
  // than the first W would be left at that W again and again.
  logic line_confirm;

  assign line_confirm = frame_locked &&
      (state_q == ACQ_WARM || state_q == ACQ_SETTLE || state_q == ACQ_TRACK);

  // A line qualifies with both locks and a steady carrier lock, and stays qualified until a lock
  // falls or the line moves. It is held while qualified once a verdict has put it on the carrier.
  // A line with both locks is judged until its first verdict, steady or not, so a right line at
  // the lowest Es/N0 is not left before its lock settles. A verdict that ends the judging of a
  // locked line starts its count again. So does a resume that restarts the timing of a line with
  // both locks, because the timing lock it clears would otherwise end the line at once.
  logic line_qualified_q;
  logic line_held;
  logic line_judging;
  logic line_judging_q;
  logic line_judged;
  logic line_resumed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_qualified_q <= 1'b0;
    end else if (line_taken || !locked || (action == GO_IDLE) ||
                 !(state_q == ACQ_SETTLE || state_q == ACQ_TRACK || state_q == ACQ_BLOCKED)) begin
      line_qualified_q <= 1'b0;
    end else if ((state_q == ACQ_SETTLE || state_q == ACQ_TRACK) && carrier_steady) begin
      line_qualified_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_judging_q <= 1'b0;
    end else begin
      line_judging_q <= line_judging;
    end
  end

  assign line_held    = line_qualified_q && check_on_seen_q;
  assign line_judging = locked && !check_verdict;
  assign line_judged  = line_judging_q && locked && check_verdict;
  assign line_resumed = (action == GO_RESUME) && !phase_gap_q && locked;

  // Frame lock keeps a line only with the carrier lock. After a fade that ingest does not tag,
  // the flywheel holds frame lock for up to four UW spacings, and after a missed UW carrier
  // recovery runs the payload at M = 8 with its lock detector held. A line that had frame lock
  // and has lost the carrier lock is therefore seeded again every W on the total frequency of its
  // last steady tracking lock, with frame sync restarted, so the loop starts again from the
  // carrier soon after the signal is back.
  logic line_framed;
  logic record_valid_q;  // a steady tracking lock seen on the present line
  logic record_take_q;

  assign line_framed = frame_locked_i && carrier_locked;
  assign line_lost   = line_framed_q && record_valid_q && !carrier_locked;

  // the total frequency output trails its inputs by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_take_q  <= 1'b0;
      record_valid_q <= 1'b0;
      record_fcw_q   <= '0;
    end else begin
      record_take_q <= tracking_lock && carrier_steady && !line_taken;
      if (line_taken) begin
        record_valid_q <= 1'b0;
      end else if (record_take_q) begin
        record_valid_q <= 1'b1;
      end
      if (record_take_q && !line_taken) begin
        record_fcw_q <= acq_store_total_fcw_o;
      end
    end
  end

  // A re-seed that runs its whole W under the timing lock and gives no carrier lock shows a carrier
  // beyond the pull-in from the record, as after a return far from it. The line is then left for a
  // cold search, with the backoff, instead of being seeded again on the same frequency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reseed_timed_q <= 1'b0;
    end else if (action == GO_RESEED_LINE) begin
      reseed_timed_q <= timing_locked;
    end else if (!timing_locked || !line_lost) begin
      reseed_timed_q <= 1'b0;
    end
  end

  bgl_acq_line_timer u_line_timer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sample_valid_i     (sample_valid_i),
      .blocked_i          (blocked),
      .state_i            (state_q),
      .frame_locked_i     (frame_locked_i),
      .frame_uw_found_i   (frame_uw_found_i),
      .frame_header_busy_i(frame_header_busy_i),
      .line_framed_i      (line_framed),
      .line_lost_i        (line_lost),
      .line_held_i        (line_held),
      .line_judging_i     (line_judging),
      .line_judged_i      (line_judged),
      .line_resumed_i     (line_resumed),
      .line_clear_i       (line_taken || line_framed || (action == GO_RESEED_LINE)),
      .backoff_clear_i    (line_confirm || cold_anew),
      .spacing_clear_i    (cold_anew),
      .line_exit_i        (line_exit),
      .line_over_o        (line_over_q)
  );

  // The check counts through a cold search, so a way back to the old line clears it too.
  assign check_clear = line_taken || (action == GO_LINE_BACK);

  // The line left by a cold search or a disable from warm search, settling or tracking, restart
  // included, kept through a disable, that search and the ones after it that find nothing. A
  // trial, a return and the first search after reset hold no line.
  logic line_keep;

  assign line_keep = (cold_entry || action == GO_IDLE) && (state_q == ACQ_COLD || state_q == ACQ_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_saved_q  <= 1'b0;
      line_fcw_q    <= '0;
      line_m_hunt_q <= MOD_QPSK;
    end else if ((cold_entry || action == GO_IDLE) &&
                 (state_q == ACQ_WARM || state_q == ACQ_SETTLE || state_q == ACQ_TRACK)) begin
      line_saved_q  <= 1'b1;
      line_fcw_q    <= acq_derot_fcw_o;
      line_m_hunt_q <= acq_crec_m_hunt_o;
    end else if ((action != GO_NONE) && !line_keep) begin
      line_saved_q <= 1'b0;
    end
  end

  // a frame lock confirms the line, so its exit is a cold search and not the other line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_framed_q <= 1'b0;
    end else if (line_taken) begin
      line_framed_q <= 1'b0;
    end else if (frame_locked) begin
      line_framed_q <= 1'b1;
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
      acq_search_alternate_o <= 1'b0;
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
      acq_crec_m_hunt_o      <= MOD_QPSK;
      acq_crec_seed_warm_o   <= 1'b0;
      acq_crec_rate_bound_o  <= '0;
      acq_fs_restart_o       <= 1'b0;
      acq_check_clear_o      <= 1'b0;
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
      acq_check_clear_o      <= check_clear;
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
      // would cost symbol errors in the traffic meanwhile. Carrier recovery
      // holds the acquisition gear until its error has settled, so a lock
      // taken while it still pulls in does not stop the pull-in.
      if (state_q == ACQ_SETTLE && action == GO_NONE) begin
        acq_timing_gear_o <= timing_locked;
        acq_crec_gear_o   <= carrier_locked;
      end else if (state_q == ACQ_WARM && action == GO_NONE) begin
        acq_timing_gear_o <= timing_locked;
        acq_crec_gear_o   <= carrier_locked;
      end

      if (seed_wait_end) begin
        acq_crec_hold_o <= 1'b0;
      end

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
        acq_search_m_log2_o         <= cold_m_log2;
        acq_search_alternate_o      <= 1'b0;
        acq_crec_m_hunt_o           <= mod_e'(cold_m_log2 - 2'd1);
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
        // Timing restarts and frame sync restarts so that both locks fall at
        // once, and the timers hold the carrier lock clear while idle.
        GO_IDLE: begin
          state_q              <= ACQ_IDLE;
          trial_q              <= 1'b0;
          cold_result_q        <= 1'b0;
          acq_timing_restart_o <= 1'b1;
          acq_timing_hold_o    <= 1'b1;
          acq_crec_hold_o      <= 1'b1;
          acq_fs_restart_o     <= 1'b1;
        end

        GO_WARM: begin
          state_q                <= ACQ_WARM;
          cold_result_q          <= 1'b0;
          acq_search_start_o     <= 1'b1;
          acq_search_warm_o      <= 1'b1;
          acq_search_m_log2_o    <= warm_m_log2;
          acq_search_alternate_o <= store_acq_orders_i.psk8;
          acq_crec_m_hunt_o      <= mod_e'(warm_m_log2 - 2'd1);
          acq_mf_rolloff_o       <= cfg_i.rolloff;
          acq_timing_restart_o   <= 1'b1;
          acq_timing_prior_o     <= phase_gap_q;
          acq_timing_rate_load_o <= 1'b1;
          acq_timing_rate_o      <= store_acq_rate_i;
          acq_timing_gear_o      <= 1'b0;
          acq_timing_hold_o      <= 1'b0;
          acq_crec_reseed_o      <= 1'b1;
          acq_crec_seed_warm_o   <= 1'b1;
          acq_crec_rate_bound_o  <= store_acq_bound_i;
          acq_crec_gear_o        <= 1'b0;
          acq_crec_hold_o        <= !phase_gap_q;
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

        // Settling goes on with the gears it had. Past the phase-gap limit the held timing
        // phase is not used: the timing window restarts in the acquisition gear with no prior,
        // and the path settles until both loops lock again.
        GO_RESUME: begin
          state_q           <= (resume_track_q && phase_gap_q) ? ACQ_TRACK : ACQ_SETTLE;
          acq_timing_hold_o <= 1'b0;
          acq_crec_hold_o   <= 1'b0;
          if (resume_track_q) begin
            acq_timing_gear_o <= 1'b1;
            acq_crec_gear_o   <= 1'b1;
          end
          if (!phase_gap_q) begin
            acq_timing_restart_o <= 1'b1;
            acq_timing_gear_o    <= 1'b0;
          end
        end

        GO_COLD_FOUND: begin
          state_q                    <= ACQ_SETTLE;
          acq_stat_events_o.cold_acq <= 1'b1;
          cold_offset_q              <= search_offset_q;
          cold_m_log2_q              <= found_m_log2_q;
          cold_result_q              <= 1'b1;
          retry_done_q               <= found_swap_q;
          acq_mf_rolloff_o           <= cfg_i.rolloff;
          acq_crec_reseed_o          <= 1'b1;
          acq_crec_seed_warm_o       <= 1'b0;
          acq_crec_rate_bound_o      <= '0;
          acq_crec_m_hunt_o          <= mod_e'(found_m_log2_q - 2'd1);
          acq_crec_hold_o            <= 1'b0;
          // frame sync may have locked on the held carrier during the search; the re-seed
          // loses the ambiguity, so the next UW must be hunted, not counted as a slip
          acq_fs_restart_o           <= 1'b1;
        end

        GO_WARM_FOUND: begin
          state_q                    <= ACQ_SETTLE;
          acq_stat_events_o.warm_acq <= 1'b1;
          acq_crec_m_hunt_o          <= mod_e'(found_m_log2_q - 2'd1);
          acq_crec_reseed_o          <= hunt_reseed;
          acq_fs_restart_o           <= hunt_reseed;
          if (hunt_reseed) begin
            acq_crec_gear_o <= 1'b0;
          end
        end

        // the other line is as uncertain as the cold one, so its seed takes the cold form
        GO_RETRY: begin
          state_q               <= ACQ_SETTLE;
          retry_done_q          <= 1'b1;
          acq_timing_gear_o     <= 1'b1;
          acq_crec_reseed_o     <= 1'b1;
          acq_crec_seed_warm_o  <= 1'b0;
          acq_crec_rate_bound_o <= '0;
          acq_crec_gear_o       <= 1'b0;
          acq_fs_restart_o      <= 1'b1;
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

        // the warm form with no rate bound leaves the integrator at zero on the recorded total
        GO_RESEED_LINE: begin
          acq_crec_reseed_o     <= 1'b1;
          acq_crec_seed_warm_o  <= 1'b1;
          acq_crec_rate_bound_o <= '0;
          acq_crec_gear_o       <= 1'b0;
          acq_fs_restart_o      <= 1'b1;
        end

        // The loops carry on from where the search held them. The FCW move back is stepped as any
        // other, and frame sync keeps its lock and burst.
        GO_LINE_BACK: begin
          state_q           <= locked ? ACQ_TRACK : ACQ_SETTLE;
          acq_mf_rolloff_o  <= cfg_i.rolloff;
          acq_crec_m_hunt_o <= line_m_hunt_q;
          acq_crec_hold_o   <= 1'b0;
          if (locked) begin
            acq_timing_gear_o <= 1'b1;
            acq_crec_gear_o   <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // while a trial runs, ingest passes its samples on as unblocked
  assign acq_ingest_trial_o = trial_q;
  assign acq_stat_state_o   = state_q;

endmodule
