// Interpolator with forcing of its Farrow requantizers for the saturation tests.
module bgl_interpolator_sat
  import bgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sample_valid_i,
    input sample_t sample_i,
    input timing_phase_t timing_phase_i,
    input logic [7:0] force_i,  // [6:0] internal terms of the real rail, [7] all of the imaginary
    input logic [63:0] force_value_i,  // truncated to each requantizer input
    output logic interp_crec_valid_o,
    output symbol_t interp_crec_symbol_o,
    output logic [3:0] saturate_o
);

  bgl_interpolator u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sample_valid_i      (sample_valid_i),
      .sample_i            (sample_i),
      .timing_phase_i      (timing_phase_i),
      .interp_crec_valid_o (interp_crec_valid_o),
      .interp_crec_symbol_o(interp_crec_symbol_o),
      .saturate_o          (saturate_o)
  );

  // FORCED SITES

  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.u_rail_re.u_scaled_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_scaled_round.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.u_rail_re.u_o3_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_o3_round.value_i;
  end

  always @(force_i[2]) begin
    if (force_i[2]) force u_dut.u_rail_re.u_product3_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_product3_round.value_i;
  end

  always @(force_i[3]) begin
    if (force_i[3]) force u_dut.u_rail_re.u_q_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_q_round.value_i;
  end

  always @(force_i[4]) begin
    if (force_i[4]) force u_dut.u_rail_re.u_product2_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_product2_round.value_i;
  end

  always @(force_i[5]) begin
    if (force_i[5]) force u_dut.u_rail_re.u_r_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_r_round.value_i;
  end

  always @(force_i[6]) begin
    if (force_i[6]) force u_dut.u_rail_re.u_product1_round.value_i = force_value_i;
    else release u_dut.u_rail_re.u_product1_round.value_i;
  end

  always @(force_i[7]) begin
    if (force_i[7]) begin
      force u_dut.u_rail_im.u_scaled_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_o3_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_product3_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_q_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_product2_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_r_round.value_i = force_value_i;
      force u_dut.u_rail_im.u_product1_round.value_i = force_value_i;
    end else begin
      release u_dut.u_rail_im.u_scaled_round.value_i;
      release u_dut.u_rail_im.u_o3_round.value_i;
      release u_dut.u_rail_im.u_product3_round.value_i;
      release u_dut.u_rail_im.u_q_round.value_i;
      release u_dut.u_rail_im.u_product2_round.value_i;
      release u_dut.u_rail_im.u_r_round.value_i;
      release u_dut.u_rail_im.u_product1_round.value_i;
    end
  end

endmodule
