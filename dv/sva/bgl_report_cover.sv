// Cover points of the report queue: reports that arrive in one cycle.
module bgl_report_cover #(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_PATHS-1:0] path_report_valid_i,
    input logic                 sel_report_valid_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // REPORTS THAT MEET
  report_two_paths :
  cover property (NUM_PATHS > 1 && path_report_valid_i[0] && path_report_valid_i[NUM_PATHS-1]);
  report_selection_with_path :
  cover property (NUM_PATHS > 1 && sel_report_valid_i && (|path_report_valid_i));

endmodule

bind bgl_report bgl_report_cover #(
    .NUM_PATHS(NUM_PATHS)
) u_report_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .path_report_valid_i(path_report_valid_i),
    .sel_report_valid_i (sel_report_valid_i)
);
