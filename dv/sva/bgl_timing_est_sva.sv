// Timing estimator sequencing checks.
module bgl_timing_est_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        acq_timing_restart_i,
    input logic        estimate_start_s7,
    input logic        cordic_busy,
    input logic        estimate_valid_q,
    input logic [ 3:0] filled_q,
    input logic [ 5:0] segment_count_q,
    input logic [ 5:0] segment_last,
    input logic [ 9:0] window_symbols,
    input logic        squared_q,
    input logic        timing_acq_lock_o,
    input logic [17:0] timing_interp_phase_o
);

  // Checks start after reset has been seen at a clock edge, because two-state
  // simulation begins with random values and reset may be low from time 0.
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

  // one estimate at a time through the CORDIC and the tracker
  assert property (estimate_start_s7 && !acq_timing_restart_i |-> !cordic_busy);
  assert property (estimate_valid_q |=> !estimate_valid_q [* 16]);

  // WINDOW
  assert property (filled_q <= 4'd8);
  assert property (segment_count_q <= segment_last);

  // the envelope never changes inside a window
  assert property ((filled_q != 4'd0) || (segment_count_q != 6'd0) |=> $stable(squared_q));

  // every estimate spans at least 64 symbols and at most 512
  assert property (estimate_valid_q && !acq_timing_restart_i |-> window_symbols >= 10'd64 &&
                   window_symbols <= 10'd512);

  // a restart drops lock
  assert property (acq_timing_restart_i |-> ##2 !timing_acq_lock_o);

  // KNOWN VALUES
  assert property (!$isunknown(timing_interp_phase_o));
  assert property (!$isunknown(timing_acq_lock_o));

endmodule

bind bgl_timing_est bgl_timing_est_sva u_bgl_timing_est_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .acq_timing_restart_i (acq_timing_restart_i),
    .estimate_start_s7    (estimate_start_s7),
    .cordic_busy          (cordic_busy),
    .estimate_valid_q     (estimate_valid_q),
    .filled_q             (filled_q),
    .segment_count_q      (segment_count_q),
    .segment_last         (segment_last),
    .window_symbols       (window_symbols),
    .squared_q            (squared_q),
    .timing_acq_lock_o    (timing_acq_lock_o),
    .timing_interp_phase_o(timing_interp_phase_o)
);
