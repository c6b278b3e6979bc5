// Per-burst report packets with codeword counts since the last accepted path report.
module bgl_report
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS  = 1,
    parameter int unsigned FIFO_DEPTH = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic           [         NUM_PATHS-1:0] path_report_valid_i,
    input  burst_report_t  [         NUM_PATHS-1:0] path_report_i,
    input  logic                                    sel_report_valid_i,
    input  sel_report_t                             sel_report_i,
    input  decode_events_t                          decode_events_i,
    output logic                                    report_valid_o,
    input  logic                                    report_ready_i,
    output logic           [REPORT_TDATA_WIDTH-1:0] report_data_o,
    output logic                                    report_last_o,
    output logic           [                   1:0] report_stat_drops_o
);

  typedef logic [REPORT_COUNT_WIDTH-1:0] report_count_t;

  typedef enum logic [1:0] {
    KIND_PATH      = 2'd0,
    KIND_SELECTION = 2'd1
  } packet_kind_e;

  typedef logic [REPORT_BEATS-1:0][REPORT_TDATA_WIDTH-1:0] packet_t;

  localparam int unsigned PACKET_WIDTH = $bits(packet_t);
  localparam int unsigned BEAT_WIDTH = $clog2(REPORT_BEATS);
  localparam int unsigned SOURCES = (NUM_PATHS > 1) ? NUM_PATHS + 1 : NUM_PATHS;
  localparam int unsigned SOURCE_WIDTH = $clog2(SOURCES + 1);
  localparam int unsigned SELECTION = NUM_PATHS;  // source index of the selection report

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  // Path reports are at least a burst apart per path, so one pending slot per
  // path is enough. Path 0 goes first, then path 1, then the selection report.
  // A pending report is granted in a cycle of its own, taken or dropped.
  logic          [   NUM_PATHS-1:0] pending_q;
  burst_report_t [   NUM_PATHS-1:0] pending_report_q;
  logic                             sel_pending_q;
  sel_report_t                      sel_pending_report_q;
  logic                             sel_overwrite;
  logic                             grant_valid;
  logic          [SOURCE_WIDTH-1:0] grant_source;
  logic                             grant_path_report;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PATHS; p++) begin
        if (path_report_valid_i[p]) begin
          pending_q[p] <= 1'b1;
        end else if (grant_valid && (grant_source == SOURCE_WIDTH'(p))) begin
          pending_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PATHS; p++) begin
      if (path_report_valid_i[p]) begin
        pending_report_q[p] <= path_report_i[p];
      end
    end
  end

  always_comb begin
    grant_valid  = 1'b0;
    grant_source = '0;
    if ((NUM_PATHS > 1) && sel_pending_q) begin
      grant_valid  = 1'b1;
      grant_source = SOURCE_WIDTH'(SELECTION);
    end
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (pending_q[p]) begin
        grant_valid  = 1'b1;
        grant_source = SOURCE_WIDTH'(p);
      end
    end
  end

  assign grant_path_report = grant_valid && (32'(grant_source) < NUM_PATHS);

  // SELECTION REPORT SLOT
  if (NUM_PATHS > 1) begin : g_sel
    // a selection report that finds its slot still waiting replaces it, and
    // the waiting one is counted as dropped
    assign sel_overwrite = sel_report_valid_i && sel_pending_q
        && !(grant_valid && (grant_source == SOURCE_WIDTH'(SELECTION)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_pending_q <= 1'b0;
      end else if (sel_report_valid_i) begin
        sel_pending_q <= 1'b1;
      end else if (grant_valid && (grant_source == SOURCE_WIDTH'(SELECTION))) begin
        sel_pending_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (sel_report_valid_i) begin
        sel_pending_report_q <= sel_report_i;
      end
    end
  end else begin : g_no_sel
    assign sel_overwrite        = 1'b0;
    assign sel_pending_q        = 1'b0;
    assign sel_pending_report_q = '0;

    logic unused_sel;
    assign unused_sel = ^{sel_report_valid_i, sel_report_i};
  end

  // ---------------------------------------------------------------------------
  // CODEWORD COUNTS
  // ---------------------------------------------------------------------------
  report_count_t cw_ok_q;
  report_count_t cw_corrected_q;
  report_count_t cw_failed_q;
  logic          fifo_in_ready;
  logic          accept;

  // only an accepted path report takes the counts
  assign accept = grant_path_report && fifo_in_ready;

  function automatic report_count_t count_next(report_count_t count, logic clear, logic step);
    report_count_t base;
    base = clear ? '0 : count;
    if (step && (base != '1)) begin
      base = base + 1'b1;
    end
    return base;
  endfunction

  // an accepted report takes the counts so far and restarts them; a dropped
  // report leaves them for the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_ok_q        <= '0;
      cw_corrected_q <= '0;
      cw_failed_q    <= '0;
    end else if (accept || decode_events_i.cw_ok || decode_events_i.cw_corrected ||
                 decode_events_i.cw_failed) begin
      cw_ok_q        <= count_next(cw_ok_q, accept, decode_events_i.cw_ok);
      cw_corrected_q <= count_next(cw_corrected_q, accept, decode_events_i.cw_corrected);
      cw_failed_q    <= count_next(cw_failed_q, accept, decode_events_i.cw_failed);
    end
  end

  // ---------------------------------------------------------------------------
  // PACKETS
  // ---------------------------------------------------------------------------

  burst_report_t path_report;
  burst_desc_t   path_desc;
  burst_desc_t   sel_desc;
  packet_t       path_packet;
  packet_t       sel_packet;
  packet_t       fifo_in;

  assign path_report = pending_report_q[grant_source[0]];
  assign path_desc   = path_report.desc;
  assign sel_desc    = sel_pending_report_q.desc;

  always_comb begin
    path_packet = '0;
    path_packet[0] = {
      2'd0,
      KIND_PATH,
      grant_source[0],
      path_desc.modulation,
      path_desc.b,
      path_desc.d_minus1,
      path_desc.m_minus1,
      path_desc.p,
      path_desc.n
    };
    path_packet[1] = {path_report.esn0, 2'd0, path_report.verdict, path_desc.frame_count};
    path_packet[2] = path_report.frequency;
    path_packet[3] = {2'd0, cw_failed_q, cw_corrected_q, cw_ok_q};

    sel_packet = '0;
    sel_packet[0] = {
      sel_pending_report_q.copy,
      KIND_SELECTION,
      1'b0,
      sel_desc.modulation,
      sel_desc.b,
      sel_desc.d_minus1,
      sel_desc.m_minus1,
      sel_desc.p,
      sel_desc.n
    };
    sel_packet[1] = {20'd0, sel_desc.frame_count};
    sel_packet[2] = {
      5'd0, sel_pending_report_q.path1_bytes, 5'd0, sel_pending_report_q.path0_bytes
    };
    sel_packet[3] = {21'd0, sel_pending_report_q.late_bytes};

    fifo_in = grant_path_report ? path_packet : sel_packet;
  end

  // ---------------------------------------------------------------------------
  // PACKET FIFO
  // ---------------------------------------------------------------------------
  packet_t                            fifo_out;
  logic                               fifo_out_valid;
  logic                               fifo_out_ready;
  logic    [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  bgl_fifo #(
      .WIDTH(PACKET_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // a report that finds the FIFO full is dropped and counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_stat_drops_o <= '0;
    end else begin
      report_stat_drops_o <= 2'(grant_valid && !fifo_in_ready) + 2'(sel_overwrite);
    end
  end

  // ---------------------------------------------------------------------------
  // SERIALIZER
  // ---------------------------------------------------------------------------
  // one registered output beat; the next beat loads when it is empty or taken
  logic [BEAT_WIDTH-1:0] beat_q;
  logic                  beat_last;
  logic                  load;

  assign beat_last      = (beat_q == BEAT_WIDTH'(REPORT_BEATS - 1));
  assign load           = fifo_out_valid && (!report_valid_o || report_ready_i);
  assign fifo_out_ready = load && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      report_valid_o <= 1'b0;
      report_last_o  <= 1'b0;
    end else if (load) begin
      beat_q         <= beat_last ? '0 : beat_q + 1'b1;
      report_valid_o <= 1'b1;
      report_last_o  <= beat_last;
    end else if (report_ready_i) begin
      report_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      report_data_o <= fifo_out[beat_q];
    end
  end

  // the other decode events are counted in the register file only
  logic unused_events;
  assign unused_events = ^{
    decode_events_i.erasures,
    decode_events_i.frame_overflow,
    decode_events_i.burst_dropped,
    fifo_count
  };

endmodule
