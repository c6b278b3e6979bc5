// Frame sync lock control: hunting, UW windows, the flywheel and the burst verdicts.
module bgl_frame_lock
  import bgl_pkg::*;
#(
    parameter int unsigned SPAN_WIDTH = 15
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic        [3:0]                 miss_limit_i,
    input  logic                              restart_i,
    // newest symbol
    input  logic                              symbol_valid_i,
    input  seq_t                              symbol_seq_i,
    input  logic                              symbol_blocked_i,
    // correlator
    input  logic                              peak_valid_i,
    input  logic                              peak_found_i,
    input  seq_t                              peak_seq_i,
    input  logic        [2:0]                 peak_rotation_i,
    output logic                              hunt_o,
    output logic                              window_valid_o,
    output seq_t                              window_first_o,
    output seq_t                              window_last_o,
    // header and payload
    input  logic                              desc_busy_i,        // descriptor waiting
    input  logic                              result_valid_i,
    input  logic                              result_ok_i,
    input  header_t                           result_header_i,
    input  header_t                           open_header_i,
    input  logic        [2:0][SPAN_WIDTH-1:0] open_span_i,
    input  logic                              payload_done_i,
    input  burst_desc_t                       payload_desc_i,
    input  logic                              payload_quality_i,
    // events of this cycle
    output logic                              accept_o,
    output logic                              miss_o,
    output logic                              slip_o,
    output logic                              unverified_o,
    output logic                              header_good_o,
    output logic                              header_bad_o,
    output logic                              hunt_again_o,
    output logic                              three_windows_o,
    output logic                              confirm_o,
    output logic                              header_wait_o,
    output logic                              in_window_o,
    output seq_t                              anchor_o,
    output logic                              locked_o,
    // control tokens
    output logic                              verdict_held_o,     // verdict deferred by a missed UW
    output logic                              verdict_valid_o,
    output token_t                            verdict_o,
    output logic                              missing_valid_o,
    output token_t                            missing_o
);

  localparam int unsigned WINDOW_HALF = 2;

  typedef enum logic [1:0] {
    CTRL_HUNT,
    CTRL_HEADER,
    CTRL_WINDOW
  } ctrl_state_e;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  ctrl_state_e        state_q;
  logic               locked_q;
  logic               from_hunt_q;
  logic               confirm_ready_q;  // accepted UW can confirm the carrier
  logic        [ 3:0] miss_count_q;
  logic        [11:0] expect_fc_q;
  logic        [ 3:0] expect_b_q;
  mod_e               last_modulation_q;
  logic               verdict_pending_q;
  burst_desc_t        verdict_desc_q;
  logic               verdict_quality_q;  // quality held over the burst's last symbols
  logic               uw_blocked_q;  // a symbol of a candidate UW was blocked
  seq_t               uw_first_q;  // first symbol of the earliest candidate UW
  logic        [ 3:0] held_count_q;  // missing tokens held behind the verdict
  burst_desc_t        held_desc_q;  // first of them
  seq_t               anchor_q;

  // Candidate UW ends. One window when the burst length is known. Otherwise
  // each missed set of three assumes the last modulation for the next set, and
  // two lists are merged in time order: the 8PSK and QPSK ends of successive
  // sets (early), and the BPSK end of the oldest set still open (late).
  logic               single_q;  // one window, burst length known
  logic               continue_q;  // a miss of this set leaves the flywheel running
  seq_t               early_base_q;  // assumed UW end before the early candidate
  seq_t               early_end_q;
  logic               early_qpsk_q;  // early candidate is the QPSK one
  logic        [ 1:0] early_set_q;  // sets the early list runs ahead of the late one
  seq_t               late_end_q;  // BPSK candidate, or the single window
  logic               window_setup_q;
  logic               window_reload_q;  // setup after a window of the same search
  logic               window_late_q;  // loaded window is the late candidate
  logic               window_both_q;  // and also the early one
  seq_t               window_first_q;
  seq_t               window_last_q;
  seq_t        [ 2:0] span;  // burst length in symbols per modulation
  logic               continue_next;
  logic               early_live;
  logic               early_chosen;
  seq_t               window_centre;
  seq_t               early_first;
  seq_t               early_last;

  assign hunt_o         = state_q == CTRL_HUNT;
  assign header_wait_o  = state_q == CTRL_HEADER;
  assign in_window_o    = state_q == CTRL_WINDOW;
  assign window_valid_o = (state_q == CTRL_WINDOW) && !window_setup_q;
  assign anchor_o       = anchor_q;
  assign locked_o       = locked_q;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  logic               accept;
  logic               miss;
  logic               slip;
  logic               header_good;
  logic               header_bad;
  logic               expect_first;  // expected burst is b = 0
  logic               hunt_again;
  logic               give_verdict;
  logic               verdict_slip;
  logic               blocked_verdict;
  logic               verdict_open;  // pending and not deferred by an unblocked miss
  logic               verdict_missed;  // a UW was missed since the pending burst
  logic               missing_token;
  logic               three_windows;
  seq_t               three_base;
  logic               next_set;  // late candidate missed, the next set takes over
  logic               early_step;  // early candidate missed
  logic               set_missed;  // UW of the next set found, so this set missed
  burst_desc_t        missing_desc;
  logic        [11:0] next_fc;
  logic        [ 3:0] next_b;
  logic        [11:0] after_fc;
  logic        [ 3:0] after_b;

  assign expect_first = expect_b_q == 4'd0;
  assign missing_desc = '{
          frame_count: expect_fc_q,
          b: expect_b_q,
          n: open_header_i.n,
          p: open_header_i.p,
          m_minus1: open_header_i.m_minus1,
          d_minus1: open_header_i.d_minus1,
          modulation: last_modulation_q
      };

  always_comb begin
    accept          = 1'b0;
    miss            = 1'b0;
    slip            = 1'b0;
    header_good     = 1'b0;
    header_bad      = 1'b0;
    hunt_again      = 1'b0;
    give_verdict    = 1'b0;
    verdict_slip    = 1'b0;
    blocked_verdict = 1'b0;
    missing_token   = 1'b0;
    three_windows   = 1'b0;
    three_base      = anchor_q;
    next_set        = 1'b0;
    early_step      = 1'b0;
    set_missed      = 1'b0;
    if (!restart_i) begin
      unique case (state_q)
        CTRL_HUNT: begin
          // a peak is taken only when its header descriptor keeps the order
          accept       = peak_valid_i && peak_found_i && !desc_busy_i;
          give_verdict = accept && verdict_pending_q;
          verdict_slip = peak_rotation_i != 3'd0;
        end
        CTRL_HEADER: begin
          header_good = result_valid_i && result_ok_i;
          header_bad  = result_valid_i && !result_ok_i;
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
          if (peak_valid_i && peak_found_i) begin
            accept        = 1'b1;
            slip          = peak_rotation_i != 3'd0;
            give_verdict  = verdict_pending_q;
            verdict_slip  = slip;
            set_missed    = !window_late_q && (early_set_q == 2'd1);
            miss          = set_missed;
            missing_token = set_missed;
          end else if (peak_valid_i && window_late_q) begin
            miss            = 1'b1;
            missing_token   = 1'b1;
            blocked_verdict = verdict_open && uw_blocked_q;
            hunt_again      = !continue_q;
            three_windows   = continue_q && single_q;
            next_set        = continue_q && !single_q;
            three_base      = late_end_q;
          end else if (peak_valid_i) begin
            early_step = 1'b1;
          end
        end
      endcase
    end
  end

  assign accept_o        = accept;
  assign miss_o          = miss;
  assign slip_o          = accept && slip;
  assign unverified_o    = verdict_valid_o && (verdict_o.kind == TOK_UNVERIFIED);
  assign header_good_o   = header_good;
  assign header_bad_o    = header_bad;
  assign hunt_again_o    = hunt_again;
  assign three_windows_o = three_windows;
  assign confirm_o       = header_good && confirm_ready_q;

  // burst after the expected one, and after a good header
  always_comb begin
    next_fc  = expect_fc_q;
    next_b   = expect_b_q + 4'd1;
    after_fc = result_header_i.frame_count;
    after_b  = result_header_i.b + 4'd1;
    if (expect_b_q == open_header_i.d_minus1) begin
      next_fc = expect_fc_q + 12'd1;
      next_b  = 4'd0;
    end
    if (result_header_i.b == result_header_i.d_minus1) begin
      after_fc = result_header_i.frame_count + 12'd1;
      after_b  = 4'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= CTRL_HUNT;
      locked_q          <= 1'b0;
      from_hunt_q       <= 1'b0;
      confirm_ready_q   <= 1'b0;
      miss_count_q      <= '0;
      verdict_pending_q <= 1'b0;
      single_q          <= 1'b1;
      window_setup_q    <= 1'b0;
      window_reload_q   <= 1'b0;
    end else begin
      window_setup_q <= 1'b0;
      if (restart_i) begin
        state_q           <= CTRL_HUNT;
        locked_q          <= 1'b0;
        miss_count_q      <= '0;
        verdict_pending_q <= 1'b0;
      end else begin
        if (payload_done_i) begin
          verdict_pending_q <= 1'b1;
        end
        if (give_verdict || blocked_verdict) begin
          verdict_pending_q <= 1'b0;
        end
        if (accept) begin
          state_q         <= CTRL_HEADER;
          from_hunt_q     <= state_q == CTRL_HUNT;
          confirm_ready_q <= (state_q == CTRL_HUNT) || (peak_rotation_i == 3'd0);
          if (state_q == CTRL_WINDOW) begin
            miss_count_q <= '0;
          end
        end
        if (header_good) begin
          state_q         <= CTRL_WINDOW;
          locked_q        <= 1'b1;
          single_q        <= 1'b1;
          window_setup_q  <= 1'b1;
          window_reload_q <= 1'b0;
        end
        if (miss && !accept) begin
          miss_count_q <= miss_count_q + 4'd1;
        end
        if (three_windows) begin
          state_q         <= CTRL_WINDOW;
          single_q        <= 1'b0;
          window_setup_q  <= 1'b1;
          window_reload_q <= 1'b0;
        end
        if (next_set || early_step) begin
          window_setup_q  <= 1'b1;
          window_reload_q <= 1'b1;
        end
        if (hunt_again) begin
          state_q      <= CTRL_HUNT;
          locked_q     <= 1'b0;
          miss_count_q <= '0;
        end
      end
    end
  end

  // expected burst and pending verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_fc_q       <= '0;
      expect_b_q        <= '0;
      last_modulation_q <= MOD_BPSK;
      verdict_desc_q    <= '0;
    end else begin
      if (header_good) begin
        expect_fc_q       <= after_fc;
        expect_b_q        <= after_b;
        last_modulation_q <= result_header_i.modulation;
      end
      if (missing_token) begin
        expect_fc_q <= next_fc;
        expect_b_q  <= next_b;
      end
      if (payload_done_i) begin
        verdict_desc_q <= payload_desc_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_quality_q <= 1'b0;
    end else if (payload_done_i) begin
      verdict_quality_q <= payload_quality_i;
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCKED UW
  // ---------------------------------------------------------------------------
  // Any blocked symbol from the first symbol of the earliest candidate UW up to
  // the search decision marks the UW position blocked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uw_blocked_q <= 1'b0;
    end else if ((window_setup_q && !window_reload_q) || (state_q != CTRL_WINDOW)) begin
      uw_blocked_q <= 1'b0;
    end else if (symbol_valid_i && symbol_blocked_i && seq_reached(symbol_seq_i, uw_first_q)) begin
      uw_blocked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_setup_q && !window_reload_q) begin
      uw_first_q <= window_centre - seq_t'(WINDOW_HALF + UW_LENGTH - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOWS
  // ---------------------------------------------------------------------------
  assign span = {
    seq_t'(open_span_i[MOD_8PSK]), seq_t'(open_span_i[MOD_QPSK]), seq_t'(open_span_i[MOD_BPSK])
  };

  always_ff @(posedge clk_i) begin
    if (accept) begin
      anchor_q <= peak_seq_i;
    end
    if (header_good) begin
      late_end_q <= anchor_q + span[result_header_i.modulation];
    end
    if (three_windows) begin
      early_base_q <= three_base;
      early_end_q  <= three_base + span[MOD_8PSK];
      late_end_q   <= three_base + span[MOD_BPSK];
    end
    if (next_set) begin
      late_end_q <= late_end_q + span[last_modulation_q];
    end
    if (early_step || (next_set && window_both_q)) begin
      if (early_qpsk_q) begin
        early_base_q <= early_base_q + span[last_modulation_q];
        early_end_q  <= early_base_q + span[last_modulation_q] + span[MOD_8PSK];
      end else begin
        early_end_q <= early_base_q + span[MOD_QPSK];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_qpsk_q <= 1'b0;
      early_set_q  <= '0;
    end else if (three_windows) begin
      early_qpsk_q <= 1'b0;
      early_set_q  <= '0;
    end else if (early_step || next_set) begin
      if (early_step || window_both_q) begin
        early_qpsk_q <= !early_qpsk_q;
      end
      early_set_q <= early_set_q + 2'(early_qpsk_q && (early_step || window_both_q)) - 2'(next_set);
    end
  end

  // Every window is loaded in a setup cycle right after the report of the one
  // before, so it is in place before the correlator takes its first position.
  // An early candidate of the next set is searched only when a miss of the
  // oldest set would not end the flywheel, with the miss limit taken when a
  // set starts. Positions shared by two windows belong to the earlier
  // candidate of one set and to the older set across two sets, so a
  // coinciding early candidate is searched in the late window.
  assign continue_next = 5'(miss_count_q) + 5'(miss && !accept) + 5'd2 <= 5'(miss_limit_i);
  assign early_live = !single_q && ((early_set_q == 2'd0) || ((early_set_q == 2'd1) && continue_q));
  assign early_chosen = early_live && !seq_reached(early_end_q, late_end_q);
  assign window_centre = early_chosen ? early_end_q : late_end_q;

  // Only an early window is trimmed at its start. The window before a late one
  // ends at least eight symbols before it or was stopped short of it.
  always_comb begin
    early_first = early_end_q - seq_t'(WINDOW_HALF);
    early_last  = early_end_q + seq_t'(WINDOW_HALF);
    if (window_reload_q && seq_reached(window_last_q, early_first)) begin
      early_first = window_last_q + seq_t'(1);
    end
    if (seq_reached(early_end_q + seq_t'(2 * WINDOW_HALF), late_end_q)) begin
      early_last = late_end_q - seq_t'(WINDOW_HALF + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      continue_q <= 1'b0;
    end else if (header_good || three_windows || next_set) begin
      continue_q <= continue_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_late_q <= 1'b0;
      window_both_q <= 1'b0;
    end else if (window_setup_q) begin
      window_late_q <= !early_chosen;
      window_both_q <= !early_chosen && early_live && (early_end_q == late_end_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_setup_q) begin
      window_first_q <= early_chosen ? early_first : late_end_q - seq_t'(WINDOW_HALF);
      window_last_q  <= early_chosen ? early_last : late_end_q + seq_t'(WINDOW_HALF);
    end
  end

  assign window_first_o = window_first_q;
  assign window_last_o  = window_last_q;

  // ---------------------------------------------------------------------------
  // CONTROL TOKENS
  // ---------------------------------------------------------------------------
  // A verdict deferred by an unblocked miss comes from the next UW found, so
  // the missing tokens of UWs missed meanwhile are held and sent after it, one
  // per cycle. The deinterleaver then sees every verdict of a frame before a
  // later burst. A restart re-seeds the carrier, so no later UW can check a
  // pending verdict. A deferred one is given slipped there, and one still open
  // is decided by the quality as at a blocked UW.
  logic        hold;
  logic        release_held;
  logic        restart_verdict;
  logic        restart_quality;
  logic        open_quality;  // quality of a pending verdict that is not deferred
  burst_desc_t restart_desc;
  burst_desc_t held_next;

  assign verdict_missed  = held_count_q != '0;
  assign verdict_open    = verdict_pending_q && !verdict_missed;
  assign verdict_held_o  = verdict_missed;
  assign hold            = (verdict_pending_q && !blocked_verdict) || verdict_missed;
  assign release_held    = verdict_missed && !verdict_pending_q;
  assign restart_verdict = restart_i && (verdict_pending_q || payload_done_i);
  assign restart_desc    = payload_done_i ? payload_desc_i : verdict_desc_q;
  assign open_quality    = verdict_quality_q && !verdict_missed;
  assign restart_quality = payload_done_i ? payload_quality_i : open_quality;

  always_comb begin
    held_next   = held_desc_q;
    held_next.b = held_desc_q.b + 4'd1;
    if (held_desc_q.b == held_desc_q.d_minus1) begin
      held_next.frame_count = held_desc_q.frame_count + 12'd1;
      held_next.b           = 4'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
      held_desc_q  <= '0;
    end else begin
      if (missing_token && hold) begin
        held_count_q <= held_count_q + 4'd1 - 4'(release_held);
      end else if (release_held) begin
        held_count_q <= held_count_q - 4'd1;
      end
      if (missing_token && hold && !verdict_missed) begin
        held_desc_q <= missing_desc;
      end else if (release_held) begin
        held_desc_q <= held_next;
      end
    end
  end

  always_comb begin
    verdict_valid_o = restart_verdict || give_verdict || blocked_verdict;
    verdict_o       = '0;
    verdict_o.kind  = TOK_CLEAN;
    verdict_o.desc  = verdict_desc_q;
    // a slip that no UW showed is flagged in the erased bit
    if (restart_verdict) begin
      verdict_o.kind   = restart_quality ? TOK_UNVERIFIED : TOK_SLIPPED;
      verdict_o.desc   = restart_desc;
      verdict_o.erased = !restart_quality;
    end else if (blocked_verdict) begin
      verdict_o.kind   = verdict_quality_q ? TOK_UNVERIFIED : TOK_SLIPPED;
      verdict_o.erased = !verdict_quality_q;
    end else if (verdict_slip) begin
      verdict_o.kind = TOK_SLIPPED;
    end
    missing_valid_o = (missing_token && !hold) || release_held;
    missing_o       = '0;
    missing_o.kind  = TOK_MISSING;
    missing_o.desc  = release_held ? held_desc_q : missing_desc;
  end

  // the code of a new header and the open frame's identity are checked in the header
  logic unused_signals;
  assign unused_signals = ^{result_header_i.n, result_header_i.p, result_header_i.m_minus1,
                            result_header_i.crc, result_header_i.reserved,
                            open_header_i.modulation, open_header_i.b, open_header_i.frame_count,
                            open_header_i.reserved, open_header_i.crc};

endmodule
