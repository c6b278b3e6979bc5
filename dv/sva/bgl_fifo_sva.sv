// FIFO occupancy and handshake checks.
module bgl_fifo_sva #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);

  default clocking @(posedge clk_i);
  endclocking

  // A reset held from time zero has no edge, so the flops take it at the
  // first clock edge. The checks start once a reset has been seen there.
  logic reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !reset_seen_q);

  // OCCUPANCY
  assert property (count_o <= DEPTH);
  assert property (out_valid_o == (count_o != 0));
  assert property (in_ready_o == (count_o != DEPTH));

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  assert property (push && !pop |=> count_o == $past(count_o) + 1);
  assert property (!push && pop |=> count_o == $past(count_o) - 1);

endmodule

bind bgl_fifo bgl_fifo_sva #(.DEPTH(DEPTH)) u_bgl_fifo_sva (.*);
