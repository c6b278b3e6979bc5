// Proof harness of mutant M58: the energy sum stays below the range where its mutated leak differs.
module bgl_demap_quality_leak_formal
  import bgl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    restart_i,
    input logic                    symbol_valid_i,
    input logic                    symbol_take_i,
    input logic [             1:0] symbol_slot_i,
    input logic [SAMPLE_WIDTH-1:0] symbol_magnitude_i,
    input logic [             7:0] symbol_error_index_i,
    input logic [             1:0] read_slot_i
);

  localparam int unsigned WEIGHT_WIDTH = 18;
  localparam int unsigned ENERGY_WIDTH = 24;
  localparam int unsigned LEAK_SHIFT = 6;
  localparam int unsigned ENERGY_SUM_WIDTH = ENERGY_WIDTH + LEAK_SHIFT;
  localparam int unsigned BOUND_WIDTH = ENERGY_SUM_WIDTH + LEAK_SHIFT + 1;
  localparam logic [BOUND_WIDTH-1:0] TERM_MAX = BOUND_WIDTH'((1 << ENERGY_WIDTH) - 1);
  localparam logic [LEAK_SHIFT:0] FILL_MAX = (LEAK_SHIFT + 1)'(1 << LEAK_SHIFT);

  logic signed [WEIGHT_WIDTH-1:0] weight;
  logic [QUALITY_WIDTH-1:0] quality;
  logic quality_valid;
  logic saturate;

  bgl_demap_quality u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .restart_i           (restart_i),
      .symbol_valid_i      (symbol_valid_i),
      .symbol_take_i       (symbol_take_i),
      .symbol_slot_i       (symbol_slot_i),
      .symbol_magnitude_i  (symbol_magnitude_i),
      .symbol_error_index_i(symbol_error_index_i),
      .read_slot_i         (read_slot_i),
      .weight_o            (weight),
      .quality_o           (quality),
      .quality_valid_o     (quality_valid),
      .saturate_o          (saturate)
  );

  // MUTATED LEAK
  logic signed [ENERGY_WIDTH:0] mutant_leak;
  logic                         mutant_saturated;

  bgl_round_sat #(
      .IN_WIDTH (ENERGY_SUM_WIDTH + 1),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (LEAK_SHIFT)
  ) u_mutant_leak (
      .value_i    ({1'b1, u_dut.energy_sum_q}),
      .value_o    (mutant_leak),
      .saturated_o(mutant_saturated)
  );

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Symbols come three cycles apart or slower, as the carrier specification states.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (symbol_valid_i) begin
      assume (!u_dut.valid_q[0] && !u_dut.valid_q[1]);
    end
  end

  // PROPERTIES
  logic [BOUND_WIDTH-1:0] energy_bound;

  assign energy_bound = BOUND_WIDTH'(u_dut.fill_q) * TERM_MAX;

  always_comb begin
    if (rst_ni && !init_q) begin
      for (int i = 0; i < 9; i++) begin
        assert (!(u_dut.valid_q[i] && u_dut.valid_q[i+1]));
      end
      for (int i = 0; i < 8; i++) begin
        assert (!(u_dut.valid_q[i] && u_dut.valid_q[i+2]));
      end
      assert (u_dut.fill_q <= FILL_MAX);
      assert (BOUND_WIDTH'(u_dut.energy_sum_q) <= energy_bound);
      if (u_dut.valid_q[4] && u_dut.filled) begin
        assert (u_dut.energy_leak_q == ENERGY_WIDTH'(u_dut.energy_leak));
      end
      assert (ENERGY_WIDTH'(mutant_leak) == ENERGY_WIDTH'(u_dut.energy_leak));
      assert (mutant_saturated == u_dut.energy_leak_saturated);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{weight, quality, quality_valid, saturate, mutant_leak[ENERGY_WIDTH]};

endmodule
