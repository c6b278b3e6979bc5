// Pipelined CORDIC latency and known outputs.
module bgl_cordic_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_valid_o,
    input logic [15:0] out_magnitude_o,
    input logic [15:0] out_phase_o
);

  localparam int unsigned LATENCY = 12;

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

  // FIXED LATENCY
  assert property (in_valid_i |-> ##LATENCY out_valid_o);
  assert property (!in_valid_i |-> ##LATENCY !out_valid_o);

  // KNOWN VALUES
  assert property (!$isunknown(out_valid_o));
  assert property (out_valid_o |-> !$isunknown({out_magnitude_o, out_phase_o}));

endmodule

bind bgl_cordic bgl_cordic_sva u_bgl_cordic_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (in_valid_i),
    .out_valid_o    (out_valid_o),
    .out_magnitude_o(out_magnitude_o),
    .out_phase_o    (out_phase_o)
);
