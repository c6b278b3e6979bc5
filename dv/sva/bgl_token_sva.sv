// Token stream grammar: START, BYTE x P, then END and a verdict or ABORT, or MISSING alone.
module bgl_token_sva
  import bgl_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   token_valid_i,
    input token_t token_i
);

  typedef enum logic [1:0] {
    GRAMMAR_IDLE,
    GRAMMAR_BURST,
    GRAMMAR_VERDICT
  } grammar_e;

  grammar_e    state_q;
  burst_desc_t desc_q;
  logic [10:0] bytes_q;
  logic [10:0] payload_bytes;

  assign payload_bytes = 11'({1'b0, desc_q.m_minus1} + 4'd1) * 11'(desc_q.n);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GRAMMAR_IDLE;
      bytes_q <= '0;
      desc_q  <= '0;
    end else if (token_valid_i) begin
      unique case (token_i.kind)
        TOK_START: begin
          state_q <= GRAMMAR_BURST;
          desc_q  <= token_i.desc;
          bytes_q <= '0;
        end
        TOK_BYTE: bytes_q <= bytes_q + 11'd1;
        TOK_END: state_q <= GRAMMAR_VERDICT;
        TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT: state_q <= GRAMMAR_IDLE;
        default: ;
      endcase
    end
  end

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

  // ORDER
  assert property (token_valid_i && (token_i.kind == TOK_START) |-> state_q == GRAMMAR_IDLE);
  assert property (token_valid_i && (token_i.kind == TOK_MISSING) |-> state_q == GRAMMAR_IDLE);
  assert property (token_valid_i && (token_i.kind == TOK_BYTE) |-> state_q == GRAMMAR_BURST);
  assert property (token_valid_i && (token_i.kind == TOK_END) |-> state_q == GRAMMAR_BURST);
  assert property (token_valid_i && (token_i.kind == TOK_ABORT) |-> state_q == GRAMMAR_BURST);
  assert property (token_valid_i && (token_i.kind inside {TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED})
                   |-> state_q == GRAMMAR_VERDICT);

  // COUNT AND IDENTITY
  assert property (token_valid_i && (token_i.kind == TOK_BYTE) |-> bytes_q < payload_bytes);
  assert property (token_valid_i && (token_i.kind == TOK_END) |-> bytes_q == payload_bytes);
  assert property (token_valid_i && (token_i.kind inside {TOK_END, TOK_ABORT, TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED})
                   |-> token_i.desc == desc_q);

  // KNOWN VALUES
  assert property (!$isunknown(token_valid_i));
  assert property (token_valid_i |-> !$isunknown(token_i.kind));

endmodule
