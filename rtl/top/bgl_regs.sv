// AXI4-Lite register file: configuration, status, counters, offset store access and interrupts.
module bgl_regs
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // AXI4-Lite
    input  logic                                                      s_axil_awvalid,
    output logic                                                      s_axil_awready,
    input  logic           [AXIL_ADDR_WIDTH-1:0]                      s_axil_awaddr,
    input  logic           [                2:0]                      s_axil_awprot,
    input  logic                                                      s_axil_wvalid,
    output logic                                                      s_axil_wready,
    input  logic           [AXIL_DATA_WIDTH-1:0]                      s_axil_wdata,
    input  logic           [                3:0]                      s_axil_wstrb,
    output logic                                                      s_axil_bvalid,
    input  logic                                                      s_axil_bready,
    output logic           [                1:0]                      s_axil_bresp,
    input  logic                                                      s_axil_arvalid,
    output logic                                                      s_axil_arready,
    input  logic           [AXIL_ADDR_WIDTH-1:0]                      s_axil_araddr,
    input  logic           [                2:0]                      s_axil_arprot,
    output logic                                                      s_axil_rvalid,
    input  logic                                                      s_axil_rready,
    output logic           [AXIL_DATA_WIDTH-1:0]                      s_axil_rdata,
    output logic           [                1:0]                      s_axil_rresp,
    // status and events
    input  path_status_t   [      NUM_PATHS-1:0]                      path_status_i,
    input  path_events_t   [      NUM_PATHS-1:0]                      path_events_i,
    input  decode_events_t                                            decode_events_i,
    input  sel_events_t                                               sel_events_i,
    input  logic           [                1:0]                      report_drops_i,
    input  logic                                                      decode_busy_i,
    input  logic           [     TICK_WIDTH-1:0]                      tick_count_i,
    // offset store ports of the paths
    output logic           [      NUM_PATHS-1:0]                      regs_store_write_o,
    output logic           [                5:0]                      regs_store_addr_o,
    output logic           [AXIL_DATA_WIDTH-1:0]                      regs_store_wdata_o,
    output logic           [                3:0]                      regs_store_wstrb_o,
    output logic           [                5:0]                      regs_store_raddr_o,
    input  logic           [      NUM_PATHS-1:0][AXIL_DATA_WIDTH-1:0] store_regs_rdata_i,
    // configuration
    output path_cfg_t                                                 path_cfg_o,
    output div_cfg_t                                                  div_cfg_o,
    output logic                                                      stat_clear_o,
    output logic                                                      irq_o
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    RW_CTRL,
    RW_BLOCK_THRESHOLD,
    RW_AGC,
    RW_SEARCH,
    RW_SEARCH_WINDOW,
    RW_TIMING,
    RW_TIMING_ACQ_GAIN,
    RW_TIMING_TRACK_GAIN,
    RW_CARRIER_ACQ_GAIN,
    RW_CARRIER_TRACK_GAIN,
    RW_CARRIER_LOCK,
    RW_DEMAP,
    RW_FRAME,
    RW_BASE_FCW,
    RW_GAP,
    RW_STORE_ERROR,
    RW_RETRY,
    RW_TRIAL_DELAY,
    RW_TRIAL_PERIOD,
    RW_STORE,
    RW_DIVERSITY,
    RW_TIMING_RATE,
    RW_PHASE_GAP,
    RW_VERDICT,
    RW_COUNT
  } rw_index_e;

  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_COMMAND = 12'h00C;

  localparam logic [AXIL_ADDR_WIDTH-1:0] RW_ADDR[RW_COUNT] = '{
      12'h008,  // CTRL
      12'h010,  // BLOCK_THRESHOLD
      12'h014,  // AGC
      12'h018,  // SEARCH
      12'h01C,  // SEARCH_WINDOW
      12'h020,  // TIMING
      12'h024,  // TIMING_ACQ_GAIN
      12'h028,  // TIMING_TRACK_GAIN
      12'h02C,  // CARRIER_ACQ_GAIN
      12'h030,  // CARRIER_TRACK_GAIN
      12'h034,  // CARRIER_LOCK
      12'h038,  // DEMAP
      12'h03C,  // FRAME
      12'h040,  // BASE_FCW
      12'h044,  // GAP
      12'h048,  // STORE_ERROR
      12'h04C,  // RETRY
      12'h050,  // TRIAL_DELAY
      12'h054,  // TRIAL_PERIOD
      12'h058,  // STORE
      12'h05C,  // DIVERSITY
      12'h064,  // TIMING_RATE
      12'h068,  // PHASE_GAP
      12'h06C  // VERDICT
  };

  // ---------------------------------------------------------------------------
  // RESET VALUES
  // ---------------------------------------------------------------------------
  localparam logic [31:0] CTRL_RESET = 32'h0000_2201;  // enable, roll-off 0.20, M_acq 4
  localparam logic [31:0] BLOCK_THRESHOLD_RESET = 32'h8000_2000;  // exit 0.5, enter 0.125
  localparam logic [31:0] AGC_RESET = 32'h0AE2_2000;  // ref 10, dc 14, agc 2, target 8192
  localparam logic [31:0] SEARCH_RESET = 32'h0200_0010;  // peak 2.0, 16 frames
  localparam logic [31:0] SEARCH_WINDOW_RESET = 32'h0080_0000;
  localparam logic [31:0] TIMING_RESET = 32'h0000_0002;  // L = 256
  localparam logic [31:0] TIMING_ACQ_GAIN_RESET = 32'h0000_0103;
  localparam logic [31:0] TIMING_TRACK_GAIN_RESET = 32'h010B_0106;
  localparam logic [31:0] CARRIER_ACQ_GAIN_RESET = 32'h018D_01C8;
  localparam logic [31:0] CARRIER_TRACK_GAIN_RESET = 32'h0191_01CA;
  localparam logic [31:0] CARRIER_LOCK_RESET = 32'h2000_8104;  // leave 8, enter 1, seed 16 symbols
  localparam logic [31:0] DEMAP_RESET = 32'h0000_0000;
  localparam logic [31:0] FRAME_RESET = 32'h0004_0028;  // miss limit 4, UW threshold 40
  localparam logic [31:0] BASE_FCW_RESET = 32'h0000_0000;
  localparam logic [31:0] GAP_RESET = 32'h0000_0064;
  localparam logic [31:0] STORE_ERROR_RESET = 32'h95C3_9600;  // 3 sigma: 0.585 FCW per tick, 38,400 FCW
  localparam logic [31:0] RETRY_RESET = 32'h0000_4E20;  // 20 ms
  localparam logic [31:0] TRIAL_DELAY_RESET = 32'h002D_C6C0;  // 3 s, past the longest warm return
  localparam logic [31:0] TRIAL_PERIOD_RESET = 32'h0000_2710;  // 10 ms
  localparam logic [31:0] STORE_RESET = 32'h0000_071A;  // beta 7, alpha 1, update every 1,024 ticks
  localparam logic [31:0] DIVERSITY_RESET = 32'h0000_0080;  // selector timeout 128 bytes
  localparam logic [31:0] TIMING_RATE_RESET = 32'h0000_0240;  // slope over 2,048 symbols, clamp 64 ppm
  localparam logic [31:0] PHASE_GAP_RESET = 32'h0000_0014;  // 20 us, from 30 ppm of tracked rate error
  localparam logic [31:0] VERDICT_RESET = 32'h4041_2414;  // walk 2*pi/(4M), 8PSK 12.2, QPSK 6.8, BPSK 3.8 dB

  localparam logic [31:0] RW_RESET[RW_COUNT] = '{
      CTRL_RESET,
      BLOCK_THRESHOLD_RESET,
      AGC_RESET,
      SEARCH_RESET,
      SEARCH_WINDOW_RESET,
      TIMING_RESET,
      TIMING_ACQ_GAIN_RESET,
      TIMING_TRACK_GAIN_RESET,
      CARRIER_ACQ_GAIN_RESET,
      CARRIER_TRACK_GAIN_RESET,
      CARRIER_LOCK_RESET,
      DEMAP_RESET,
      FRAME_RESET,
      BASE_FCW_RESET,
      GAP_RESET,
      STORE_ERROR_RESET,
      RETRY_RESET,
      TRIAL_DELAY_RESET,
      TRIAL_PERIOD_RESET,
      STORE_RESET,
      DIVERSITY_RESET,
      TIMING_RATE_RESET,
      PHASE_GAP_RESET,
      VERDICT_RESET
  };

  // implemented bits; the others read as zero
  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h0000_33F1,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF,
      32'hFFFF_003F,
      32'hFFFF_FFFF,
      32'h0000_0013,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'hFFFF_FF1F,
      32'h0000_00FF,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h0000_FFFF,
      32'h0000_0FFF,
      32'h0000_01FF,
      32'h0000_03FF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF
  };

  // ---------------------------------------------------------------------------
  // AXI4-LITE HANDSHAKE
  // ---------------------------------------------------------------------------
  logic                       write_fire;
  logic [AXIL_ADDR_WIDTH-1:0] write_addr;
  logic [AXIL_DATA_WIDTH-1:0] write_data;
  logic [                3:0] write_strb;
  logic                       write_error;
  logic                       read_fire;
  logic                       read_error;
  logic [AXIL_DATA_WIDTH-1:0] read_data;
  logic                       store_read_hit;
  logic [AXIL_DATA_WIDTH-1:0] store_read_data;

  bgl_regs_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .write_fire_o    (write_fire),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .write_error_i   (write_error),
      .read_fire_o     (read_fire),
      .read_error_i    (read_error),
      .read_data_i     (read_data),
      .read_late_i     (store_read_hit),
      .read_late_data_i(store_read_data)
  );

  // ---------------------------------------------------------------------------
  // CONFIGURATION REGISTERS
  // ---------------------------------------------------------------------------
  // DIVERSITY exists in the diversity build only
  function automatic logic rw_present(int unsigned index);
    return (index != RW_DIVERSITY) || (NUM_PATHS > 1);
  endfunction

  logic [RW_COUNT-1:0][31:0] rw_q;
  logic [        31:0]       strobe_mask;

  assign strobe_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  for (genvar r = 0; r < RW_COUNT; r++) begin : g_rw
    if (rw_present(r)) begin : g_present
      logic select;

      assign select = write_fire && (write_addr == RW_ADDR[r]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rw_q[r] <= RW_RESET[r];
        end else if (select) begin
          rw_q[r] <= ((rw_q[r] & ~strobe_mask) | (write_data & strobe_mask)) & RW_MASK[r];
        end
      end
    end else begin : g_absent
      assign rw_q[r] = '0;
    end
  end

  // COMMAND PULSES
  // COMMAND bit 0 restarts acquisition, bit 1 clears the statistics
  logic command_write;
  logic restart_q;

  assign command_write = write_fire && (write_addr == ADDR_COMMAND) && write_strb[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q    <= 1'b0;
      stat_clear_o <= 1'b0;
    end else begin
      restart_q    <= command_write && write_data[0];
      stat_clear_o <= command_write && write_data[1];
    end
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  function automatic loop_gain_t gain_field(logic [8:0] value);
    loop_gain_t gain;
    gain.mantissa = value[8:5];
    gain.shift    = value[4:0];
    return gain;
  endfunction

  always_comb begin
    path_cfg_o                         = '0;

    path_cfg_o.acq.enable              = rw_q[RW_CTRL][0];
    path_cfg_o.acq.restart             = restart_q;
    path_cfg_o.acq.carrier_select      = rw_q[RW_CTRL][7:4];
    path_cfg_o.acq.rolloff             = rolloff_e'(rw_q[RW_CTRL][9:8]);
    path_cfg_o.search.m_acq_log2       = rw_q[RW_CTRL][13:12];

    path_cfg_o.ingest.enter_threshold  = rw_q[RW_BLOCK_THRESHOLD][15:0];
    path_cfg_o.ingest.exit_threshold   = rw_q[RW_BLOCK_THRESHOLD][31:16];
    path_cfg_o.ingest.agc_target       = rw_q[RW_AGC][15:0];
    path_cfg_o.ingest.agc_shift        = rw_q[RW_AGC][19:16];
    path_cfg_o.ingest.dc_shift         = rw_q[RW_AGC][23:20];
    path_cfg_o.ingest.ref_shift        = rw_q[RW_AGC][27:24];

    path_cfg_o.search.search_frames    = rw_q[RW_SEARCH][5:0];
    path_cfg_o.search.peak_threshold   = rw_q[RW_SEARCH][31:16];
    path_cfg_o.search.warm_window      = rw_q[RW_SEARCH_WINDOW];

    path_cfg_o.timing.block_log2       = rw_q[RW_TIMING][1:0];
    path_cfg_o.timing.squared_envelope = rw_q[RW_TIMING][4];
    path_cfg_o.timing.rate_clamp_ppm   = rw_q[RW_TIMING_RATE][7:0];
    path_cfg_o.timing.rate_span_log2   = rw_q[RW_TIMING_RATE][9:8];
    path_cfg_o.timing.acq_kp           = gain_field(rw_q[RW_TIMING_ACQ_GAIN][8:0]);
    path_cfg_o.timing.acq_ki           = gain_field(rw_q[RW_TIMING_ACQ_GAIN][24:16]);
    path_cfg_o.timing.track_kp         = gain_field(rw_q[RW_TIMING_TRACK_GAIN][8:0]);
    path_cfg_o.timing.track_ki         = gain_field(rw_q[RW_TIMING_TRACK_GAIN][24:16]);

    path_cfg_o.carrier.acq_kp          = gain_field(rw_q[RW_CARRIER_ACQ_GAIN][8:0]);
    path_cfg_o.carrier.acq_ki          = gain_field(rw_q[RW_CARRIER_ACQ_GAIN][24:16]);
    path_cfg_o.carrier.track_kp        = gain_field(rw_q[RW_CARRIER_TRACK_GAIN][8:0]);
    path_cfg_o.carrier.track_ki        = gain_field(rw_q[RW_CARRIER_TRACK_GAIN][24:16]);
    path_cfg_o.carrier.seed_log2       = rw_q[RW_CARRIER_LOCK][4:0];
    path_cfg_o.carrier.lock_enter      = rw_q[RW_CARRIER_LOCK][11:8];
    path_cfg_o.carrier.lock_leave      = rw_q[RW_CARRIER_LOCK][15:12];
    path_cfg_o.carrier.lock_threshold  = rw_q[RW_CARRIER_LOCK][31:16];

    path_cfg_o.demap.erase_threshold   = rw_q[RW_DEMAP][7:0];

    path_cfg_o.frame.uw_threshold      = rw_q[RW_FRAME][15:0];
    path_cfg_o.frame.miss_limit        = rw_q[RW_FRAME][19:16];
    path_cfg_o.frame.verdict_bpsk      = rw_q[RW_VERDICT][7:0];
    path_cfg_o.frame.verdict_qpsk      = rw_q[RW_VERDICT][15:8];
    path_cfg_o.frame.verdict_8psk      = rw_q[RW_VERDICT][23:16];
    path_cfg_o.frame.verdict_walk      = rw_q[RW_VERDICT][31:24];

    path_cfg_o.acq.base_fcw            = rw_q[RW_BASE_FCW];
    path_cfg_o.acq.short_gap_ticks     = rw_q[RW_GAP][15:0];
    path_cfg_o.acq.phase_gap_ticks     = rw_q[RW_PHASE_GAP][23:0];
    path_cfg_o.acq.retry_ticks         = rw_q[RW_RETRY][15:0];
    path_cfg_o.acq.trial_delay_ticks   = rw_q[RW_TRIAL_DELAY][23:0];
    path_cfg_o.acq.trial_period_ticks  = rw_q[RW_TRIAL_PERIOD][15:0];
    path_cfg_o.acq.store_update_log2   = rw_q[RW_STORE][3:0];
    path_cfg_o.acq.store_alpha_shift   = rw_q[RW_STORE][7:4];
    path_cfg_o.acq.store_beta_shift    = rw_q[RW_STORE][11:8];
    path_cfg_o.acq.warm_window         = rw_q[RW_SEARCH_WINDOW];
    path_cfg_o.acq.store_freq_error    = rw_q[RW_STORE_ERROR][15:0];
    path_cfg_o.acq.store_drift_error   = rw_q[RW_STORE_ERROR][31:16];
  end

  always_comb begin
    div_cfg_o               = '0;
    div_cfg_o.timeout_bytes = rw_q[RW_DIVERSITY][8:0];
  end


  // ---------------------------------------------------------------------------
  // STATUS, COUNTERS AND INTERRUPTS
  // ---------------------------------------------------------------------------
  logic                       status_write_hit;
  logic                       status_read_hit;
  logic [AXIL_DATA_WIDTH-1:0] status_read_data;

  bgl_regs_status #(
      .NUM_PATHS(NUM_PATHS)
  ) u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_fire_i   (write_fire),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data),
      .write_strb_i   (write_strb),
      .write_hit_o    (status_write_hit),
      .read_addr_i    (s_axil_araddr),
      .read_hit_o     (status_read_hit),
      .read_data_o    (status_read_data),
      .path_status_i  (path_status_i),
      .path_events_i  (path_events_i),
      .decode_events_i(decode_events_i),
      .sel_events_i   (sel_events_i),
      .report_drops_i (report_drops_i),
      .decode_busy_i  (decode_busy_i),
      .tick_count_i   (tick_count_i),
      .stat_clear_i   (stat_clear_o),
      .irq_o          (irq_o)
  );

  // ---------------------------------------------------------------------------
  // OFFSET STORE WINDOW
  // ---------------------------------------------------------------------------
  logic store_write_hit;

  bgl_regs_store #(
      .NUM_PATHS(NUM_PATHS)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_fire_i      (write_fire && (write_addr[1:0] == 2'b00)),
      .write_addr_i      (write_addr[AXIL_ADDR_WIDTH-1:2]),
      .write_data_i      (write_data),
      .write_strb_i      (write_strb),
      .write_hit_o       (store_write_hit),
      .read_fire_i       (read_fire),
      .read_addr_i       (s_axil_araddr[AXIL_ADDR_WIDTH-1:2]),
      .read_hit_o        (store_read_hit),
      .read_data_o       (store_read_data),
      .regs_store_write_o(regs_store_write_o),
      .regs_store_addr_o (regs_store_addr_o),
      .regs_store_wdata_o(regs_store_wdata_o),
      .regs_store_wstrb_o(regs_store_wstrb_o),
      .regs_store_raddr_o(regs_store_raddr_o),
      .store_regs_rdata_i(store_regs_rdata_i)
  );

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic                       config_write_hit;
  logic                       config_read_hit;
  logic [AXIL_DATA_WIDTH-1:0] config_read_data;

  always_comb begin
    config_write_hit = (write_addr == ADDR_COMMAND);
    config_read_hit  = (s_axil_araddr == ADDR_COMMAND);
    config_read_data = '0;
    for (int unsigned r = 0; r < RW_COUNT; r++) begin
      if (rw_present(r) && (write_addr == RW_ADDR[r])) begin
        config_write_hit = 1'b1;
      end
      if (rw_present(r) && (s_axil_araddr == RW_ADDR[r])) begin
        config_read_hit  = 1'b1;
        config_read_data = rw_q[r];
      end
    end
  end

  assign write_error = (write_addr[1:0] != 2'b00)
      || !(config_write_hit || status_write_hit || store_write_hit);

  // A store read answers a cycle later through the late port, so it raises
  // no error and gives no data here.
  always_comb begin
    read_error = 1'b0;
    read_data  = '0;
    if (s_axil_araddr[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (status_read_hit) begin
      read_data = status_read_data;
    end else if (config_read_hit) begin
      read_data = config_read_data;
    end else if (!store_read_hit) begin
      read_error = 1'b1;
    end
  end

  // protection bits are accepted and ignored
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
