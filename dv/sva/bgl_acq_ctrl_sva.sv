// Acquisition controller invariants: FCW steps, holds, pulses, the roll-off, carrier changes and the search reading.
module bgl_acq_ctrl_sva
  import bgl_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                enable_i,
    input logic                                restart_i,
    input logic        [STORE_INDEX_WIDTH-1:0] carrier_select_i,
    input logic        [                 15:0] short_gap_ticks_i,
    input logic        [                 23:0] phase_gap_ticks_i,
    input logic                                tick_i,
    input logic                                sample_valid_i,
    input logic                                search_done_i,
    input logic                                search_found_i,
    input logic signed [        FCW_WIDTH-1:0] search_offset_i,
    input logic                                check_search_valid_i,
    input logic        [CHECK_ANGLE_WIDTH-1:0] check_search_recent_i,
    input logic        [CHECK_ANGLE_WIDTH-1:0] check_search_early_i,
    input logic                                retry_done_q,
    input logic                                frame_locked_i,
    input logic                                line_framed,
    input logic                                blocked_i,
    input logic                                retry_expired_q,
    input logic                                line_over_q,
    input logic                                line_held,
    input logic                                line_judging,
    input logic                                check_exit,
    input logic                                carrier_steady,
    input logic                                check_held_off,
    input logic                                frame_header_busy_i,
    input rolloff_e                            rolloff_i,
    input logic        [                  2:0] line_backoff_q,
    input logic        [                  1:0] m_acq_log2_i,
    input logic                                store_acq_orders_psk8_i,
    input mod_e                                acq_store_confirm_mod_o,
    input logic                                warm_fail_o,
    input logic                                acq_ingest_reload_o,
    input logic                                acq_ingest_trial_o,
    input logic signed [        FCW_WIDTH-1:0] acq_derot_fcw_o,
    input rolloff_e                            acq_mf_rolloff_o,
    input logic                                acq_search_start_o,
    input logic                                acq_search_warm_o,
    input logic        [                  1:0] acq_search_m_log2_o,
    input logic                                acq_search_alternate_o,
    input logic                                acq_timing_restart_o,
    input logic                                acq_timing_hold_o,
    input logic                                acq_timing_prior_o,
    input logic                                acq_timing_rate_load_o,
    input logic                                acq_crec_reseed_o,
    input logic                                acq_crec_hold_o,
    input logic                                acq_crec_lock_clear_o,
    input logic        [        FCW_WIDTH-1:0] warm_window_i,
    input logic signed [        FCW_WIDTH-1:0] carrier_integrator_i,
    input mod_e                                acq_crec_m_hunt_o,
    input logic                                acq_crec_seed_warm_o,
    input logic        [        FCW_WIDTH-1:0] acq_crec_rate_bound_o,
    input logic                                acq_crec_step_valid_o,
    input logic signed [        FCW_WIDTH-1:0] acq_crec_step_o,
    input logic                                acq_fs_restart_o,
    input logic                                acq_check_clear_o,
    input acq_state_e                          acq_stat_state_o,
    input logic        [STORE_INDEX_WIDTH-1:0] acq_store_carrier_o,
    input logic                                acq_store_confirm_o,
    input logic                                acq_store_track_o,
    input logic                                acq_store_restart_o,
    input logic                                acq_store_predict_o,
    input logic                                store_acq_predict_done_i,
    input logic                                predict_pending_q,
    input logic                                seed_waiting,
    input logic                                tracking_lock,
    input logic                                enter_change
);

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

  // a cold search left for settling or tracking without a reseed goes back to the line it left
  logic line_back;

  assign line_back = $past(
      acq_stat_state_o
  ) == ACQ_COLD && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK} && !acq_crec_reseed_o;

  // FCW AND STEP
  // Steps trail the FCW by a delay, so the checker keeps the FCW that the sent
  // steps add up to. A reseed clears the integrator and restarts the sum.
  logic signed [FCW_WIDTH-1:0] credited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credited_q <= '0;
    end else if (acq_crec_reseed_o) begin
      credited_q <= acq_derot_fcw_o;
    end else if (acq_crec_step_valid_o) begin
      credited_q <= credited_q + acq_crec_step_o;
    end
  end

  assert property (acq_crec_step_valid_o |-> acq_derot_fcw_o == credited_q + acq_crec_step_o);
  assert property (acq_crec_step_valid_o |-> acq_crec_step_o != '0 && !acq_crec_reseed_o);
  assert property (acq_stat_state_o == ACQ_TRACK && $past(
      acq_stat_state_o
  ) == ACQ_TRACK |-> $stable(
      acq_derot_fcw_o
  ));

  // HOLDS AND ROLL-OFF
  assert property (acq_stat_state_o == ACQ_BLOCKED |-> acq_timing_hold_o && acq_crec_hold_o);
  assert property (acq_stat_state_o == ACQ_COLD |-> acq_mf_rolloff_o == ROLLOFF_035);
  assert property (acq_stat_state_o == ACQ_TRACK && $past(
      acq_stat_state_o
  ) == ACQ_TRACK |-> $stable(
      acq_mf_rolloff_o
  ));

  // SEARCH REQUESTS
  assert property (acq_search_start_o |->
                   acq_stat_state_o == (acq_search_warm_o ? ACQ_WARM : ACQ_COLD));
  assert property (acq_search_m_log2_o != 2'd0);
  assert property (!acq_search_start_o |-> $stable(
      acq_search_m_log2_o
  ) && $stable(
      acq_search_alternate_o
  ) && $stable(
      acq_search_warm_o
  ));
  assert property (acq_search_alternate_o |-> acq_search_warm_o && acq_search_m_log2_o == 2'd3);

  // HUNTING ORDER
  // Hunting starts at the M of each search and moves to the M that found the line with its
  // result, which is a reseed or the step from a warm search to settling.
  assert property (acq_search_start_o |-> acq_crec_m_hunt_o == mod_e'(acq_search_m_log2_o - 2'd1));
  assert property ($changed(
      acq_crec_m_hunt_o
  ) |-> acq_search_start_o || acq_crec_reseed_o || ($past(
      acq_stat_state_o
  ) == ACQ_WARM && acq_stat_state_o == ACQ_SETTLE) || line_back);
  assert property (acq_crec_m_hunt_o != MOD_RSVD);

  // SEED FORM
  // The form and the bound change only with a reseed. A warm start takes the warm form, a cold
  // result the cold form, and the cold form carries no bound.
  assert property ($changed(
      acq_crec_seed_warm_o
  ) || $changed(
      acq_crec_rate_bound_o
  ) |-> acq_crec_reseed_o);
  assert property (!acq_crec_seed_warm_o |-> acq_crec_rate_bound_o == '0);
  assert property (acq_search_start_o && acq_search_warm_o |-> acq_crec_reseed_o &&
                   acq_crec_seed_warm_o);
  assert property (acq_crec_reseed_o && $past(
      acq_stat_state_o == ACQ_COLD
  ) |-> !acq_crec_seed_warm_o);
  assert property (acq_crec_reseed_o && acq_crec_seed_warm_o |->
                   acq_stat_state_o inside {ACQ_WARM, ACQ_SETTLE});
  warm_reseed_at_result :
  cover property (acq_crec_reseed_o && acq_crec_seed_warm_o && $past(acq_stat_state_o == ACQ_WARM));
  assert property (acq_ingest_reload_o |-> acq_stat_state_o == ACQ_TRACK && acq_ingest_trial_o);
  assert property (acq_ingest_trial_o |->
                   acq_stat_state_o inside {ACQ_COLD, ACQ_SETTLE, ACQ_TRACK});

  // OFFSET STORE
  // the entry changes only at a search start or a return, never while tracking
  assert property (acq_stat_state_o == ACQ_TRACK && $past(
      acq_stat_state_o
  ) == ACQ_TRACK |-> $stable(
      acq_store_carrier_o
  ));
  assert property (acq_store_predict_o |-> acq_stat_state_o == ACQ_BLOCKED && predict_pending_q);
  assert property (acq_store_track_o |-> $past(
      acq_stat_state_o == ACQ_TRACK
  ) && !acq_store_restart_o);
  assert property (acq_search_start_o |-> acq_store_restart_o);
  assert property (acq_search_start_o && acq_search_warm_o |-> acq_timing_rate_load_o);

  // the entry moves only with a prediction request or a cold search start
  assert property ($changed(
      acq_store_carrier_o
  ) |-> acq_store_predict_o || (acq_search_start_o && !acq_search_warm_o));

  // a confirm passed to the store belongs to the selected carrier
  assert property (acq_store_confirm_o |-> $past(carrier_select_i == acq_store_carrier_o));

  // a carrier change in a running state restarts and holds both loops
  assert property (enable_i && !restart_i && carrier_select_i != acq_store_carrier_o &&
                   acq_stat_state_o inside {ACQ_COLD, ACQ_WARM, ACQ_SETTLE, ACQ_TRACK} |=>
                   acq_store_restart_o && acq_stat_state_o == ACQ_BLOCKED &&
                   acq_timing_hold_o && acq_crec_hold_o);

  // CARRIER CHANGE COVER
  carrier_change_in_track :
  cover property (carrier_select_i != acq_store_carrier_o && acq_stat_state_o == ACQ_TRACK &&
                  enable_i && !restart_i);
  carrier_change_in_search :
  cover property (carrier_select_i != acq_store_carrier_o &&
                  acq_stat_state_o inside {ACQ_COLD, ACQ_WARM} && enable_i && !restart_i);
  rate_load_at_warm_start :
  cover property (acq_search_start_o && acq_search_warm_o && acq_timing_rate_load_o);

  // the carrier is held in a running state only while a warm start waits for the timing
  assert property (acq_stat_state_o inside {ACQ_WARM, ACQ_SETTLE, ACQ_TRACK} && acq_crec_hold_o |->
                   seed_waiting);
  seed_wait_in_warm :
  cover property (acq_stat_state_o == ACQ_WARM && acq_crec_hold_o);

  // WARM WINDOW
  // Past the searched window, at most Rs/8, the carrier lock detector is held clear during a warm
  // search, and only then. The window is registered, so a change is checked two cycles later.
  localparam logic signed [FCW_WIDTH+1:0] SEARCH_EDGE = (FCW_WIDTH + 2)'(1 << 27);
  logic signed [FCW_WIDTH+1:0] window_edge;
  logic signed [FCW_WIDTH+1:0] loop_offset;
  logic                        beyond_window;

  assign window_edge = (signed'({2'b00, warm_window_i}) > SEARCH_EDGE) ? SEARCH_EDGE :
      signed'({2'b00, warm_window_i});
  assign loop_offset = (FCW_WIDTH + 2)'(carrier_integrator_i);
  assign beyond_window = (loop_offset > window_edge) || (loop_offset < -window_edge);

  assert property (acq_crec_lock_clear_o |-> $past(
      acq_stat_state_o inside {ACQ_WARM, ACQ_IDLE, ACQ_COLD} || !enable_i
  ));
  assert property (acq_stat_state_o == ACQ_WARM && enable_i && $stable(
      warm_window_i
  ) && $past(
      $stable(warm_window_i)
  ) |=> acq_crec_lock_clear_o == $past(
      beyond_window
  ));
  lock_clear_in_warm :
  cover property (acq_stat_state_o == ACQ_WARM && acq_crec_lock_clear_o);

  // WARM LOCK WAIT
  // Sample valids from a warm line while the path settles on it without frame lock. The path leaves
  // settling within a few cycles of 1,024 of them, and falls back cold only after that many.
  localparam int unsigned WARM_LOCK_SAMPLES = 1024;
  acq_state_e        state_q;
  logic              warm_line_q;
  logic       [12:0] warm_line_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= ACQ_IDLE;
      warm_line_q         <= 1'b0;
      warm_line_samples_q <= '0;
    end else begin
      state_q <= acq_stat_state_o;
      if (acq_stat_state_o == ACQ_SETTLE && state_q == ACQ_WARM) begin
        warm_line_q         <= !frame_locked_i;
        warm_line_samples_q <= 13'(sample_valid_i);
      end else if (acq_stat_state_o != ACQ_SETTLE || frame_locked_i) begin
        warm_line_q         <= 1'b0;
        warm_line_samples_q <= '0;
      end else if (sample_valid_i && warm_line_samples_q != '1) begin
        warm_line_samples_q <= warm_line_samples_q + 1'b1;
      end
    end
  end

  assert property (warm_fail_o && $past(
      acq_stat_state_o
  ) == ACQ_SETTLE |-> $past(
      warm_line_q
  ) && $past(
      warm_line_samples_q
  ) >= 13'(WARM_LOCK_SAMPLES));
  assert property (warm_line_q && warm_line_samples_q >= 13'(WARM_LOCK_SAMPLES) |->
                   ##[0:3] (acq_stat_state_o != ACQ_SETTLE || frame_locked_i));
  warm_line_run_out :
  cover property (warm_fail_o && $past(acq_stat_state_o) == ACQ_SETTLE);

  // COLD SEARCH ORDER
  // The first cold search after a prediction on an entry that carried 8PSK takes M = 8 when the
  // last header accepted on that entry carried 8PSK, and M_acq otherwise.
  logic                         header_psk8_q;
  logic [STORE_INDEX_WIDTH-1:0] header_entry_q;
  logic                         entry_psk8_q;
  logic                         first_cold_q;
  logic                         predicted;
  logic                         entry_psk8;
  logic                         first_cold;
  logic                         lead_eighth;
  logic [                  1:0] m_acq_log2;

  assign predicted   = store_acq_predict_done_i && predict_pending_q;
  assign entry_psk8  = predicted ? store_acq_orders_psk8_i : entry_psk8_q;
  assign first_cold  = predicted || first_cold_q;
  assign lead_eighth = entry_psk8 && header_psk8_q && (header_entry_q == acq_store_carrier_o);
  assign m_acq_log2  = (m_acq_log2_i == 2'd0) ? 2'd2 : m_acq_log2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_psk8_q  <= 1'b0;
      header_entry_q <= '0;
      entry_psk8_q   <= 1'b0;
      first_cold_q   <= 1'b0;
    end else begin
      if (!enable_i || restart_i) begin
        header_psk8_q <= 1'b0;
      end else if (acq_store_confirm_o) begin
        header_psk8_q  <= !(acq_store_confirm_mod_o inside {MOD_BPSK, MOD_QPSK});
        header_entry_q <= acq_store_carrier_o;
      end
      entry_psk8_q <= entry_psk8;
      if (!enable_i || (acq_search_start_o && !acq_search_warm_o)) begin
        first_cold_q <= 1'b0;
      end else if (predicted) begin
        first_cold_q <= 1'b1;
      end
    end
  end

  assert property (acq_search_start_o && !acq_search_warm_o && $past(
      first_cold && entry_psk8 && enable_i && !restart_i
  ) |-> acq_search_m_log2_o == ($past(
      lead_eighth
  ) ? 2'd3 : $past(
      m_acq_log2
  )));
  cold_first_eighth :
  cover property (acq_search_start_o && !acq_search_warm_o && acq_search_m_log2_o == 2'd3 && $past(
      first_cold && lead_eighth
  ) && $past(
      m_acq_log2
  ) != 2'd3);

  // GAP LIMITS
  // Ticks since the last cycle of both locks in the tracking gears, or since a carrier change.
  // The limits are registered twice in the controller, so they may trail this count by a tick.
  logic [23:0] lock_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_age_q <= '1;
    end else if (tracking_lock || enter_change) begin
      lock_age_q <= '0;
    end else if (tick_i && lock_age_q != '1) begin
      lock_age_q <= lock_age_q + 1'b1;
    end
  end

  logic resumed;

  assign resumed = $past(
      acq_stat_state_o
  ) == ACQ_BLOCKED && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK};

  assert property (resumed |-> $past(lock_age_q) <= 24'(short_gap_ticks_i) + 24'd1);
  assert property (acq_timing_prior_o |-> $past(lock_age_q) <= phase_gap_ticks_i + 24'd1);
  assert property (resumed && $past(
      lock_age_q
  ) > phase_gap_ticks_i + 24'd1 |-> acq_timing_restart_o && acq_stat_state_o == ACQ_SETTLE);
  assert property (resumed && !acq_timing_restart_o |-> $past(
      lock_age_q
  ) <= phase_gap_ticks_i + 24'd1);
  resume_with_timing_restart :
  cover property (resumed && acq_timing_restart_o);

  // IDLE
  // A disable holds both loops and clears the carrier lock in the next cycle, and restarts timing
  // and frame sync with it. Only a sample leaves idle.
  assert property (!enable_i |=> acq_stat_state_o == ACQ_IDLE && acq_timing_hold_o &&
                   acq_crec_hold_o && acq_crec_lock_clear_o);
  assert property (enable_i && acq_stat_state_o != ACQ_IDLE ##1 !enable_i |=> acq_timing_restart_o &&
                   acq_fs_restart_o);
  assert property (acq_stat_state_o == ACQ_IDLE ##1 acq_stat_state_o != ACQ_IDLE |-> $past(
      sample_valid_i && enable_i
  ));
  first_search_at_sample :
  cover property (acq_stat_state_o == ACQ_IDLE ##1 acq_stat_state_o == ACQ_COLD);

  // LINE TIMER
  // Unblocked sample valids in settling and tracking since the last search result or retry, held
  // at zero under frame lock with the carrier lock. A line is left before 512 symbols only by the
  // retry window, the warm lock wait or a line check verdict off the carrier.
  localparam int unsigned LINE_BASE_SAMPLES = 2048;
  logic [19:0] line_samples_q;
  logic        line_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_samples_q <= '0;
    end else if (line_framed || acq_search_start_o || acq_crec_reseed_o) begin
      line_samples_q <= '0;
    end else if (sample_valid_i && !blocked_i && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK} &&
                 line_samples_q != '1) begin
      line_samples_q <= line_samples_q + 1'b1;
    end
  end

  assign line_left = $past(
      acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK} && enable_i && !restart_i
  ) && (acq_search_start_o || (acq_crec_reseed_o && !acq_crec_seed_warm_o));

  assert property (line_left && !warm_fail_o && !$past(
      retry_expired_q
  ) && !$past(
      check_exit
  ) && !$past(
      line_framed, 2
  ) |-> $past(
      line_samples_q
  ) >= 20'(LINE_BASE_SAMPLES) - 20'd4);
  assert property ($past(line_framed, 2) && $past(line_framed) |-> !line_left);

  // A warm-form seed in settling re-seeds a line that had frame lock, never sooner than W.
  logic line_reseed;

  assign line_reseed = acq_crec_reseed_o && acq_crec_seed_warm_o && $past(
      acq_stat_state_o
  ) == ACQ_SETTLE;

  assert property (line_reseed |-> $past(
      line_samples_q
  ) >= 20'(LINE_BASE_SAMPLES) - 20'd4 && !$past(
      line_framed
  ) && acq_fs_restart_o);
  assert property (line_backoff_q <= 3'd6);
  line_left_on_timer :
  cover property (line_left && !$past(retry_expired_q));

  // HELD LINE
  // No timer exit while a header is read or a qualified line awaits its verdict. A held line is
  // left on the timer only after the hold, counted from the cycle it became held.
  localparam int unsigned HOLD_SAMPLES = 4 * (UW_LENGTH + HEADER_SYMBOLS + 8 * MAX_PAYLOAD_BYTES +
      UW_LENGTH + HEADER_SYMBOLS + 128);
  logic [19:0] held_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_samples_q <= '0;
    end else if (!line_held || frame_locked_i) begin
      held_samples_q <= '0;
    end else if (sample_valid_i && !blocked_i && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK} &&
                 held_samples_q != '1) begin
      held_samples_q <= held_samples_q + 1'b1;
    end
  end

  assert property (line_over_q |-> !$past(frame_header_busy_i) && !$past(line_judging));
  assert property (line_over_q && $past(
      line_held
  ) |-> $past(
      held_samples_q, 2
  ) >= 20'(HOLD_SAMPLES) - 20'd4);
  assert property (check_exit |-> !frame_header_busy_i && !frame_locked_i);
  held_line_left :
  cover property (line_over_q && $past(line_held));
  judged_past_base :
  cover property (line_judging && !carrier_steady && line_samples_q >= 20'(LINE_BASE_SAMPLES) &&
                  acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK});
  held_after_off :
  cover property (line_held && check_held_off && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK});
  check_exit_taken :
  cover property (check_exit && acq_stat_state_o inside {ACQ_SETTLE, ACQ_TRACK});

  // LINE BACK
  // Leaving a cold search for settling or tracking without a reseed is the way back to the line
  // the search left: frame sync keeps its lock, the carrier runs and the register roll-off returns.
  // The line check, which counted the search, is cleared.
  assert property (line_back |-> $past(
      frame_locked_i
  ) && !acq_fs_restart_o && !acq_crec_hold_o && acq_mf_rolloff_o == $past(
      rolloff_i
  ) && !acq_ingest_trial_o && acq_check_clear_o);
  line_back_taken :
  cover property (line_back);

  // SEARCH READING
  // A cold line is swapped for the line Rs/M above or below it exactly when both halves of the
  // search's reading lie more than Rs/(2M) from the found line and within Rs/(2M) of that
  // candidate, and the candidate lies inside +-Rs/8 widened by one bin (Rs/(64M)). A swap counts
  // as the retry. The halves are taken one cycle late, as the controller's bounds are. The checker
  // takes a reading as fresh only once it has been low after the search start, which is later
  // than the controller may.
  localparam int unsigned WIDE = FCW_WIDTH + 2;
  localparam logic signed [WIDE-1:0] EDGE = WIDE'(1) <<< 27;  // Rs/8
  logic reading_fresh_q;
  logic signed [WIDE-1:0] recent;
  logic signed [WIDE-1:0] early;
  logic signed [WIDE-1:0] recent_q;
  logic signed [WIDE-1:0] early_q;
  logic signed [WIDE-1:0] half;  // Rs/(2M)
  logic signed [WIDE-1:0] edge_bin;
  logic signed [WIDE-1:0] found;
  logic signed [WIDE-1:0] up;
  logic signed [WIDE-1:0] down;
  logic up_allowed;
  logic down_allowed;
  logic signed [WIDE-1:0] other;
  logic swap_allowed;
  logic swap_due;
  logic signed [WIDE-1:0] expected_found_q;
  logic signed [WIDE-1:0] expected_other_q;
  logic swap_allowed_q;
  logic swap_due_q;
  logic outward_q;  // the candidate lies further from base_fcw than the found line
  logic cold_found;

  function automatic logic names(logic signed [WIDE-1:0] reading, logic signed [WIDE-1:0] line,
                                 logic signed [WIDE-1:0] candidate, logic signed [WIDE-1:0] limit);
    logic signed [WIDE-1:0] line_distance;
    logic signed [WIDE-1:0] candidate_distance;
    line_distance = (line > reading) ? line - reading : reading - line;
    candidate_distance = (candidate > reading) ? candidate - reading : reading - candidate;
    return (line_distance > limit) && (candidate_distance <= limit);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_fresh_q <= 1'b0;
    end else if (acq_search_start_o) begin
      reading_fresh_q <= 1'b0;
    end else if (!check_search_valid_i) begin
      reading_fresh_q <= 1'b1;
    end
  end

  assign recent = WIDE'(signed'({check_search_recent_i, (FCW_WIDTH + 1 - CHECK_ANGLE_WIDTH)'(0)}));
  assign early = WIDE'(signed'({check_search_early_i, (FCW_WIDTH + 1 - CHECK_ANGLE_WIDTH)'(0)}));
  assign half = (WIDE'(1) <<< 29) >>> acq_search_m_log2_o;
  assign edge_bin = EDGE + (half >>> 5);
  assign found = WIDE'(search_offset_i);
  assign up = found + 2 * half;
  assign down = found - 2 * half;

  always_ff @(posedge clk_i) begin
    recent_q <= recent;
    early_q  <= early;
  end

  assign up_allowed = names(
      recent_q, found, up, half
  ) && names(
      early_q, found, up, half
  ) && up <= edge_bin;
  assign down_allowed = names(
      recent_q, found, down, half
  ) && names(
      early_q, found, down, half
  ) && down >= -edge_bin;
  assign other = up_allowed ? up : down;
  assign swap_allowed = check_search_valid_i && (up_allowed || down_allowed);
  assign swap_due = swap_allowed && reading_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_found_q <= '0;
      expected_other_q <= '0;
      swap_allowed_q   <= 1'b0;
      swap_due_q       <= 1'b0;
      outward_q        <= 1'b0;
    end else if (search_done_i && search_found_i && acq_stat_state_o == ACQ_COLD) begin
      expected_found_q <= WIDE'(acq_derot_fcw_o) + found;
      expected_other_q <= WIDE'(acq_derot_fcw_o) + other;
      swap_allowed_q   <= swap_allowed;
      swap_due_q       <= swap_due;
      outward_q        <= (found < 0) ? down_allowed : up_allowed;
    end
  end

  // the cold reseed of a found line comes two cycles after its result
  assign cold_found = acq_crec_reseed_o && !acq_crec_seed_warm_o && $past(
      acq_stat_state_o
  ) == ACQ_COLD;

  assert property (cold_found && swap_due_q |-> acq_derot_fcw_o == FCW_WIDTH'(expected_other_q));
  assert property (cold_found && !swap_allowed_q |-> acq_derot_fcw_o == FCW_WIDTH'(expected_found_q));
  assert property (cold_found && acq_derot_fcw_o != FCW_WIDTH'(expected_found_q) |->
                   swap_allowed_q && acq_derot_fcw_o == FCW_WIDTH'(expected_other_q) && retry_done_q);
  search_reading_swap :
  cover property (cold_found && swap_due_q);
  search_reading_swap_outward :
  cover property (cold_found && swap_due_q && outward_q);
  search_reading_kept :
  cover property (cold_found && check_search_valid_i && !swap_allowed_q);

  // ONE-CYCLE PULSES
  assert property (acq_search_start_o |=> !acq_search_start_o);
  assert property (acq_timing_restart_o |=> !acq_timing_restart_o);
  assert property (acq_crec_reseed_o |=> !acq_crec_reseed_o);
  assert property (acq_fs_restart_o |=> !acq_fs_restart_o);
  assert property (acq_ingest_reload_o |=> !acq_ingest_reload_o);
  assert property (acq_store_predict_o |=> !acq_store_predict_o);
  assert property (acq_store_confirm_o |=> !acq_store_confirm_o);

  // KNOWN VALUES
  assert property (acq_stat_state_o <= ACQ_BLOCKED);
  assert property (!$isunknown(
      {
        acq_derot_fcw_o,
        acq_mf_rolloff_o,
        acq_search_start_o,
        acq_ingest_trial_o,
        acq_timing_hold_o,
        acq_crec_hold_o,
        acq_crec_lock_clear_o,
        acq_crec_seed_warm_o,
        acq_search_alternate_o,
        acq_crec_step_valid_o,
        acq_stat_state_o,
        acq_store_carrier_o,
        acq_store_confirm_o,
        acq_store_track_o,
        acq_store_restart_o,
        acq_store_predict_o
      }
  ));

endmodule

bind bgl_acq_ctrl bgl_acq_ctrl_sva u_bgl_acq_ctrl_sva (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .enable_i                (cfg_i.enable),
    .restart_i               (cfg_i.restart),
    .carrier_select_i        (cfg_i.carrier_select),
    .short_gap_ticks_i       (cfg_i.short_gap_ticks),
    .phase_gap_ticks_i       (cfg_i.phase_gap_ticks),
    .tick_i                  (tick_i),
    .sample_valid_i          (sample_valid_i),
    .search_done_i           (search_done_i),
    .search_found_i          (search_found_i),
    .search_offset_i         (search_offset_i),
    .check_search_valid_i    (check_search_valid_i),
    .check_search_recent_i   (check_search_recent_i),
    .check_search_early_i    (check_search_early_i),
    .retry_done_q            (retry_done_q),
    .frame_locked_i          (frame_locked_i),
    .line_framed             (line_framed),
    .blocked_i               (blocked),
    .retry_expired_q         (retry_expired_q),
    .line_over_q             (line_over_q),
    .line_held               (line_held),
    .line_judging            (line_judging),
    .check_exit              (check_exit && (state_q == ACQ_SETTLE || state_q == ACQ_TRACK)),
    .carrier_steady          (carrier_steady),
    .check_held_off          (check_verdict && check_off_i),
    .frame_header_busy_i     (frame_header_busy_i),
    .rolloff_i               (cfg_i.rolloff),
    .line_backoff_q          (u_line_timer.backoff_q),
    .m_acq_log2_i            (m_acq_log2_i),
    .store_acq_orders_psk8_i (store_acq_orders_i.psk8),
    .acq_store_confirm_mod_o (acq_store_confirm_mod_o),
    .warm_fail_o             (acq_stat_events_o.warm_fail),
    .acq_ingest_reload_o     (acq_ingest_reload_o),
    .acq_ingest_trial_o      (acq_ingest_trial_o),
    .acq_derot_fcw_o         (acq_derot_fcw_o),
    .acq_mf_rolloff_o        (acq_mf_rolloff_o),
    .acq_search_start_o      (acq_search_start_o),
    .acq_search_warm_o       (acq_search_warm_o),
    .acq_search_m_log2_o     (acq_search_m_log2_o),
    .acq_search_alternate_o  (acq_search_alternate_o),
    .acq_timing_restart_o    (acq_timing_restart_o),
    .acq_timing_hold_o       (acq_timing_hold_o),
    .acq_timing_prior_o      (acq_timing_prior_o),
    .acq_timing_rate_load_o  (acq_timing_rate_load_o),
    .acq_crec_reseed_o       (acq_crec_reseed_o),
    .acq_crec_hold_o         (acq_crec_hold_o),
    .acq_crec_lock_clear_o   (acq_crec_lock_clear_o),
    .warm_window_i           (warm_window_i),
    .carrier_integrator_i    (carrier_integrator_i),
    .acq_crec_m_hunt_o       (acq_crec_m_hunt_o),
    .acq_crec_seed_warm_o    (acq_crec_seed_warm_o),
    .acq_crec_rate_bound_o   (acq_crec_rate_bound_o),
    .acq_crec_step_valid_o   (acq_crec_step_valid_o),
    .acq_crec_step_o         (acq_crec_step_o),
    .acq_fs_restart_o        (acq_fs_restart_o),
    .acq_check_clear_o       (acq_check_clear_o),
    .acq_stat_state_o        (acq_stat_state_o),
    .acq_store_carrier_o     (acq_store_carrier_o),
    .acq_store_confirm_o     (acq_store_confirm_o),
    .acq_store_track_o       (acq_store_track_o),
    .acq_store_restart_o     (acq_store_restart_o),
    .acq_store_predict_o     (acq_store_predict_o),
    .store_acq_predict_done_i(store_acq_predict_done_i),
    .predict_pending_q       (predict_pending_q),
    .seed_waiting            (u_timers.seed_wait_q != '0),
    .tracking_lock           (tracking_lock),
    .enter_change            (enter_change)
);
