// Bench top joining the timing estimator and the interpolator as in the path.
module bgl_timing_tb
  import bgl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             sample_valid_i,
    input  logic signed   [SAMPLE_WIDTH-1:0] sample_re_i,
    input  logic signed   [SAMPLE_WIDTH-1:0] sample_im_i,
    input  logic                             sample_blocked_i,
    input  logic          [             1:0] block_log2_i,
    input  logic                             squared_envelope_i,
    input  logic          [             3:0] acq_kp_mantissa_i,
    input  logic          [             4:0] acq_kp_shift_i,
    input  logic          [             3:0] acq_ki_mantissa_i,
    input  logic          [             4:0] acq_ki_shift_i,
    input  logic          [             3:0] track_kp_mantissa_i,
    input  logic          [             4:0] track_kp_shift_i,
    input  logic          [             3:0] track_ki_mantissa_i,
    input  logic          [             4:0] track_ki_shift_i,
    input  logic                             restart_i,
    input  logic                             gear_i,
    input  logic                             hold_i,
    input  logic                             prior_i,
    input  logic                             measure_i,
    input  logic                             rate_load_i,
    input  timing_rate_t                     rate_i,
    input  logic          [             7:0] rate_clamp_ppm_i,
    input  logic          [             1:0] rate_span_log2_i,
    input  logic          [             1:0] rolloff_i,
    output timing_phase_t                    timing_phase_o,
    output logic                             timing_lock_o,
    output timing_rate_t                     timing_rate_o,
    output logic                             symbol_valid_o,
    output logic signed   [SAMPLE_WIDTH-1:0] symbol_re_o,
    output logic signed   [SAMPLE_WIDTH-1:0] symbol_im_o,
    output seq_t                             symbol_seq_o,
    output logic                             symbol_blocked_o,
    output logic          [             7:0] saturate_o
);

  timing_cfg_t cfg;
  sample_t     sample;
  symbol_t     symbol;

  assign cfg.block_log2        = block_log2_i;
  assign cfg.squared_envelope  = squared_envelope_i;
  assign cfg.rate_clamp_ppm    = rate_clamp_ppm_i;
  assign cfg.rate_span_log2    = rate_span_log2_i;
  assign cfg.acq_kp.mantissa   = acq_kp_mantissa_i;
  assign cfg.acq_kp.shift      = acq_kp_shift_i;
  assign cfg.acq_ki.mantissa   = acq_ki_mantissa_i;
  assign cfg.acq_ki.shift      = acq_ki_shift_i;
  assign cfg.track_kp.mantissa = track_kp_mantissa_i;
  assign cfg.track_kp.shift    = track_kp_shift_i;
  assign cfg.track_ki.mantissa = track_ki_mantissa_i;
  assign cfg.track_ki.shift    = track_ki_shift_i;

  assign sample.blocked        = sample_blocked_i;
  assign sample.iq.re          = sample_re_i;
  assign sample.iq.im          = sample_im_i;

  bgl_timing_est u_timing_est (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .sample_valid_i        (sample_valid_i),
      .sample_i              (sample),
      .acq_timing_restart_i  (restart_i),
      .acq_timing_gear_i     (gear_i),
      .acq_timing_hold_i     (hold_i),
      .acq_timing_prior_i    (prior_i),
      .acq_timing_measure_i  (measure_i),
      .acq_timing_rate_load_i(rate_load_i),
      .acq_timing_rate_i     (rate_i),
      .rolloff_i             (rolloff_e'(rolloff_i)),
      .timing_interp_phase_o (timing_phase_o),
      .timing_acq_lock_o     (timing_lock_o),
      .timing_acq_rate_o     (timing_rate_o),
      .saturate_o            (saturate_o[3:0])
  );

  bgl_interpolator u_interpolator (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sample_valid_i      (sample_valid_i),
      .sample_i            (sample),
      .timing_phase_i      (timing_phase_o),
      .interp_crec_valid_o (symbol_valid_o),
      .interp_crec_symbol_o(symbol),
      .saturate_o          (saturate_o[7:4])
  );

  assign symbol_re_o      = symbol.iq.re;
  assign symbol_im_o      = symbol.iq.im;
  assign symbol_seq_o     = symbol.seq;
  assign symbol_blocked_o = symbol.blocked;

endmodule
