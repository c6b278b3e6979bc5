// Carrier seed timing and its warm rate limit.
module bgl_crec_seed_sva
  import bgl_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        reseed_i,
    input logic                        warm_i,
    input logic        [FCW_WIDTH-1:0] rate_bound_i,
    input logic                        seed_apply_o,
    input logic signed [FCW_WIDTH-1:0] rate_o,
    input logic                        symbol_valid_i,
    input logic                        waiting,
    input logic        [          5:0] seed_count_d,
    input logic                        seed_ready_q,
    input logic                        seed_block_done_q,
    input logic                        request_valid_o,
    input logic                        request_taken_i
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

  // WARM FORM
  // the form is the one sampled with the last reseed
  logic warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= 1'b0;
    end else if (reseed_i) begin
      warm_q <= warm_i;
    end
  end

  logic signed [FCW_WIDTH:0] bound_wide;
  logic signed [FCW_WIDTH:0] rate_wide;

  assign bound_wide = signed'({1'b0, rate_bound_i});
  assign rate_wide  = (FCW_WIDTH + 1)'(rate_o);

  assert property (seed_apply_o && warm_q |-> rate_wide <= bound_wide && rate_wide >= -bound_wide);

endmodule

bind bgl_crec_seed bgl_crec_seed_sva u_bgl_crec_seed_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .reseed_i         (reseed_i),
    .warm_i           (warm_i),
    .rate_bound_i     (rate_bound_i),
    .seed_apply_o     (seed_apply_o),
    .rate_o           (rate_o),
    .symbol_valid_i   (symbol_valid_i),
    .waiting          (seed_state_q == SEED_WAIT),
    .seed_count_d     (seed_count_d),
    .seed_ready_q     (seed_ready_q),
    .seed_block_done_q(seed_block_done_q),
    .request_valid_o  (request_valid_o),
    .request_taken_i  (request_taken_i)
);
