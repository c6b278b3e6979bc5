// Frame sync: UW search and lock, header, section schedule and the burst token stream.
module bgl_frame_sync
  import bgl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  frame_cfg_t                     cfg_i,
    // demapped symbols
    input  logic                           symbol_valid_i,
    input  demap_symbol_t                  symbol_i,
    input  logic                           esn0_valid_i,
    input  logic signed   [ESN0_WIDTH-1:0] esn0_i,
    input  logic                           acq_fs_restart_i,
    // section descriptors to carrier recovery
    output logic                           fs_crec_desc_valid_o,
    output section_desc_t                  fs_crec_desc_o,
    // tokens and reports
    output logic                           fs_tok_valid_o,
    output token_t                         fs_tok_o,
    output logic                           fs_report_valid_o,
    output burst_report_t                  fs_report_o,
    // acquisition and status
    output logic                           fs_acq_locked_o,
    output logic                           fs_acq_uw_found_o,
    output logic                           fs_acq_confirm_o,
    output mod_e                           fs_acq_confirm_mod_o,
    output logic                           fs_dil_symbol_o,
    output logic          [           2:0] fs_stat_rotation_o,
    output path_events_t                   fs_stat_events_o,
    output logic          [           3:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // TIMING CONSTANTS (symbols)
  // ---------------------------------------------------------------------------
  localparam int unsigned HEADER_TAP = 10;  // header read this far behind the newest symbol
  localparam int unsigned PAYLOAD_TAP = 16;  // payload read this far behind
  localparam int unsigned ROTATE_OFFSET = 32;  // header descriptor start after the UW end
  localparam int unsigned DESC_LEAD = 24;  // movable descriptors start this far ahead
  localparam int unsigned WINDOW_HALF = 2;
  localparam int unsigned SPAN_WIDTH = 15;
  localparam int unsigned PAYLOAD_OFFSET = HEADER_SYMBOLS + 1;  // first payload symbol after the UW end
  localparam int unsigned UW_START_OFFSET = UW_LENGTH - 1;
  localparam int unsigned QUEUE_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  logic                in_valid_q;
  demap_symbol_t       in_symbol_q;
  logic                have_symbol_q;
  seq_t                newest_seq;
  logic          [2:0] in_point;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q    <= 1'b0;
      have_symbol_q <= 1'b0;
    end else begin
      in_valid_q <= symbol_valid_i;
      if (symbol_valid_i) begin
        have_symbol_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      in_symbol_q <= symbol_i;
    end
  end

  // A restart can come before the first symbol, when the symbol register still holds its
  // power-up value. Its request then starts at zero and is moved to the earliest start when
  // sent, instead of a random start up to half the sequence range ahead.
  assign newest_seq = have_symbol_q ? in_symbol_q.seq : '0;

  // nearest 8PSK point; the phase wraps, so this is a slice and not a requantization
  assign in_point   = in_symbol_q.phase[15:13] + {2'b00, in_symbol_q.phase[12]};

  // ---------------------------------------------------------------------------
  // DELAY LINE
  // ---------------------------------------------------------------------------
  // Entry k holds the symbol k places older than the newest one. The header
  // and the payload are read from taps so that a UW decided a few symbols late
  // still sees its header from the first symbol.
  logic [PAYLOAD_TAP:1]                line_filled_q;
  logic [PAYLOAD_TAP:1]                line_blocked_q;
  logic [PAYLOAD_TAP:1]                line_erased_q;
  logic [PAYLOAD_TAP:1][          2:0] line_bits_q;
  logic [PAYLOAD_TAP:1][REL_WIDTH-1:0] line_reliability_q;
  logic [ HEADER_TAP:1][          2:0] line_sector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_filled_q <= '0;
    end else if (symbol_valid_i && have_symbol_q) begin
      line_filled_q <= {line_filled_q[PAYLOAD_TAP-1:1], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      line_blocked_q     <= {line_blocked_q[PAYLOAD_TAP-1:1], in_symbol_q.blocked};
      line_erased_q      <= {line_erased_q[PAYLOAD_TAP-1:1], in_symbol_q.erased};
      line_bits_q        <= {line_bits_q[PAYLOAD_TAP-1:1], in_symbol_q.bits};
      line_reliability_q <= {line_reliability_q[PAYLOAD_TAP-1:1], in_symbol_q.reliability};
      line_sector_q      <= {line_sector_q[HEADER_TAP-1:1], in_symbol_q.phase[15:13]};
    end
  end

  logic header_tap_valid;
  seq_t header_tap_seq;
  logic payload_tap_valid;
  seq_t payload_tap_seq;

  assign header_tap_valid  = in_valid_q && line_filled_q[HEADER_TAP];
  assign header_tap_seq    = newest_seq - seq_t'(HEADER_TAP);
  assign payload_tap_valid = in_valid_q && line_filled_q[PAYLOAD_TAP];
  assign payload_tap_seq   = newest_seq - seq_t'(PAYLOAD_TAP);

  // ---------------------------------------------------------------------------
  // CONTROL SIGNALS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CTRL_HUNT,
    CTRL_HEADER,
    CTRL_WINDOW
  } ctrl_state_e;

  ctrl_state_e       state_q;
  logic              restart;
  logic              corr_clear;
  logic              peak_valid;
  logic              peak_found;
  seq_t              peak_seq;
  logic        [2:0] peak_rotation;
  logic              window_valid;
  seq_t              window_first;
  seq_t              window_last;

  assign restart = acq_fs_restart_i;

  // ---------------------------------------------------------------------------
  // CORRELATOR
  // ---------------------------------------------------------------------------
  // peak power is only of interest to the correlator testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] peak_power;
  /* verilator lint_on UNUSEDSIGNAL */

  bgl_uw_corr u_uw_corr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .threshold_i     (cfg_i.uw_threshold),
      .clear_i         (corr_clear),
      .symbol_valid_i  (in_valid_q),
      .symbol_seq_i    (newest_seq),
      .symbol_point_i  (in_point),
      .symbol_blocked_i(in_symbol_q.blocked),
      .hunt_i          (state_q == CTRL_HUNT),
      .window_valid_i  (window_valid),
      .window_first_i  (window_first),
      .window_last_i   (window_last),
      .peak_valid_o    (peak_valid),
      .peak_found_o    (peak_found),
      .peak_seq_o      (peak_seq),
      .peak_rotation_o (peak_rotation),
      .peak_power_o    (peak_power)
  );

  // ---------------------------------------------------------------------------
  // HEADER
  // ---------------------------------------------------------------------------
  logic                           header_start;
  logic                           first_valid;
  logic                           first_ok;
  mod_e                           first_modulation;
  logic                           result_valid;
  logic                           result_ok;
  header_t                        result_header;
  logic                           open_valid;
  header_t                        open_header;
  logic    [10:0]                 open_bytes;
  logic    [ 2:0][SPAN_WIDTH-1:0] open_span;
  logic                           header_busy;

  bgl_frame_header #(
      .ROTATE_SYMBOLS(ROTATE_OFFSET),
      .SPAN_WIDTH    (SPAN_WIDTH)
  ) u_frame_header (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (restart),
      .start_valid_i     (header_start),
      .start_anchor_i    (peak_seq),
      .start_rotation_i  (peak_rotation),
      .symbol_valid_i    (header_tap_valid),
      .symbol_seq_i      (header_tap_seq),
      .symbol_sector_i   (line_sector_q[HEADER_TAP]),
      .symbol_blocked_i  (line_blocked_q[HEADER_TAP]),
      .first_valid_o     (first_valid),
      .first_ok_o        (first_ok),
      .first_modulation_o(first_modulation),
      .result_valid_o    (result_valid),
      .result_ok_o       (result_ok),
      .result_header_o   (result_header),
      .open_valid_o      (open_valid),
      .open_header_o     (open_header),
      .open_bytes_o      (open_bytes),
      .open_span_o       (open_span),
      .busy_o            (header_busy)
  );

  // ---------------------------------------------------------------------------
  // PAYLOAD
  // ---------------------------------------------------------------------------
  logic        payload_start;
  seq_t        anchor_q;
  burst_desc_t result_desc;
  logic        payload_token_valid;
  token_t      payload_token;
  logic        payload_done;
  logic        payload_busy;

  assign result_desc = '{
          frame_count: result_header.frame_count,
          b: result_header.b,
          n: result_header.n,
          p: result_header.p,
          m_minus1: result_header.m_minus1,
          d_minus1: result_header.d_minus1,
          modulation: result_header.modulation
      };

  bgl_frame_payload u_frame_payload (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .abort_i             (restart),
      .start_valid_i       (payload_start),
      .start_seq_i         (anchor_q + seq_t'(PAYLOAD_OFFSET)),
      .start_desc_i        (result_desc),
      .start_bytes_i       (open_bytes),
      .symbol_valid_i      (payload_tap_valid),
      .symbol_seq_i        (payload_tap_seq),
      .symbol_bits_i       (line_bits_q[PAYLOAD_TAP]),
      .symbol_erased_i     (line_erased_q[PAYLOAD_TAP]),
      .symbol_reliability_i(line_reliability_q[PAYLOAD_TAP]),
      .token_valid_o       (payload_token_valid),
      .token_o             (payload_token),
      .done_o              (payload_done),
      .busy_o              (payload_busy)
  );

  // ---------------------------------------------------------------------------
  // LOCK CONTROL
  // ---------------------------------------------------------------------------
  logic                         locked_q;
  logic                         from_hunt_q;
  logic                         confirm_ready_q;  // accepted UW can confirm the carrier
  logic        [           3:0] miss_count_q;
  logic        [          11:0] expect_fc_q;
  logic        [           3:0] expect_b_q;
  mod_e                         last_modulation_q;
  logic                         verdict_pending_q;
  burst_desc_t                  verdict_desc_q;
  logic signed [ESN0_WIDTH-1:0] esn0_q;

  // candidate UW ends: one when the burst length is known, otherwise one per
  // modulation in the order they arrive
  logic        [           1:0] window_count_q;
  logic        [           1:0] window_index_q;
  logic                         window_setup_q;
  seq_t        [           2:0] window_centre_q;
  seq_t                         fallback_q;  // anchor assumed when every candidate misses
  seq_t        [           2:0] bound_first_q;
  seq_t        [           2:0] bound_last_q;

  logic                         desc_busy;  // a descriptor waits or starts ahead

  assign window_valid = (state_q == CTRL_WINDOW) && !window_setup_q;

  // events of this cycle
  logic               accept;
  logic               miss;
  logic               slip;
  logic               header_good;
  logic               header_bad;
  logic               expect_first;  // expected burst is b = 0
  logic               hunt_again;
  logic               give_verdict;
  logic               missing_token;
  logic               three_windows;
  seq_t               three_base;
  burst_desc_t        missing_desc;
  logic        [11:0] next_fc;
  logic        [ 3:0] next_b;
  logic        [11:0] after_fc;
  logic        [ 3:0] after_b;

  assign expect_first = expect_b_q == 4'd0;
  assign missing_desc = '{
          frame_count: expect_fc_q,
          b: expect_b_q,
          n: open_header.n,
          p: open_header.p,
          m_minus1: open_header.m_minus1,
          d_minus1: open_header.d_minus1,
          modulation: last_modulation_q
      };

  always_comb begin
    accept        = 1'b0;
    miss          = 1'b0;
    slip          = 1'b0;
    header_good   = 1'b0;
    header_bad    = 1'b0;
    hunt_again    = 1'b0;
    give_verdict  = 1'b0;
    missing_token = 1'b0;
    three_windows = 1'b0;
    three_base    = anchor_q;
    if (!restart) begin
      unique case (state_q)
        CTRL_HUNT: begin
          // a peak is taken only when its header descriptor keeps the order
          accept = peak_valid && peak_found && !desc_busy;
        end
        CTRL_HEADER: begin
          header_good = result_valid && result_ok;
          header_bad  = result_valid && !result_ok;
          if (header_bad && !from_hunt_q) begin
            missing_token = 1'b1;
            hunt_again    = expect_first;
            three_windows = !expect_first;
          end
          if (header_bad && from_hunt_q) begin
            hunt_again = 1'b1;
          end
        end
        default: begin
          if (peak_valid && peak_found) begin
            accept       = 1'b1;
            slip         = peak_rotation != 3'd0;
            give_verdict = verdict_pending_q;
          end else if (peak_valid && (window_index_q + 2'd1 >= window_count_q)) begin
            miss          = 1'b1;
            give_verdict  = verdict_pending_q;
            missing_token = 1'b1;
            hunt_again    = miss_count_q + 4'd1 >= cfg_i.miss_limit;
            three_windows = !hunt_again;
            three_base    = fallback_q;
          end
        end
      endcase
    end
  end

  assign header_start  = accept;
  assign payload_start = header_good;
  assign corr_clear    = restart;

  // burst after the expected one, and after a good header
  always_comb begin
    next_fc  = expect_fc_q;
    next_b   = expect_b_q + 4'd1;
    after_fc = result_header.frame_count;
    after_b  = result_header.b + 4'd1;
    if (expect_b_q == open_header.d_minus1) begin
      next_fc = expect_fc_q + 12'd1;
      next_b  = 4'd0;
    end
    if (result_header.b == result_header.d_minus1) begin
      after_fc = result_header.frame_count + 12'd1;
      after_b  = 4'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= CTRL_HUNT;
      locked_q          <= 1'b0;
      from_hunt_q       <= 1'b0;
      confirm_ready_q   <= 1'b0;
      miss_count_q      <= '0;
      verdict_pending_q <= 1'b0;
      window_count_q    <= '0;
      window_index_q    <= '0;
      window_setup_q    <= 1'b0;
    end else begin
      window_setup_q <= 1'b0;
      if (restart) begin
        state_q           <= CTRL_HUNT;
        locked_q          <= 1'b0;
        miss_count_q      <= '0;
        verdict_pending_q <= 1'b0;
      end else begin
        if (payload_done) begin
          verdict_pending_q <= 1'b1;
        end
        if (give_verdict) begin
          verdict_pending_q <= 1'b0;
        end
        if (accept) begin
          state_q         <= CTRL_HEADER;
          from_hunt_q     <= state_q == CTRL_HUNT;
          confirm_ready_q <= (state_q == CTRL_HUNT) || (peak_rotation == 3'd0);
          if (state_q == CTRL_WINDOW) begin
            miss_count_q <= '0;
          end
        end
        if (header_good) begin
          state_q        <= CTRL_WINDOW;
          locked_q       <= 1'b1;
          window_count_q <= 2'd1;
          window_index_q <= '0;
          window_setup_q <= 1'b1;
        end
        if (miss) begin
          miss_count_q <= miss_count_q + 4'd1;
        end else if (peak_valid && (state_q == CTRL_WINDOW) && !peak_found) begin
          window_index_q <= window_index_q + 2'd1;
        end
        if (three_windows) begin
          state_q        <= CTRL_WINDOW;
          window_count_q <= 2'd3;
          window_index_q <= '0;
          window_setup_q <= 1'b1;
        end
        if (hunt_again) begin
          state_q      <= CTRL_HUNT;
          locked_q     <= 1'b0;
          miss_count_q <= '0;
        end
      end
    end
  end

  // expected burst, pending verdict and Es/N0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_fc_q       <= '0;
      expect_b_q        <= '0;
      last_modulation_q <= MOD_BPSK;
      verdict_desc_q    <= '0;
      esn0_q            <= '0;
    end else begin
      if (header_good) begin
        expect_fc_q       <= after_fc;
        expect_b_q        <= after_b;
        last_modulation_q <= result_header.modulation;
      end
      if (missing_token) begin
        expect_fc_q <= next_fc;
        expect_b_q  <= next_b;
      end
      if (payload_done) begin
        verdict_desc_q <= payload_token.desc;
      end
      if (esn0_valid_i) begin
        esn0_q <= esn0_i;
      end
    end
  end

  // burst timeline
  always_ff @(posedge clk_i) begin
    if (accept) begin
      anchor_q <= peak_seq;
    end
    if (header_good) begin
      window_centre_q <= {3{anchor_q + seq_t'(open_span[result_header.modulation])}};
      fallback_q      <= anchor_q + seq_t'(open_span[result_header.modulation]);
    end
    if (three_windows) begin
      anchor_q <= three_base;
      window_centre_q <= {
        three_base + seq_t'(open_span[MOD_BPSK]),
        three_base + seq_t'(open_span[MOD_QPSK]),
        three_base + seq_t'(open_span[MOD_8PSK])
      };
      fallback_q <= three_base + seq_t'(open_span[last_modulation_q]);
    end
  end

  // Window bounds are the centre +- 2, and a later window starts after the
  // previous one ends (the 8PSK and QPSK windows touch only for P = 3).
  always_ff @(posedge clk_i) begin
    if (window_setup_q) begin
      for (int k = 0; k < 3; k++) begin
        bound_last_q[k] <= window_centre_q[k] + seq_t'(WINDOW_HALF);
        if ((k > 0) && seq_reached(
                window_centre_q[k-1] + seq_t'(WINDOW_HALF), window_centre_q[k] - seq_t'(WINDOW_HALF)
            )) begin
          bound_first_q[k] <= window_centre_q[k-1] + seq_t'(WINDOW_HALF + 1);
        end else begin
          bound_first_q[k] <= window_centre_q[k] - seq_t'(WINDOW_HALF);
        end
      end
    end
  end

  always_comb begin
    window_first = bound_first_q[window_index_q];
    window_last  = bound_last_q[window_index_q];
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------------
  seq_t next_uw_start;

  assign next_uw_start = anchor_q + seq_t'(open_span[result_header.modulation])
      - seq_t'(UW_START_OFFSET);

  bgl_frame_desc #(
      .ROTATE_OFFSET (ROTATE_OFFSET),
      .PAYLOAD_OFFSET(PAYLOAD_OFFSET),
      .DESC_LEAD     (DESC_LEAD)
  ) u_frame_desc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .newest_seq_i        (newest_seq),
      .have_symbol_i       (have_symbol_q),
      .hunt_i              (restart || hunt_again),
      .accept_i            (accept),
      .accept_anchor_i     (peak_seq),
      .accept_rotation_i   (peak_rotation),
      .first_valid_i       (first_valid && (state_q == CTRL_HEADER)),
      .first_ok_i          (first_ok),
      .first_modulation_i  (first_modulation),
      .anchor_i            (anchor_q),
      .header_good_i       (header_good),
      .next_uw_start_i     (next_uw_start),
      .header_modulation_i (result_header.modulation),
      .unknown_burst_i     (three_windows),
      .busy_o              (desc_busy),
      .fs_crec_desc_valid_o(fs_crec_desc_valid_o),
      .fs_crec_desc_o      (fs_crec_desc_o)
  );

  // ---------------------------------------------------------------------------
  // TOKEN QUEUE
  // ---------------------------------------------------------------------------
  // Payload tokens come at most one per cycle and control tokens at most two
  // (verdict and missing) in a cycle without a payload token, far apart.
  token_t            verdict_token;
  logic              restart_verdict;
  burst_desc_t       restart_desc;
  token_t            missing_token_value;
  token_t            restart_token;
  logic        [2:0] push_valid;
  token_t      [2:0] push_token;
  // queue level, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // a burst that ends in the restart cycle still gets its verdict
  assign restart_verdict = restart && (verdict_pending_q || payload_done);
  assign restart_desc    = payload_done ? payload_token.desc : verdict_desc_q;

  always_comb begin
    verdict_token            = '0;
    verdict_token.kind       = slip ? TOK_SLIPPED : TOK_CLEAN;
    verdict_token.desc       = verdict_desc_q;
    restart_token            = verdict_token;
    restart_token.kind       = TOK_CLEAN;
    restart_token.desc       = restart_desc;
    missing_token_value      = '0;
    missing_token_value.kind = TOK_MISSING;
    missing_token_value.desc = missing_desc;
  end

  always_comb begin
    push_valid = '0;
    push_token = '0;
    if (payload_token_valid) begin
      push_valid[0] = 1'b1;
      push_token[0] = payload_token;
    end
    if (restart_verdict) begin
      push_valid[1] = 1'b1;
      push_token[1] = restart_token;
    end else if (give_verdict) begin
      push_valid[1] = 1'b1;
      push_token[1] = verdict_token;
    end
    if (missing_token) begin
      push_valid[2] = 1'b1;
      push_token[2] = missing_token_value;
    end
  end

  bgl_frame_tokens #(
      .PORTS(3),
      .DEPTH(QUEUE_DEPTH)
  ) u_frame_tokens (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid),
      .push_token_i (push_token),
      .token_valid_o(fs_tok_valid_o),
      .token_o      (fs_tok_o),
      .count_o      (queue_count)
  );

  // ---------------------------------------------------------------------------
  // REPORTS, STATUS AND EVENTS
  // ---------------------------------------------------------------------------
  logic report;

  assign report = give_verdict || restart_verdict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_report_valid_o  <= 1'b0;
      fs_acq_locked_o    <= 1'b0;
      fs_acq_uw_found_o  <= 1'b0;
      fs_acq_confirm_o   <= 1'b0;
      fs_dil_symbol_o    <= 1'b0;
      fs_stat_rotation_o <= '0;
      fs_stat_events_o   <= '0;
    end else begin
      fs_report_valid_o            <= report;
      fs_acq_locked_o              <= locked_q;
      fs_acq_uw_found_o            <= header_good;
      fs_acq_confirm_o             <= header_good && confirm_ready_q;
      fs_dil_symbol_o              <= symbol_valid_i;
      fs_stat_events_o             <= '0;
      fs_stat_events_o.burst       <= header_good;
      fs_stat_events_o.uw_miss     <= miss;
      fs_stat_events_o.header_fail <= header_bad;
      fs_stat_events_o.slip        <= accept && slip;
      if (accept) begin
        fs_stat_rotation_o <= peak_rotation;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_acq_confirm_mod_o <= MOD_BPSK;
    end else if (header_good && confirm_ready_q) begin
      fs_acq_confirm_mod_o <= result_header.modulation;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report) begin
      fs_report_o.desc      <= restart_verdict ? restart_desc : verdict_desc_q;
      fs_report_o.esn0      <= esn0_q;
      fs_report_o.frequency <= '0;
    end
  end

  // frame sync drops no LSBs
  assign saturate_o = '0;

  // magnitude, section and modulation of the input are status only, and
  // the header's CRC and the open frame's identity are checked in the header
  logic unused_signals;
  assign unused_signals = ^{result_header.crc, result_header.reserved, open_header.modulation,
                            open_header.b, open_header.frame_count, open_header.reserved,
                            open_header.crc, in_symbol_q.magnitude, in_symbol_q.section,
                            in_symbol_q.modulation, in_symbol_q.phase[11:0], header_busy,
                            payload_busy, open_valid};

endmodule
