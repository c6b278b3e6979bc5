// Byte-level selection between the token streams of the two diversity paths.
module bgl_div_select
  import bgl_pkg::*;
#(
    parameter int unsigned BYTE_DEPTH = 192,  // skew FIFO bytes per path
    parameter int unsigned CTRL_DEPTH = 16    // skew FIFO control tokens per path
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  div_cfg_t          cfg_i,
    input  logic        [1:0] path_sel_tok_valid_i,
    input  token_t      [1:0] path_sel_tok_i,
    input  logic        [1:0] path_sel_symbol_i,
    output logic              sel_dil_tok_valid_o,
    output token_t            sel_dil_tok_o,
    output logic              sel_dil_symbol_o,
    output logic              sel_report_valid_o,
    output sel_report_t       sel_report_o,
    output sel_events_t       sel_stat_events_o
);

  localparam int unsigned PATHS = 2;
  localparam int unsigned BYTE_LEVEL_WIDTH = $clog2(BYTE_DEPTH + 1);
  localparam int unsigned CTRL_LEVEL_WIDTH = $clog2(CTRL_DEPTH + 1);
  localparam int unsigned BYTE_MARGIN = 16;
  localparam int unsigned CTRL_MARGIN = 4;
  localparam int unsigned BYTE_FORCE = BYTE_DEPTH - BYTE_MARGIN;
  localparam int unsigned CTRL_FORCE = CTRL_DEPTH - CTRL_MARGIN;
  localparam int unsigned TIMEOUT_LIMIT = BYTE_FORCE - BYTE_MARGIN;  // stays below BYTE_FORCE
  localparam int unsigned PAYLOAD_WIDTH = 11;
  localparam int unsigned KEY_WIDTH = 16;
  localparam int unsigned FRAME_WIDTH = 12;
  localparam int unsigned CLOSED_FRAMES = 16;  // counters 1 to 15 behind the last key
  localparam int unsigned PENDING_WIDTH = 4;
  localparam int unsigned SILENCE_CYCLES = 1024;  // over one symbol at the lowest rate
  localparam int unsigned SILENCE_WIDTH = $clog2(SILENCE_CYCLES + 1);
  localparam int unsigned VERDICT_SYMBOLS = 104;  // UW and latency, short of the next header

  typedef enum logic [1:0] {
    SELECT_IDLE,
    SELECT_BYTES,
    SELECT_END,
    SELECT_VERDICT
  } select_e;

  // ---------------------------------------------------------------------------
  // SKEW BUFFERS AND READERS
  // ---------------------------------------------------------------------------
  logic   [PATHS-1:0]                       input_byte_valid;
  token_t [PATHS-1:0]                       input_byte;
  logic   [PATHS-1:0][BYTE_LEVEL_WIDTH-1:0] input_byte_count;
  logic   [PATHS-1:0]                       input_ctrl_valid;
  token_t [PATHS-1:0]                       input_ctrl;
  logic   [PATHS-1:0][CTRL_LEVEL_WIDTH-1:0] input_ctrl_count;
  logic   [PATHS-1:0][CTRL_LEVEL_WIDTH-1:0] input_ctrl_missing;
  logic   [PATHS-1:0]                       input_overflow;
  logic   [PATHS-1:0]                       reader_byte_pop;
  logic   [PATHS-1:0]                       reader_ctrl_pop;
  logic   [PATHS-1:0]                       reader_head_valid;
  logic   [PATHS-1:0]                       reader_live;
  logic   [PATHS-1:0]                       reader_byte_ready;
  logic   [PATHS-1:0]                       reader_busy;
  logic   [PATHS-1:0]                       reader_done;
  logic   [PATHS-1:0]                       reader_verdict_ready;
  logic   [PATHS-1:0]                       reader_verdict;
  logic   [PATHS-1:0]                       reader_slipped;
  logic   [PATHS-1:0]                       reader_unchecked;
  logic   [PATHS-1:0]                       reader_unverified;
  logic   [PATHS-1:0]                       reader_flush_request;
  logic   [PATHS-1:0]                       reader_late_byte;
  logic   [PATHS-1:0]                       head_take;
  logic   [PATHS-1:0]                       head_drop;
  logic   [PATHS-1:0]                       head_drop_late;
  logic   [PATHS-1:0]                       byte_take;
  logic   [PATHS-1:0]                       copy_cut;
  logic   [PATHS-1:0]                       copy_release;
  logic   [PATHS-1:0]                       flush_grant;

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    bgl_div_select_input #(
        .BYTE_DEPTH(BYTE_DEPTH),
        .CTRL_DEPTH(CTRL_DEPTH)
    ) u_input (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .tok_valid_i   (path_sel_tok_valid_i[p]),
        .tok_i         (path_sel_tok_i[p]),
        .byte_valid_o  (input_byte_valid[p]),
        .byte_o        (input_byte[p]),
        .byte_pop_i    (reader_byte_pop[p]),
        .byte_count_o  (input_byte_count[p]),
        .ctrl_valid_o  (input_ctrl_valid[p]),
        .ctrl_o        (input_ctrl[p]),
        .ctrl_pop_i    (reader_ctrl_pop[p]),
        .ctrl_count_o  (input_ctrl_count[p]),
        .ctrl_missing_o(input_ctrl_missing[p]),
        .overflow_o    (input_overflow[p])
    );

    bgl_div_select_reader u_reader (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .byte_valid_i    (input_byte_valid[p]),
        .ctrl_valid_i    (input_ctrl_valid[p]),
        .ctrl_kind_i     (input_ctrl[p].kind),
        .ctrl_count_i    (input_ctrl[p].data),
        .ctrl_unchecked_i(input_ctrl[p].erased),
        .byte_pop_o      (reader_byte_pop[p]),
        .ctrl_pop_o      (reader_ctrl_pop[p]),
        .head_valid_o    (reader_head_valid[p]),
        .head_take_i     (head_take[p]),
        .head_drop_i     (head_drop[p]),
        .head_drop_late_i(head_drop_late[p]),
        .live_o          (reader_live[p]),
        .byte_ready_o    (reader_byte_ready[p]),
        .byte_take_i     (byte_take[p]),
        .busy_o          (reader_busy[p]),
        .done_o          (reader_done[p]),
        .verdict_ready_o (reader_verdict_ready[p]),
        .verdict_o       (reader_verdict[p]),
        .slipped_o       (reader_slipped[p]),
        .unchecked_o     (reader_unchecked[p]),
        .unverified_o    (reader_unverified[p]),
        .cut_i           (copy_cut[p]),
        .release_i       (copy_release[p]),
        .flush_request_o (reader_flush_request[p]),
        .flush_grant_i   (flush_grant[p]),
        .late_byte_o     (reader_late_byte[p])
    );
  end

  // ---------------------------------------------------------------------------
  // FORCE LEVEL
  // ---------------------------------------------------------------------------
  // registered, so a push can land in the cycle after the level is reached;
  // the 16-byte margin to a full FIFO covers it
  logic [PATHS-1:0] force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= '0;
    end else begin
      for (int p = 0; p < PATHS; p++) begin
        force_q[p] <= (input_byte_count[p] >= BYTE_LEVEL_WIDTH'(BYTE_FORCE))
            || (input_ctrl_count[p] >= CTRL_LEVEL_WIDTH'(CTRL_FORCE));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SYMBOL PULSES
  // ---------------------------------------------------------------------------
  // Path 1's pulses stand in for path 0's once path 0 has been silent for
  // longer than a symbol at the lowest rate, so the backstop and the verdict
  // timer go on when path 0's samples stop. Only one path is passed at a time.
  logic [SILENCE_WIDTH-1:0] silence_q;  // cycles since path 0's last pulse, saturating
  logic                     path0_silent;
  logic                     symbol;

  assign path0_silent = silence_q == SILENCE_WIDTH'(SILENCE_CYCLES);
  assign symbol = path_sel_symbol_i[0] || (path0_silent && path_sel_symbol_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= '0;
    end else if (path_sel_symbol_i[0]) begin
      silence_q <= '0;
    end else if (!path0_silent) begin
      silence_q <= silence_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FLUSH ARBITER
  // ---------------------------------------------------------------------------
  // one flushed byte a cycle, so late_byte never needs two pulses
  logic flush_last_q;

  assign flush_grant[0] = reader_flush_request[0] && (!reader_flush_request[1] || flush_last_q);
  assign flush_grant[1] = reader_flush_request[1] && (!reader_flush_request[0] || !flush_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_last_q <= 1'b0;
    end else if (flush_grant != '0) begin
      flush_last_q <= flush_grant[1];
    end
  end

  // ---------------------------------------------------------------------------
  // HEAD COMPARE
  // ---------------------------------------------------------------------------
  logic last_valid_q;
  logic [FRAME_WIDTH-1:0] last_frame_q;
  logic [3:0] last_b_q;
  logic [PATHS-1:0] head_start;
  logic [PATHS-1:0] head_late;
  logic [PATHS-1:0] head_ready;
  logic [PATHS-1:0] head_counted;  // timeout bytes delivered after the head
  logic [PATHS-1:0] head_timeout;
  logic [PATHS-1:0][KEY_WIDTH-1:0] head_key;
  logic [PATHS-1:0][PAYLOAD_WIDTH-1:0] head_payload;
  logic [FRAME_WIDTH-1:0] frame_behind[PATHS];
  logic [KEY_WIDTH-1:0] key_difference;
  logic same_key;
  logic same_desc;
  logic second_first;  // path 1 has the earlier key

  // timeouts are clamped below the force level, so a copy matched within the
  // timeout is never cut by the force rule for the skew alone
  logic [BYTE_LEVEL_WIDTH-1:0] timeout_bytes;

  assign timeout_bytes = (cfg_i.timeout_bytes > 9'(TIMEOUT_LIMIT)) ? BYTE_LEVEL_WIDTH'(TIMEOUT_LIMIT)
      : BYTE_LEVEL_WIDTH'(cfg_i.timeout_bytes);

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      head_start[p] = input_ctrl[p].kind == TOK_START;
      head_key[p] = {input_ctrl[p].desc.frame_count, input_ctrl[p].desc.b};
      head_payload[p] = (PAYLOAD_WIDTH'(input_ctrl[p].desc.m_minus1) + 1'b1)
          * PAYLOAD_WIDTH'(input_ctrl[p].desc.n);
      frame_behind[p] = last_frame_q - input_ctrl[p].desc.frame_count;
      head_late[p] = last_valid_q
          && (((frame_behind[p] == '0) && (input_ctrl[p].desc.b <= last_b_q))
              || ((frame_behind[p] != '0) && (frame_behind[p] < FRAME_WIDTH'(CLOSED_FRAMES))));
      head_ready[p] = reader_head_valid[p] && !head_late[p];
      // a MISSING queued behind the head also ends the wait, so a path that
      // stops sending bytes (blocked, then hunting) does not hold its last burst
      head_counted[p] = (input_byte_count[p] >= timeout_bytes)
          || (input_ctrl_missing[p] > CTRL_LEVEL_WIDTH'(!head_start[p]));
      head_timeout[p] = force_q[p] || head_counted[p];
    end
  end

  assign key_difference = head_key[0] - head_key[1];
  assign same_key       = head_key[0] == head_key[1];
  assign same_desc      = input_ctrl[0].desc == input_ctrl[1].desc;
  assign second_first   = !key_difference[KEY_WIDTH-1];

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  select_e                                            state_q;
  logic        [        PATHS-1:0]                    part_q;  // paths with a copy in the burst
  burst_desc_t                                        desc_q;
  logic        [PAYLOAD_WIDTH-1:0]                    payload_q;
  logic        [PAYLOAD_WIDTH-1:0]                    index_q;  // bytes sent so far
  logic        [        PATHS-1:0][PAYLOAD_WIDTH-1:0] supplied_q;

  select_e                                            state;
  logic        [        PATHS-1:0]                    part;
  burst_desc_t                                        desc;
  logic        [PAYLOAD_WIDTH-1:0]                    payload;
  logic                                               open_burst;  // decision takes a START
  logic                                               send_missing;  // decision sends MISSING
  logic                                               finish;  // verdict or ABORT leaves
  logic                                               send_byte;
  token_e                                             out_kind;
  logic                                               out_valid;
  logic        [        PATHS-1:0]                    byte_pending;
  logic        [        PATHS-1:0]                    byte_ready;
  logic        [        PATHS-1:0]                    byte_wait;
  logic        [        PATHS-1:0]                    verdict_wait;
  logic        [        PATHS-1:0]                    supplier;
  logic                                               choose_second;
  logic                                               slipped;
  logic                                               unverified;
  logic                                               alone;  // one path's head leaves alone
  logic                                               alone_path;
  logic                                               event_absent;
  logic                                               event_mismatch;
  logic        [              2:0]                    forced_steps;

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      supplier[p]     = part_q[p] && (supplied_q[p] != '0);
      byte_pending[p] = part_q[p] && reader_live[p];
      byte_ready[p]   = part_q[p] && reader_byte_ready[p];
      byte_wait[p]    = byte_pending[p] && !reader_byte_ready[p];
      verdict_wait[p] = supplier[p] && reader_busy[p];
    end
  end

  // larger {not erased, reliability} wins, path 0 on a tie
  assign choose_second = !byte_ready[0]
      || (byte_ready[1] && ({!input_byte[1].erased, input_byte[1].reliability}
                            > {!input_byte[0].erased, input_byte[0].reliability}));

  // VERDICT
  // whether a verdict is in is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic verdict_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic give_up;

  bgl_div_select_verdict #(
      .PATHS          (PATHS),
      .VERDICT_SYMBOLS(VERDICT_SYMBOLS)
  ) u_verdict (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .end_i              (state_q == SELECT_END),
      .wait_i             (state_q == SELECT_VERDICT),
      .open_i             (open_burst),
      .symbol_i           (symbol),
      .copy_cut_i         (copy_cut),
      .part_i             (part_q),
      .supplier_i         (supplier),
      .reader_done_i      (reader_done),
      .reader_verdict_i   (reader_verdict),
      .reader_slipped_i   (reader_slipped),
      .reader_unchecked_i (reader_unchecked),
      .reader_unverified_i(reader_unverified),
      .verdict_in_o       (verdict_in),
      .give_up_o          (give_up),
      .slipped_o          (slipped),
      .unverified_o       (unverified)
  );

  always_comb begin
    state          = state_q;
    part           = part_q;
    desc           = desc_q;
    payload        = payload_q;
    open_burst     = 1'b0;
    send_missing   = 1'b0;
    finish         = 1'b0;
    send_byte      = 1'b0;
    out_valid      = 1'b0;
    out_kind       = TOK_BYTE;
    alone          = 1'b0;
    alone_path     = 1'b0;
    head_take      = '0;
    head_drop      = '0;
    head_drop_late = '0;
    byte_take      = '0;
    copy_cut       = '0;
    copy_release   = '0;
    event_absent   = 1'b0;
    event_mismatch = 1'b0;
    forced_steps   = '0;

    unique case (state_q)
      // BURST DECISION
      SELECT_IDLE: begin
        if (|(reader_head_valid & head_late)) begin
          head_drop      = reader_head_valid & head_late;
          head_drop_late = head_drop;
        end else if (head_ready[0] && head_ready[1] && same_key) begin
          desc = input_ctrl[0].desc;
          if (head_start[0] && head_start[1] && same_desc) begin
            head_take  = 2'b11;
            open_burst = 1'b1;
          end else if (head_start[0] && head_start[1]) begin
            head_drop      = 2'b11;
            send_missing   = 1'b1;
            event_mismatch = 1'b1;
          end else if (head_start[0] || head_start[1]) begin
            head_take  = head_start;
            head_drop  = ~head_start;
            open_burst = 1'b1;
            desc       = head_start[0] ? input_ctrl[0].desc : input_ctrl[1].desc;
          end else begin
            head_drop    = 2'b11;
            send_missing = 1'b1;
          end
          part    = head_take;
          payload = head_start[0] ? head_payload[0] : head_payload[1];
        end else begin
          if (head_ready[0] && head_ready[1]) begin
            alone      = 1'b1;
            alone_path = second_first;
          end else if (head_ready[0] && head_timeout[0]) begin
            alone           = 1'b1;
            alone_path      = 1'b0;
            forced_steps[0] = !head_counted[0];
          end else if (head_ready[1] && head_timeout[1]) begin
            alone           = 1'b1;
            alone_path      = 1'b1;
            forced_steps[0] = !head_counted[1];
          end
          if (alone) begin
            event_absent = 1'b1;
            desc         = input_ctrl[alone_path].desc;
            payload      = head_payload[alone_path];
            part         = '0;
            if (head_start[alone_path]) begin
              head_take[alone_path] = 1'b1;
              part[alone_path]      = 1'b1;
              open_burst            = 1'b1;
            end else begin
              head_drop[alone_path] = 1'b1;
              send_missing          = 1'b1;
            end
          end
        end

        if (open_burst) begin
          state     = SELECT_BYTES;
          out_valid = 1'b1;
          out_kind  = TOK_START;
        end else if (send_missing) begin
          part      = '0;
          finish    = 1'b1;
          out_valid = 1'b1;
          out_kind  = TOK_MISSING;
        end
      end

      // PAYLOAD BYTES
      SELECT_BYTES: begin
        for (int p = 0; p < PATHS; p++) begin
          copy_cut[p] = byte_wait[p] && force_q[PATHS-1-p];
        end
        forced_steps[2:1] = copy_cut;
        if ((byte_ready != '0) && (byte_wait == '0)) begin
          send_byte = 1'b1;
          byte_take = byte_ready;
          out_valid = 1'b1;
          out_kind  = TOK_BYTE;
          if (index_q == payload_q - 1'b1) begin
            state = SELECT_END;
          end
        end else if (byte_pending == '0) begin
          finish       = 1'b1;
          copy_release = part_q;
          out_valid    = 1'b1;
          out_kind     = TOK_ABORT;
          state        = SELECT_IDLE;
        end
      end

      SELECT_END: begin
        out_valid = 1'b1;
        out_kind  = TOK_END;
        state     = SELECT_VERDICT;
      end

      // VERDICT
      SELECT_VERDICT: begin
        // a verdict at its FIFO head is taken in this cycle, so it is never cut
        for (int p = 0; p < PATHS; p++) begin
          copy_cut[p] = verdict_wait[p] && !reader_verdict_ready[p]
              && (force_q[PATHS-1-p] || give_up);
          forced_steps[1+p] = verdict_wait[p] && !reader_verdict_ready[p] && force_q[PATHS-1-p];
        end
        if (verdict_wait == '0) begin
          finish       = 1'b1;
          copy_release = part_q;
          out_valid    = 1'b1;
          out_kind     = slipped ? TOK_SLIPPED : unverified ? TOK_UNVERIFIED : TOK_CLEAN;
          state        = SELECT_IDLE;
        end
      end

      default: state = SELECT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SELECT_IDLE;
      part_q       <= '0;
      index_q      <= '0;
      supplied_q   <= '0;
      last_valid_q <= 1'b0;
      last_frame_q <= '0;
      last_b_q     <= '0;
    end else begin
      state_q <= state;
      part_q  <= part;

      if (open_burst) begin
        index_q    <= '0;
        supplied_q <= '0;
      end else if (send_byte) begin
        index_q <= index_q + 1'b1;
        supplied_q[choose_second] <= supplied_q[choose_second] + 1'b1;
      end

      if (open_burst || send_missing) begin
        last_valid_q <= 1'b1;
        last_frame_q <= desc.frame_count;
        last_b_q     <= desc.b;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_burst || send_missing) begin
      desc_q    <= desc;
      payload_q <= payload;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT STREAM
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_dil_tok_valid_o <= 1'b0;
      sel_dil_symbol_o    <= 1'b0;
    end else begin
      sel_dil_tok_valid_o <= out_valid;
      sel_dil_symbol_o    <= symbol;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      sel_dil_tok_o.kind        <= out_kind;
      sel_dil_tok_o.desc        <= desc;
      sel_dil_tok_o.data        <= send_byte ? input_byte[choose_second].data : '0;
      sel_dil_tok_o.erased      <= send_byte && input_byte[choose_second].erased;
      sel_dil_tok_o.reliability <= send_byte ? input_byte[choose_second].reliability : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  logic [PAYLOAD_WIDTH-1:0] late_count_q;
  logic                     late_byte;

  assign late_byte = |reader_late_byte;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_report_valid_o <= 1'b0;
      late_count_q       <= '0;
    end else begin
      sel_report_valid_o <= finish;
      if (finish) begin
        late_count_q <= PAYLOAD_WIDTH'(late_byte);
      end else if (late_byte && (late_count_q != '1)) begin
        late_count_q <= late_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      sel_report_o.desc        <= desc;
      sel_report_o.path0_bytes <= send_missing ? '0 : supplied_q[0];
      sel_report_o.path1_bytes <= send_missing ? '0 : supplied_q[1];
      sel_report_o.late_bytes  <= late_count_q;
      if (send_missing) begin
        sel_report_o.copy <= SEL_COPY_NONE;
      end else begin
        unique case ({
          supplier[1], supplier[0]
        })
          2'b01:   sel_report_o.copy <= SEL_COPY_PATH0;
          2'b10:   sel_report_o.copy <= SEL_COPY_PATH1;
          2'b11:   sel_report_o.copy <= SEL_COPY_MIXED;
          default: sel_report_o.copy <= SEL_COPY_NONE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  // overflow causes can meet in one cycle (both inputs and forced steps), so
  // they are queued and leave one pulse a cycle
  logic [PENDING_WIDTH-1:0] overflow_pending_q;
  logic [PENDING_WIDTH-1:0] overflow_causes;
  logic [  PENDING_WIDTH:0] overflow_sum;

  assign overflow_causes = PENDING_WIDTH'(input_overflow[0]) + PENDING_WIDTH'(input_overflow[1])
      + PENDING_WIDTH'(forced_steps[0]) + PENDING_WIDTH'(forced_steps[1])
      + PENDING_WIDTH'(forced_steps[2]);
  assign overflow_sum = {1'b0, overflow_pending_q} + {1'b0, overflow_causes}
      - {{PENDING_WIDTH{1'b0}}, overflow_pending_q != '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_pending_q <= '0;
      sel_stat_events_o  <= '0;
    end else begin
      overflow_pending_q <= overflow_sum[PENDING_WIDTH] ? '1 : overflow_sum[PENDING_WIDTH-1:0];
      sel_stat_events_o.late_byte <= late_byte;
      sel_stat_events_o.header_mismatch <= event_mismatch;
      sel_stat_events_o.overflow <= overflow_pending_q != '0;
      sel_stat_events_o.absent <= event_absent;
    end
  end

endmodule
