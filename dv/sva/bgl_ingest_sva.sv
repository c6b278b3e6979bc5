// Checker of the ingest unit.
module bgl_ingest_sva
  import bgl_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               sample_valid_i,
    input logic               acq_ingest_reload_i,
    input logic               acq_ingest_trial_i,
    input logic               crec_ingest_lock_i,
    input logic               crec_ingest_decision_valid_i,
    input logic               decision_enable,
    input logic               decision_apply,
    input logic               gear_back,
    input logic               ingest_derot_valid_o,
    input logic               sample_blocked,
    input logic               ingest_acq_blocked_o,
    input logic signed [31:0] dc_re,
    input logic signed [31:0] dc_im,
    input logic signed [31:0] gain_q,
    input logic               gain_tag,
    input logic               dc_tag,
    input logic               dc_step,
    input logic        [ 3:0] dc_gear,
    input logic        [ 3:0] dc_shift,
    input logic        [ 3:0] dc_shift_cfg
);

  localparam logic signed [31:0] GAIN_MIN = -(32'sd1 <<< 29);
  localparam logic signed [31:0] GAIN_MAX = (32'sd12 <<< 27) - (32'sd1 <<< 12);

  // Checks start with the first reset, because the simulator may see a clock
  // edge on its random initial state before the testbench drives rst_ni.
  logic reset_seen;

  initial reset_seen = 1'b0;

  // also set by a clock edge in reset, for a reset that is low from time 0
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // OUTPUTS
  // a trial only clears the tag of the samples it passes on
  logic trial_at_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_at_sample_q <= 1'b0;
    end else if (sample_valid_i) begin
      trial_at_sample_q <= acq_ingest_trial_i;
    end
  end

  assert property (ingest_derot_valid_o |-> $past(sample_valid_i));
  assert property (sample_blocked == (ingest_acq_blocked_o && !trial_at_sample_q));

  // HOLD WHILE BLOCKED
  // a tagged sample takes no step, though a decided symbol may still step the estimate
  assert property (dc_tag && !decision_apply |=> $stable(dc_re) && $stable(dc_im));
  assert property (!dc_step && !decision_apply |=> $stable(dc_re) && $stable(dc_im));
  assert property (gain_tag |=> $stable(gain_q));

  // DECISION STEPS
  // Decided symbols step the estimate only with the carrier locked, no trial and the loop on,
  // whatever the carrier frequency, and each takes exactly six cycles from the port.
  logic [5:0] decision_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_pipe_q <= '0;
    end else begin
      decision_pipe_q <= {decision_pipe_q[4:0], crec_ingest_decision_valid_i};
    end
  end

  assert property (decision_enable == (crec_ingest_lock_i && !acq_ingest_trial_i && dc_shift != 4'd0));
  assert property (decision_apply |-> decision_enable && decision_pipe_q[5]);
  assert property (decision_apply |-> $past(decision_enable, 6));
  assert property (!decision_enable |-> !decision_apply);
  decision_step_taken :
  cover property (decision_apply);

  // DC LOOP GEARS
  // A sample step moves the gear up by at most one. The first decision step after reset drops
  // it back to 10, and no other step does.
  logic stepped_since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_since_reset <= 1'b0;
    end else if (decision_apply) begin
      stepped_since_reset <= 1'b1;
    end
  end

  assert property (dc_gear >= 4'd2 && dc_gear <= 4'd15);
  assert property (!dc_step && !gear_back |=> $stable(dc_gear));
  assert property (dc_step && !gear_back |=> (dc_gear == $past(
      dc_gear
  )) || (dc_gear == $past(
      dc_gear
  ) + 4'd1));
  assert property (gear_back == (decision_apply && !stepped_since_reset && dc_gear > 4'd10));
  assert property (gear_back |=> dc_gear == 4'd10);
  gear_back_taken :
  cover property (gear_back);
  assert property (dc_shift == dc_gear || dc_shift == $past(dc_shift_cfg));
  assert property (dc_shift <= dc_gear);

  // RANGES
  assert property (gain_q >= GAIN_MIN && gain_q <= GAIN_MAX);

endmodule

bind bgl_ingest bgl_ingest_sva u_bgl_ingest_sva (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .sample_valid_i              (sample_valid_i),
    .acq_ingest_reload_i         (acq_ingest_reload_i),
    .acq_ingest_trial_i          (acq_ingest_trial_i),
    .crec_ingest_lock_i          (crec_ingest_lock_i),
    .crec_ingest_decision_valid_i(crec_ingest_decision_valid_i),
    .decision_enable             (decision_enable),
    .decision_apply              (decision_apply),
    .gear_back                   (gear_back),
    .ingest_derot_valid_o        (ingest_derot_valid_o),
    .sample_blocked              (ingest_derot_sample_o.blocked),
    .ingest_acq_blocked_o        (ingest_acq_blocked_o),
    .dc_re                       (dc_q[0]),
    .dc_im                       (dc_q[1]),
    .gain_q                      (gain_q),
    .gain_tag                    (tag_g[7]),
    .dc_tag                      (tag_a1),
    .dc_step                     (dc_step),
    .dc_gear                     (gear_q),
    .dc_shift                    (dc_shift_q),
    .dc_shift_cfg                (cfg_i.dc_shift)
);
