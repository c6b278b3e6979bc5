// Frame parameter and tracker invariants of the deinterleaver write side.
module bgl_deinterleaver_write_sva
  import bgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              code_valid_q,
    input token_e            code_kind,
    input logic       [11:0] code_frame_count,
    input logic       [ 7:0] code_n,
    input logic       [ 5:0] code_p,
    input logic       [ 3:0] code_b,
    input logic       [ 4:0] code_depth_q,
    input logic       [10:0] code_payload_q,
    input dil_frame_e        frame_state_q,
    input dil_frame_e        frame_state_d,
    input logic       [11:0] frame_count_q,
    input logic              in_frame,
    input logic       [15:0] frame_verdict_q,
    input logic              b_above,
    // the present mask and C of the open frame are checked at bank entry
    /* verilator lint_off UNUSEDSIGNAL */
    input dil_frame_t        frame_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ 4:0] frame_depth_q,
    input logic              frame_bank_q,
    input logic              load_params,
    input logic              burst_active_q,
    input logic       [10:0] burst_remaining_q,
    input logic              write_bank_open_valid_o,
    input logic              write_bank_open_bank_o,
    input logic              write_bank_close_valid_o,
    input logic              write_bank_close_bank_o,
    // only the present mask of a closing frame is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dil_frame_t        write_bank_close_frame_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              close_old,
    input logic              close_final,
    input logic              backstop_reload,
    input logic              backstop_symbol_q,
    input logic       [19:0] backstop_symbols_q,
    input logic       [19:0] backstop_limit_q,
    input logic              backstop_load_q,
    input logic              backstop_close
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

  // CLOSES
  // The old frame and the new one can both close in one cycle (a new frame's only
  // burst reported missing), but only one of them may hold a bank. A start or a
  // missing burst of another counter that is not behind replaces the live frame.
  localparam int unsigned CLOSED_FRAMES = 16;

  logic        frame_live;
  logic        close_old_bank;
  logic        close_new_bank;
  logic [11:0] count_gap;
  logic        new_frame;
  logic        takeover;

  assign frame_live = (frame_state_q == DIL_FRAME_OPEN) || (frame_state_q == DIL_FRAME_PENDING) ||
                      (frame_state_q == DIL_FRAME_DROPPED);
  assign close_old_bank = close_old && (frame_state_q == DIL_FRAME_OPEN);
  assign close_new_bank = close_final && (frame_state_d == DIL_FRAME_OPEN);
  assign count_gap = frame_count_q - code_frame_count;
  assign new_frame = code_valid_q && (code_kind inside {TOK_START, TOK_MISSING}) &&
                     (count_gap >= 12'(CLOSED_FRAMES));
  assign takeover = new_frame && frame_live;

  a_one_close :
  assert property (!(close_old_bank && close_new_bank))
  else $error("two banks closed in one cycle");

  a_takeover_closes :
  assert property (takeover |-> close_old && ((frame_state_q != DIL_FRAME_OPEN) ||
      (write_bank_close_valid_o && (write_bank_close_bank_o == frame_bank_q))))
  else $error("live frame left open when the next frame took over");

  // a frame closed early keeps only the bursts whose verdict has come
  logic [15:0] verdict_seen;

  assign verdict_seen = frame_verdict_q | ((code_valid_q && in_frame &&
                                            (code_kind inside {TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT})) ?
                                           (16'd1 << code_b) : '0);

  a_close_unchecked :
  assert property (write_bank_close_valid_o && close_old |->
      (write_bank_close_frame_o.present & ~verdict_seen) == '0)
  else $error("burst without a verdict read as received");

  a_burst_open :
  assert property (burst_active_q |-> frame_state_q == DIL_FRAME_OPEN)
  else $error("burst accepting bytes outside an open frame");

  // BACKSTOP
  // The count moves by the symbol pulses alone, from the token that opened the
  // frame, and a frame is closed by it no earlier than its all-BPSK length.
  logic [19:0] backstop_expected;

  assign backstop_expected = 20'(frame_depth_q) *
                             (20'(UW_LENGTH + HEADER_SYMBOLS) + 20'({frame_q.payload_bytes, 3'd0}));

  a_backstop_count :
  assert property (!backstop_reload && frame_live && (backstop_symbols_q != '1) |=>
      backstop_symbols_q == $past(
      backstop_symbols_q
  ) + 20'($past(
      backstop_symbol_q
  )))
  else $error("backstop count moved without a symbol pulse");

  a_backstop_limit :
  assert property ((frame_state_q != DIL_FRAME_NONE) && !backstop_load_q && !$past(
      backstop_reload
  ) |-> backstop_limit_q == backstop_expected)
  else $error("backstop limit is not D * (160 + 8 * m * n)");

  a_backstop_close :
  assert property (backstop_close |-> backstop_symbols_q >= backstop_expected)
  else $error("backstop closed a frame before its all-BPSK length");

  // an expired backstop closes the live frame and its bank, whatever token comes in that cycle
  a_backstop_closes :
  assert property (backstop_close |-> close_old && ((frame_state_q != DIL_FRAME_OPEN) ||
      (write_bank_close_valid_o && (write_bank_close_bank_o == frame_bank_q))))
  else $error("frame left open after its backstop expired");

  // the next frame's token decided in the cycle of the close, or one cycle either side
  start_at_backstop :
  cover property (backstop_close && new_frame && (code_kind == TOK_START));
  missing_at_backstop :
  cover property (backstop_close && new_frame && (code_kind == TOK_MISSING));
  token_before_backstop :
  cover property (takeover && !backstop_close && !backstop_load_q &&
                  (backstop_symbols_q >= backstop_limit_q));
  token_after_backstop :
  cover property (new_frame && $past(backstop_close));

  // BANK OWNER
  // The write side holds at most one bank, and only for the open frame, so no
  // bank is left filling for a frame that the tracker has left.
  logic held_q;
  logic held_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_bank_q <= 1'b0;
    end else if (write_bank_open_valid_o) begin
      held_q      <= 1'b1;
      held_bank_q <= write_bank_open_bank_o;
    end else if (write_bank_close_valid_o) begin
      held_q <= 1'b0;
    end
  end

  a_open_one_bank :
  assert property (write_bank_open_valid_o |-> !held_q || write_bank_close_valid_o)
  else $error("bank taken while the last frame's bank is still filling");

  a_close_held :
  assert property (write_bank_close_valid_o |-> held_q && (write_bank_close_bank_o == held_bank_q))
  else $error("bank closed that the write side does not hold");

  a_held_open :
  assert property (held_q == (frame_state_q == DIL_FRAME_OPEN))
  else $error("bank held by no open frame, or open frame without a bank");

  a_held_bank :
  assert property (held_q |-> frame_bank_q == held_bank_q)
  else $error("open frame writes a bank it does not hold");

  a_burst_length :
  assert property (burst_active_q |-> burst_remaining_q <= frame_q.payload_bytes)
  else $error("burst byte count beyond the payload");

endmodule
