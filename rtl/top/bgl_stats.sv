// Statistics counters of the paths and the decoder.
module bgl_stats
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1,
    parameter int unsigned SEL_COUNTERS = $bits(sel_events_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input path_events_t [NUM_PATHS-1:0] path_events_i,
    input decode_events_t decode_events_i,
    input logic [1:0] report_drops_i,
    input sel_events_t sel_events_i,
    output logic [NUM_PATHS-1:0][PATH_COUNTERS-1:0][COUNT_WIDTH-1:0] path_count_o,
    output logic [DECODE_COUNTERS-1:0][COUNT_WIDTH-1:0] decode_count_o,
    output logic [SEL_COUNTERS-1:0][COUNT_WIDTH-1:0] sel_count_o
);

  // PATH COUNTERS
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    logic [PATH_COUNTERS-1:0] path_step;

    assign path_step = path_events_i[p];

    for (genvar c = 0; c < PATH_COUNTERS; c++) begin : g_counter
      bgl_counter #(
          .WIDTH     (COUNT_WIDTH),
          .STEP_WIDTH(1)
      ) u_counter (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(clear_i),
          .step_i (path_step[PATH_COUNTERS-1-c]),
          .count_o(path_count_o[p][c])
      );
    end
  end

  // DECODE COUNTERS
  logic [DECODE_COUNTERS-1:0][7:0] decode_step;

  assign decode_step[DECODE_CW_OK]          = 8'(decode_events_i.cw_ok);
  assign decode_step[DECODE_CW_CORRECTED]   = 8'(decode_events_i.cw_corrected);
  assign decode_step[DECODE_CW_FAILED]      = 8'(decode_events_i.cw_failed);
  assign decode_step[DECODE_ERASURES]       = decode_events_i.erasures;
  assign decode_step[DECODE_FRAME_OVERFLOW] = 8'(decode_events_i.frame_overflow);
  assign decode_step[DECODE_BURST_DROPPED]  = 8'(decode_events_i.burst_dropped);
  assign decode_step[DECODE_REPORT_DROPPED] = 8'(report_drops_i);

  for (genvar c = 0; c < DECODE_COUNTERS; c++) begin : g_decode_counter
    bgl_counter #(
        .WIDTH     (COUNT_WIDTH),
        .STEP_WIDTH(8)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .step_i (decode_step[c]),
        .count_o(decode_count_o[c])
    );
  end

  // SELECTOR COUNTERS
  if (NUM_PATHS > 1) begin : g_sel
    logic [SEL_COUNTERS-1:0] sel_step;

    assign sel_step = sel_events_i;

    for (genvar c = 0; c < SEL_COUNTERS; c++) begin : g_counter
      bgl_counter #(
          .WIDTH     (COUNT_WIDTH),
          .STEP_WIDTH(1)
      ) u_counter (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(clear_i),
          .step_i (sel_step[SEL_COUNTERS-1-c]),
          .count_o(sel_count_o[c])
      );
    end
  end else begin : g_no_sel
    assign sel_count_o = '0;

    logic unused_sel_events;
    assign unused_sel_events = ^sel_events_i;
  end

endmodule
