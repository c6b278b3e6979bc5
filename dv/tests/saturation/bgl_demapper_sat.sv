// Demapper with forcing of its Es/N0 requantizers for the saturation tests.
module bgl_demapper_sat
  import bgl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  demap_cfg_t                       cfg_i,
    input  logic                             restart_i,
    input  logic                             symbol_valid_i,
    input  carrier_symbol_t                  symbol_i,
    // [0] mantissa, [1] scaled moment, [2] root, [3] dB, [4] alignment shift to ALIGN_RIGHT
    input  logic            [           4:0] force_i,
    input  logic            [          63:0] force_value_i,
    output logic                             demap_fs_valid_o,
    output demap_symbol_t                    demap_fs_symbol_o,
    output logic                             demap_fs_esn0_valid_o,
    output logic signed     [ESN0_WIDTH-1:0] demap_fs_esn0_o,
    output logic            [           3:0] saturate_o
);

  bgl_demapper u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .acq_demap_restart_i  (restart_i),
      .symbol_valid_i       (symbol_valid_i),
      .symbol_i             (symbol_i),
      .demap_fs_valid_o     (demap_fs_valid_o),
      .demap_fs_symbol_o    (demap_fs_symbol_o),
      .demap_fs_esn0_valid_o(demap_fs_esn0_valid_o),
      .demap_fs_esn0_o      (demap_fs_esn0_o),
      .saturate_o           (saturate_o)
  );

  // The alignment shift is never negative from the ports, because N * S4 is at least S2 squared.
  // It is forced here so the scaled moment takes the right-shift path that uses u_round_scaled.
  localparam logic signed [7:0] ALIGN_RIGHT = -8'sd1;

  // FORCED SITES
  always @(force_i[0]) begin
    if (force_i[0]) force u_dut.u_esn0.u_round_mantissa.value_i = force_value_i;
    else release u_dut.u_esn0.u_round_mantissa.value_i;
  end

  always @(force_i[1]) begin
    if (force_i[1]) force u_dut.u_esn0.u_round_scaled.value_i = force_value_i;
    else release u_dut.u_esn0.u_round_scaled.value_i;
  end

  always @(force_i[2]) begin
    if (force_i[2]) force u_dut.u_esn0.u_round_root.value_i = force_value_i;
    else release u_dut.u_esn0.u_round_root.value_i;
  end

  always @(force_i[3]) begin
    if (force_i[3]) force u_dut.u_esn0.u_round_db.value_i = force_value_i;
    else release u_dut.u_esn0.u_round_db.value_i;
  end

  always @(force_i[4]) begin
    if (force_i[4]) force u_dut.u_esn0.align_shift = ALIGN_RIGHT;
    else release u_dut.u_esn0.align_shift;
  end

endmodule
