// Proof harness of bgl_report: the report stream holds every beat until taken and ends packets every fourth beat.
module bgl_report_formal
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [NUM_PATHS-1:0] path_report_valid_i,
    input burst_report_t  [NUM_PATHS-1:0] path_report_i,
    input logic                           sel_report_valid_i,
    input sel_report_t                    sel_report_i,
    input decode_events_t                 decode_events_i,
    input logic                           report_ready_i
);

  logic                          report_valid;
  logic [REPORT_TDATA_WIDTH-1:0] report_data;
  logic                          report_last;
  logic [                   1:0] report_drops;

  bgl_report #(
      .NUM_PATHS (NUM_PATHS),
      .FIFO_DEPTH(2)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .path_report_valid_i(path_report_valid_i),
      .path_report_i      (path_report_i),
      .sel_report_valid_i (sel_report_valid_i),
      .sel_report_i       (sel_report_i),
      .decode_events_i    (decode_events_i),
      .report_valid_o     (report_valid),
      .report_ready_i     (report_ready_i),
      .report_data_o      (report_data),
      .report_last_o      (report_last),
      .report_stat_drops_o(report_drops)
  );

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // BEATS OF A PACKET
  logic [1:0] beat_q;
  logic       take;

  assign take = report_valid && report_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (take) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // HELD BEATS
  logic                          past_valid_q = 1'b0;
  logic                          past_stall_q;
  logic [REPORT_TDATA_WIDTH-1:0] past_data_q;
  logic                          past_last_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_stall_q <= report_valid && !report_ready_i;
    past_data_q  <= report_data;
    past_last_q  <= report_last;
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !init_q && report_valid) begin
      assert (report_last == (beat_q == 2'(REPORT_BEATS - 1)));
    end
    if (rst_ni && past_valid_q && past_stall_q) begin
      assert (report_valid);
      assert (report_data == past_data_q && report_last == past_last_q);
    end
  end

  logic unused_drops;
  assign unused_drops = ^report_drops;

endmodule
