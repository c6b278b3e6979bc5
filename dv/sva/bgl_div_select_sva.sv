// Stream grammar, burst order, byte choice and FIFO use of the diversity selector.
module bgl_div_select_sva
  import bgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic        [1:0] path_sel_tok_valid_i,
    input token_t      [1:0] path_sel_tok_i,
    input logic        [1:0] path_sel_symbol_i,
    input logic              sel_dil_tok_valid_o,
    input token_t            sel_dil_tok_o,
    input logic              sel_dil_symbol_o,
    input logic              sel_report_valid_o,
    input sel_report_t       sel_report_o,
    input sel_events_t       sel_stat_events_o,
    // internals
    input logic        [1:0] input_byte_valid,
    input token_t      [1:0] input_byte,
    input logic        [1:0] input_ctrl_valid,
    input logic        [1:0] reader_byte_pop,
    input logic        [1:0] reader_ctrl_pop,
    input logic        [1:0] byte_take,
    input logic        [1:0] flush_grant,
    input logic        [1:0] reader_flush_request,
    input logic              send_byte,
    input logic              verdict_in,
    input logic              choose_second
);

  localparam int unsigned STREAMS = 3;  // path 0, path 1, output
  localparam int unsigned OUTPUT = 2;

  typedef enum logic [1:0] {
    GRAMMAR_IDLE,
    GRAMMAR_BURST,
    GRAMMAR_VERDICT
  } grammar_e;

  // checks start once a reset has been seen, not from the random initial state
  logic reset_seen = 1'b0;

  always_ff @(negedge rst_ni) begin
    reset_seen <= 1'b1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // ---------------------------------------------------------------------------
  // GRAMMAR OF THE THREE STREAMS
  // ---------------------------------------------------------------------------
  logic        [STREAMS-1:0] stream_valid;
  token_t      [STREAMS-1:0] stream_token;
  grammar_e                  grammar_q      [STREAMS];
  burst_desc_t               grammar_desc_q [STREAMS];
  logic        [       10:0] grammar_bytes_q[STREAMS];
  logic        [       10:0] grammar_payload[STREAMS];

  assign stream_valid = {sel_dil_tok_valid_o, path_sel_tok_valid_i};
  assign stream_token = {sel_dil_tok_o, path_sel_tok_i};

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    assign grammar_payload[s] = (11'(grammar_desc_q[s].m_minus1) + 11'd1) * 11'(grammar_desc_q[s].n);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grammar_q[s]       <= GRAMMAR_IDLE;
        grammar_bytes_q[s] <= '0;
        grammar_desc_q[s]  <= '0;
      end else if (stream_valid[s]) begin
        unique case (stream_token[s].kind)
          TOK_START: begin
            grammar_q[s]       <= GRAMMAR_BURST;
            grammar_desc_q[s]  <= stream_token[s].desc;
            grammar_bytes_q[s] <= '0;
          end
          TOK_BYTE: grammar_bytes_q[s] <= grammar_bytes_q[s] + 11'd1;
          TOK_END: grammar_q[s] <= GRAMMAR_VERDICT;
          TOK_MISSING: grammar_bytes_q[s] <= '0;
          TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT: grammar_q[s] <= GRAMMAR_IDLE;
          default: ;
        endcase
      end
    end

    assert property (stream_valid[s] && (stream_token[s].kind inside {TOK_START, TOK_MISSING})
                     |-> grammar_q[s] == GRAMMAR_IDLE);
    assert property (stream_valid[s] && (stream_token[s].kind inside {TOK_BYTE, TOK_END, TOK_ABORT})
                     |-> grammar_q[s] == GRAMMAR_BURST);
    assert property (stream_valid[s] && (stream_token[s].kind inside {TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED})
                     |-> grammar_q[s] == GRAMMAR_VERDICT);
    assert property (stream_valid[s] && (stream_token[s].kind == TOK_BYTE)
                     |-> grammar_bytes_q[s] < grammar_payload[s]);
    assert property (stream_valid[s] && (stream_token[s].kind == TOK_END)
                     |-> grammar_bytes_q[s] == grammar_payload[s]);
    assert property (stream_valid[s]
                     && (stream_token[s].kind inside {TOK_END, TOK_ABORT, TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED})
                     |-> stream_token[s].desc == grammar_desc_q[s]);
  end

  // ---------------------------------------------------------------------------
  // BURST ORDER AT THE OUTPUT
  // ---------------------------------------------------------------------------
  logic        sent_q;
  logic [11:0] sent_frame_q;
  logic [ 3:0] sent_b_q;
  logic [11:0] sent_behind;
  logic        output_opens;

  assign output_opens = sel_dil_tok_valid_o && (sel_dil_tok_o.kind inside {TOK_START, TOK_MISSING});
  assign sent_behind = sent_frame_q - sel_dil_tok_o.desc.frame_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= 1'b0;
      sent_frame_q <= '0;
      sent_b_q     <= '0;
    end else if (output_opens) begin
      sent_q       <= 1'b1;
      sent_frame_q <= sel_dil_tok_o.desc.frame_count;
      sent_b_q     <= sel_dil_tok_o.desc.b;
    end
  end

  // a burst never leaves twice and never behind the last one sent
  assert property (output_opens && sent_q |-> !((sent_behind == '0) && (sel_dil_tok_o.desc.b <= sent_b_q)));
  assert property (output_opens && sent_q |-> !((sent_behind != '0) && (sent_behind < 12'd16)));

  // ---------------------------------------------------------------------------
  // BYTE CHOICE AND POPS
  // ---------------------------------------------------------------------------
  logic [8:0] copy_key[2];

  for (genvar p = 0; p < 2; p++) begin : g_copy
    assign copy_key[p] = {!input_byte[p].erased, input_byte[p].reliability};

    // every popped byte is either sent, the discarded twin of a sent byte, or flushed
    assert property (reader_byte_pop[p] |-> input_byte_valid[p]);
    assert property (reader_ctrl_pop[p] |-> input_ctrl_valid[p]);
    assert property (reader_byte_pop[p] |-> (send_byte && byte_take[p]) || flush_grant[p]);
    assert property (send_byte && byte_take[p] |-> reader_byte_pop[p]);
    assert property (flush_grant[p] |-> reader_flush_request[p] && reader_byte_pop[p]);
  end

  assert property (!(flush_grant[0] && flush_grant[1]));
  assert property (send_byte |-> byte_take[choose_second]);

  // the larger {not erased, reliability} wins, path 0 on a tie
  assert property (send_byte && (byte_take == 2'b11)
                   |-> choose_second == (copy_key[1] > copy_key[0]));

  // the byte sent is the copy popped in the cycle before
  token_t chosen_byte;

  assign chosen_byte = choose_second ? input_byte[1] : input_byte[0];

  assert property (send_byte |=> sel_dil_tok_valid_o && (sel_dil_tok_o.kind == TOK_BYTE)
                   && (sel_dil_tok_o.data == $past(
      chosen_byte.data
  )) && (sel_dil_tok_o.erased == $past(
      chosen_byte.erased
  )) && (sel_dil_tok_o.reliability == $past(
      chosen_byte.reliability
  )));
  assert property (sel_dil_tok_valid_o && (sel_dil_tok_o.kind == TOK_BYTE) |-> $past(send_byte));

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  logic output_closes;

  assign output_closes = sel_dil_tok_valid_o
      && (sel_dil_tok_o.kind inside {TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT, TOK_MISSING});

  assert property (sel_report_valid_o == output_closes);
  assert property (sel_report_valid_o |-> sel_report_o.desc == sel_dil_tok_o.desc);
  assert property (sel_report_valid_o
                   |-> 11'(sel_report_o.path0_bytes + sel_report_o.path1_bytes)
                       == ((sel_dil_tok_o.kind == TOK_MISSING) ? 11'd0 : grammar_bytes_q[OUTPUT]));
  assert property (sel_report_valid_o
                   |-> (sel_report_o.copy == SEL_COPY_NONE)
                       == ((sel_report_o.path0_bytes == '0) && (sel_report_o.path1_bytes == '0)));
  assert property (sel_report_valid_o && (sel_report_o.copy == SEL_COPY_PATH0)
                   |-> sel_report_o.path1_bytes == '0);
  assert property (sel_report_valid_o && (sel_report_o.copy == SEL_COPY_PATH1)
                   |-> sel_report_o.path0_bytes == '0);
  assert property (sel_report_valid_o && (sel_report_o.copy == SEL_COPY_MIXED)
                   |-> (sel_report_o.path0_bytes != '0) && (sel_report_o.path1_bytes != '0));

  // ---------------------------------------------------------------------------
  // SYMBOL PULSES AND VERDICT TIMER
  // ---------------------------------------------------------------------------
  localparam int unsigned SILENCE_CYCLES = 1024;
  localparam int unsigned VERDICT_SYMBOLS = 104;
  localparam int unsigned VERDICT_SLACK = 5;  // pulses in the cycles the give-up takes

  logic [10:0] quiet_q;  // cycles since path 0's last pulse, saturating
  logic        stand_in;
  logic [ 7:0] verdict_symbols_q;

  assign stand_in = (quiet_q == 11'(SILENCE_CYCLES)) && path_sel_symbol_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (path_sel_symbol_i[0]) begin
      quiet_q <= '0;
    end else if (quiet_q != 11'(SILENCE_CYCLES)) begin
      quiet_q <= quiet_q + 11'd1;
    end
  end

  // path 0's pulses, and path 1's only once path 0 has been quiet for SILENCE_CYCLES
  assert property ($past(rst_ni) |-> sel_dil_symbol_o == $past(path_sel_symbol_i[0] || stand_in));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_symbols_q <= '0;
    end else if (sel_dil_tok_valid_o && (sel_dil_tok_o.kind == TOK_END)) begin
      verdict_symbols_q <= '0;
    end else if ((grammar_q[OUTPUT] == GRAMMAR_VERDICT) && sel_dil_symbol_o && verdict_in
                 && (verdict_symbols_q != '1)) begin
      verdict_symbols_q <= verdict_symbols_q + 8'd1;
    end
  end

  // once a copy's verdict is in, the burst's verdict leaves within VERDICT_SYMBOLS symbols
  assert property (grammar_q[OUTPUT] == GRAMMAR_VERDICT
                   |-> verdict_symbols_q <= 8'(VERDICT_SYMBOLS + VERDICT_SLACK));

  // ---------------------------------------------------------------------------
  // BURST END
  // ---------------------------------------------------------------------------
  // While both paths present a token at least every END_GAP cycles, a burst
  // whose START has left sends its last token (verdict or ABORT) within
  // END_GAP (P + 2) + 4 cycles of its START.
  localparam int unsigned END_GAP = 2;

  logic [ 1:0][1:0] path_idle_q;
  logic             open_q;
  logic             open_dense_q;
  logic [15:0]      open_age_q;
  logic [15:0]      open_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_idle_q  <= '0;
      open_q       <= 1'b0;
      open_dense_q <= 1'b0;
      open_age_q   <= '0;
      open_limit_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (path_sel_tok_valid_i[p]) begin
          path_idle_q[p] <= '0;
        end else if (path_idle_q[p] != 2'd3) begin
          path_idle_q[p] <= path_idle_q[p] + 2'd1;
        end
      end
      if (open_age_q != '1) begin
        open_age_q <= open_age_q + 16'd1;
      end
      if (sel_dil_tok_valid_o && (sel_dil_tok_o.kind == TOK_START)) begin
        open_q <= 1'b1;
        open_dense_q <= 1'b1;
        open_age_q <= '0;
        open_limit_q <= 16'(END_GAP) * ((16'(sel_dil_tok_o.desc.m_minus1) + 16'd1) * 16'(sel_dil_tok_o.desc.n) + 16'd2) + 16'd4;
      end else if (output_closes) begin
        open_q <= 1'b0;
      end
      if ((path_idle_q[0] >= 2'(END_GAP - 1) && !path_sel_tok_valid_i[0])
          || (path_idle_q[1] >= 2'(END_GAP - 1) && !path_sel_tok_valid_i[1])) begin
        open_dense_q <= 1'b0;
      end
    end
  end

  assert property (open_q && open_dense_q |-> open_age_q < open_limit_q);

  // ---------------------------------------------------------------------------
  // KNOWN VALUES
  // ---------------------------------------------------------------------------
  assert property (!$isunknown(sel_dil_tok_valid_o));
  assert property (sel_dil_tok_valid_o |-> !$isunknown(sel_dil_tok_o));
  assert property (!$isunknown(sel_dil_symbol_o));
  assert property (!$isunknown(sel_report_valid_o));
  assert property (sel_report_valid_o |-> !$isunknown(sel_report_o));
  assert property (!$isunknown(sel_stat_events_o));

endmodule

bind bgl_div_select bgl_div_select_sva u_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .path_sel_tok_valid_i(path_sel_tok_valid_i),
    .path_sel_tok_i      (path_sel_tok_i),
    .path_sel_symbol_i   (path_sel_symbol_i),
    .sel_dil_tok_valid_o (sel_dil_tok_valid_o),
    .sel_dil_tok_o       (sel_dil_tok_o),
    .sel_dil_symbol_o    (sel_dil_symbol_o),
    .sel_report_valid_o  (sel_report_valid_o),
    .sel_report_o        (sel_report_o),
    .sel_stat_events_o   (sel_stat_events_o),
    .input_byte_valid    (input_byte_valid),
    .input_byte          (input_byte),
    .input_ctrl_valid    (input_ctrl_valid),
    .reader_byte_pop     (reader_byte_pop),
    .reader_ctrl_pop     (reader_ctrl_pop),
    .byte_take           (byte_take),
    .flush_grant         (flush_grant),
    .reader_flush_request(reader_flush_request),
    .send_byte           (send_byte),
    .verdict_in          (verdict_in),
    .choose_second       (choose_second)
);
