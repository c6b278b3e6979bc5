// Reset check of the bgl_bdm netlist from unknown flop and macro states in Icarus.
`timescale 1ps / 1ps

module bgl_reset_bench;
  import bgl_pkg::*;

  localparam int unsigned NUM_PATHS = 1;
  localparam int unsigned HALF_PERIOD_PS = 1250;
  localparam int unsigned PRE_RESET_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 512;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  logic                                    clk = 1'b0;
  logic                                    rst_n;
  logic [                   NUM_PATHS-1:0] s_axis_sample_tvalid;
  logic [                   NUM_PATHS-1:0] s_axis_sample_tready;
  logic [NUM_PATHS*SAMPLE_TDATA_WIDTH-1:0] s_axis_sample_tdata;
  logic                                    time_tick;
  logic                                    m_axis_data_tvalid;
  logic                                    m_axis_data_tready;
  logic [                             7:0] m_axis_data_tdata;
  logic [            DATA_TUSER_WIDTH-1:0] m_axis_data_tuser;
  logic                                    m_axis_data_tlast;
  logic                                    m_axis_report_tvalid;
  logic                                    m_axis_report_tready;
  logic [          REPORT_TDATA_WIDTH-1:0] m_axis_report_tdata;
  logic                                    m_axis_report_tlast;
  logic                                    s_axil_awvalid;
  logic                                    s_axil_awready;
  logic [             AXIL_ADDR_WIDTH-1:0] s_axil_awaddr;
  logic [                             2:0] s_axil_awprot;
  logic                                    s_axil_wvalid;
  logic                                    s_axil_wready;
  logic [             AXIL_DATA_WIDTH-1:0] s_axil_wdata;
  logic [                             3:0] s_axil_wstrb;
  logic                                    s_axil_bvalid;
  logic                                    s_axil_bready;
  logic [                             1:0] s_axil_bresp;
  logic                                    s_axil_arvalid;
  logic                                    s_axil_arready;
  logic [             AXIL_ADDR_WIDTH-1:0] s_axil_araddr;
  logic [                             2:0] s_axil_arprot;
  logic                                    s_axil_rvalid;
  logic                                    s_axil_rready;
  logic [             AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  logic [                             1:0] s_axil_rresp;
  logic                                    irq;

  always #(HALF_PERIOD_PS) clk = ~clk;

  bgl_bdm u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .time_tick_i         (time_tick),
      .m_axis_data_tvalid  (m_axis_data_tvalid),
      .m_axis_data_tready  (m_axis_data_tready),
      .m_axis_data_tdata   (m_axis_data_tdata),
      .m_axis_data_tuser   (m_axis_data_tuser),
      .m_axis_data_tlast   (m_axis_data_tlast),
      .m_axis_report_tvalid(m_axis_report_tvalid),
      .m_axis_report_tready(m_axis_report_tready),
      .m_axis_report_tdata (m_axis_report_tdata),
      .m_axis_report_tlast (m_axis_report_tlast),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq_o               (irq)
  );

  // ---------------------------------------------------------------------------
  // CONTROL OUTPUTS
  // ---------------------------------------------------------------------------
  int unsigned unknown_cycles = 0;
  logic        checking = 1'b0;

  task automatic check_known(input string name, input logic [1:0] value);
    if ($isunknown(value)) begin
      if (unknown_cycles < 20) begin
        $display("FAIL at %0t ps: %s is %b", $time, name, value);
      end
      unknown_cycles++;
    end
  endtask

  // a data output counts only while its valid is asserted
  task automatic check_payload(input string name, input logic valid, input logic [31:0] value);
    if (valid === 1'b1 && $isunknown(value)) begin
      if (unknown_cycles < 20) begin
        $display("FAIL at %0t ps: %s is %h with its valid asserted", $time, name, value);
      end
      unknown_cycles++;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check_known("s_axis_sample_tready", 2'(s_axis_sample_tready));
      check_known("m_axis_data_tvalid", 2'(m_axis_data_tvalid));
      check_known("m_axis_report_tvalid", 2'(m_axis_report_tvalid));
      check_known("s_axil_awready", 2'(s_axil_awready));
      check_known("s_axil_wready", 2'(s_axil_wready));
      check_known("s_axil_bvalid", 2'(s_axil_bvalid));
      check_known("s_axil_bresp", s_axil_bresp);
      check_known("s_axil_arready", 2'(s_axil_arready));
      check_known("s_axil_rvalid", 2'(s_axil_rvalid));
      check_known("s_axil_rresp", s_axil_rresp);
      check_known("irq_o", 2'(irq));
      check_payload("m_axis_data_tdata", m_axis_data_tvalid, 32'(m_axis_data_tdata));
      check_payload("m_axis_data_tuser", m_axis_data_tvalid, 32'(m_axis_data_tuser));
      check_payload("m_axis_data_tlast", m_axis_data_tvalid, 32'(m_axis_data_tlast));
      check_payload("m_axis_report_tdata", m_axis_report_tvalid, m_axis_report_tdata);
      check_payload("m_axis_report_tlast", m_axis_report_tvalid, 32'(m_axis_report_tlast));
      check_payload("s_axil_rdata", s_axil_rvalid, s_axil_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Every input is idle and every sink ready, so the outputs show the reset
  // state alone. The clock runs for a few cycles before reset is asserted, so
  // the unknown state is clocked around first. The check runs from the last
  // cycle of reset on.
  initial begin
    rst_n = 1'b1;
    s_axis_sample_tvalid = '0;
    s_axis_sample_tdata = '0;
    time_tick = 1'b0;
    m_axis_data_tready = 1'b1;
    m_axis_report_tready = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b1;

    repeat (PRE_RESET_CYCLES) @(posedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES - 1) @(posedge clk);
    checking = 1'b1;
    @(posedge clk);
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    if (unknown_cycles == 0) begin
      $display("PASS: every control output known from the last reset cycle for %0d cycles",
               CHECK_CYCLES);
      $finish;
    end
    $display("FAIL: %0d unknown control output samples", unknown_cycles);
    $fatal(1);
  end

endmodule
