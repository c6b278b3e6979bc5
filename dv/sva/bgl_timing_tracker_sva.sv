// Timing tracker checks on the held phase used while the window expands after a restart.
module bgl_timing_tracker_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic restart_i,
    input logic prior_allow_i,
    input logic rate_load_i,
    input logic [19:0] rate_i,
    input logic measure_q,
    input logic slope_valid_q,
    input logic rate_set,
    input logic [31:0] rate_set_value,
    input logic gear_i,
    input logic phase_valid_q,
    input logic prior_active_q,
    input logic use_prior,
    input logic full_s2,
    input logic valid_s2,
    input logic valid_s6,
    input logic prior_s6,
    input logic jump_s6,
    input logic reject_prior,
    input logic lock_q,
    input logic [31:0] rate_q
);

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  // cycles since the last reset, to keep $past from reaching across one
  logic [1:0] history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history <= '0;
    end else if (history != '1) begin
      history <= history + 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed);

  // the held phase exists only after a restart of a tracker that had a phase
  assert property (restart_i |=> prior_active_q == $past(phase_valid_q && prior_allow_i));
  assert property (!phase_valid_q |-> !prior_active_q);

  // it serves the acquisition gear while the window is shorter than L, and
  // the rate is held while it does
  assert property (valid_s2 && use_prior |-> !gear_i && !full_s2);
  assert property (valid_s2 && (gear_i || full_s2) && !restart_i |=> !prior_active_q);
  assert property (valid_s6 && prior_s6 && !jump_s6 && !restart_i |=> rate_q == $past(rate_q));

  // the rate changes outside the loop only by a load at a restart or by the
  // cold slope, and a loaded rate is the stored one
  assert property (rate_set |-> (restart_i && rate_load_i) || (!restart_i && slope_valid_q));
  assert property (restart_i && rate_load_i |=> rate_q == {{12{$past(rate_i[19])}}, $past(rate_i)});
  assert property (slope_valid_q |-> history == '1 && $past(measure_q, 3));

  // a measured or loaded rate is the tracker rate in the next cycle, in
  // either gear
  assert property (rate_set |=> rate_q == $past(rate_set_value));

  // consecutive estimates that lock against a disagreeing held phase drop it
  // and move the tracker to the estimate
  assert property (reject_prior |=> lock_q && !prior_active_q);
  assert property (reject_prior |-> ##2 jump_s6);

endmodule

bind bgl_timing_tracker bgl_timing_tracker_sva u_bgl_timing_tracker_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .restart_i     (restart_i),
    .prior_allow_i (prior_allow_i),
    .rate_load_i   (rate_load_i),
    .rate_i        (rate_i),
    .measure_q     (measure_q),
    .slope_valid_q (slope_valid_q),
    .rate_set      (rate_set),
    .rate_set_value(rate_set_value),
    .gear_i        (gear_i),
    .phase_valid_q (phase_valid_q),
    .prior_active_q(prior_active_q),
    .use_prior     (use_prior),
    .full_s2       (full_s2),
    .valid_s2      (valid_s2),
    .valid_s6      (valid_s6),
    .prior_s6      (prior_s6),
    .jump_s6       (jump_s6),
    .reject_prior  (reject_prior),
    .lock_q        (lock_q),
    .rate_q        (rate_q)
);
