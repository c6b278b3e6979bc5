// Demapper spacing, label alignment, running estimate and Es/N0 sequencing checks.
module bgl_demapper_sva
  import bgl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           symbol_valid_i,
    input logic                           demap_fs_valid_o,
    input demap_symbol_t                  demap_fs_symbol_o,
    input logic                           esn0_start,
    input logic                           esn0_busy,
    input logic                           demap_fs_esn0_valid_o,
    input logic signed   [ESN0_WIDTH-1:0] demap_fs_esn0_o
);

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed);

  // SYMBOL SPACING
  assert property (symbol_valid_i |-> ##1 !symbol_valid_i ##1 !symbol_valid_i);

  // LABELS
  // unused label bits are zero
  assert property (demap_fs_valid_o && demap_fs_symbol_o.modulation == MOD_BPSK |->
                   demap_fs_symbol_o.bits[1:0] == 2'b00);
  assert property (demap_fs_valid_o && demap_fs_symbol_o.modulation == MOD_QPSK |->
                   demap_fs_symbol_o.bits[0] == 1'b0);
  assert property (demap_fs_valid_o && demap_fs_symbol_o.blocked |-> demap_fs_symbol_o.erased);

  // RUNNING ESTIMATE
  // an estimate that has not filled reads zero
  assert property (demap_fs_valid_o && !demap_fs_symbol_o.quality_valid |->
                   demap_fs_symbol_o.quality == '0);

  // ES/N0
  // a section never ends while the previous estimate is still being worked out
  assert property (esn0_start |-> !esn0_busy);
  assert property (demap_fs_esn0_valid_o |-> !$isunknown(demap_fs_esn0_o));

  // KNOWN VALUES
  assert property (!$isunknown({demap_fs_valid_o, demap_fs_esn0_valid_o}));
  assert property (demap_fs_valid_o |-> !$isunknown(demap_fs_symbol_o));

endmodule

bind bgl_demapper bgl_demapper_sva u_bgl_demapper_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .symbol_valid_i       (symbol_valid_i),
    .demap_fs_valid_o     (demap_fs_valid_o),
    .demap_fs_symbol_o    (demap_fs_symbol_o),
    .esn0_start           (valid_q[3] && carry_flags_q.section_end),
    .esn0_busy            (esn0_busy),
    .demap_fs_esn0_valid_o(demap_fs_esn0_valid_o),
    .demap_fs_esn0_o      (demap_fs_esn0_o)
);
