// Cover points of the diversity selector's outcomes.
module bgl_div_cover
  import bgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic        [1:0] path_sel_tok_valid_i,
    input token_t      [1:0] path_sel_tok_i,
    input logic              sel_report_valid_o,
    input sel_report_t       sel_report_o,
    input sel_events_t       sel_stat_events_o
);

  default clocking @(posedge clk_i);
  endclocking

  // COPY USED
  copy_none :
  cover property (disable iff (!rst_ni) sel_report_valid_o && sel_report_o.copy == SEL_COPY_NONE);
  copy_path0 :
  cover property (disable iff (!rst_ni) sel_report_valid_o && sel_report_o.copy == SEL_COPY_PATH0);
  copy_path1 :
  cover property (disable iff (!rst_ni) sel_report_valid_o && sel_report_o.copy == SEL_COPY_PATH1);
  copy_mixed :
  cover property (disable iff (!rst_ni) sel_report_valid_o && sel_report_o.copy == SEL_COPY_MIXED);

  // EVENTS
  late_byte :
  cover property (disable iff (!rst_ni) sel_stat_events_o.late_byte);
  header_mismatch :
  cover property (disable iff (!rst_ni) sel_stat_events_o.header_mismatch);
  overflow :
  cover property (disable iff (!rst_ni) sel_stat_events_o.overflow);
  absent :
  cover property (disable iff (!rst_ni) sel_stat_events_o.absent);

  // RESET
  // A burst is open on a path from its start token to its end or abort token. The bytes come
  // every few cycles, so a token in the cycle before the reset is not required.
  logic [1:0] open_q;

  for (genvar p = 0; p < 2; p++) begin : g_open
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[p] <= 1'b0;
      end else if (path_sel_tok_valid_i[p]) begin
        if (path_sel_tok_i[p].kind == TOK_START) begin
          open_q[p] <= 1'b1;
        end else if (path_sel_tok_i[p].kind == TOK_END || path_sel_tok_i[p].kind == TOK_ABORT) begin
          open_q[p] <= 1'b0;
        end
      end
    end
  end

  reset_mid_traffic :
  cover property (!rst_ni && $past(rst_ni) && $past(|open_q));

endmodule

bind bgl_div_select bgl_div_cover u_div_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .path_sel_tok_valid_i(path_sel_tok_valid_i),
    .path_sel_tok_i      (path_sel_tok_i),
    .sel_report_valid_o  (sel_report_valid_o),
    .sel_report_o        (sel_report_o),
    .sel_stat_events_o   (sel_stat_events_o)
);
