// Per-burst report packets with codeword counts since the last accepted report.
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
    input  decode_events_t                          decode_events_i,
    output logic                                    report_valid_o,
    input  logic                                    report_ready_i,
    output logic           [REPORT_TDATA_WIDTH-1:0] report_data_o,
    output logic                                    report_last_o,
    output logic                                    report_stat_drop_o
);

  typedef logic [REPORT_COUNT_WIDTH-1:0] report_count_t;

  typedef struct packed {
    logic          path;
    burst_report_t report;
    report_count_t cw_ok;
    report_count_t cw_corrected;
    report_count_t cw_failed;
  } packet_t;

  localparam int unsigned PACKET_WIDTH = $bits(packet_t);
  localparam int unsigned BEAT_WIDTH = $clog2(REPORT_BEATS);

  // ---------------------------------------------------------------------------
  // PATH ARBITRATION
  // ---------------------------------------------------------------------------
  // reports are at least a burst apart per path, so one pending slot per path
  // is enough; path 0 goes first when both are pending
  logic          [NUM_PATHS-1:0] pending_q;
  burst_report_t [NUM_PATHS-1:0] pending_report_q;
  logic                          grant_valid;
  logic                          grant_path;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PATHS; p++) begin
        if (path_report_valid_i[p]) begin
          pending_q[p] <= 1'b1;
        end else if (grant_valid && (grant_path == 1'(p))) begin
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
    grant_valid = 1'b0;
    grant_path  = 1'b0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (pending_q[p]) begin
        grant_valid = 1'b1;
        grant_path  = 1'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODEWORD COUNTS
  // ---------------------------------------------------------------------------
  report_count_t cw_ok_q;
  report_count_t cw_corrected_q;
  report_count_t cw_failed_q;
  logic          fifo_in_ready;
  logic          accept;

  assign accept = grant_valid && fifo_in_ready;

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
  // PACKET FIFO
  // ---------------------------------------------------------------------------
  packet_t                            fifo_in;
  packet_t                            fifo_out;
  logic                               fifo_out_valid;
  logic                               fifo_out_ready;
  logic    [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  always_comb begin
    fifo_in              = '0;
    fifo_in.path         = grant_path;
    fifo_in.report       = pending_report_q[grant_path];
    fifo_in.cw_ok        = cw_ok_q;
    fifo_in.cw_corrected = cw_corrected_q;
    fifo_in.cw_failed    = cw_failed_q;
  end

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
      report_stat_drop_o <= 1'b0;
    end else begin
      report_stat_drop_o <= grant_valid && !fifo_in_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // SERIALIZER
  // ---------------------------------------------------------------------------
  // one registered output beat; the next beat loads when it is empty or taken
  logic        [        BEAT_WIDTH-1:0] beat_q;
  logic                                 beat_last;
  logic                                 load;
  logic        [REPORT_TDATA_WIDTH-1:0] beat_data;
  burst_desc_t                          desc;

  assign desc           = fifo_out.report.desc;
  assign beat_last      = (beat_q == BEAT_WIDTH'(REPORT_BEATS - 1));
  assign load           = fifo_out_valid && (!report_valid_o || report_ready_i);
  assign fifo_out_ready = load && beat_last;

  always_comb begin
    unique case (beat_q)
      2'd0: begin
        beat_data = {
          4'd0, fifo_out.path, desc.modulation, desc.b, desc.d_minus1, desc.m_minus1, desc.p, desc.n
        };
      end
      2'd1: beat_data = {fifo_out.report.esn0, 4'd0, desc.frame_count};
      2'd2: beat_data = fifo_out.report.frequency;
      default: beat_data = {2'd0, fifo_out.cw_failed, fifo_out.cw_corrected, fifo_out.cw_ok};
    endcase
  end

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
      report_data_o <= beat_data;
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
