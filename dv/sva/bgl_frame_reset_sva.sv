// Flag outputs of the header units are low while their reset is held.
module bgl_frame_reset_sva #(
    parameter int unsigned FLAGS = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [FLAGS-1:0] flags_i
);

  // Sampled on the clock during reset, so an output reset to the wrong value
  // is seen before the first symbol arrives. A reset that is low from time 0
  // has no falling edge and takes effect at the first clock edge, so the check
  // starts one edge into reset.
  logic reset_edge_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_edge_seen <= !rst_ni;
  end

  assert property (@(posedge clk_i) !rst_ni && reset_edge_seen |-> flags_i == '0);

endmodule

bind bgl_golay_dec bgl_frame_reset_sva #(
    .FLAGS(1)
) u_reset_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flags_i(decoded_valid_o)
);

bind bgl_frame_header bgl_frame_reset_sva #(
    .FLAGS(3)
) u_reset_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flags_i({result_valid_o, result_ok_o, open_valid_o})
);
