// Frame parameter and tracker invariants of the deinterleaver write side.
module bgl_deinterleaver_write_sva
  import bgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              code_valid_q,
    input token_e            code_kind,
    input logic       [ 7:0] code_n,
    input logic       [ 5:0] code_p,
    input logic       [ 4:0] code_depth_q,
    input logic       [10:0] code_payload_q,
    input dil_frame_e        frame_state_q,
    input logic              in_frame,
    input logic              b_above,
    // the present mask and C of the open frame are checked at bank entry
    /* verilator lint_off UNUSEDSIGNAL */
    input dil_frame_t        frame_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ 4:0] frame_depth_q,
    input logic              load_params,
    input logic              burst_active_q,
    input logic       [10:0] burst_remaining_q,
    input logic              write_bank_close_valid_o,
    input logic              close_old,
    input logic              close_final
);

  // checks start at the first reset, so the random state before it is ignored
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // parameters taken by a frame
  a_load_code :
  assert property (load_params |->
      (code_p >= 6'(MIN_PARITY)) && (8'(code_p) < code_n) && ({3'd0, code_depth_q} <= code_n) &&
      (code_depth_q != '0) && (code_payload_q <= 11'(MAX_PAYLOAD_BYTES)))
  else $error("frame parameters outside p < n, D <= n, P <= 2040");

  // a later burst of the open frame carries the same code
  a_same_code :
  assert property (code_valid_q && (code_kind == TOK_START) && in_frame && b_above &&
                   (frame_state_q == DIL_FRAME_OPEN) |->
      (code_n == frame_q.n) && (code_p == frame_q.p) && (code_depth_q == frame_depth_q) &&
      (code_payload_q == frame_q.payload_bytes))
  else $error("burst start changes the code of the open frame");

  a_one_close :
  assert property (write_bank_close_valid_o |-> !(close_old && close_final))
  else $error("two frames closed in one cycle");

  a_burst_open :
  assert property (burst_active_q |-> frame_state_q == DIL_FRAME_OPEN)
  else $error("burst accepting bytes outside an open frame");

  a_burst_length :
  assert property (burst_active_q |-> burst_remaining_q <= frame_q.payload_bytes)
  else $error("burst byte count beyond the payload");

endmodule
