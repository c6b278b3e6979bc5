// Carrier recovery and demapper joined as in the path, with flat ports for the testbench.
module bgl_carrier_tb
  import bgl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [   $bits(carrier_cfg_t)-1:0] carrier_cfg_i,
    input  logic [     $bits(demap_cfg_t)-1:0] demap_cfg_i,
    input  logic                               symbol_valid_i,
    input  logic [        $bits(symbol_t)-1:0] symbol_i,
    input  logic                               desc_valid_i,
    input  logic [  $bits(section_desc_t)-1:0] desc_i,
    input  logic                               reseed_i,
    input  logic                               seed_warm_i,
    input  logic [              FCW_WIDTH-1:0] rate_bound_i,
    input  logic                               gear_i,
    input  logic                               hold_i,
    input  logic [                        1:0] m_hunt_i,
    input  logic                               step_valid_i,
    input  logic [              FCW_WIDTH-1:0] step_i,
    output logic                               crec_valid_o,
    output logic [$bits(carrier_symbol_t)-1:0] crec_symbol_o,
    output logic                               lock_o,
    output logic                               lock_steady_o,
    output logic [              FCW_WIDTH-1:0] integrator_o,
    output logic                               demap_valid_o,
    output logic [  $bits(demap_symbol_t)-1:0] demap_symbol_o,
    output logic                               esn0_valid_o,
    output logic [             ESN0_WIDTH-1:0] esn0_o,
    output logic [                        7:0] saturate_o
);

  carrier_symbol_t crec_symbol;
  demap_symbol_t   demap_symbol;

  bgl_carrier_rec u_carrier_rec (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (carrier_cfg_t'(carrier_cfg_i)),
      .symbol_valid_i       (symbol_valid_i),
      .symbol_i             (symbol_t'(symbol_i)),
      .fs_crec_desc_valid_i (desc_valid_i),
      .fs_crec_desc_i       (section_desc_t'(desc_i)),
      .acq_crec_reseed_i    (reseed_i),
      .acq_crec_gear_i      (gear_i),
      .acq_crec_hold_i      (hold_i),
      .acq_crec_lock_clear_i(1'b0),
      .acq_crec_m_hunt_i    (mod_e'(m_hunt_i)),
      .acq_crec_seed_warm_i (seed_warm_i),
      .acq_crec_rate_bound_i(rate_bound_i),
      .acq_crec_step_valid_i(step_valid_i),
      .acq_crec_step_i      (step_i),
      .crec_demap_valid_o   (crec_valid_o),
      .crec_demap_symbol_o  (crec_symbol),
      .crec_acq_lock_o      (lock_o),
      .crec_acq_steady_o    (lock_steady_o),
      .crec_acq_integrator_o(integrator_o),
      .saturate_o           (saturate_o[3:0])
  );

  bgl_demapper u_demapper (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (demap_cfg_t'(demap_cfg_i)),
      .acq_demap_restart_i  (reseed_i),
      .symbol_valid_i       (crec_valid_o),
      .symbol_i             (crec_symbol),
      .demap_fs_valid_o     (demap_valid_o),
      .demap_fs_symbol_o    (demap_symbol),
      .demap_fs_esn0_valid_o(esn0_valid_o),
      .demap_fs_esn0_o      (esn0_o),
      .saturate_o           (saturate_o[7:4])
  );

  assign crec_symbol_o  = crec_symbol;
  assign demap_symbol_o = demap_symbol;

endmodule
