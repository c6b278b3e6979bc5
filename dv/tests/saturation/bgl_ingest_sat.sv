// Ingest with forcing of its DC requantizers for the saturation tests.
module bgl_ingest_sat
  import bgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ingest_cfg_t cfg_i,
    input logic sample_valid_i,
    input adc_sample_t sample_i,
    input logic acq_ingest_reload_i,
    input logic acq_ingest_trial_i,
    input logic [1:0] force_i,  // [0] DC-free sample, [1] DC estimate, real rail
    input logic [63:0] force_value_i,
    output logic ingest_derot_valid_o,
    output sample_t ingest_derot_sample_o,
    output logic ingest_acq_blocked_o,
    output logic [3:0] saturate_o
);

  bgl_ingest u_dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cfg_i                       (cfg_i),
      .sample_valid_i              (sample_valid_i),
      .sample_i                    (sample_i),
      .acq_ingest_reload_i         (acq_ingest_reload_i),
      .acq_ingest_trial_i          (acq_ingest_trial_i),
      .crec_ingest_lock_i          (1'b0),
      .crec_ingest_decision_valid_i(1'b0),
      .crec_ingest_decision_phase_i('0),
      .derot_ingest_phase_i        ('0),
      .ingest_derot_valid_o        (ingest_derot_valid_o),
      .ingest_derot_sample_o       (ingest_derot_sample_o),
      .ingest_acq_blocked_o        (ingest_acq_blocked_o),
      .saturate_o                  (saturate_o)
  );

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.g_dc[0].u_removed_round.value_i = force_value_i;
    else release u_dut.g_dc[0].u_removed_round.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.g_dc[0].u_dc_sat.value_i = force_value_i;
    else release u_dut.g_dc[0].u_dc_sat.value_i;
  end

endmodule
