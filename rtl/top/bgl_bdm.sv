// Bargello-BDM burst demodulator top level.
module bgl_bdm
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // samples, one stream per path
    input  logic [                   NUM_PATHS-1:0] s_axis_sample_tvalid,
    output logic [                   NUM_PATHS-1:0] s_axis_sample_tready,
    input  logic [NUM_PATHS*SAMPLE_TDATA_WIDTH-1:0] s_axis_sample_tdata,
    // time base
    input  logic                                    time_tick_i,
    // decoded bytes
    output logic                                    m_axis_data_tvalid,
    input  logic                                    m_axis_data_tready,
    output logic [                             7:0] m_axis_data_tdata,
    output logic [            DATA_TUSER_WIDTH-1:0] m_axis_data_tuser,
    output logic                                    m_axis_data_tlast,
    // burst reports
    output logic                                    m_axis_report_tvalid,
    input  logic                                    m_axis_report_tready,
    output logic [          REPORT_TDATA_WIDTH-1:0] m_axis_report_tdata,
    output logic                                    m_axis_report_tlast,
    // registers
    input  logic                                    s_axil_awvalid,
    output logic                                    s_axil_awready,
    input  logic [             AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [                             2:0] s_axil_awprot,
    input  logic                                    s_axil_wvalid,
    output logic                                    s_axil_wready,
    input  logic [             AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [                             3:0] s_axil_wstrb,
    output logic                                    s_axil_bvalid,
    input  logic                                    s_axil_bready,
    output logic [                             1:0] s_axil_bresp,
    input  logic                                    s_axil_arvalid,
    output logic                                    s_axil_arready,
    input  logic [             AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic [                             2:0] s_axil_arprot,
    output logic                                    s_axil_rvalid,
    input  logic                                    s_axil_rready,
    output logic [             AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                             1:0] s_axil_rresp,
    // interrupt
    output logic                                    irq_o
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                  rst_sync_n;

  path_cfg_t                             regs_path_cfg;
  div_cfg_t                              regs_sel_cfg;
  logic                                  regs_stat_clear;

  logic           [TICK_WIDTH-1:0]       tick_count_q;

  logic           [ NUM_PATHS-1:0]       regs_path_store_write;
  logic           [           5:0]       regs_path_store_addr;
  logic           [          31:0]       regs_path_store_wdata;
  logic           [           3:0]       regs_path_store_wstrb;
  logic           [           5:0]       regs_path_store_raddr;
  logic           [ NUM_PATHS-1:0][31:0] path_regs_store_rdata;

  logic           [ NUM_PATHS-1:0]       path_dil_tok_valid;
  token_t         [ NUM_PATHS-1:0]       path_dil_tok;
  logic           [ NUM_PATHS-1:0]       path_dil_symbol;
  logic           [ NUM_PATHS-1:0]       path_report_valid;
  burst_report_t  [ NUM_PATHS-1:0]       path_report;
  path_status_t   [ NUM_PATHS-1:0]       path_stat_status;
  path_events_t   [ NUM_PATHS-1:0]       path_stat_events;

  logic                                  sel_dil_tok_valid;
  token_t                                sel_dil_tok;
  logic                                  sel_dil_symbol;
  logic                                  sel_report_valid;
  sel_report_t                           sel_report;
  sel_events_t                           sel_stat_events;

  logic                                  dil_rs_valid;
  logic                                  dil_rs_ready;
  cw_beat_t                              dil_rs_beat;
  logic                                  dil_stat_frame_overflow;
  logic                                  dil_stat_burst_dropped;
  logic                                  dil_busy;

  data_tuser_t                           rs_out_user;
  logic                                  rs_stat_cw_done;
  logic                                  rs_stat_cw_failed;
  logic                                  rs_stat_cw_corrected;
  logic           [           7:0]       rs_stat_cw_erasures;
  decode_events_t                        decode_events;

  logic           [           1:0]       report_stat_drops;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  bgl_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // TICK COUNT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tick_count_q <= '0;
    end else if (time_tick_i) begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PATHS
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    adc_sample_t path_sample;

    assign path_sample.re = s_axis_sample_tdata[p*SAMPLE_TDATA_WIDTH+:ADC_WIDTH];
    assign path_sample.im = s_axis_sample_tdata[p*SAMPLE_TDATA_WIDTH+16+:ADC_WIDTH];

    // the upper bits of each rail are padding
    logic unused_tdata;
    assign unused_tdata = ^{
      s_axis_sample_tdata[p*SAMPLE_TDATA_WIDTH+ADC_WIDTH+:16-ADC_WIDTH],
      s_axis_sample_tdata[p*SAMPLE_TDATA_WIDTH+16+ADC_WIDTH+:16-ADC_WIDTH]
    };

    // samples are never stalled; tready only drops in reset
    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        s_axis_sample_tready[p] <= 1'b0;
      end else begin
        s_axis_sample_tready[p] <= 1'b1;
      end
    end

    bgl_demod_path u_demod_path (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_sync_n),
        .cfg_i                  (regs_path_cfg),
        .stat_clear_i           (regs_stat_clear),
        .tick_i                 (time_tick_i),
        .tick_count_i           (tick_count_q),
        .sample_valid_i         (s_axis_sample_tvalid[p] && s_axis_sample_tready[p]),
        .sample_i               (path_sample),
        .path_dil_tok_valid_o   (path_dil_tok_valid[p]),
        .path_dil_tok_o         (path_dil_tok[p]),
        .path_dil_symbol_o      (path_dil_symbol[p]),
        .path_report_valid_o    (path_report_valid[p]),
        .path_report_o          (path_report[p]),
        .path_stat_status_o     (path_stat_status[p]),
        .path_stat_events_o     (path_stat_events[p]),
        .regs_store_write_i     (regs_path_store_write[p]),
        .regs_store_addr_i      (regs_path_store_addr),
        .regs_store_wdata_i     (regs_path_store_wdata),
        .regs_store_wstrb_i     (regs_path_store_wstrb),
        .regs_store_raddr_i     (regs_path_store_raddr),
        .path_regs_store_rdata_o(path_regs_store_rdata[p])
    );
  end

  // ---------------------------------------------------------------------------
  // PATH SELECTION
  // ---------------------------------------------------------------------------
  if (NUM_PATHS == 2) begin : g_div
    bgl_div_select u_div_select (
        .clk_i               (clk_i),
        .rst_ni              (rst_sync_n),
        .cfg_i               (regs_sel_cfg),
        .path_sel_tok_valid_i(path_dil_tok_valid),
        .path_sel_tok_i      (path_dil_tok),
        .path_sel_symbol_i   (path_dil_symbol),
        .sel_dil_tok_valid_o (sel_dil_tok_valid),
        .sel_dil_tok_o       (sel_dil_tok),
        .sel_dil_symbol_o    (sel_dil_symbol),
        .sel_report_valid_o  (sel_report_valid),
        .sel_report_o        (sel_report),
        .sel_stat_events_o   (sel_stat_events)
    );
  end else begin : g_single
    assign sel_dil_tok_valid = path_dil_tok_valid[0];
    assign sel_dil_tok       = path_dil_tok[0];
    assign sel_dil_symbol    = path_dil_symbol[0];
    assign sel_report_valid  = 1'b0;
    assign sel_report        = '0;
    assign sel_stat_events   = '0;

    logic unused_sel_cfg;
    assign unused_sel_cfg = ^regs_sel_cfg;
  end

  // ---------------------------------------------------------------------------
  // DECODING
  // ---------------------------------------------------------------------------
  bgl_deinterleaver u_deinterleaver (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .symbol_i        (sel_dil_symbol),
      .tok_valid_i     (sel_dil_tok_valid),
      .tok_i           (sel_dil_tok),
      .cw_valid_o      (dil_rs_valid),
      .cw_ready_i      (dil_rs_ready),
      .cw_o            (dil_rs_beat),
      .frame_overflow_o(dil_stat_frame_overflow),
      .burst_dropped_o (dil_stat_burst_dropped),
      .busy_o          (dil_busy)
  );

  bgl_rs_decoder u_rs_decoder (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cw_valid_i    (dil_rs_valid),
      .cw_ready_o    (dil_rs_ready),
      .cw_i          (dil_rs_beat),
      .out_valid_o   (m_axis_data_tvalid),
      .out_ready_i   (m_axis_data_tready),
      .out_data_o    (m_axis_data_tdata),
      .out_user_o    (rs_out_user),
      .out_last_o    (m_axis_data_tlast),
      .cw_done_o     (rs_stat_cw_done),
      .cw_failed_o   (rs_stat_cw_failed),
      .cw_corrected_o(rs_stat_cw_corrected),
      .cw_erasures_o (rs_stat_cw_erasures)
  );

  assign m_axis_data_tuser = rs_out_user;

  always_comb begin
    decode_events                = '0;
    decode_events.cw_ok          = rs_stat_cw_done && !rs_stat_cw_failed && !rs_stat_cw_corrected;
    decode_events.cw_corrected   = rs_stat_cw_done && !rs_stat_cw_failed && rs_stat_cw_corrected;
    decode_events.cw_failed      = rs_stat_cw_done && rs_stat_cw_failed;
    decode_events.erasures       = rs_stat_cw_done ? rs_stat_cw_erasures : '0;
    decode_events.frame_overflow = dil_stat_frame_overflow;
    decode_events.burst_dropped  = dil_stat_burst_dropped;
  end

  // ---------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------
  bgl_report #(
      .NUM_PATHS(NUM_PATHS)
  ) u_report (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .path_report_valid_i(path_report_valid),
      .path_report_i      (path_report),
      .sel_report_valid_i (sel_report_valid),
      .sel_report_i       (sel_report),
      .decode_events_i    (decode_events),
      .report_valid_o     (m_axis_report_tvalid),
      .report_ready_i     (m_axis_report_tready),
      .report_data_o      (m_axis_report_tdata),
      .report_last_o      (m_axis_report_tlast),
      .report_stat_drops_o(report_stat_drops)
  );

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  bgl_regs #(
      .NUM_PATHS(NUM_PATHS)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .path_status_i     (path_stat_status),
      .path_events_i     (path_stat_events),
      .decode_events_i   (decode_events),
      .sel_events_i      (sel_stat_events),
      .report_drops_i    (report_stat_drops),
      .decode_busy_i     (dil_busy),
      .tick_count_i      (tick_count_q),
      .regs_store_write_o(regs_path_store_write),
      .regs_store_addr_o (regs_path_store_addr),
      .regs_store_wdata_o(regs_path_store_wdata),
      .regs_store_wstrb_o(regs_path_store_wstrb),
      .regs_store_raddr_o(regs_path_store_raddr),
      .store_regs_rdata_i(path_regs_store_rdata),
      .path_cfg_o        (regs_path_cfg),
      .div_cfg_o         (regs_sel_cfg),
      .stat_clear_o      (regs_stat_clear),
      .irq_o             (irq_o)
  );

endmodule
