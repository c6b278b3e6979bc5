// Frequency search checks: one result per start, offsets inside the searched bins.
module bgl_freq_search_sva
  import bgl_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input search_cfg_t                 cfg_i,
    input logic                        acq_search_start_i,
    input logic                        acq_search_warm_i,
    input logic        [          1:0] acq_search_m_log2_i,
    input logic                        acq_search_alternate_i,
    input logic                        search_acq_done_o,
    input logic                        search_acq_found_o,
    input logic signed [FCW_WIDTH-1:0] search_acq_offset_o,
    input logic        [          1:0] search_acq_m_log2_o,
    input logic        [          2:0] in_flight_q,
    input logic                        acc_read,
    input logic        [          7:0] acc_read_addr,
    input logic                        acc_write,
    input logic        [          7:0] tag_s3_addr,
    input logic                        tag_s3_fourth,
    input logic        [          3:0] saturate_o
);

  localparam int unsigned ACC_DEPTH = 131;
  localparam logic [7:0] FOURTH_LAST_ADDR = 8'd42;  // M = 4 words of an alternation end here

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  // the simulator settles random initial values at time 0, before any reset
  default disable iff (!rst_ni || !armed);

  logic        pending_q;
  logic        warm_q;
  logic        alternate_q;
  logic [ 1:0] m_log2_q;
  logic [31:0] window_q;
  logic [31:0] magnitude;
  logic [31:0] bin_fcw;
  logic [31:0] limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      warm_q      <= 1'b0;
      alternate_q <= 1'b0;
      m_log2_q    <= 2'd2;
      window_q    <= '0;
    end else if (acq_search_start_i) begin
      pending_q <= 1'b1;
      warm_q <= acq_search_warm_i;
      alternate_q <= acq_search_warm_i && acq_search_alternate_i;
      m_log2_q    <= (acq_search_warm_i && acq_search_alternate_i) ? 2'd3 :
          (acq_search_m_log2_i == 2'd0) ? 2'd2 : acq_search_m_log2_i;
      window_q <= cfg_i.warm_window;
    end else if (search_acq_done_o) begin
      pending_q <= 1'b0;
    end
  end

  // an interpolated peak lies at most one bin outside the bins searched
  assign magnitude = search_acq_offset_o[FCW_WIDTH-1] ? -search_acq_offset_o : search_acq_offset_o;
  assign bin_fcw = 32'd1 << (24 - search_acq_m_log2_o);
  assign limit = warm_q ? window_q + bin_fcw : (32'd9 << 24);

  assert property (search_acq_done_o |-> pending_q);
  assert property (search_acq_done_o |=> !search_acq_done_o);
  assert property (search_acq_done_o && search_acq_found_o |-> magnitude <= limit);
  assert property (search_acq_done_o && !search_acq_found_o |-> search_acq_offset_o == '0);

  // M OF THE LINE
  assert property ($changed(search_acq_m_log2_o) |-> search_acq_done_o);
  assert property (search_acq_done_o && !alternate_q |-> search_acq_m_log2_o == m_log2_q);
  assert property (search_acq_done_o && alternate_q |->
                   search_acq_m_log2_o == 2'd2 || search_acq_m_log2_o == 2'd3);

  // ACCUMULATOR
  assert property (acc_read |-> acc_read_addr < 8'(ACC_DEPTH));
  assert property (acc_write |-> tag_s3_addr < 8'(ACC_DEPTH));
  // the two accumulations of an alternation keep to their own words
  assert property (acc_write && alternate_q && tag_s3_fourth |-> tag_s3_addr <= FOURTH_LAST_ADDR);
  assert property (acc_write && alternate_q && !tag_s3_fourth |-> tag_s3_addr > FOURTH_LAST_ADDR);
  assert property (in_flight_q <= 3'd3);

  assert property (!$isunknown({search_acq_done_o, search_acq_m_log2_o, saturate_o}));

endmodule

bind bgl_freq_search bgl_freq_search_sva u_bgl_freq_search_sva (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .acq_search_start_i    (acq_search_start_i),
    .acq_search_warm_i     (acq_search_warm_i),
    .acq_search_m_log2_i   (acq_search_m_log2_i),
    .acq_search_alternate_i(acq_search_alternate_i),
    .search_acq_done_o     (search_acq_done_o),
    .search_acq_found_o    (search_acq_found_o),
    .search_acq_offset_o   (search_acq_offset_o),
    .search_acq_m_log2_o   (search_acq_m_log2_o),
    .in_flight_q           (u_control.in_flight_q),
    .acc_read              (u_accumulator.acc_read),
    .acc_read_addr         (u_accumulator.acc_read_addr),
    .acc_write             (u_accumulator.acc_write),
    .tag_s3_addr           (u_accumulator.tag_s3_q.addr),
    .tag_s3_fourth         (u_accumulator.tag_s3_q.fourth),
    .saturate_o            (saturate_o)
);
