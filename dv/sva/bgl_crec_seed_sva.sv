// Carrier seed timing: one CORDIC request at a time and the result ready before it is applied.
module bgl_crec_seed_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       reseed_i,
    input logic       symbol_valid_i,
    input logic       waiting,
    input logic [5:0] seed_count_d,
    input logic       seed_ready_q,
    input logic       seed_block_done_q,
    input logic       request_valid_o,
    input logic       request_taken_i
);

  localparam int unsigned APPLY_SYMBOLS = 8;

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

  // a block average never overwrites a request still waiting for the CORDIC
  assert property (seed_block_done_q |-> !request_valid_o || request_taken_i);
  assert property (request_valid_o && !request_taken_i |=> request_taken_i);

  // the block angles are back before the phase jump
  assert property (symbol_valid_i && waiting && !reseed_i &&
                   seed_count_d == 6'(APPLY_SYMBOLS) |-> seed_ready_q);

endmodule

bind bgl_crec_seed bgl_crec_seed_sva u_bgl_crec_seed_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .reseed_i         (reseed_i),
    .symbol_valid_i   (symbol_valid_i),
    .waiting          (seed_state_q == SEED_WAIT),
    .seed_count_d     (seed_count_d),
    .seed_ready_q     (seed_ready_q),
    .seed_block_done_q(seed_block_done_q),
    .request_valid_o  (request_valid_o),
    .request_taken_i  (request_taken_i)
);
