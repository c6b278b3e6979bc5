// Cover points of the whole block: reset in traffic, report races and a blocked path.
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
    input logic         [NUM_PATHS-1:0] path_report_valid,
    input logic                         sel_report_valid,
    input path_status_t [NUM_PATHS-1:0] path_stat_status,
    input logic                         sel_dil_tok_valid,
    input token_t                       sel_dil_tok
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

  // REPORTS THAT MEET
  report_two_paths :
  cover property (disable iff (!rst_sync_n) NUM_PATHS > 1 && path_report_valid[0]
                  && path_report_valid[NUM_PATHS-1]);
  report_selection_with_path :
  cover property (disable iff (!rst_sync_n) NUM_PATHS > 1 && sel_report_valid
                  && (|path_report_valid));

  // ONE PATH BLOCKED FOR A WHOLE INTERLEAVER FRAME
  // a path counts when it was blocked in every cycle from one frame start to the next
  logic                 frame_start;
  logic                 frame_seen_q;
  logic [NUM_PATHS-1:0] blocked_frame_q;
  logic [NUM_PATHS-1:0] blocked;

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_blocked
    assign blocked[p] = path_stat_status[p].blocked;
  end

  assign frame_start = sel_dil_tok_valid && sel_dil_tok.kind == TOK_START && sel_dil_tok.desc.b == '0;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frame_seen_q    <= 1'b0;
      blocked_frame_q <= '0;
    end else if (frame_start) begin
      frame_seen_q    <= 1'b1;
      blocked_frame_q <= blocked;
    end else begin
      blocked_frame_q <= blocked_frame_q & blocked;
    end
  end

  path_blocked_whole_frame :
  cover property (disable iff (!rst_sync_n) NUM_PATHS > 1 && frame_start && frame_seen_q
                  && (|(blocked_frame_q & blocked)));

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
    .path_report_valid   (path_report_valid),
    .sel_report_valid    (sel_report_valid),
    .path_stat_status    (path_stat_status),
    .sel_dil_tok_valid   (sel_dil_tok_valid),
    .sel_dil_tok         (sel_dil_tok)
);
