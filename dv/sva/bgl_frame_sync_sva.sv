// Frame sync checks: input spacing, descriptor lead and order, tap timing and the token queue.
module bgl_frame_sync_sva
  import bgl_pkg::*;
#(
    parameter int unsigned DESC_LEAD_MIN = 24,  // symbols from the newest symbol to a start
    parameter int unsigned HEADER_TAP    = 10,
    parameter int unsigned PAYLOAD_TAP   = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                symbol_valid_i,
    input demap_symbol_t       symbol_i,
    input logic                acq_fs_restart_i,
    input logic                acq_fs_hold_i,
    input logic                restart,
    input logic                fs_crec_desc_valid_o,
    input section_desc_t       fs_crec_desc_o,
    input seq_t                newest_seq,
    input logic                have_symbol_q,
    input logic                accept,
    input logic                miss,
    input seq_t                peak_seq,
    input logic                payload_start,
    input logic                payload_done,
    input logic                payload_busy,
    input seq_t                anchor_q,
    input logic                window_valid,
    input seq_t                window_first,
    input logic                corr_valid,
    input seq_t                corr_seq,
    input logic                in_window,
    input logic          [2:0] queue_count,
    input logic          [2:0] push_valid,
    input logic                fs_report_valid_o,
    input logic                fs_acq_locked_o,
    input logic                fs_acq_uw_found_o,
    input path_events_t        fs_stat_events_o,
    input logic                fs_tok_valid_o,
    input token_t              fs_tok_o
);

  localparam int unsigned PAYLOAD_OFFSET = HEADER_SYMBOLS + 1;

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

  // INPUT
  logic seen_q;
  seq_t last_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (symbol_valid_i) begin
      seen_q     <= 1'b1;
      last_seq_q <= symbol_i.seq;
    end
  end

  assert property (symbol_valid_i |=> !symbol_valid_i [* 2]);
  assert property (symbol_valid_i && seen_q |-> symbol_i.seq == last_seq_q + seq_t'(1));

  // DESCRIPTORS
  // Every descriptor starts at least DESC_LEAD_MIN symbols after the newest
  // symbol of the cycle it was chosen in, and is sent only once the newest
  // symbol has reached the previous start, which puts the starts in order.
  // The previous start is tracked only until it is reached, because the
  // half-range compare says nothing about a start 32,768 symbols back.
  logic ahead_q;
  seq_t last_start_q;
  seq_t lead;

  assign lead = fs_crec_desc_o.start_seq - $past(newest_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else if (fs_crec_desc_valid_o) begin
      ahead_q      <= 1'b1;
      last_start_q <= fs_crec_desc_o.start_seq;
    end else if (seq_reached(newest_seq, last_start_q)) begin
      ahead_q <= 1'b0;
    end
  end

  assert property (fs_crec_desc_valid_o |-> have_symbol_q && !lead[SEQ_WIDTH-1]
                   && (lead >= seq_t'(DESC_LEAD_MIN)));
  assert property (fs_crec_desc_valid_o && ahead_q |-> seq_reached(newest_seq, last_start_q));

  // TAPS
  // The header tap must not have passed the symbol after an accepted UW, and
  // the payload tap not the first payload symbol when the payload starts.
  assert property (accept |-> seq_reached(peak_seq, newest_seq - seq_t'(HEADER_TAP)));
  assert property (payload_start |-> seq_reached(
      anchor_q + seq_t'(PAYLOAD_OFFSET - 1), newest_seq - seq_t'(PAYLOAD_TAP)
  ));

  // WINDOWS
  // Every window is in place before the correlator's peak pick has taken its
  // first position, so it is searched in full.
  logic corr_seen_q;
  seq_t corr_last_q;
  logic window_loaded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_seen_q <= 1'b0;
    end else if (corr_valid) begin
      corr_seen_q <= 1'b1;
      corr_last_q <= corr_seq;
    end
  end

  assign window_loaded = window_valid && (!$past(
      window_valid
  ) || (window_first != $past(
      window_first
  )));

  assert property (window_loaded |-> !corr_seen_q || !seq_reached(corr_last_q, window_first));

  // VERDICTS
  // A UW decision finds the previous payload ended.
  assert property ((accept || miss) && in_window |-> !payload_busy && !payload_done);
  assert property (fs_report_valid_o |-> $past(push_valid[1]));

  // TOKEN QUEUE
  logic [3:0] pushes;

  assign pushes = 4'(push_valid[0]) + 4'(push_valid[1]) + 4'(push_valid[2]);

  assert property (4'(queue_count) + pushes - 4'(queue_count != '0) <= 4'd4);
  assert property (!(restart && payload_start));
  assert property (payload_start |-> !payload_busy);

  // HOLD
  // The hold restarts frame sync in its first cycle. Lock, reports and burst
  // events are clear from its third cycle, and the last payload tokens
  // pushed before it leave the queue within eight cycles.
  logic [3:0] hold_age_q;  // earlier cycles of this hold, saturating
  logic       hold_settled;
  logic       hold_drained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_age_q <= '0;
    end else if (!acq_fs_hold_i) begin
      hold_age_q <= '0;
    end else if (hold_age_q != '1) begin
      hold_age_q <= hold_age_q + 4'd1;
    end
  end

  assign hold_settled = acq_fs_hold_i && (hold_age_q >= 4'd2);
  assign hold_drained = acq_fs_hold_i && (hold_age_q >= 4'd8);

  assert property (acq_fs_hold_i |-> restart && !accept && !payload_start);
  assert property (acq_fs_hold_i && (hold_age_q != '0) |-> !payload_busy && !payload_done);
  assert property (hold_settled |-> !fs_acq_locked_o && !fs_acq_uw_found_o && !fs_report_valid_o);
  assert property (hold_settled |-> !fs_stat_events_o.burst && !fs_stat_events_o.uw_miss
                   && !fs_stat_events_o.header_fail && !fs_stat_events_o.slip);
  assert property (hold_settled && fs_crec_desc_valid_o |-> fs_crec_desc_o.section == SEC_HUNT);
  assert property (hold_drained && fs_tok_valid_o |-> !(fs_tok_o.kind inside {TOK_START, TOK_BYTE, TOK_END}));

  // KNOWN VALUES
  assert property (!$isunknown(fs_crec_desc_valid_o));
  assert property (fs_crec_desc_valid_o |-> !$isunknown(fs_crec_desc_o));
  assert property (fs_tok_valid_o |-> !$isunknown(fs_tok_o.kind));

endmodule
