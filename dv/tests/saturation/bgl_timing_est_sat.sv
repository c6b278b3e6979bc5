// Blind timing estimator with forcing of its requantizers for the saturation tests.
module bgl_timing_est_sat
  import bgl_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  timing_cfg_t          cfg_i,
    input  logic                 sample_valid_i,
    input  sample_t              sample_i,
    input  logic                 acq_timing_restart_i,
    input  logic                 acq_timing_gear_i,
    input  logic                 acq_timing_hold_i,
    input  rolloff_e             rolloff_i,
    // [0] squared envelope, [1] tracker error, [2] phase step, [3] rate step, [4] rate, [5] phase output
    input  logic          [ 5:0] force_i,
    input  logic          [63:0] force_value_i,
    output timing_phase_t        timing_interp_phase_o,
    output logic                 timing_acq_lock_o,
    output logic          [ 3:0] saturate_o
);

  bgl_timing_est u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .sample_valid_i        (sample_valid_i),
      .sample_i              (sample_i),
      .acq_timing_restart_i  (acq_timing_restart_i),
      .acq_timing_gear_i     (acq_timing_gear_i),
      .acq_timing_hold_i     (acq_timing_hold_i),
      .acq_timing_prior_i    (1'b1),
      .acq_timing_measure_i  (1'b0),
      .acq_timing_rate_load_i(1'b0),
      .acq_timing_rate_i     ('0),
      .rolloff_i             (rolloff_i),
      .timing_interp_phase_o (timing_interp_phase_o),
      .timing_acq_lock_o     (timing_acq_lock_o),
      .timing_acq_rate_o     (),
      .saturate_o            (saturate_o)
  );

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.u_power_round.value_i = force_value_i;
    else release u_dut.u_power_round.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.u_tracker.u_error_round.value_i = force_value_i;
    else release u_dut.u_tracker.u_error_round.value_i;
  end

  always @(force_i[2]) begin
    if (force_i[2]) force u_dut.u_tracker.u_phase_step_round.value_i = force_value_i;
    else release u_dut.u_tracker.u_phase_step_round.value_i;
  end

  always @(force_i[3]) begin
    if (force_i[3]) force u_dut.u_tracker.u_rate_step_round.value_i = force_value_i;
    else release u_dut.u_tracker.u_rate_step_round.value_i;
  end

  always @(force_i[4]) begin
    if (force_i[4]) force u_dut.u_tracker.u_rate_sat.value_i = force_value_i;
    else release u_dut.u_tracker.u_rate_sat.value_i;
  end

  always @(force_i[5]) begin
    if (force_i[5]) force u_dut.u_tracker.u_phase_out_round.value_i = force_value_i;
    else release u_dut.u_tracker.u_phase_out_round.value_i;
  end

endmodule
