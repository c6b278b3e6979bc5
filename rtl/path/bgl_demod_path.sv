// One antenna path from sample ingest through frame sync.
module bgl_demod_path
  import bgl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  path_cfg_t                      cfg_i,
    input  logic                           stat_clear_i,
    input  logic                           tick_i,
    input  logic          [TICK_WIDTH-1:0] tick_count_i,
    // samples
    input  logic                           sample_valid_i,
    input  adc_sample_t                    sample_i,
    // token stream and symbol pulses to the deinterleaver or selector
    output logic                           path_dil_tok_valid_o,
    output token_t                         path_dil_tok_o,
    output logic                           path_dil_symbol_o,
    // burst reports
    output logic                           path_report_valid_o,
    output burst_report_t                  path_report_o,
    // status and events
    output path_status_t                   path_stat_status_o,
    output path_events_t                   path_stat_events_o,
    // offset store window
    input  logic                           regs_store_write_i,
    input  logic          [           5:0] regs_store_addr_i,
    input  logic          [          31:0] regs_store_wdata_i,
    input  logic          [           3:0] regs_store_wstrb_i,
    input  logic          [           5:0] regs_store_raddr_i,
    output logic          [          31:0] path_regs_store_rdata_o
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                    ingest_derot_valid;
  sample_t                                 ingest_derot_sample;
  logic                                    ingest_acq_blocked;
  logic            [                  3:0] ingest_saturate;

  logic                                    derot_mf_valid;
  sample_t                                 derot_mf_sample;
  phase_t                                  derot_ingest_phase;
  logic            [                  3:0] derot_saturate;

  logic                                    mf_valid;
  sample_t                                 mf_sample;
  logic            [                  3:0] mf_saturate;

  logic                                    search_acq_done;
  logic                                    search_acq_found;
  logic signed     [        FCW_WIDTH-1:0] search_acq_offset;
  logic            [                  3:0] search_saturate;

  timing_phase_t                           timing_interp_phase;
  logic                                    timing_acq_lock;
  logic            [                  3:0] timing_saturate;

  logic                                    interp_crec_valid;
  symbol_t                                 interp_crec_symbol;
  logic            [                  3:0] interp_saturate;

  logic                                    crec_demap_valid;
  carrier_symbol_t                         crec_demap_symbol;
  logic                                    crec_acq_lock;
  logic                                    crec_acq_steady;
  logic signed     [        FCW_WIDTH-1:0] crec_acq_integrator;
  phase_t                                  crec_fs_phase;
  logic                                    crec_fs_hold;
  logic                                    crec_ingest_decision_valid;
  phase_t                                  crec_ingest_decision_phase;
  logic            [                  3:0] crec_saturate;

  logic                                    demap_fs_valid;
  demap_symbol_t                           demap_fs_symbol;
  logic                                    demap_fs_esn0_valid;
  logic signed     [       ESN0_WIDTH-1:0] demap_fs_esn0;
  logic            [                  3:0] demap_saturate;

  logic                                    fs_crec_desc_valid;
  section_desc_t                           fs_crec_desc;
  logic                                    fs_report_valid;
  burst_report_t                           fs_report;
  logic                                    fs_acq_locked;
  logic                                    fs_acq_uw_found;
  logic                                    fs_acq_header_busy;
  logic                                    fs_acq_confirm;
  mod_e                                    fs_acq_confirm_mod;
  logic            [                  2:0] fs_stat_rotation;
  path_events_t                            fs_stat_events;
  logic            [                  3:0] fs_saturate;

  logic                                    acq_ingest_reload;
  logic                                    acq_ingest_trial;
  logic signed     [        FCW_WIDTH-1:0] acq_derot_fcw;
  rolloff_e                                acq_mf_rolloff;
  logic                                    acq_search_start;
  logic                                    acq_search_warm;
  logic            [                  1:0] acq_search_m_log2;
  logic                                    acq_timing_restart;
  logic                                    acq_timing_gear;
  logic                                    acq_timing_hold;
  logic                                    acq_timing_prior;
  logic                                    acq_timing_measure;
  logic                                    acq_timing_rate_load;
  timing_rate_t                            acq_timing_rate;
  timing_rate_t                            timing_acq_rate;
  timing_rate_t                            store_acq_rate;
  logic                                    acq_crec_reseed;
  logic                                    acq_crec_gear;
  logic                                    acq_crec_hold;
  logic                                    acq_crec_lock_clear;
  mod_e                                    acq_crec_m_hunt;
  logic                                    acq_crec_step_valid;
  logic signed     [        FCW_WIDTH-1:0] acq_crec_step;
  logic                                    acq_fs_restart;
  logic                                    acq_check_clear;
  logic                                    check_acq_valid;
  logic                                    check_acq_off;
  logic                                    check_acq_strobe;
  logic                                    check_acq_search_valid;
  check_angle_t                            check_acq_search_recent;
  check_angle_t                            check_acq_search_early;
  logic                                    acq_fs_hold_q;
  acq_state_e                              acq_stat_state;
  path_events_t                            acq_stat_events;

  logic            [STORE_INDEX_WIDTH-1:0] acq_store_carrier;
  logic                                    acq_store_confirm;
  mod_e                                    acq_store_confirm_mod;
  logic                                    acq_store_track;
  logic                                    acq_store_restart;
  logic signed     [        FCW_WIDTH-1:0] acq_store_total_fcw;
  logic                                    acq_store_predict;
  logic                                    store_acq_predict_done;
  logic                                    store_acq_hit;
  logic signed     [        FCW_WIDTH-1:0] store_acq_fcw;
  mod_set_t                                store_acq_orders;
  logic            [        FCW_WIDTH-1:0] store_acq_bound;
  logic            [                  1:0] search_acq_m_log2;
  logic                                    acq_search_alternate;
  logic                                    acq_crec_seed_warm;
  logic            [        FCW_WIDTH-1:0] acq_crec_rate_bound;

  logic            [                  3:0] store_saturate;

  logic            [      COUNT_WIDTH-1:0] stat_saturations;
  logic            [   SAT_MASK_WIDTH-1:0] stat_saturation_mask;

  // ---------------------------------------------------------------------------
  // SAMPLE RATE
  // ---------------------------------------------------------------------------
  bgl_ingest u_ingest (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cfg_i                       (cfg_i.ingest),
      .sample_valid_i              (sample_valid_i),
      .sample_i                    (sample_i),
      .acq_ingest_reload_i         (acq_ingest_reload),
      .acq_ingest_trial_i          (acq_ingest_trial),
      .crec_ingest_lock_i          (crec_acq_lock),
      .crec_ingest_decision_valid_i(crec_ingest_decision_valid),
      .crec_ingest_decision_phase_i(crec_ingest_decision_phase),
      .derot_ingest_phase_i        (derot_ingest_phase),
      .ingest_derot_valid_o        (ingest_derot_valid),
      .ingest_derot_sample_o       (ingest_derot_sample),
      .ingest_acq_blocked_o        (ingest_acq_blocked),
      .saturate_o                  (ingest_saturate)
  );

  // A decision reaches ingest 39 cycles after the 35th sample from its symbol's centre enters the
  // derotator (matched filter, interpolator and carrier recovery up to the decision).
  bgl_derotator #(
      .DECISION_DELAY_SAMPLES(35),
      .DECISION_DELAY_CYCLES (39)
  ) u_derotator (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .fcw_i               (acq_derot_fcw),
      .sample_valid_i      (ingest_derot_valid),
      .sample_i            (ingest_derot_sample),
      .derot_mf_valid_o    (derot_mf_valid),
      .derot_mf_sample_o   (derot_mf_sample),
      .derot_ingest_phase_o(derot_ingest_phase),
      .saturate_o          (derot_saturate)
  );

  bgl_matched_filter u_matched_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rolloff_i     (acq_mf_rolloff),
      .sample_valid_i(derot_mf_valid),
      .sample_i      (derot_mf_sample),
      .mf_valid_o    (mf_valid),
      .mf_sample_o   (mf_sample),
      .saturate_o    (mf_saturate)
  );

  bgl_freq_search u_freq_search (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i.search),
      .sample_valid_i        (mf_valid),
      .sample_i              (mf_sample),
      .acq_search_start_i    (acq_search_start),
      .acq_search_warm_i     (acq_search_warm),
      .acq_search_m_log2_i   (acq_search_m_log2),
      .acq_search_alternate_i(acq_search_alternate),
      .search_acq_done_o     (search_acq_done),
      .search_acq_found_o    (search_acq_found),
      .search_acq_offset_o   (search_acq_offset),
      .search_acq_m_log2_o   (search_acq_m_log2),
      .saturate_o            (search_saturate)
  );

  // ---------------------------------------------------------------------------
  // TIMING
  // ---------------------------------------------------------------------------
  bgl_timing_est u_timing_est (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i.timing),
      .rolloff_i             (acq_mf_rolloff),
      .sample_valid_i        (mf_valid),
      .sample_i              (mf_sample),
      .acq_timing_restart_i  (acq_timing_restart),
      .acq_timing_gear_i     (acq_timing_gear),
      .acq_timing_hold_i     (acq_timing_hold),
      .acq_timing_prior_i    (acq_timing_prior),
      .acq_timing_measure_i  (acq_timing_measure),
      .acq_timing_rate_load_i(acq_timing_rate_load),
      .acq_timing_rate_i     (acq_timing_rate),
      .timing_interp_phase_o (timing_interp_phase),
      .timing_acq_lock_o     (timing_acq_lock),
      .timing_acq_rate_o     (timing_acq_rate),
      .saturate_o            (timing_saturate)
  );

  bgl_interpolator u_interpolator (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sample_valid_i      (mf_valid),
      .sample_i            (mf_sample),
      .timing_phase_i      (timing_interp_phase),
      .interp_crec_valid_o (interp_crec_valid),
      .interp_crec_symbol_o(interp_crec_symbol),
      .saturate_o          (interp_saturate)
  );

  // ---------------------------------------------------------------------------
  // SYMBOL RATE
  // ---------------------------------------------------------------------------
  // A symbol built from any sample derotated before an FCW move reaches carrier recovery up to
  // 93 cycles after the move at one sample per cycle (derotator 8, matched filter 6 and 64
  // samples of span, interpolator 12 and 3 samples), which is 24 symbols.
  bgl_carrier_rec #(
      .SEED_DELAY_SYMBOLS(24)
  ) u_carrier_rec (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cfg_i                       (cfg_i.carrier),
      .symbol_valid_i              (interp_crec_valid),
      .symbol_i                    (interp_crec_symbol),
      .fs_crec_desc_valid_i        (fs_crec_desc_valid),
      .fs_crec_desc_i              (fs_crec_desc),
      .acq_crec_reseed_i           (acq_crec_reseed),
      .acq_crec_gear_i             (acq_crec_gear),
      .acq_crec_hold_i             (acq_crec_hold),
      .acq_crec_lock_clear_i       (acq_crec_lock_clear),
      .acq_crec_m_hunt_i           (acq_crec_m_hunt),
      .acq_crec_seed_warm_i        (acq_crec_seed_warm),
      .acq_crec_rate_bound_i       (acq_crec_rate_bound),
      .acq_crec_step_valid_i       (acq_crec_step_valid),
      .acq_crec_step_i             (acq_crec_step),
      .crec_demap_valid_o          (crec_demap_valid),
      .crec_demap_symbol_o         (crec_demap_symbol),
      .crec_acq_lock_o             (crec_acq_lock),
      .crec_acq_steady_o           (crec_acq_steady),
      .crec_acq_integrator_o       (crec_acq_integrator),
      .crec_fs_phase_o             (crec_fs_phase),
      .crec_fs_hold_o              (crec_fs_hold),
      .crec_ingest_decision_valid_o(crec_ingest_decision_valid),
      .crec_ingest_decision_phase_o(crec_ingest_decision_phase),
      .saturate_o                  (crec_saturate)
  );

  bgl_demapper u_demapper (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i.demap),
      .acq_demap_restart_i  (acq_timing_restart || acq_crec_reseed),
      .symbol_valid_i       (crec_demap_valid),
      .symbol_i             (crec_demap_symbol),
      .demap_fs_valid_o     (demap_fs_valid),
      .demap_fs_symbol_o    (demap_fs_symbol),
      .demap_fs_esn0_valid_o(demap_fs_esn0_valid),
      .demap_fs_esn0_o      (demap_fs_esn0),
      .saturate_o           (demap_saturate)
  );

  // A disabled path must accept no burst, so frame sync is held while the controller is idle.
  // The flop keeps the state decode off the restart fan-out in frame sync. Carrier recovery adds
  // its own hold from a reseed until the seed has set the loop phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_fs_hold_q <= 1'b1;
    end else begin
      acq_fs_hold_q <= acq_stat_state == ACQ_IDLE;
    end
  end

  bgl_frame_sync u_frame_sync (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i.frame),
      .symbol_valid_i      (demap_fs_valid),
      .symbol_i            (demap_fs_symbol),
      .esn0_valid_i        (demap_fs_esn0_valid),
      .esn0_i              (demap_fs_esn0),
      .acq_fs_restart_i    (acq_fs_restart),
      .acq_fs_hold_i       (acq_fs_hold_q || crec_fs_hold),
      .crec_fs_valid_i     (crec_demap_valid),
      .crec_fs_phase_i     (crec_fs_phase),
      .crec_fs_integrator_i(crec_acq_integrator),
      .fs_crec_desc_valid_o(fs_crec_desc_valid),
      .fs_crec_desc_o      (fs_crec_desc),
      .fs_tok_valid_o      (path_dil_tok_valid_o),
      .fs_tok_o            (path_dil_tok_o),
      .fs_report_valid_o   (fs_report_valid),
      .fs_report_o         (fs_report),
      .fs_acq_locked_o     (fs_acq_locked),
      .fs_acq_uw_found_o   (fs_acq_uw_found),
      .fs_acq_header_busy_o(fs_acq_header_busy),
      .fs_acq_confirm_o    (fs_acq_confirm),
      .fs_acq_confirm_mod_o(fs_acq_confirm_mod),
      .fs_dil_symbol_o     (path_dil_symbol_o),
      .fs_stat_rotation_o  (fs_stat_rotation),
      .fs_stat_events_o    (fs_stat_events),
      .saturate_o          (fs_saturate)
  );

  // ---------------------------------------------------------------------------
  // LINE CHECK
  // ---------------------------------------------------------------------------
  logic check_run;
  logic check_search;

  assign check_search = (acq_stat_state == ACQ_COLD);
  assign check_run = check_search || (acq_stat_state == ACQ_SETTLE) || (acq_stat_state == ACQ_TRACK);

  bgl_acq_line_check u_line_check (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sample_valid_i      (mf_valid),
      .sample_i            (mf_sample),
      .run_i               (check_run),
      .search_i            (check_search),
      .clear_i             (acq_check_clear),
      .m_log2_i            (2'(acq_crec_m_hunt) + 2'd1),
      .carrier_integrator_i(crec_acq_integrator),
      .verdict_valid_o     (check_acq_valid),
      .verdict_strobe_o    (check_acq_strobe),
      .off_o               (check_acq_off),
      .search_valid_o      (check_acq_search_valid),
      .search_recent_o     (check_acq_search_recent),
      .search_early_o      (check_acq_search_early)
  );

  // ---------------------------------------------------------------------------
  // ACQUISITION CONTROL
  // ---------------------------------------------------------------------------
  // An FCW step belongs to the symbol centred on the first sample derotated with the new FCW.
  // That symbol is strobed when the 35th sample from there enters the derotator (filter centre
  // 32, interpolator 2) and reaches carrier recovery 26 cycles later (derotator 8, matched filter
  // 6, interpolator 12). The step leaves the controller two cycles after its wait, so it arrives
  // two cycles ahead of that symbol.
  bgl_acq_ctrl #(
      .STEP_DELAY_SAMPLES(35),
      .STEP_DELAY_CYCLES (22)
  ) u_acq_ctrl (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_i                   (cfg_i.acq),
      .m_acq_log2_i            (cfg_i.search.m_acq_log2),
      .warm_window_i           (cfg_i.search.warm_window),
      .tick_i                  (tick_i),
      .sample_valid_i          (ingest_derot_valid),
      .blocked_i               (ingest_acq_blocked),
      .search_done_i           (search_acq_done),
      .search_found_i          (search_acq_found),
      .search_offset_i         (search_acq_offset),
      .timing_lock_i           (timing_acq_lock),
      .carrier_lock_i          (crec_acq_lock),
      .carrier_steady_i        (crec_acq_steady),
      .carrier_integrator_i    (crec_acq_integrator),
      .frame_locked_i          (fs_acq_locked),
      .frame_uw_found_i        (fs_acq_uw_found),
      .frame_header_busy_i     (fs_acq_header_busy),
      .check_valid_i           (check_acq_valid),
      .check_off_i             (check_acq_off),
      .check_strobe_i          (check_acq_strobe),
      .check_search_valid_i    (check_acq_search_valid),
      .check_search_recent_i   (check_acq_search_recent),
      .check_search_early_i    (check_acq_search_early),
      .frame_confirm_i         (fs_acq_confirm),
      .frame_confirm_mod_i     (fs_acq_confirm_mod),
      .store_acq_predict_done_i(store_acq_predict_done),
      .store_acq_hit_i         (store_acq_hit),
      .store_acq_fcw_i         (store_acq_fcw),
      .store_acq_rate_i        (store_acq_rate),
      .store_acq_orders_i      (store_acq_orders),
      .store_acq_bound_i       (store_acq_bound),
      .search_m_log2_i         (search_acq_m_log2),
      .acq_store_carrier_o     (acq_store_carrier),
      .acq_store_confirm_o     (acq_store_confirm),
      .acq_store_confirm_mod_o (acq_store_confirm_mod),
      .acq_store_track_o       (acq_store_track),
      .acq_store_restart_o     (acq_store_restart),
      .acq_store_total_fcw_o   (acq_store_total_fcw),
      .acq_store_predict_o     (acq_store_predict),
      .acq_ingest_reload_o     (acq_ingest_reload),
      .acq_ingest_trial_o      (acq_ingest_trial),
      .acq_derot_fcw_o         (acq_derot_fcw),
      .acq_mf_rolloff_o        (acq_mf_rolloff),
      .acq_search_start_o      (acq_search_start),
      .acq_search_warm_o       (acq_search_warm),
      .acq_search_m_log2_o     (acq_search_m_log2),
      .acq_search_alternate_o  (acq_search_alternate),
      .acq_timing_restart_o    (acq_timing_restart),
      .acq_timing_gear_o       (acq_timing_gear),
      .acq_timing_hold_o       (acq_timing_hold),
      .acq_timing_prior_o      (acq_timing_prior),
      .acq_timing_measure_o    (acq_timing_measure),
      .acq_timing_rate_load_o  (acq_timing_rate_load),
      .acq_timing_rate_o       (acq_timing_rate),
      .acq_crec_reseed_o       (acq_crec_reseed),
      .acq_crec_gear_o         (acq_crec_gear),
      .acq_crec_hold_o         (acq_crec_hold),
      .acq_crec_lock_clear_o   (acq_crec_lock_clear),
      .acq_crec_m_hunt_o       (acq_crec_m_hunt),
      .acq_crec_seed_warm_o    (acq_crec_seed_warm),
      .acq_crec_rate_bound_o   (acq_crec_rate_bound),
      .acq_crec_step_valid_o   (acq_crec_step_valid),
      .acq_crec_step_o         (acq_crec_step),
      .acq_fs_restart_o        (acq_fs_restart),
      .acq_check_clear_o       (acq_check_clear),
      .acq_stat_state_o        (acq_stat_state),
      .acq_stat_events_o       (acq_stat_events)
  );

  bgl_offset_store u_offset_store (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_i                   (cfg_i.acq),
      .tick_i                  (tick_i),
      .tick_count_i            (tick_count_i),
      .acq_store_carrier_i     (acq_store_carrier),
      .acq_store_confirm_i     (acq_store_confirm),
      .acq_store_confirm_mod_i (acq_store_confirm_mod),
      .acq_store_track_i       (acq_store_track),
      .acq_store_restart_i     (acq_store_restart),
      .acq_store_timing_gear_i (acq_timing_gear),
      .acq_store_crec_gear_i   (acq_crec_gear),
      .timing_store_lock_i     (timing_acq_lock),
      .crec_store_lock_i       (crec_acq_lock),
      .acq_store_total_fcw_i   (acq_store_total_fcw),
      .timing_store_rate_i     (timing_acq_rate),
      .acq_store_predict_i     (acq_store_predict),
      .store_acq_predict_done_o(store_acq_predict_done),
      .store_acq_hit_o         (store_acq_hit),
      .store_acq_fcw_o         (store_acq_fcw),
      .store_acq_rate_o        (store_acq_rate),
      .store_acq_orders_o      (store_acq_orders),
      .store_acq_bound_o       (store_acq_bound),
      .regs_store_write_i      (regs_store_write_i),
      .regs_store_addr_i       (regs_store_addr_i),
      .regs_store_wdata_i      (regs_store_wdata_i),
      .regs_store_wstrb_i      (regs_store_wstrb_i),
      .regs_store_raddr_i      (regs_store_raddr_i),
      .store_regs_rdata_o      (path_regs_store_rdata_o),
      .saturate_o              (store_saturate)
  );

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  // total frequency is the derotator FCW plus the carrier loop integrator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_report_valid_o <= 1'b0;
      path_report_o       <= '0;
    end else begin
      path_report_valid_o <= fs_report_valid;
      if (fs_report_valid) begin
        path_report_o           <= fs_report;
        path_report_o.frequency <= acq_derot_fcw + crec_acq_integrator;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  bgl_sat_counter #(
      .FLAGS      (SAT_MASK_WIDTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_sat_counter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(stat_clear_i),
      .flags_i({
        store_saturate,
        fs_saturate,
        demap_saturate,
        crec_saturate,
        interp_saturate,
        timing_saturate,
        search_saturate,
        mf_saturate,
        derot_saturate,
        ingest_saturate
      }),
      .count_o(stat_saturations),
      .sticky_o(stat_saturation_mask)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_stat_status_o <= '0;
      path_stat_events_o <= '0;
    end else begin
      path_stat_status_o.state           <= acq_stat_state;
      path_stat_status_o.timing_lock     <= timing_acq_lock;
      path_stat_status_o.timing_rate     <= timing_acq_rate;
      path_stat_status_o.carrier_lock    <= crec_acq_lock;
      path_stat_status_o.frame_lock      <= fs_acq_locked;
      path_stat_status_o.blocked         <= ingest_acq_blocked;
      path_stat_status_o.rotation        <= fs_stat_rotation;
      path_stat_status_o.fcw             <= acq_derot_fcw;
      path_stat_status_o.integrator      <= crec_acq_integrator;
      path_stat_status_o.saturations     <= stat_saturations;
      path_stat_status_o.saturation_mask <= stat_saturation_mask;
      path_stat_events_o                 <= fs_stat_events | acq_stat_events;
    end
  end

endmodule
