// Derotator with forcing of its sine and cosine requantizers for the saturation tests.
module bgl_derotator_sat
  import bgl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic signed [FCW_WIDTH-1:0] fcw_i,
    input  logic                        sample_valid_i,
    input  sample_t                     sample_i,
    input  logic        [          1:0] force_i,            // [0] sine, [1] cosine rounding
    input  logic        [         63:0] force_value_i,      // truncated to each requantizer input
    output logic                        derot_mf_valid_o,
    output sample_t                     derot_mf_sample_o,
    output logic        [          3:0] saturate_o
);

  bgl_derotator u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fcw_i            (fcw_i),
      .sample_valid_i   (sample_valid_i),
      .sample_i         (sample_i),
      .derot_mf_valid_o (derot_mf_valid_o),
      .derot_mf_sample_o(derot_mf_sample_o),
      .saturate_o       (saturate_o)
  );

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.g_wave[0].u_trig_round.value_i = force_value_i;
    else release u_dut.g_wave[0].u_trig_round.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.g_wave[1].u_trig_round.value_i = force_value_i;
    else release u_dut.g_wave[1].u_trig_round.value_i;
  end

endmodule
