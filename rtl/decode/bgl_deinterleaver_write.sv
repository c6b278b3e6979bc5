// Frame identity, burst bookkeeping and bank requests of the deinterleaver write side.
module bgl_deinterleaver_write
  import bgl_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            symbol_i,
    // token stream
    input  logic                            tok_valid_i,
    // reliability and modulation are not needed after frame sync
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                          tok_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // bank handoff
    input  logic       [     DIL_BANKS-1:0] bank_write_free_i,
    output logic                            write_bank_open_valid_o,
    output logic                            write_bank_open_bank_o,
    output logic                            write_bank_close_valid_o,
    output logic                            write_bank_close_bank_o,
    output dil_frame_t                      write_bank_close_frame_o,
    // bytes to the packer
    output logic                            write_pack_byte_valid_o,
    output logic                            write_pack_flush_o,
    output logic                            write_pack_clear_o,
    output logic                            write_pack_bank_o,
    output logic       [DIL_ADDR_WIDTH-1:0] write_pack_addr_o,
    output logic       [               7:0] write_pack_data_o,
    output logic                            write_pack_erased_o,
    // events
    output logic                            frame_overflow_o,
    output logic                            burst_dropped_o
);

  localparam int unsigned CLOSED_FRAMES = 16;  // counters 1 to 15 behind the last frame
  localparam int unsigned BURST_OVERHEAD = UW_LENGTH + HEADER_SYMBOLS;
  localparam int unsigned BURST_SYMBOLS_WIDTH = 15;
  localparam int unsigned BACKSTOP_WIDTH = 20;
  localparam int unsigned PAYLOAD_WIDTH = 11;

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  // fields of a token used after frame sync
  typedef struct packed {
    token_e      kind;
    logic [11:0] frame_count;
    logic [3:0]  b;
    logic [7:0]  n;
    logic [5:0]  p;
    logic [7:0]  data;
    logic        erased;
  } dil_token_t;

  logic             in_valid_q;
  dil_token_t       in_tok_q;
  logic       [3:0] in_m_q;
  logic       [4:0] in_depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= tok_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i) begin
      in_tok_q.kind        <= tok_i.kind;
      in_tok_q.frame_count <= tok_i.desc.frame_count;
      in_tok_q.b           <= tok_i.desc.b;
      in_tok_q.n           <= tok_i.desc.n;
      in_tok_q.p           <= tok_i.desc.p;
      in_tok_q.data        <= tok_i.data;
      in_tok_q.erased      <= tok_i.erased;
      in_m_q               <= {1'b0, tok_i.desc.m_minus1} + 4'd1;
      in_depth_q           <= {1'b0, tok_i.desc.d_minus1} + 5'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // CODE SIZES
  // ---------------------------------------------------------------------------
  // header validity keeps P = m * n within 2040
  logic                           code_valid_q;
  dil_token_t                     code_tok_q;
  logic       [              4:0] code_depth_q;
  logic       [PAYLOAD_WIDTH-1:0] code_payload_q;  // P = m * n
  logic       [              7:0] code_codewords_q;  // C = m * D
  logic       [PAYLOAD_WIDTH-1:0] payload_product;
  logic       [              7:0] codeword_product;

  assign payload_product  = {7'd0, in_m_q} * {3'd0, in_tok_q.n};
  assign codeword_product = {4'd0, in_m_q} * {3'd0, in_depth_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
    end else begin
      code_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      code_tok_q       <= in_tok_q;
      code_depth_q     <= in_depth_q;
      code_payload_q   <= payload_product;
      code_codewords_q <= codeword_product;
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKER STATE
  // ---------------------------------------------------------------------------
  dil_frame_e                      frame_state_q;
  dil_frame_e                      frame_state_d;
  logic       [              11:0] frame_count_q;
  logic       [              11:0] frame_count_d;
  logic       [               3:0] frame_last_b_q;
  logic       [               3:0] frame_last_b_d;
  logic                            frame_bank_q;
  logic                            frame_bank_d;
  dil_frame_t                      frame_q;
  dil_frame_t                      frame_d;
  logic       [              15:0] frame_verdict_q;
  logic       [               4:0] frame_depth_q;  // D
  logic       [               4:0] frame_depth_d;
  logic       [              15:0] frame_verdict_d;

  logic                            burst_active_q;
  logic                            burst_active_d;
  logic       [               3:0] burst_b_q;
  logic       [               3:0] burst_b_d;
  logic       [DIL_ADDR_WIDTH-1:0] burst_addr_q;
  logic       [DIL_ADDR_WIDTH-1:0] burst_addr_d;
  logic       [ PAYLOAD_WIDTH-1:0] burst_remaining_q;
  logic       [ PAYLOAD_WIDTH-1:0] burst_remaining_d;

  logic                            backstop_expired_q;
  logic                            backstop_restart;
  logic                            backstop_reload;

  // ---------------------------------------------------------------------------
  // TOKEN CLASSIFICATION
  // ---------------------------------------------------------------------------
  logic                            frame_live;
  logic                            backstop_close;
  logic                            live_seen;
  dil_frame_e                      state_seen;
  logic                            same_count;
  logic       [              11:0] count_gap;
  logic                            frame_behind;
  logic                            known_closed;
  logic                            in_frame;
  logic                            b_above;
  logic                            b_in_depth;
  logic       [              15:0] b_onehot;
  logic                            bank_available;
  logic                            bank_choice;
  logic                            burst_live;
  logic                            burst_match;

  assign frame_live = (frame_state_q == DIL_FRAME_OPEN) ||
                      (frame_state_q == DIL_FRAME_PENDING) ||
                      (frame_state_q == DIL_FRAME_DROPPED);

  // The backstop acts before the token of the same cycle. A new frame's token
  // closes the live frame even in the cycle in which its backstop expires.
  assign backstop_close = frame_live && backstop_expired_q;
  assign live_seen = frame_live && !backstop_close;
  assign state_seen = backstop_close ? DIL_FRAME_CLOSED : frame_state_q;

  assign same_count = (code_tok_q.frame_count == frame_count_q);
  assign count_gap = frame_count_q - code_tok_q.frame_count;
  assign frame_behind = (frame_state_q != DIL_FRAME_NONE) && (count_gap != '0) &&
                        (count_gap < 12'(CLOSED_FRAMES));
  assign known_closed = frame_behind || (same_count && (state_seen == DIL_FRAME_CLOSED));
  assign in_frame = live_seen && same_count;
  assign b_above = (code_tok_q.b > frame_last_b_q);
  assign b_in_depth = ({1'b0, code_tok_q.b} < frame_depth_q);
  assign b_onehot = 16'd1 << code_tok_q.b;

  assign bank_available = |bank_write_free_i;
  assign bank_choice = !bank_write_free_i[0];

  assign burst_live = burst_active_q && !backstop_close;
  assign burst_match = same_count && (code_tok_q.b == burst_b_q);

  // ---------------------------------------------------------------------------
  // TRACKER UPDATE
  // ---------------------------------------------------------------------------
  logic                      close_old;  // the live frame closes
  logic                      load_params;  // parameters from this token
  logic                      take_bank;  // a burst start needs a bank
  logic                      start_burst;
  logic [              15:0] present_upd;
  logic [              15:0] depth_mask;
  logic [              15:0] closing_verdict;
  logic                      verdict_complete;
  logic                      close_final;
  logic [DIL_ADDR_WIDTH-1:0] start_base;
  logic                      overflow_d;
  logic                      dropped_d;
  logic                      pack_byte_d;
  logic                      pack_flush_d;
  logic                      pack_clear_d;

  always_comb begin
    frame_state_d     = state_seen;
    frame_count_d     = frame_count_q;
    frame_last_b_d    = frame_last_b_q;
    frame_bank_d      = frame_bank_q;
    frame_verdict_d   = frame_verdict_q;
    burst_active_d    = burst_live;
    burst_b_d         = burst_b_q;
    burst_addr_d      = burst_addr_q;
    burst_remaining_d = burst_remaining_q;
    present_upd       = frame_q.present;
    close_old         = backstop_close;
    load_params       = 1'b0;
    take_bank         = 1'b0;
    start_burst       = 1'b0;
    backstop_restart  = 1'b0;
    overflow_d        = 1'b0;
    dropped_d         = 1'b0;
    pack_byte_d       = 1'b0;
    pack_flush_d      = 1'b0;
    pack_clear_d      = 1'b0;

    // token
    if (code_valid_q) begin
      unique case (code_tok_q.kind)
        TOK_START: begin
          if (known_closed) begin
            dropped_d = 1'b1;
          end else if (in_frame && !b_above) begin
            dropped_d     = 1'b1;
            close_old     = 1'b1;
            frame_state_d = DIL_FRAME_CLOSED;
          end else if (in_frame) begin
            frame_last_b_d = code_tok_q.b;
            if (state_seen == DIL_FRAME_PENDING) begin
              load_params = 1'b1;
              take_bank   = 1'b1;
            end else if (state_seen == DIL_FRAME_OPEN) begin
              start_burst = 1'b1;
            end
          end else begin
            close_old        = frame_live;
            frame_count_d    = code_tok_q.frame_count;
            frame_last_b_d   = code_tok_q.b;
            frame_verdict_d  = '0;
            load_params      = 1'b1;
            take_bank        = 1'b1;
            backstop_restart = 1'b1;
          end
        end

        TOK_MISSING: begin
          if (in_frame) begin
            if (b_in_depth) begin
              frame_verdict_d = frame_verdict_q | b_onehot;
            end
            if (b_above) begin
              frame_last_b_d = code_tok_q.b;
            end
          end else if (!known_closed) begin
            close_old        = frame_live;
            frame_state_d    = DIL_FRAME_PENDING;
            frame_count_d    = code_tok_q.frame_count;
            frame_last_b_d   = code_tok_q.b;
            frame_verdict_d  = ({1'b0, code_tok_q.b} < code_depth_q) ? b_onehot : '0;
            load_params      = 1'b1;
            backstop_restart = 1'b1;
          end
        end

        TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT: begin
          if (in_frame && b_in_depth) begin
            frame_verdict_d = frame_verdict_q | b_onehot;
            if (code_tok_q.kind == TOK_SLIPPED) begin
              present_upd = frame_q.present & ~b_onehot;
            end
          end
          // an aborted burst is never flushed, its bytes are not read
          if (code_tok_q.kind == TOK_ABORT) begin
            burst_active_d = 1'b0;
          end
        end

        TOK_END: begin
          if (burst_live) begin
            burst_active_d = 1'b0;
            pack_flush_d   = 1'b1;
            if (burst_match && (burst_remaining_q == '0)) begin
              present_upd = frame_q.present | b_onehot;
            end
          end
        end

        TOK_BYTE: begin
          if (burst_live && (burst_remaining_q != '0)) begin
            pack_byte_d       = 1'b1;
            burst_addr_d      = burst_addr_q + 1'b1;
            burst_remaining_d = burst_remaining_q - 1'b1;
          end
        end

        default: begin
        end
      endcase
    end

    // closing ends the burst in progress
    if (close_old) begin
      burst_active_d = 1'b0;
      if (!take_bank && (frame_state_d != DIL_FRAME_PENDING)) begin
        frame_state_d = DIL_FRAME_CLOSED;
      end
    end

    // parameters
    frame_d         = frame_q;
    frame_depth_d   = frame_depth_q;
    frame_d.present = present_upd;
    if (load_params) begin
      frame_d.n             = code_tok_q.n;
      frame_d.p             = code_tok_q.p;
      frame_depth_d         = code_depth_q;
      frame_d.codewords     = code_codewords_q;
      frame_d.payload_bytes = code_payload_q;
      frame_d.present       = '0;
    end

    // bank for a burst start
    if (take_bank) begin
      if (bank_available) begin
        frame_state_d = DIL_FRAME_OPEN;
        frame_bank_d  = bank_choice;
        pack_clear_d  = 1'b1;
        start_burst   = 1'b1;
      end else begin
        frame_state_d = DIL_FRAME_DROPPED;
        overflow_d    = 1'b1;
      end
    end

    if (start_burst) begin
      burst_active_d    = 1'b1;
      burst_b_d         = code_tok_q.b;
      burst_addr_d      = start_base;
      burst_remaining_d = code_payload_q;
    end
  end

  // A burst start of an open frame carries the frame's own P, so its base is
  // formed from the token alone, beside the identity decision.
  assign start_base = DIL_ADDR_WIDTH'({11'd0, code_tok_q.b} * {4'd0, code_payload_q});

  // every burst has a verdict
  assign depth_mask = 16'((17'd1 << frame_depth_d) - 17'd1);
  assign verdict_complete = ((frame_verdict_d | ~depth_mask) == '1);
  assign close_final = verdict_complete && ((frame_state_d == DIL_FRAME_OPEN) ||
                                            (frame_state_d == DIL_FRAME_PENDING) ||
                                            (frame_state_d == DIL_FRAME_DROPPED));

  // bank handoff; an old frame and a completed frame never close in the same cycle
  assign write_bank_open_valid_o = take_bank && bank_available;
  assign write_bank_open_bank_o = bank_choice;
  assign write_bank_close_valid_o = (close_old && (frame_state_q == DIL_FRAME_OPEN)) ||
                                    (close_final && (frame_state_d == DIL_FRAME_OPEN));
  assign write_bank_close_bank_o = close_old ? frame_bank_q : frame_bank_d;

  // A burst that ended but has no verdict when its frame is closed early (by the
  // backstop or by another frame) may be rotated, so it is read as erased.
  assign closing_verdict = frame_verdict_q | ((code_valid_q && in_frame && b_in_depth &&
                                               ((code_tok_q.kind == TOK_CLEAN) ||
                                                (code_tok_q.kind == TOK_UNVERIFIED) ||
                                                (code_tok_q.kind == TOK_SLIPPED) ||
                                                (code_tok_q.kind == TOK_ABORT))) ? b_onehot : '0);

  always_comb begin
    write_bank_close_frame_o         = frame_q;
    write_bank_close_frame_o.present = present_upd & closing_verdict;
    if (!close_old) begin
      write_bank_close_frame_o = frame_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q     <= DIL_FRAME_NONE;
      frame_count_q     <= '0;
      frame_last_b_q    <= '0;
      frame_bank_q      <= 1'b0;
      frame_q           <= '0;
      frame_verdict_q   <= '0;
      frame_depth_q     <= '0;
      burst_active_q    <= 1'b0;
      burst_b_q         <= '0;
      burst_addr_q      <= '0;
      burst_remaining_q <= '0;
    end else begin
      frame_state_q     <= close_final ? DIL_FRAME_CLOSED : frame_state_d;
      frame_count_q     <= frame_count_d;
      frame_last_b_q    <= frame_last_b_d;
      frame_bank_q      <= frame_bank_d;
      frame_q           <= frame_d;
      frame_verdict_q   <= frame_verdict_d;
      frame_depth_q     <= frame_depth_d;
      burst_active_q    <= burst_active_d && !close_final;
      burst_b_q         <= burst_b_d;
      burst_addr_q      <= burst_addr_d;
      burst_remaining_q <= burst_remaining_d;
    end
  end

  // ---------------------------------------------------------------------------
  // BACKSTOP
  // ---------------------------------------------------------------------------
  // Counted in symbols from the token that opened the frame, up to the
  // all-BPSK length of the frame, so it holds at every symbol rate. A burst
  // start that takes the bank of a pending frame reloads the limit only.
  logic                           backstop_symbol_q;
  logic [     BACKSTOP_WIDTH-1:0] backstop_symbols_q;
  logic [BURST_SYMBOLS_WIDTH-1:0] backstop_burst_symbols_q;  // all-BPSK burst
  logic [     BACKSTOP_WIDTH-1:0] backstop_limit_q;
  logic                           backstop_load_q;
  logic [     BACKSTOP_WIDTH-1:0] backstop_product;

  assign backstop_reload = load_params;
  assign backstop_product = BACKSTOP_WIDTH'({15'd0, frame_depth_q} *
                                            {5'd0, backstop_burst_symbols_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backstop_symbol_q        <= 1'b0;
      backstop_symbols_q       <= '0;
      backstop_burst_symbols_q <= '0;
      backstop_limit_q         <= '1;
      backstop_load_q          <= 1'b0;
      backstop_expired_q       <= 1'b0;
    end else begin
      backstop_symbol_q <= symbol_i;

      // count
      if (backstop_restart) begin
        backstop_symbols_q <= BACKSTOP_WIDTH'(backstop_symbol_q);
      end else if (frame_live && backstop_symbol_q && (backstop_symbols_q != '1)) begin
        backstop_symbols_q <= backstop_symbols_q + 1'b1;
      end

      // limit, two cycles after the parameters
      if (backstop_reload) begin
        backstop_burst_symbols_q <= BURST_SYMBOLS_WIDTH'(BURST_OVERHEAD) +
                                    {1'b0, code_payload_q, 3'd0};
        backstop_limit_q <= '1;
        backstop_load_q <= 1'b1;
        backstop_expired_q <= 1'b0;
      end else if (backstop_load_q) begin
        backstop_limit_q   <= backstop_product;
        backstop_load_q    <= 1'b0;
        backstop_expired_q <= 1'b0;
      end else begin
        backstop_expired_q <= frame_live && (backstop_symbols_q >= backstop_limit_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pack_byte_valid_o <= 1'b0;
      write_pack_flush_o      <= 1'b0;
      write_pack_clear_o      <= 1'b0;
      write_pack_bank_o       <= 1'b0;
      frame_overflow_o        <= 1'b0;
      burst_dropped_o         <= 1'b0;
    end else begin
      write_pack_byte_valid_o <= pack_byte_d;
      write_pack_flush_o      <= pack_flush_d;
      write_pack_clear_o      <= pack_clear_d;
      write_pack_bank_o       <= frame_bank_d;
      frame_overflow_o        <= overflow_d;
      burst_dropped_o         <= dropped_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_byte_d) begin
      write_pack_addr_o   <= burst_addr_q;
      write_pack_data_o   <= code_tok_q.data;
      write_pack_erased_o <= code_tok_q.erased;
    end
  end

endmodule
