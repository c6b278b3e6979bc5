// Frame sync lock control checks: verdict order and the held missing tokens.
module bgl_frame_lock_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       restart_i,
    input logic       verdict_pending_q,
    input logic [3:0] held_count_q,
    input logic       missing_token,
    input logic       accept,
    input logic       set_missed,
    input logic       next_set,
    input logic       early_step,
    input logic [1:0] early_set_q,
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

  // A UW of the next candidate set ends the open set with a miss. No verdict
  // is open then, because every flywheel search follows a miss or a failed
  // header, so its missing token is held behind a deferred verdict or sent.
  assert property (set_missed |-> accept && (!verdict_pending_q || (held_count_q != '0)));

  // At most two candidate sets are open, so the early list runs at most one
  // set ahead of the oldest one, or two while it waits.
  assert property (next_set |-> early_set_q != 2'd0);
  assert property (early_step |-> early_set_q != 2'd2);
  assert property (early_set_q != 2'd3);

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
    .accept           (accept),
    .set_missed       (set_missed),
    .next_set         (next_set),
    .early_step       (early_step),
    .early_set_q      (early_set_q),
    .hold             (hold),
    .verdict_valid_o  (verdict_valid_o),
    .missing_valid_o  (missing_valid_o)
);
