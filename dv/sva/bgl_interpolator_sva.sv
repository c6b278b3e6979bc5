// Interpolator strobe spacing, sequence numbers and slew checks.
module bgl_interpolator_sva
  import bgl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sample_valid_i,
    input logic                emit,
    input logic          [2:0] interval_q,
    input logic                re_valid,
    input logic                im_valid,
    input logic                interp_crec_valid_o,
    input symbol_t             interp_crec_symbol_o,
    input timing_phase_t       timing_phase_i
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

  seq_t expected_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_seq_q <= '0;
    end else if (interp_crec_valid_o) begin
      expected_seq_q <= expected_seq_q + 1'b1;
    end
  end

  // SYMBOL SPACING
  assert property (interp_crec_valid_o |=> !interp_crec_valid_o ##1 !interp_crec_valid_o);
  assert property (emit |=> !emit ##1 !emit);
  assert property (emit |-> sample_valid_i);
  assert property (interval_q >= 3'd3 && interval_q <= 3'd5);

  // SEQUENCE NUMBERS
  assert property (interp_crec_valid_o |-> interp_crec_symbol_o.seq == expected_seq_q);

  // RAILS AND KNOWN VALUES
  assert property (re_valid == im_valid);
  assert property (!$isunknown(interp_crec_valid_o));
  assert property (!$isunknown(timing_phase_i));
  assert property (interp_crec_valid_o |-> !$isunknown(interp_crec_symbol_o.seq));

endmodule

bind bgl_interpolator bgl_interpolator_sva u_bgl_interpolator_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .sample_valid_i      (sample_valid_i),
    .emit                (emit),
    .interval_q          (interval_q),
    .re_valid            (re_valid),
    .im_valid            (im_valid),
    .interp_crec_valid_o (interp_crec_valid_o),
    .interp_crec_symbol_o(interp_crec_symbol_o),
    .timing_phase_i      (timing_phase_i)
);
