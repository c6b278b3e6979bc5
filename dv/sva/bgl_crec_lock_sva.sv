// Carrier lock detector hysteresis: lock changes only after enough windows on the other side.
module bgl_crec_lock_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] enter_i,
    input logic [3:0] leave_i,
    input logic       clear_i,
    input logic       window_done,
    input logic       above,
    input logic       lock_q,
    input logic [7:0] history_q,
    input logic       steady_o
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

  // consecutive window verdicts on each side of the threshold
  logic [4:0] above_run_q;
  logic [4:0] below_run_q;
  logic [4:0] enter_windows;
  logic [4:0] leave_windows;

  assign enter_windows = (enter_i == '0) ? 5'd1 : 5'(enter_i);
  assign leave_windows = (leave_i == '0) ? 5'd1 : 5'(leave_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_run_q <= '0;
      below_run_q <= '0;
    end else if (clear_i) begin
      above_run_q <= '0;
      below_run_q <= '0;
    end else if (window_done) begin
      above_run_q <= above ? ((above_run_q == '1) ? above_run_q : above_run_q + 1'b1) : '0;
      below_run_q <= above ? '0 : ((below_run_q == '1) ? below_run_q : below_run_q + 1'b1);
    end
  end

  // lock moves only at the end of a window or on a clear
  assert property (lock_q != $past(lock_q) |-> $past(window_done || clear_i));

  // ENTER AND LEAVE COUNTS
  assert property ($rose(lock_q) |-> above_run_q >= enter_windows);
  assert property ($fell(lock_q) && !$past(clear_i) |-> below_run_q >= leave_windows);
  assert property (clear_i |=> !lock_q);

  // STEADY LOCK
  assert property (steady_o |-> lock_q && ($countones(history_q) >= 6));
  assert property (lock_q && ($countones(history_q) >= 6) |-> steady_o);
  assert property (clear_i |=> history_q == '0 && !steady_o);
  assert property (window_done && !clear_i |=> history_q == {$past(history_q[6:0]), $past(above)});

  // KNOWN VALUES
  assert property (!$isunknown(lock_q));
  assert property (!$isunknown(steady_o));

endmodule

bind bgl_crec_lock bgl_crec_lock_sva u_bgl_crec_lock_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enter_i    (enter_i),
    .leave_i    (leave_i),
    .clear_i    (clear_i),
    .window_done(window_done),
    .above      (above),
    .lock_q     (lock_q),
    .history_q  (history_q),
    .steady_o   (steady_o)
);
