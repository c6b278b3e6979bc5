// Timers, windows and offset store handshake of the acquisition sequencer.
module bgl_acq_timers
  import bgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input acq_cfg_t cfg_i,
    input logic [FCW_WIDTH-1:0] warm_window_i,
    input logic tick_i,
    input logic sample_valid_i,
    input logic blocked_i,  // after the start-up
    input acq_state_e state_i,
    input logic trial_started_i,
    input logic tracking_lock_i,  // both loops locked in their tracking gears
    input logic signed [FCW_WIDTH-1:0] carrier_integrator_i,
    input logic signed [FCW_WIDTH-1:0] credited_fcw_i,
    input logic frame_locked_i,
    input logic frame_confirm_i,
    input mod_e frame_confirm_mod_i,
    // sequencer decision of this cycle
    input logic wait_i,  // no action
    input logic enter_blocked_i,
    input logic enter_change_i,
    input logic trial_start_i,
    input logic retry_clear_i,
    input logic warm_start_i,
    input logic warm_result_i,  // a warm line found
    input logic seed_wait_keep_i,
    input logic predict_request_i,
    input logic cold_entry_i,
    input logic line_kept_i,  // the loops stay on the line
    input logic store_restart_i,
    output logic trial_due_o,
    output logic trial_over_o,
    output logic retry_expired_o,
    output logic short_gap_o,
    output logic phase_gap_o,
    output logic seed_wait_end_o,
    output logic warm_lock_over_o,
    output logic same_carrier_o,
    output logic predict_pending_o,
    output logic acq_crec_lock_clear_o,
    output logic [STORE_INDEX_WIDTH-1:0] acq_store_carrier_o,
    output logic acq_store_confirm_o,
    output mod_e acq_store_confirm_mod_o,
    output logic acq_store_track_o,
    output logic acq_store_restart_o,
    output logic signed [FCW_WIDTH-1:0] acq_store_total_fcw_o,
    output logic acq_store_predict_o
);

  localparam int unsigned GAP_WIDTH = 24;
  localparam int unsigned TIMER_WIDTH = 16;
  localparam logic signed [FCW_WIDTH:0] WINDOW_FCW = (FCW_WIDTH + 1)'(1 << 27);  // Rs/8
  // After a gap past the timing prior the symbols run at a random timing phase until the first
  // estimate of the new window (64 symbols, 34 cycles of estimate latency, the slew and the
  // interpolator), and a seed taken from them can miss the line by more than the loop pulls in.
  // The carrier is therefore held for 80 symbols of samples after such a warm start.
  localparam int unsigned SEED_WAIT_SAMPLES = 320;
  localparam int unsigned SEED_WAIT_WIDTH = $clog2(SEED_WAIT_SAMPLES + 1);
  // A true warm line gives both locks within a seed and a lock window of its result, if the loops
  // have not locked on the prediction before it. A window bin taken on noise gives none, so the
  // path falls back to a cold search after 256 symbols of samples without both locks.
  localparam int unsigned WARM_LOCK_SAMPLES = 1024;
  localparam int unsigned WARM_LOCK_WIDTH = $clog2(WARM_LOCK_SAMPLES + 1);

  // ---------------------------------------------------------------------------
  // TIMERS
  // ---------------------------------------------------------------------------
  // the sequencer takes the rest, and the error bound and the tracker gains belong to the store
  logic unused_cfg;

  assign unused_cfg = ^{
      cfg_i.restart,
      cfg_i.rolloff,
      cfg_i.base_fcw,
      cfg_i.warm_window,
      cfg_i.store_freq_error,
      cfg_i.store_drift_error,
      cfg_i.store_update_log2,
      cfg_i.store_alpha_shift,
      cfg_i.store_beta_shift
  };

  logic [  GAP_WIDTH-1:0] gap_ticks_q;  // length of the present blockage
  logic [  GAP_WIDTH-1:0] lock_age_q;  // since the last cycle of tracking lock
  logic                   tracking_lock_q;
  logic [TIMER_WIDTH-1:0] trial_ticks_q;  // since the last trial started
  logic [TIMER_WIDTH-1:0] retry_ticks_q;  // since the last FCW from a search, without frame lock

  // The gap limits count from the last cycle in which both loops held lock in their tracking
  // gears, so a blockage that comes before the relock of an earlier gap adds to that gap. A
  // carrier change counts as a gap of no ticks. The path has held no lock out of reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_ticks_q     <= '0;
      lock_age_q      <= '1;
      tracking_lock_q <= 1'b0;
      trial_ticks_q   <= '0;
      retry_ticks_q   <= '0;
    end else begin
      if (enter_blocked_i || enter_change_i) begin
        gap_ticks_q <= '0;
      end else if (tick_i && blocked_i && gap_ticks_q != '1) begin
        gap_ticks_q <= gap_ticks_q + 1'b1;
      end

      tracking_lock_q <= tracking_lock_i;
      if (tracking_lock_q || enter_change_i) begin
        lock_age_q <= '0;
      end else if (tick_i && lock_age_q != '1) begin
        lock_age_q <= lock_age_q + 1'b1;
      end

      if (enter_blocked_i || trial_start_i) begin
        trial_ticks_q <= '0;
      end else if (tick_i && trial_ticks_q != '1) begin
        trial_ticks_q <= trial_ticks_q + 1'b1;
      end

      if (retry_clear_i) begin
        retry_ticks_q <= '0;
      end else if (tick_i && (state_i == ACQ_SETTLE || state_i == ACQ_TRACK) &&
                   retry_ticks_q != '1) begin
        retry_ticks_q <= retry_ticks_q + 1'b1;
      end
    end
  end

  // Limits are compared one cycle ahead of their use, and a flag is cleared
  // with its counter, so no compare sits in front of the sequencer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_due_o     <= 1'b0;
      trial_over_o    <= 1'b0;
      retry_expired_o <= 1'b0;
      short_gap_o     <= 1'b0;
      phase_gap_o     <= 1'b0;
    end else begin
      trial_due_o <= !enter_blocked_i && !trial_start_i && (cfg_i.trial_delay_ticks != '0) &&
          (gap_ticks_q >= cfg_i.trial_delay_ticks) &&
          (!trial_started_i || trial_ticks_q >= cfg_i.trial_period_ticks);
      trial_over_o <= !enter_blocked_i && !trial_start_i && (cfg_i.trial_period_ticks != '0) &&
          (trial_ticks_q >= cfg_i.trial_period_ticks);
      retry_expired_o <= !retry_clear_i && (cfg_i.retry_ticks != '0) &&
          (retry_ticks_q >= cfg_i.retry_ticks);
      short_gap_o <= enter_change_i || (lock_age_q <= GAP_WIDTH'(cfg_i.short_gap_ticks));
      phase_gap_o <= enter_change_i || (lock_age_q <= cfg_i.phase_gap_ticks);
    end
  end

  // ---------------------------------------------------------------------------
  // SEED WAIT
  // ---------------------------------------------------------------------------
  // Every action that ends the wait early sets the hold itself.
  logic                       seed_wait_start;
  logic [SEED_WAIT_WIDTH-1:0] seed_wait_q;

  assign seed_wait_start = warm_start_i && !phase_gap_o;
  assign seed_wait_end_o = seed_wait_keep_i && sample_valid_i &&
      (seed_wait_q == SEED_WAIT_WIDTH'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_wait_q <= '0;
    end else if (seed_wait_start) begin
      seed_wait_q <= SEED_WAIT_WIDTH'(SEED_WAIT_SAMPLES);
    end else if (!seed_wait_keep_i) begin
      seed_wait_q <= '0;
    end else if (sample_valid_i && seed_wait_q != '0) begin
      seed_wait_q <= seed_wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // WARM LOCK WAIT
  // ---------------------------------------------------------------------------
  // The wait runs from a warm line while the path settles with no action. Every action ends it,
  // the move to tracking on both locks included, and so does frame lock, which shows the line.
  logic                       warm_lock_armed_q;
  logic [WARM_LOCK_WIDTH-1:0] warm_lock_q;  // sample valids left

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_lock_armed_q <= 1'b0;
      warm_lock_q       <= '0;
      warm_lock_over_o  <= 1'b0;
    end else begin
      if (warm_result_i) begin
        warm_lock_armed_q <= 1'b1;
        warm_lock_q       <= WARM_LOCK_WIDTH'(WARM_LOCK_SAMPLES);
      end else if (!wait_i || frame_locked_i) begin
        warm_lock_armed_q <= 1'b0;
        warm_lock_q       <= '0;
      end else if (sample_valid_i && warm_lock_q != '0) begin
        warm_lock_q <= warm_lock_q - 1'b1;
      end
      warm_lock_over_o <= warm_lock_armed_q && wait_i && !warm_result_i && !frame_locked_i &&
          (warm_lock_q == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // WARM WINDOW AND IDLE
  // ---------------------------------------------------------------------------
  // The carrier lock detector is held clear while the loop lies outside the window of a warm
  // search, because the search cannot take that line and a lock there, often one on a loop still
  // slipping, would be dropped with the failed search. The FCW stays at the prediction until the
  // warm result, so the integrator is the loop's distance from it. A disabled path and a cold
  // search hold it clear too, because their held loop would otherwise keep the lock it had.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_crec_lock_clear_o <= 1'b0;
    end else begin
      acq_crec_lock_clear_o <= ((state_i == ACQ_WARM) && outside_window) || !cfg_i.enable ||
          (state_i == ACQ_IDLE) || (state_i == ACQ_COLD);
    end
  end

  // ---------------------------------------------------------------------------
  // OFFSET STORE
  // ---------------------------------------------------------------------------
  // The total frequency takes the FCW that the loop integrator is relative to,
  // so a step still on its way does not count twice. A UW and header confirm
  // the carrier only while the loops run on the line of the last search.
  logic confirm_open;
  logic confirm_pass;

  assign same_carrier_o = (cfg_i.carrier_select == acq_store_carrier_o);

  assign confirm_open = (state_i == ACQ_WARM || state_i == ACQ_SETTLE || state_i == ACQ_TRACK) &&
      same_carrier_o && line_kept_i;
  assign confirm_pass = frame_confirm_i && confirm_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_pending_o       <= 1'b0;
      acq_store_carrier_o     <= '0;
      acq_store_confirm_o     <= 1'b0;
      acq_store_confirm_mod_o <= MOD_BPSK;
      acq_store_track_o       <= 1'b0;
      acq_store_restart_o     <= 1'b0;
      acq_store_total_fcw_o   <= '0;
      acq_store_predict_o     <= 1'b0;
    end else begin
      acq_store_confirm_o   <= confirm_pass;
      acq_store_predict_o   <= predict_request_i;
      acq_store_track_o     <= (state_i == ACQ_TRACK) && wait_i;
      acq_store_restart_o   <= store_restart_i;
      acq_store_total_fcw_o <= credited_fcw_i + carrier_integrator_i;
      if (confirm_pass) begin
        acq_store_confirm_mod_o <= frame_confirm_mod_i;
      end

      // the carrier is chosen at each search start and at each return
      if (predict_request_i || cold_entry_i) begin
        acq_store_carrier_o <= cfg_i.carrier_select;
      end

      if (predict_request_i) begin
        predict_pending_o <= 1'b1;
      end else if (blocked_i || !wait_i) begin
        predict_pending_o <= 1'b0;
      end
    end
  end

endmodule
