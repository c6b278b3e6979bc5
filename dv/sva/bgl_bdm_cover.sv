// Cover points of the whole block: reset in traffic and a blocked path.
module bgl_bdm_cover
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rst_sync_n,
    input logic         [NUM_PATHS-1:0] s_axis_sample_tvalid,
    input logic                         s_axil_awvalid,
    input logic                         s_axil_arvalid,
    input logic                         m_axis_data_tvalid,
    input logic                         dil_busy,
    input logic                         sel_report_valid,
    input path_status_t [NUM_PATHS-1:0] path_stat_status,
    input sel_report_t                  sel_report
);

  default clocking @(posedge clk_i);
  endclocking

  // RESET IN TRAFFIC
  // sampled at the first edge of a reset, against the cycle before it
  reset_mid_traffic :
  cover property (!rst_ni && $past(rst_ni) && $past(dil_busy) && $past(|s_axis_sample_tvalid));
  reset_mid_output :
  cover property (!rst_ni && $past(rst_ni) && $past(m_axis_data_tvalid));
  reset_access_first_cycle :
  cover property (rst_ni && rst_sync_n && !$past(rst_sync_n) && (s_axil_arvalid || s_axil_awvalid));

  // ONE PATH BLOCKED FOR A WHOLE INTERLEAVER FRAME
  // Every burst of a frame of two or more bursts was taken from the other path alone while the path
  // was blocked. The selector reports lag the path inputs by the header and the skew, so the frame
  // is judged by its reports and not by the blocked status at the frame starts.
  logic [NUM_PATHS-1:0] blocked;
  logic [          1:0] path_blocked;
  logic [          1:0] taken;
  logic                 first_report;
  logic                 next_report;
  logic                 frame_open_q;
  logic [         11:0] frame_count_q;
  logic [          3:0] next_burst_q;
  logic                 all_copied_q;
  logic [          1:0] none_taken_q;
  logic [          1:0] blocked_seen_q;

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_blocked
    assign blocked[p] = path_stat_status[p].blocked;
  end

  assign path_blocked = {blocked[NUM_PATHS-1], blocked[0]};
  assign taken = {sel_report.path1_bytes != '0, sel_report.path0_bytes != '0};
  assign first_report = sel_report_valid && sel_report.desc.b == '0;
  assign next_report = sel_report_valid && frame_open_q && sel_report.desc.b == next_burst_q
      && sel_report.desc.frame_count == frame_count_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frame_open_q   <= 1'b0;
      frame_count_q  <= '0;
      next_burst_q   <= '0;
      all_copied_q   <= 1'b0;
      none_taken_q   <= '0;
      blocked_seen_q <= '0;
    end else if (first_report) begin
      frame_open_q   <= 1'b1;
      frame_count_q  <= sel_report.desc.frame_count;
      next_burst_q   <= 4'd1;
      all_copied_q   <= sel_report.copy != SEL_COPY_NONE;
      none_taken_q   <= ~taken;
      blocked_seen_q <= path_blocked;
    end else begin
      blocked_seen_q <= blocked_seen_q | path_blocked;
      if (next_report) begin
        next_burst_q <= next_burst_q + 4'd1;
        all_copied_q <= all_copied_q && sel_report.copy != SEL_COPY_NONE;
        none_taken_q <= none_taken_q & ~taken;
      end else if (sel_report_valid) begin
        frame_open_q <= 1'b0;
      end
    end
  end

  path_blocked_whole_frame :
  cover property (disable iff (!rst_sync_n) NUM_PATHS > 1 && next_report
                  && sel_report.desc.b == sel_report.desc.d_minus1 && all_copied_q
                  && sel_report.copy != SEL_COPY_NONE
                  && (|(none_taken_q & ~taken & (blocked_seen_q | path_blocked))));

endmodule

bind bgl_bdm bgl_bdm_cover #(
    .NUM_PATHS(NUM_PATHS)
) u_bdm_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rst_sync_n          (rst_sync_n),
    .s_axis_sample_tvalid(s_axis_sample_tvalid),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_arvalid      (s_axil_arvalid),
    .m_axis_data_tvalid  (m_axis_data_tvalid),
    .dil_busy            (dil_busy),
    .sel_report_valid    (sel_report_valid),
    .path_stat_status    (path_stat_status),
    .sel_report          (sel_report)
);
