// Output stream, report packet and tick counter checks at the top level.
module bgl_bdm_sva #(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic        clk_i,
    input logic        rst_sync_n,
    input logic        time_tick_i,
    input logic [31:0] tick_count_q,
    input logic        m_axis_data_tvalid,
    input logic        m_axis_data_tready,
    input logic [ 7:0] m_axis_data_tdata,
    input logic [23:0] m_axis_data_tuser,
    input logic        m_axis_data_tlast,
    input logic        m_axis_report_tvalid,
    input logic        m_axis_report_tready,
    input logic [31:0] m_axis_report_tdata,
    input logic        m_axis_report_tlast
);

  default clocking @(posedge clk_i);
  endclocking

  // A reset held from time zero has no edge, so the flops take it at the
  // first clock edge. The checks start once a reset has been seen there.
  logic reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  default disable iff (!rst_sync_n || !reset_seen_q);

  // DATA STREAM
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> m_axis_data_tvalid);
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> $stable(m_axis_data_tdata));
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> $stable(m_axis_data_tuser));
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> $stable(m_axis_data_tlast));
  assert property (m_axis_data_tvalid |-> m_axis_data_tuser[23:18] == '0);

  // REPORT STREAM
  assert property (m_axis_report_tvalid && !m_axis_report_tready |=> m_axis_report_tvalid);
  assert property (m_axis_report_tvalid && !m_axis_report_tready |=> $stable(m_axis_report_tdata));
  assert property (m_axis_report_tvalid && !m_axis_report_tready |=> $stable(m_axis_report_tlast));

  // REPORT PACKETS
  // beat 0 carries the packet kind, and a selection report exists in the diversity build only
  logic       first_beat_q;
  logic [1:0] beat_count_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      first_beat_q <= 1'b1;
      beat_count_q <= '0;
    end else if (m_axis_report_tvalid && m_axis_report_tready) begin
      first_beat_q <= m_axis_report_tlast;
      beat_count_q <= m_axis_report_tlast ? '0 : beat_count_q + 1'b1;
    end
  end

  assert property (m_axis_report_tvalid && m_axis_report_tlast |-> beat_count_q == 2'd3);
  assert property (m_axis_report_tvalid && first_beat_q |->
                   m_axis_report_tdata[29:28] == 2'd0
                   || (NUM_PATHS > 1 && m_axis_report_tdata[29:28] == 2'd1));
  assert property (m_axis_report_tvalid && first_beat_q && m_axis_report_tdata[29:28] == 2'd0 |->
                   m_axis_report_tdata[31:30] == 2'd0);
  assert property (m_axis_report_tvalid && first_beat_q && m_axis_report_tdata[29:28] == 2'd1 |->
                   !m_axis_report_tdata[27]);

  // TICK COUNTER
  assert property (time_tick_i |=> tick_count_q == $past(tick_count_q) + 32'd1);
  assert property (!time_tick_i |=> $stable(tick_count_q));

endmodule

bind bgl_bdm bgl_bdm_sva #(.NUM_PATHS(NUM_PATHS)) u_bgl_bdm_sva (.*);
