// Line timer of the acquisition sequencer, counted in input samples.
module bgl_acq_line_timer
  import bgl_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       sample_valid_i,
    input  logic       blocked_i,            // after the start-up
    input  acq_state_e state_i,
    input  logic       frame_locked_i,
    input  logic       frame_uw_found_i,
    input  logic       frame_header_busy_i,
    input  logic       line_framed_i,        // frame lock with the carrier lock
    input  logic       line_lost_i,          // a line with frame lock seen, no carrier lock
    input  logic       line_held_i,          // both locks, steady, a verdict on the carrier
    input  logic       line_judging_i,       // both locks, no line check verdict yet
    input  logic       line_judged_i,        // the first verdict of a line with both locks
    input  logic       line_resumed_i,       // a timing restart at a resume with both locks
    input  logic       line_clear_i,         // search start or result, retry, re-seed, framed line
    input  logic       backoff_clear_i,      // frame lock, restart or enable
    input  logic       spacing_clear_i,      // restart or enable
    input  logic       line_exit_i,          // the sequencer leaves a line on the timer
    output logic       line_over_o
);

  localparam int unsigned LINE_WIDTH = 19;
  localparam int unsigned SPACING_WIDTH = 18;
  localparam int unsigned BACKOFF_WIDTH = 3;
  localparam logic [BACKOFF_WIDTH-1:0] BACKOFF_MAX = BACKOFF_WIDTH'(6);
  localparam logic [LINE_WIDTH-1:0] LINE_BASE_SAMPLES = LINE_WIDTH'(2048);  // 512 symbols
  localparam logic [LINE_WIDTH-1:0] SPACING_MARGIN_SAMPLES = LINE_WIDTH'(512);  // 128 symbols

  // A held line waits for the longest legal UW spacing (UW, header and a whole BPSK payload of
  // the largest size), then the next UW and header, plus 128 symbols.
  localparam int unsigned LONGEST_BURST_SYMBOLS = UW_LENGTH + HEADER_SYMBOLS + 8 * MAX_PAYLOAD_BYTES;
  localparam int unsigned HOLD_SYMBOLS = LONGEST_BURST_SYMBOLS + UW_LENGTH + HEADER_SYMBOLS + 128;
  localparam logic [LINE_WIDTH-1:0] HOLD_SAMPLES = LINE_WIDTH'(4 * HOLD_SYMBOLS);

  // ---------------------------------------------------------------------------
  // LINE COUNT
  // ---------------------------------------------------------------------------
  // The count starts again when a line becomes held and when it stops being held, so a held line
  // gets its whole hold and a line that loses a lock gets W from that moment. It also starts again
  // at the first verdict of a locked line, which then gets W to become steady, at a resume that
  // restarts the timing of a locked line, which then gets W to lock again, and when a line that
  // had frame lock gets the carrier lock back, which then gets W to be held again.
  logic [LINE_WIDTH-1:0] line_samples_q;
  logic                  line_running;
  logic                  line_held_q;
  logic                  line_lost_q;
  logic                  held_change;
  logic                  lost_end;
  logic                  count_restart;

  assign line_running = sample_valid_i && !blocked_i &&
      (state_i == ACQ_SETTLE || state_i == ACQ_TRACK);
  assign held_change = line_held_i != line_held_q;
  assign lost_end = line_lost_q && !line_lost_i;
  assign count_restart = line_clear_i || held_change || line_judged_i || line_resumed_i || lost_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_held_q <= 1'b0;
      line_lost_q <= 1'b0;
    end else begin
      line_held_q <= line_held_i;
      line_lost_q <= line_lost_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_samples_q <= '0;
    end else if (count_restart) begin
      line_samples_q <= '0;
    end else if (line_running && line_samples_q != '1) begin
      line_samples_q <= line_samples_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BACKOFF
  // ---------------------------------------------------------------------------
  logic [BACKOFF_WIDTH-1:0] backoff_q;  // line exits since the last frame lock

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_q <= '0;
    end else if (backoff_clear_i) begin
      backoff_q <= '0;
    end else if (line_exit_i && backoff_q != BACKOFF_MAX) begin
      backoff_q <= backoff_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UW SPACING
  // ---------------------------------------------------------------------------
  // Frame lock rises the cycle after the UW found from hunting, so a spacing is
  // taken only between two UWs of one lock, the first marked by uw_seen_q.
  logic [SPACING_WIDTH-1:0] uw_gap_q;  // samples since the last UW found
  logic [SPACING_WIDTH-1:0] spacing_q;  // longest spacing in lock
  logic                     uw_seen_q;
  logic                     frame_locked_q;
  logic                     gap_longer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uw_gap_q       <= '0;
      spacing_q      <= '0;
      uw_seen_q      <= 1'b0;
      frame_locked_q <= 1'b0;
      gap_longer_q   <= 1'b0;
    end else begin
      frame_locked_q <= frame_locked_i;
      gap_longer_q   <= uw_gap_q > spacing_q;

      if (frame_uw_found_i) begin
        uw_gap_q <= '0;
      end else if (sample_valid_i && uw_gap_q != '1) begin
        uw_gap_q <= uw_gap_q + 1'b1;
      end

      if (frame_uw_found_i) begin
        uw_seen_q <= 1'b1;
      end else if (frame_locked_q && !frame_locked_i) begin
        uw_seen_q <= 1'b0;
      end

      if (spacing_clear_i) begin
        spacing_q <= '0;
      end else if (frame_uw_found_i && frame_locked_i && uw_seen_q && gap_longer_q) begin
        spacing_q <= uw_gap_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LIMIT
  // ---------------------------------------------------------------------------
  // The limit trails its inputs by three cycles, far less than the shortest line. A change of
  // the held state, a first verdict, a resume and the end of a lost carrier lock restart the
  // count in the same cycle, so the lag never ends a line early.
  logic [LINE_WIDTH-1:0] backoff_limit_q;
  logic [LINE_WIDTH-1:0] spacing_limit_q;
  logic [LINE_WIDTH-1:0] limit_q;
  logic                  line_kept;  // no exit whatever the count

  assign line_kept = count_restart || line_framed_i || frame_header_busy_i || line_judging_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_limit_q <= LINE_BASE_SAMPLES;
      spacing_limit_q <= SPACING_MARGIN_SAMPLES;
      limit_q         <= LINE_BASE_SAMPLES;
      line_over_o     <= 1'b0;
    end else begin
      backoff_limit_q <= LINE_BASE_SAMPLES << backoff_q;
      spacing_limit_q <= LINE_WIDTH'(spacing_q) + SPACING_MARGIN_SAMPLES;
      // a re-seed on the line waits for no UW, so it takes no spacing floor
      if (line_held_q) begin
        limit_q <= HOLD_SAMPLES;
      end else if (line_lost_i) begin
        limit_q <= backoff_limit_q;
      end else begin
        limit_q <= (spacing_limit_q > backoff_limit_q) ? spacing_limit_q : backoff_limit_q;
      end
      line_over_o <= !line_kept && (line_samples_q >= limit_q);
    end
  end

endmodule
