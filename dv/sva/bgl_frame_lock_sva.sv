// Frame sync lock control checks: verdict order and the held missing tokens.
module bgl_frame_lock_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       restart_i,
    input logic       verdict_pending_q,
    input logic [3:0] held_count_q,
    input logic       missing_token,
    input logic       hold,
    input logic       verdict_valid_o,
    input logic       missing_valid_o
);

  // checks start once a reset has been seen, not from the random initial state
  logic reset_seen = 1'b0;

  // also set by a clock edge in reset, for a reset that is low from time 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // A MISSING token never overtakes the verdict of an earlier burst. At a
  // blocked UW both leave in one cycle, the verdict first by its queue port.
  assert property (missing_valid_o |-> !verdict_pending_q || verdict_valid_o);

  // the held count never wraps
  assert property (missing_token && hold |-> held_count_q != 4'hF);

  // no verdict stays pending across a restart
  assert property (restart_i |=> !verdict_pending_q);

endmodule

bind bgl_frame_lock bgl_frame_lock_sva u_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .restart_i        (restart_i),
    .verdict_pending_q(verdict_pending_q),
    .held_count_q     (held_count_q),
    .missing_token    (missing_token),
    .hold             (hold),
    .verdict_valid_o  (verdict_valid_o),
    .missing_valid_o  (missing_valid_o)
);
