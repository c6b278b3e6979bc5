// Proof harness of bgl_deinterleaver: a tracked byte and its erasure flag leave once, in codeword order.
module bgl_deinterleaver_formal
  import bgl_pkg::*;
#(
    parameter int unsigned SHORT_N = 3,  // the two codes of a frame, p = 2, m and D of 1 or 2
    parameter int unsigned LONG_N = 4,
    parameter bit UNVERIFIED = 1'b0,  // also send kind 7 as a verdict that keeps the burst
    parameter bit GAPS = 1'b1,  // pauses in the token stream, else a token every cycle
    parameter bit BACKSTOP = 1'b0  // frames cut short, and a free backstop expiry at their end
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          tok_valid_i,  // present the next token of the stream
    input logic   [ 7:0] data_i,
    input logic          erased_i,
    input logic          n_long_i,     // code of the next frame, taken at its burst 0
    input logic          m_long_i,
    input logic          d_long_i,
    input logic          missing_i,    // report the next burst missing instead of sending it
    input logic          cut_i,        // leave the frame's later bursts without a token
    input logic          expire_i,     // backstop expiry with the token of this cycle
    input token_e        verdict_i,
    input logic          cw_ready_i,
    input logic          track_i,      // follow the byte sent in this cycle
    input logic   [10:0] track_word_i  // macro word kept by the RAM stand-in
);

  localparam int unsigned FRAMES = 4;  // frame slots of the expected order, frames in flight fewer

  typedef enum logic [1:0] {
    STEP_START,
    STEP_BYTE,
    STEP_END,
    STEP_VERDICT
  } step_e;

  typedef struct packed {
    logic [7:0]  n;
    logic [5:0]  p;
    logic [7:0]  codewords;
    logic [10:0] payload_bytes;
  } code_t;

  // ---------------------------------------------------------------------------
  // TOKEN STREAM
  // ---------------------------------------------------------------------------
  // Whole frames of D bursts, each burst a start, P bytes, an end and its verdict,
  // or a missing-burst token after burst 0. Every frame takes the next counter and
  // its own code, so each frame is a code change. With BACKSTOP a frame can be cut
  // after any of its verdicts, and the next frame's start follows at once.
  step_e              step_q;
  burst_desc_t        desc_q;  // current frame, b of the current burst
  logic        [ 1:0] frame_q;  // frames started, modulo FRAMES
  logic        [ 1:0] out_frame_q;  // frame being read
  logic        [10:0] position_q;  // byte of the burst
  logic               sent_q;  // at least one frame started
  token_t             tok;
  burst_desc_t        desc;
  logic               new_frame;
  logic        [10:0] payload_bytes;
  logic               last_byte;
  logic               tok_valid;
  logic               cut;

  assign cut = BACKSTOP && cut_i && (step_q == STEP_START) && (desc_q.b != '0);
  assign new_frame = (step_q == STEP_START) && ((desc_q.b == '0) || cut);
  assign payload_bytes = 11'(desc.n) * (11'(desc.m_minus1) + 1'b1);
  assign last_byte = (position_q == payload_bytes - 1'b1);

  always_comb begin
    desc = desc_q;
    if (new_frame) begin
      desc.frame_count = sent_q ? desc_q.frame_count + 1'b1 : desc_q.frame_count;
      desc.b           = '0;
      desc.n           = n_long_i ? 8'(LONG_N) : 8'(SHORT_N);
      desc.p           = 6'(MIN_PARITY);
      desc.m_minus1    = 3'(m_long_i);
      desc.d_minus1    = 4'(d_long_i);
      desc.modulation  = MOD_QPSK;
    end

    tok             = '0;
    tok.desc        = desc;
    tok.data        = data_i;
    tok.erased      = erased_i;
    tok.reliability = '1;
    unique case (step_q)
      STEP_START:   tok.kind = (missing_i && !new_frame) ? TOK_MISSING : TOK_START;
      STEP_BYTE:    tok.kind = TOK_BYTE;
      STEP_END:     tok.kind = TOK_END;
      STEP_VERDICT: tok.kind = verdict_i;
      default:      tok.kind = TOK_ABORT;
    endcase
  end

  assign tok_valid = tok_valid_i || !GAPS;

  always_comb begin
    // at most two frames waiting to leave, so a new frame never needs a third bank
    if (new_frame && sent_q) begin
      assume (frame_q - out_frame_q < 2'd2);
    end
    if (step_q == STEP_VERDICT) begin
      assume (verdict_i == TOK_CLEAN || verdict_i == TOK_SLIPPED ||
              (UNVERIFIED && verdict_i == token_e'(3'd7)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= STEP_START;
      desc_q     <= '0;
      frame_q    <= '0;
      position_q <= '0;
      sent_q     <= 1'b0;
    end else if (tok_valid) begin
      desc_q <= desc;
      unique case (step_q)
        STEP_START: begin
          if (new_frame) begin
            frame_q <= sent_q ? frame_q + 1'b1 : frame_q;
            sent_q  <= 1'b1;
          end
          if (tok.kind == TOK_MISSING) begin
            desc_q.b <= (desc.b == desc.d_minus1) ? '0 : desc.b + 1'b1;
          end else begin
            step_q     <= STEP_BYTE;
            position_q <= '0;
          end
        end
        STEP_BYTE: begin
          position_q <= position_q + 1'b1;
          if (last_byte) begin
            step_q <= STEP_END;
          end
        end
        STEP_END: step_q <= STEP_VERDICT;
        default: begin
          step_q   <= STEP_START;
          desc_q.b <= (desc.b == desc.d_minus1) ? '0 : desc.b + 1'b1;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // BACKSTOP
  // ---------------------------------------------------------------------------
  // The backstop cannot count D (160 + 8P) symbols within the depth, so the proof
  // script drives the write side's expiry flop from here. It expires at the first
  // start after a cut, or at a verdict that ends its frame, and acts two cycles
  // later, in the decision stage of that token.
  logic expire;
  logic expire_presented_q;
  logic expire_q;
  logic expire_verdict_q;  // the last token was a verdict that met the backstop
  (* keep *)
  logic backstop_expired;

  assign expire = BACKSTOP && expire_i;
  assign backstop_expired = expire_q;

  always_comb begin
    if (expire) begin
      assume (tok_valid && ((step_q == STEP_START && cut) || step_q == STEP_VERDICT));
    end
    if (expire_verdict_q && step_q == STEP_START) begin
      assume (new_frame);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_presented_q <= 1'b0;
      expire_q           <= 1'b0;
      expire_verdict_q   <= 1'b0;
    end else begin
      expire_presented_q <= expire;
      expire_q           <= expire_presented_q;
      if (tok_valid) begin
        expire_verdict_q <= expire && (step_q == STEP_VERDICT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DEINTERLEAVER
  // ---------------------------------------------------------------------------
  logic     cw_valid;
  cw_beat_t cw;
  logic     frame_overflow;
  logic     burst_dropped;
  logic     busy;

  bgl_deinterleaver u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .symbol_i        (1'b0),
      .tok_valid_i     (tok_valid),
      .tok_i           (tok),
      .cw_valid_o      (cw_valid),
      .cw_ready_i      (cw_ready_i),
      .cw_o            (cw),
      .frame_overflow_o(frame_overflow),
      .burst_dropped_o (burst_dropped),
      .busy_o          (busy)
  );

  // RESET AT START, THEN NONE
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);

    // streams that find a bank for every frame; a dropped frame leaves nothing
    assume (!frame_overflow);
  end

  // ---------------------------------------------------------------------------
  // EXPECTED FRAMES
  // ---------------------------------------------------------------------------
  code_t [FRAMES-1:0] code_q;

  always_ff @(posedge clk_i) begin
    if (tok_valid && new_frame) begin
      code_q[sent_q?frame_q+1'b1 : frame_q] <= '{
          n: desc.n,
          p: desc.p,
          codewords: 8'(desc.m_minus1 + 1'b1) * 8'(desc.d_minus1 + 1'b1),
          payload_bytes: payload_bytes
      };
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKED BYTE
  // ---------------------------------------------------------------------------
  logic        tracked_q;
  logic        verdict_due_q;  // its burst is still waiting for the verdict
  logic [ 1:0] tracked_frame_q;
  logic [ 4:0] tracked_addr_q;  // frame address b * P + position
  logic [ 7:0] tracked_data_q;
  logic        tracked_erased_q;
  logic        seen_q;
  logic [14:0] byte_addr;

  assign byte_addr = 15'(5'(desc.b) * 5'(payload_bytes) + 5'(position_q));

  // word kept by the RAM stand-in, held from reset
  logic [10:0] track_word_q;

  always_ff @(posedge clk_i) begin
    track_word_q <= track_word_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (track_word_i == track_word_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q        <= 1'b0;
      verdict_due_q    <= 1'b0;
      tracked_frame_q  <= '0;
      tracked_addr_q   <= '0;
      tracked_data_q   <= '0;
      tracked_erased_q <= 1'b0;
    end else if (tok_valid) begin
      if (!tracked_q && track_i && step_q == STEP_BYTE && byte_addr[12:2] == track_word_i) begin
        tracked_q        <= 1'b1;
        verdict_due_q    <= 1'b1;
        tracked_frame_q  <= frame_q;
        tracked_addr_q   <= byte_addr[4:0];
        tracked_data_q   <= data_i;
        tracked_erased_q <= erased_i;
      end
      if (verdict_due_q && step_q == STEP_VERDICT) begin
        verdict_due_q <= 1'b0;
        // a verdict that meets the backstop is not taken
        if (verdict_i == TOK_SLIPPED || expire) begin
          tracked_data_q   <= '0;
          tracked_erased_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT WALK
  // ---------------------------------------------------------------------------
  logic  [7:0] out_byte_q;  // byte i of the codeword
  logic  [7:0] out_cw_q;  // codeword c of the frame
  logic  [4:0] out_addr;
  logic        out_take;
  code_t       out_code;
  logic        frame_done;

  assign out_take = cw_valid && cw_ready_i;
  assign out_code = code_q[out_frame_q];
  assign out_addr = 5'(out_byte_q) * 5'(out_code.codewords) + 5'(out_cw_q);
  assign frame_done = out_take && (out_byte_q == out_code.n - 1'b1) &&
      (out_cw_q == out_code.codewords - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_frame_q <= '0;
      out_byte_q  <= '0;
      out_cw_q    <= '0;
      seen_q      <= 1'b0;
    end else if (out_take) begin
      if (out_byte_q == out_code.n - 1'b1) begin
        out_byte_q <= '0;
        out_cw_q   <= frame_done ? '0 : out_cw_q + 1'b1;
      end else begin
        out_byte_q <= out_byte_q + 1'b1;
      end
      if (frame_done) begin
        out_frame_q <= out_frame_q + 1'b1;
      end
      if (tracked_q && out_frame_q == tracked_frame_q && out_addr == tracked_addr_q) begin
        seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DELIVERY
  // ---------------------------------------------------------------------------
  // A frame is closed at the latest by the next frame's start or by its last
  // verdict. While the next frame to leave is closed, cw_valid stays low for
  // fewer than READ_LIMIT cycles in a row, so a frame whose bank is never closed
  // fails within the depth.
  localparam int unsigned READ_LIMIT = 8;

  logic [FRAMES-1:0] closed_q;
  logic [       3:0] starve_q;
  logic              last_verdict;

  assign last_verdict = (step_q == STEP_VERDICT) && (desc_q.b == desc_q.d_minus1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      starve_q <= '0;
    end else begin
      if (tok_valid && new_frame && sent_q) begin
        closed_q[frame_q]      <= 1'b1;
        closed_q[frame_q+1'b1] <= 1'b0;
      end else if (tok_valid && last_verdict) begin
        closed_q[frame_q] <= 1'b1;
      end
      if (cw_valid || !closed_q[out_frame_q]) begin
        starve_q <= '0;
      end else if (starve_q != '1) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // frames leave in the order they came, each as the walk of its own code
      if (cw_valid) begin
        assert (sent_q && out_frame_q != frame_q + 1'b1);
        assert (cw.n == out_code.n && cw.p == out_code.p);
        assert (cw.cw_first == (out_byte_q == '0));
        assert (cw.cw_last == (out_byte_q == out_code.n - 1'b1));
        assert (cw.frame_first == (out_cw_q == '0));
      end

      // the tracked byte leaves once, at its codeword position, with its flag
      if (out_take && tracked_q && out_frame_q == tracked_frame_q &&
          out_addr == tracked_addr_q) begin
        assert (!seen_q);
        assert (!verdict_due_q);
        assert (cw.data == tracked_data_q && cw.erased == tracked_erased_q);
      end
      if (frame_done && tracked_q && out_frame_q == tracked_frame_q) begin
        assert (seen_q || out_addr == tracked_addr_q);
      end

      // a closed frame next in line starts to leave
      assert (starve_q < 4'(READ_LIMIT));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{burst_dropped, busy};

endmodule
