// FIFO occupancy and handshake checks.
module bgl_fifo_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          WIDTH-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          WIDTH-1:0] out_data_o,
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

  // ORDER
  // A reference copy of every entry pushed and not yet popped: each pop returns
  // its oldest entry, so nothing is lost, duplicated or reordered. It holds one
  // entry more than the FIFO, so an overfull FIFO shows as a count mismatch.
  logic        [WIDTH-1:0] shadow_q       [DEPTH+1];
  int unsigned             shadow_head_q;
  int unsigned             shadow_tail_q;
  int unsigned             shadow_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q  <= 0;
      shadow_tail_q  <= 0;
      shadow_count_q <= 0;
    end else begin
      if (push) begin
        shadow_q[shadow_tail_q] <= in_data_i;
        shadow_tail_q           <= (shadow_tail_q == DEPTH) ? 0 : shadow_tail_q + 1;
      end
      if (pop) begin
        shadow_head_q <= (shadow_head_q == DEPTH) ? 0 : shadow_head_q + 1;
      end
      shadow_count_q <= shadow_count_q + (push ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  assert property (count_o == shadow_count_q);
  assert property (pop |-> (shadow_count_q != 0) && (out_data_o == shadow_q[shadow_head_q]));

endmodule

bind bgl_fifo bgl_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bgl_fifo_sva (.*);
