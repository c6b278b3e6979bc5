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
    input  logic                           acq_fs_hold_i,         // path idle
    // carrier loop for the walk rule
    input  logic                           crec_fs_valid_i,
    input  phase_t                         crec_fs_phase_i,
    input  logic signed   [ FCW_WIDTH-1:0] crec_fs_integrator_i,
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
    output logic                           fs_acq_header_busy_o,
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
  logic [    PAYLOAD_TAP:1]                line_filled_q;
  logic [    PAYLOAD_TAP:1]                line_blocked_q;
  logic [    PAYLOAD_TAP:1]                line_erased_q;
  logic [    PAYLOAD_TAP:1][          2:0] line_bits_q;
  logic [    PAYLOAD_TAP:1][REL_WIDTH-1:0] line_reliability_q;
  logic [    PAYLOAD_TAP:1]                line_quality_q;  // quality valid and at the threshold
  logic [     HEADER_TAP:1][          2:0] line_sector_q;
  logic                                    in_quality;

  // threshold of the modulation the symbol was demapped with, the burst's own
  logic [QUALITY_WIDTH-1:0]                in_verdict_quality;

  always_comb begin
    unique case (in_symbol_q.modulation)
      MOD_BPSK: in_verdict_quality = cfg_i.verdict_bpsk;
      MOD_QPSK: in_verdict_quality = cfg_i.verdict_qpsk;
      default:  in_verdict_quality = cfg_i.verdict_8psk;
    endcase
  end

  assign in_quality = in_symbol_q.quality_valid && (in_symbol_q.quality >= in_verdict_quality);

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
      line_quality_q     <= {line_quality_q[PAYLOAD_TAP-1:1], in_quality};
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
  logic       restart;
  logic       hold_q;
  logic       hold_start;
  logic       corr_clear;
  logic       hunt;
  logic       peak_valid;
  logic       peak_found;
  seq_t       peak_seq;
  logic [2:0] peak_rotation;
  logic       window_valid;
  seq_t       window_first;
  seq_t       window_last;

  // Idle holds every unit in its restart, so nothing is hunted or accepted. Only the first
  // cycle asks for a hunt descriptor, as one restart pulse would.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b1;
    end else begin
      hold_q <= acq_fs_hold_i;
    end
  end

  assign hold_start = acq_fs_hold_i && !hold_q;
  assign restart    = acq_fs_restart_i || acq_fs_hold_i;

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
      .hunt_i          (hunt),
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
  logic        payload_quality_ok;
  logic        payload_walk_ok;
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
      .symbol_blocked_i    (line_blocked_q[PAYLOAD_TAP]),
      .symbol_quality_i    (line_quality_q[PAYLOAD_TAP]),
      .crec_valid_i        (crec_fs_valid_i),
      .crec_phase_i        (crec_fs_phase_i),
      .crec_integrator_i   (crec_fs_integrator_i),
      .walk_threshold_i    (cfg_i.verdict_walk),
      .token_valid_o       (payload_token_valid),
      .token_o             (payload_token),
      .done_o              (payload_done),
      .quality_ok_o        (payload_quality_ok),
      .walk_ok_o           (payload_walk_ok),
      .busy_o              (payload_busy)
  );

  // ---------------------------------------------------------------------------
  // LOCK CONTROL
  // ---------------------------------------------------------------------------
  logic   accept;
  logic   miss;
  logic   slip;
  logic   unverified;
  logic   header_good;
  logic   header_bad;
  logic   hunt_again;
  logic   three_windows;
  logic   confirm;
  logic   header_wait;
  // lock state, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   in_window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   locked;
  logic   desc_busy;  // a descriptor waits or starts ahead
  logic   verdict_held;
  logic   verdict_valid;
  token_t verdict_token;
  logic   missing_valid;
  token_t missing_token;

  bgl_frame_lock #(
      .SPAN_WIDTH(SPAN_WIDTH)
  ) u_frame_lock (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .miss_limit_i     (cfg_i.miss_limit),
      .restart_i        (restart),
      .symbol_valid_i   (in_valid_q),
      .symbol_seq_i     (newest_seq),
      .symbol_blocked_i (in_symbol_q.blocked),
      .peak_valid_i     (peak_valid),
      .peak_found_i     (peak_found),
      .peak_seq_i       (peak_seq),
      .peak_rotation_i  (peak_rotation),
      .hunt_o           (hunt),
      .window_valid_o   (window_valid),
      .window_first_o   (window_first),
      .window_last_o    (window_last),
      .desc_busy_i      (desc_busy),
      .result_valid_i   (result_valid),
      .result_ok_i      (result_ok),
      .result_header_i  (result_header),
      .open_header_i    (open_header),
      .open_span_i      (open_span),
      .payload_done_i   (payload_done),
      .payload_desc_i   (payload_token.desc),
      .payload_quality_i(payload_quality_ok && payload_walk_ok),
      .accept_o         (accept),
      .miss_o           (miss),
      .slip_o           (slip),
      .unverified_o     (unverified),
      .header_good_o    (header_good),
      .header_bad_o     (header_bad),
      .hunt_again_o     (hunt_again),
      .three_windows_o  (three_windows),
      .confirm_o        (confirm),
      .header_wait_o    (header_wait),
      .in_window_o      (in_window),
      .anchor_o         (anchor_q),
      .locked_o         (locked),
      .verdict_held_o   (verdict_held),
      .verdict_valid_o  (verdict_valid),
      .verdict_o        (verdict_token),
      .missing_valid_o  (missing_valid),
      .missing_o        (missing_token)
  );

  assign header_start  = accept;
  assign payload_start = header_good;
  assign corr_clear    = restart;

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
      .hunt_i              (acq_fs_restart_i || hold_start || hunt_again),
      .accept_i            (accept),
      .accept_anchor_i     (peak_seq),
      .accept_rotation_i   (peak_rotation),
      .first_valid_i       (first_valid && header_wait),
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
  logic   [2:0] push_valid;
  token_t [2:0] push_token;
  // queue level, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_valid = {missing_valid, verdict_valid, payload_token_valid};
  assign push_token = {missing_token, verdict_token, payload_token};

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
  // Es/N0 is kept for a verdict held past a missed UW, because the payload
  // section run for the lost burst brings an estimate of its own.
  logic signed [ESN0_WIDTH-1:0] esn0_q;
  verdict_e                     report_verdict;

  always_comb begin
    unique case (verdict_token.kind)
      TOK_UNVERIFIED: report_verdict = VERDICT_UNVERIFIED;
      TOK_SLIPPED:    report_verdict = VERDICT_SLIPPED;
      default:        report_verdict = VERDICT_VERIFIED;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      esn0_q <= '0;
    end else if (esn0_valid_i && !verdict_held) begin
      esn0_q <= esn0_i;
    end
  end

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
      fs_report_valid_o            <= verdict_valid;
      fs_acq_locked_o              <= locked;
      fs_acq_uw_found_o            <= header_good;
      fs_acq_confirm_o             <= confirm;
      fs_dil_symbol_o              <= symbol_valid_i;
      fs_stat_events_o             <= '0;
      fs_stat_events_o.burst       <= header_good;
      fs_stat_events_o.uw_miss     <= miss;
      fs_stat_events_o.header_fail <= header_bad;
      fs_stat_events_o.slip        <= slip;
      fs_stat_events_o.unverified  <= unverified;
      if (accept) begin
        fs_stat_rotation_o <= peak_rotation;
      end
    end
  end

  // a UW found and its header not decided yet, in step with the lock output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_acq_header_busy_o <= 1'b0;
    end else begin
      fs_acq_header_busy_o <= header_busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_acq_confirm_mod_o <= MOD_BPSK;
    end else if (confirm) begin
      fs_acq_confirm_mod_o <= result_header.modulation;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verdict_valid) begin
      fs_report_o.desc      <= verdict_token.desc;
      fs_report_o.verdict   <= report_verdict;
      fs_report_o.esn0      <= esn0_q;
      fs_report_o.frequency <= '0;
    end
  end

  // frame sync drops no LSBs
  assign saturate_o = '0;

  // magnitude, section and modulation of the input are status only, and
  // the header's CRC is checked in the header
  logic unused_signals;
  assign unused_signals = ^{result_header.crc, result_header.reserved, in_symbol_q.magnitude,
                            in_symbol_q.section, in_symbol_q.modulation, in_symbol_q.phase[11:0],
                            payload_busy, open_valid};

endmodule
