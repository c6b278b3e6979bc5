// Output stream handshake checks at the top level.
module bgl_bdm_sva (
    input logic        clk_i,
    input logic        rst_sync_n,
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
  default disable iff (!rst_sync_n);

  // DATA STREAM
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> m_axis_data_tvalid);
  assert property (m_axis_data_tvalid && !m_axis_data_tready |=> $stable(m_axis_data_tdata)
                   && $stable(m_axis_data_tuser) && $stable(m_axis_data_tlast));
  assert property (m_axis_data_tvalid |-> m_axis_data_tuser[23:18] == '0);

  // REPORT STREAM
  assert property (m_axis_report_tvalid && !m_axis_report_tready |=> m_axis_report_tvalid);
  assert property (m_axis_report_tvalid && !m_axis_report_tready |=> $stable(m_axis_report_tdata)
                   && $stable(m_axis_report_tlast));

endmodule

bind bgl_bdm bgl_bdm_sva u_bgl_bdm_sva (.*);
