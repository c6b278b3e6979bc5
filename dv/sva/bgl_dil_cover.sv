// Cover points of the deinterleaver: depth limits, code changes against a drain, reset in a drain.
module bgl_dil_cover
  import bgl_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       tok_valid_i,
    input token_t                     tok_i,
    input logic                       cw_valid_o,
    input logic                       cw_ready_i,
    input cw_beat_t                   cw_o,
    input logic                       frame_overflow_o,
    input logic                       burst_dropped_o,
    input dil_bank_e  [DIL_BANKS-1:0] bank_state_q,
    input dil_frame_t [DIL_BANKS-1:0] bank_frame_q,
    input logic                       read_bank_start_valid
);

  default clocking @(posedge clk_i);
  endclocking

  // DEPTH LIMITS
  logic start;

  assign start = tok_valid_i && tok_i.kind == TOK_START;

  depth_1 :
  cover property (disable iff (!rst_ni) start && tok_i.desc.d_minus1 == 4'd0);
  depth_16 :
  cover property (disable iff (!rst_ni) start && tok_i.desc.d_minus1 == 4'd15);

  // CODE CHANGE AGAINST A DRAIN
  // a burst start whose code differs from the frame of the bank being read, or else waiting to be read
  logic       [ 1:0] draining;
  logic       [ 1:0] waiting;
  dil_frame_t        other;
  dil_frame_t        waiting_frame;
  logic       [ 7:0] codewords_out_q;
  logic              changed;
  logic              changed_from_waiting;
  logic       [15:0] codewords;

  for (genvar k = 0; k < DIL_BANKS; k++) begin : g_bank
    assign draining[k] = bank_state_q[k] == DIL_BANK_READ;
    assign waiting[k]  = bank_state_q[k] == DIL_BANK_READY;
  end

  assign other = (draining[1] || (!draining[0] && waiting[1])) ? bank_frame_q[1] : bank_frame_q[0];
  assign codewords = 16'(tok_i.desc.m_minus1 + 1) * 16'(tok_i.desc.d_minus1 + 1);
  assign changed   = start && (tok_i.desc.n != other.n || tok_i.desc.p != other.p
                               || codewords != 16'(other.codewords));

  // A closed frame waits only while the other bank is read, because an idle read side starts on
  // it in the next cycle, so the waiting frame is compared whatever the other bank does.
  assign waiting_frame = waiting[1] ? bank_frame_q[1] : bank_frame_q[0];
  assign changed_from_waiting = start && (|waiting) && (tok_i.desc.n != waiting_frame.n
      || tok_i.desc.p != waiting_frame.p || codewords != 16'(waiting_frame.codewords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codewords_out_q <= '0;
    end else if (read_bank_start_valid) begin
      codewords_out_q <= '0;
    end else if (cw_valid_o && cw_ready_i && cw_o.cw_last) begin
      codewords_out_q <= codewords_out_q + 8'd1;
    end
  end

  code_change_bank_waiting :
  cover property (disable iff (!rst_ni) changed_from_waiting);
  code_change_drain_first :
  cover property (disable iff (!rst_ni) changed && (|draining) && codewords_out_q == '0);
  code_change_drain_middle :
  cover property (disable iff (!rst_ni) changed && (|draining) && codewords_out_q != '0
                  && codewords_out_q + 8'd1 < other.codewords);
  code_change_drain_last :
  cover property (disable iff (!rst_ni) changed && (|draining)
                  && codewords_out_q + 8'd1 == other.codewords);

  // EVENTS
  frame_overflow :
  cover property (disable iff (!rst_ni) frame_overflow_o);
  burst_dropped :
  cover property (disable iff (!rst_ni) burst_dropped_o);

  // RESET
  reset_mid_drain :
  cover property (!rst_ni && $past(rst_ni) && $past(|draining));

endmodule

bind bgl_deinterleaver bgl_dil_cover u_dil_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .tok_valid_i          (tok_valid_i),
    .tok_i                (tok_i),
    .cw_valid_o           (cw_valid_o),
    .cw_ready_i           (cw_ready_i),
    .cw_o                 (cw_o),
    .frame_overflow_o     (frame_overflow_o),
    .burst_dropped_o      (burst_dropped_o),
    .bank_state_q         (bank_state_q),
    .bank_frame_q         (bank_frame_q),
    .read_bank_start_valid(read_bank_start_valid)
);
