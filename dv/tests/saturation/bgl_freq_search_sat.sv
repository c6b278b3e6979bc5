// Frequency search with forcing of its requantizers for the saturation tests.
module bgl_freq_search_sat
  import bgl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  search_cfg_t                 cfg_i,
    input  logic                        sample_valid_i,
    input  sample_t                     sample_i,
    input  logic                        acq_search_start_i,
    input  logic                        acq_search_warm_i,
    input  logic        [          1:0] acq_search_m_log2_i,
    // [0] first squaring stage, [1] rail limit, [2] FFT stage rescaling, [3] twiddle product, [4] bin power
    input  logic        [          4:0] force_i,
    input  logic        [         63:0] force_value_i,
    output logic                        search_acq_done_o,
    output logic                        search_acq_found_o,
    output logic signed [FCW_WIDTH-1:0] search_acq_offset_o,
    output logic        [          1:0] search_acq_m_log2_o,
    output logic        [          3:0] saturate_o
);

  bgl_freq_search u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .sample_valid_i        (sample_valid_i),
      .sample_i              (sample_i),
      .acq_search_start_i    (acq_search_start_i),
      .acq_search_warm_i     (acq_search_warm_i),
      .acq_search_m_log2_i   (acq_search_m_log2_i),
      .acq_search_alternate_i(1'b0),
      .search_acq_done_o     (search_acq_done_o),
      .search_acq_found_o    (search_acq_found_o),
      .search_acq_offset_o   (search_acq_offset_o),
      .search_acq_m_log2_o   (search_acq_m_log2_o),
      .saturate_o            (saturate_o)
  );

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.u_power.u_square2.u_round_re.value_i = force_value_i;
    else release u_dut.u_power.u_square2.u_round_re.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.u_power.u_limit_re.value_i = force_value_i;
    else release u_dut.u_power.u_limit_re.value_i;
  end

  always @(force_i[2]) begin
    if (force_i[2]) force u_dut.u_fft.g_stage[2].u_round_re.value_i = force_value_i;
    else release u_dut.u_fft.g_stage[2].u_round_re.value_i;
  end

  always @(force_i[3]) begin
    if (force_i[3])
      force u_dut.u_fft.g_stage[1].g_twiddle.u_twiddle.u_round_re.value_i = force_value_i;
    else release u_dut.u_fft.g_stage[1].g_twiddle.u_twiddle.u_round_re.value_i;
  end

  always @(force_i[4]) begin
    if (force_i[4]) force u_dut.u_accumulator.u_bin_power.value_i = force_value_i;
    else release u_dut.u_accumulator.u_bin_power.value_i;
  end

endmodule
