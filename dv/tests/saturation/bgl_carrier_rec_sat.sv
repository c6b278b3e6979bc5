// Carrier recovery with forcing of its requantizers for the saturation tests.
module bgl_carrier_rec_sat
  import bgl_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  carrier_cfg_t                    cfg_i,
    input  logic                            symbol_valid_i,
    input  symbol_t                         symbol_i,
    input  logic                            fs_crec_desc_valid_i,
    input  section_desc_t                   fs_crec_desc_i,
    input  logic                            acq_crec_reseed_i,
    input  logic                            acq_crec_gear_i,
    input  logic                            acq_crec_hold_i,
    input  mod_e                            acq_crec_m_hunt_i,
    input  logic                            acq_crec_step_valid_i,
    input  logic signed     [FCW_WIDTH-1:0] acq_crec_step_i,
    // [0] CORDIC magnitude, [1] proportional, [2] integral product, [3] NCO phase, [4] integrator,
    // [5] seed term (both rails), [6] seed average (both rails)
    input  logic            [          6:0] force_i,
    input  logic            [         63:0] force_value_i,
    output logic                            crec_demap_valid_o,
    output carrier_symbol_t                 crec_demap_symbol_o,
    output logic                            crec_acq_lock_o,
    output logic signed     [FCW_WIDTH-1:0] crec_acq_integrator_o,
    output logic            [          3:0] saturate_o
);

  bgl_carrier_rec u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .symbol_valid_i       (symbol_valid_i),
      .symbol_i             (symbol_i),
      .fs_crec_desc_valid_i (fs_crec_desc_valid_i),
      .fs_crec_desc_i       (fs_crec_desc_i),
      .acq_crec_reseed_i    (acq_crec_reseed_i),
      .acq_crec_gear_i      (acq_crec_gear_i),
      .acq_crec_hold_i      (acq_crec_hold_i),
      .acq_crec_lock_clear_i(1'b0),
      .acq_crec_m_hunt_i    (acq_crec_m_hunt_i),
      .acq_crec_step_valid_i(acq_crec_step_valid_i),
      .acq_crec_step_i      (acq_crec_step_i),
      .crec_demap_valid_o   (crec_demap_valid_o),
      .crec_demap_symbol_o  (crec_demap_symbol_o),
      .crec_acq_lock_o      (crec_acq_lock_o),
      .crec_acq_integrator_o(crec_acq_integrator_o),
      .saturate_o           (saturate_o)
  );

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.u_cordic.u_round_magnitude.value_i = force_value_i;
    else release u_dut.u_cordic.u_round_magnitude.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.u_round_p.value_i = force_value_i;
    else release u_dut.u_round_p.value_i;
  end

  always @(force_i[2]) begin
    if (force_i[2]) force u_dut.u_round_i.value_i = force_value_i;
    else release u_dut.u_round_i.value_i;
  end

  always @(force_i[3]) begin
    if (force_i[3]) force u_dut.u_round_nco.value_i = force_value_i;
    else release u_dut.u_round_nco.value_i;
  end

  always @(force_i[4]) begin
    if (force_i[4]) force u_dut.u_saturate_integrator.value_i = force_value_i;
    else release u_dut.u_saturate_integrator.value_i;
  end

  always @(force_i[5]) begin
    if (force_i[5]) begin
      force u_dut.u_seed.u_round_term_re.value_i = force_value_i;
      force u_dut.u_seed.u_round_term_im.value_i = force_value_i;
    end else begin
      release u_dut.u_seed.u_round_term_re.value_i;
      release u_dut.u_seed.u_round_term_im.value_i;
    end
  end

  always @(force_i[6]) begin
    if (force_i[6]) begin
      force u_dut.u_seed.u_round_average_re.value_i = force_value_i;
      force u_dut.u_seed.u_round_average_im.value_i = force_value_i;
    end else begin
      release u_dut.u_seed.u_round_average_re.value_i;
      release u_dut.u_seed.u_round_average_im.value_i;
    end
  end

endmodule
