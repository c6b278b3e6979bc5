// Cover points of frame sync: modulations, verdict kinds, slips and blockage in the unique word.
module bgl_frame_cover
  import bgl_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          symbol_valid_i,
    input demap_symbol_t symbol_i,
    input logic          fs_tok_valid_o,
    input token_t        fs_tok_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic start;
  logic slipped;

  assign start   = fs_tok_valid_o && fs_tok_o.kind == TOK_START;
  assign slipped = fs_tok_valid_o && fs_tok_o.kind == TOK_SLIPPED;

  // MODULATIONS
  burst_bpsk :
  cover property (start && fs_tok_o.desc.modulation == MOD_BPSK);
  burst_qpsk :
  cover property (start && fs_tok_o.desc.modulation == MOD_QPSK);
  burst_8psk :
  cover property (start && fs_tok_o.desc.modulation == MOD_8PSK);

  // VERDICT KINDS
  verdict_clean :
  cover property (fs_tok_valid_o && fs_tok_o.kind == TOK_CLEAN);
  verdict_slipped :
  cover property (slipped);
  verdict_missing :
  cover property (fs_tok_valid_o && fs_tok_o.kind == TOK_MISSING);
  verdict_abort :
  cover property (fs_tok_valid_o && fs_tok_o.kind == TOK_ABORT);

  // CORNER CASES
  slip_8psk :
  cover property (slipped && fs_tok_o.desc.modulation == MOD_8PSK);

  // a blocked symbol inside the unique word after an unblocked one
  logic last_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_blocked_q <= 1'b0;
    end else if (symbol_valid_i) begin
      last_blocked_q <= symbol_i.blocked;
    end
  end

  blockage_in_unique_word :
  cover property (symbol_valid_i && symbol_i.section == SEC_UW && symbol_i.blocked && !last_blocked_q);

endmodule

bind bgl_frame_sync bgl_frame_cover u_frame_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .symbol_valid_i(symbol_valid_i),
    .symbol_i      (symbol_i),
    .fs_tok_valid_o(fs_tok_valid_o),
    .fs_tok_o      (fs_tok_o)
);
