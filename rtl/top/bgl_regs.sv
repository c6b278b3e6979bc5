// AXI4-Lite register file: configuration, status, counters and interrupts.
module bgl_regs
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // AXI4-Lite
    input  logic                                 s_axil_awvalid,
    output logic                                 s_axil_awready,
    input  logic           [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic           [                2:0] s_axil_awprot,
    input  logic                                 s_axil_wvalid,
    output logic                                 s_axil_wready,
    input  logic           [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic           [                3:0] s_axil_wstrb,
    output logic                                 s_axil_bvalid,
    input  logic                                 s_axil_bready,
    output logic           [                1:0] s_axil_bresp,
    input  logic                                 s_axil_arvalid,
    output logic                                 s_axil_arready,
    input  logic           [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic           [                2:0] s_axil_arprot,
    output logic                                 s_axil_rvalid,
    input  logic                                 s_axil_rready,
    output logic           [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic           [                1:0] s_axil_rresp,
    // status and events
    input  path_status_t   [      NUM_PATHS-1:0] path_status_i,
    input  path_events_t   [      NUM_PATHS-1:0] path_events_i,
    input  decode_events_t                       decode_events_i,
    input  logic                                 report_drop_i,
    input  logic                                 decode_busy_i,
    // configuration
    output path_cfg_t                            path_cfg_o,
    output logic                                 stat_clear_o,
    output logic                                 irq_o
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_COMMAND = 12'h00C;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_BLOCK_THRESHOLD = 12'h010;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_AGC = 12'h014;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_SEARCH = 12'h018;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_SEARCH_WINDOW = 12'h01C;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TIMING = 12'h020;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TIMING_ACQ_GAIN = 12'h024;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TIMING_TRACK_GAIN = 12'h028;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_CARRIER_ACQ_GAIN = 12'h02C;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_CARRIER_TRACK_GAIN = 12'h030;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_CARRIER_LOCK = 12'h034;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_DEMAP = 12'h038;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_FRAME = 12'h03C;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_BASE_FCW = 12'h040;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_GAP = 12'h044;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_STALE = 12'h048;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_RETRY = 12'h04C;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TRIAL_DELAY = 12'h050;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TRIAL_PERIOD = 12'h054;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_IRQ_STATUS = 12'h080;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_IRQ_ENABLE = 12'h084;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_IRQ_RAW = 12'h088;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_PATH_BASE = 12'h100;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_DECODE_BASE = 12'h200;

  localparam int unsigned PATH_STRIDE_LOG2 = 6;  // 0x40 per path
  localparam int unsigned PATH_STATE = 0;  // word offsets within a path block
  localparam int unsigned PATH_FCW = 1;
  localparam int unsigned PATH_INTEGRATOR = 2;
  localparam int unsigned PATH_SATURATIONS = 3;
  localparam int unsigned PATH_SAT_MASK = 4;
  localparam int unsigned PATH_SAT_MASK_HIGH = 5;
  localparam int unsigned PATH_COUNTER_BASE = 8;

  localparam logic [31:0] ID_VALUE = 32'h4247_4C01;  // "BGL", version 1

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
  localparam logic [31:0] CARRIER_LOCK_RESET = 32'h2000_0004;  // threshold, seed 16 symbols
  localparam logic [31:0] DEMAP_RESET = 32'h0000_0000;
  localparam logic [31:0] FRAME_RESET = 32'h0004_0028;  // miss limit 4, UW threshold 40
  localparam logic [31:0] GAP_RESET = 32'h0000_0064;
  localparam logic [31:0] STALE_RESET = 32'h0098_9680;  // 10 s of ticks
  localparam logic [31:0] RETRY_RESET = 32'h0000_4E20;  // 20 ms
  localparam logic [31:0] TRIAL_DELAY_RESET = 32'h002D_C6C0;  // 3 s, past the longest warm return
  localparam logic [31:0] TRIAL_PERIOD_RESET = 32'h0000_2710;  // 10 ms

  localparam int unsigned IRQ_SOURCES = 4 + 4 * NUM_PATHS;

  // ---------------------------------------------------------------------------
  // AXI4-LITE HANDSHAKE
  // ---------------------------------------------------------------------------
  // ready is held low until the first clock after reset, so no channel
  // accepts a transfer during reset
  logic                       active_q;
  logic                       aw_pending_q;
  logic [AXIL_ADDR_WIDTH-1:0] aw_addr_q;
  logic                       w_pending_q;
  logic [AXIL_DATA_WIDTH-1:0] w_data_q;
  logic [                3:0] w_strb_q;
  logic                       write_fire;
  logic                       write_error;
  logic                       read_fire;
  logic                       read_error;
  logic [AXIL_DATA_WIDTH-1:0] read_data;

  assign s_axil_awready = active_q && !aw_pending_q;
  assign s_axil_wready  = active_q && !w_pending_q;
  assign s_axil_arready = active_q && !s_axil_rvalid;
  assign write_fire     = aw_pending_q && w_pending_q && !s_axil_bvalid;
  assign read_fire      = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_pending_q <= 1'b1;
      end else if (write_fire) begin
        aw_pending_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_pending_q <= 1'b1;
      end else if (write_fire) begin
        w_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= 2'b00;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_error ? 2'b10 : 2'b00;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= 2'b00;
      s_axil_rdata  <= '0;
    end else if (read_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= read_error ? 2'b10 : 2'b00;
      s_axil_rdata  <= read_error ? '0 : read_data;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITABLE REGISTERS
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
    RW_STALE,
    RW_RETRY,
    RW_TRIAL_DELAY,
    RW_TRIAL_PERIOD,
    RW_COUNT
  } rw_index_e;

  localparam logic [AXIL_ADDR_WIDTH-1:0] RW_ADDR[RW_COUNT] = '{
      ADDR_CTRL,
      ADDR_BLOCK_THRESHOLD,
      ADDR_AGC,
      ADDR_SEARCH,
      ADDR_SEARCH_WINDOW,
      ADDR_TIMING,
      ADDR_TIMING_ACQ_GAIN,
      ADDR_TIMING_TRACK_GAIN,
      ADDR_CARRIER_ACQ_GAIN,
      ADDR_CARRIER_TRACK_GAIN,
      ADDR_CARRIER_LOCK,
      ADDR_DEMAP,
      ADDR_FRAME,
      ADDR_BASE_FCW,
      ADDR_GAP,
      ADDR_STALE,
      ADDR_RETRY,
      ADDR_TRIAL_DELAY,
      ADDR_TRIAL_PERIOD
  };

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
      32'h0000_0000,
      GAP_RESET,
      STALE_RESET,
      RETRY_RESET,
      TRIAL_DELAY_RESET,
      TRIAL_PERIOD_RESET
  };

  // implemented bits; the others read as zero
  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h0000_33F1,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF,
      32'hFFFF_003F,
      32'hFFFF_FFFF,
      32'h0000_0003,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'hFFFF_001F,
      32'h0000_00FF,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h0000_FFFF
  };

  logic [RW_COUNT-1:0][31:0] rw_q;
  logic [          31:0] strobe_mask;

  assign strobe_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  for (genvar r = 0; r < RW_COUNT; r++) begin : g_rw
    logic select;

    assign select = write_fire && (aw_addr_q == RW_ADDR[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rw_q[r] <= RW_RESET[r];
      end else if (select) begin
        rw_q[r] <= ((rw_q[r] & ~strobe_mask) | (w_data_q & strobe_mask)) & RW_MASK[r];
      end
    end
  end

  // COMMAND PULSES
  // COMMAND bit 0 restarts acquisition, bit 1 clears the statistics
  logic command_write;
  logic restart_q;

  assign command_write = write_fire && (aw_addr_q == ADDR_COMMAND) && w_strb_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q    <= 1'b0;
      stat_clear_o <= 1'b0;
    end else begin
      restart_q    <= command_write && w_data_q[0];
      stat_clear_o <= command_write && w_data_q[1];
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
    path_cfg_o.timing.acq_kp           = gain_field(rw_q[RW_TIMING_ACQ_GAIN][8:0]);
    path_cfg_o.timing.acq_ki           = gain_field(rw_q[RW_TIMING_ACQ_GAIN][24:16]);
    path_cfg_o.timing.track_kp         = gain_field(rw_q[RW_TIMING_TRACK_GAIN][8:0]);
    path_cfg_o.timing.track_ki         = gain_field(rw_q[RW_TIMING_TRACK_GAIN][24:16]);

    path_cfg_o.carrier.acq_kp          = gain_field(rw_q[RW_CARRIER_ACQ_GAIN][8:0]);
    path_cfg_o.carrier.acq_ki          = gain_field(rw_q[RW_CARRIER_ACQ_GAIN][24:16]);
    path_cfg_o.carrier.track_kp        = gain_field(rw_q[RW_CARRIER_TRACK_GAIN][8:0]);
    path_cfg_o.carrier.track_ki        = gain_field(rw_q[RW_CARRIER_TRACK_GAIN][24:16]);
    path_cfg_o.carrier.seed_log2       = rw_q[RW_CARRIER_LOCK][4:0];
    path_cfg_o.carrier.lock_threshold  = rw_q[RW_CARRIER_LOCK][31:16];

    path_cfg_o.demap.erase_threshold   = rw_q[RW_DEMAP][7:0];

    path_cfg_o.frame.uw_threshold      = rw_q[RW_FRAME][15:0];
    path_cfg_o.frame.miss_limit        = rw_q[RW_FRAME][19:16];

    path_cfg_o.acq.base_fcw            = rw_q[RW_BASE_FCW];
    path_cfg_o.acq.short_gap_ticks     = rw_q[RW_GAP][15:0];
    path_cfg_o.acq.stale_ticks         = rw_q[RW_STALE][23:0];
    path_cfg_o.acq.retry_ticks         = rw_q[RW_RETRY][15:0];
    path_cfg_o.acq.trial_delay_ticks   = rw_q[RW_TRIAL_DELAY][23:0];
    path_cfg_o.acq.trial_period_ticks  = rw_q[RW_TRIAL_PERIOD][15:0];
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [NUM_PATHS-1:0][PATH_COUNTERS-1:0][COUNT_WIDTH-1:0] path_count;
  logic [DECODE_COUNTERS-1:0][COUNT_WIDTH-1:0]              decode_count;

  bgl_stats #(
      .NUM_PATHS(NUM_PATHS)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stat_clear_o),
      .path_events_i  (path_events_i),
      .decode_events_i(decode_events_i),
      .report_drop_i  (report_drop_i),
      .path_count_o   (path_count),
      .decode_count_o (decode_count)
  );

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  logic [      NUM_PATHS-1:0] frame_lock_q;
  logic [    IRQ_SOURCES-1:0] irq_event;
  logic [    IRQ_SOURCES-1:0] irq_raw;
  logic [    IRQ_SOURCES-1:0] irq_enable;
  logic [    IRQ_SOURCES-1:0] irq_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_lock_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PATHS; p++) begin
        frame_lock_q[p] <= path_status_i[p].frame_lock;
      end
    end
  end

  always_comb begin
    irq_event    = '0;
    irq_event[0] = decode_events_i.frame_overflow;
    irq_event[1] = report_drop_i;
    irq_event[2] = decode_events_i.cw_failed;
    irq_event[3] = decode_events_i.burst_dropped;
    for (int unsigned p = 0; p < NUM_PATHS; p++) begin
      irq_event[4+4*p] = path_status_i[p].frame_lock && !frame_lock_q[p];
      irq_event[5+4*p] = !path_status_i[p].frame_lock && frame_lock_q[p];
      irq_event[6+4*p] = path_events_i[p].blockage;
      irq_event[7+4*p] = path_events_i[p].slip;
    end
  end

  bgl_irq #(
      .SOURCES(IRQ_SOURCES)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_event),
      .enable_write_i(write_fire && (aw_addr_q == ADDR_IRQ_ENABLE)),
      .clear_write_i (write_fire && (aw_addr_q == ADDR_IRQ_STATUS)),
      .write_data_i  (w_data_q[IRQ_SOURCES-1:0] & strobe_mask[IRQ_SOURCES-1:0]),
      .raw_o         (irq_raw),
      .enable_o      (irq_enable),
      .status_o      (irq_status),
      .irq_o         (irq_o)
  );

  // ---------------------------------------------------------------------------
  // WRITE DECODE
  // ---------------------------------------------------------------------------
  always_comb begin
    write_error = 1'b1;
    for (int unsigned r = 0; r < RW_COUNT; r++) begin
      if (aw_addr_q == RW_ADDR[r]) begin
        write_error = 1'b0;
      end
    end
    if (aw_addr_q == ADDR_COMMAND || aw_addr_q == ADDR_IRQ_STATUS ||
        aw_addr_q == ADDR_IRQ_ENABLE) begin
      write_error = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // READ DECODE
  // ---------------------------------------------------------------------------
  logic [AXIL_ADDR_WIDTH-1:0] read_word;
  logic [                5:0] path_offset;
  logic [$clog2(MAX_PATHS)-1:0] path_index;
  path_status_t                read_status;

  assign read_word   = {s_axil_araddr[AXIL_ADDR_WIDTH-1:2], 2'b00};
  assign path_offset = 6'(read_word[PATH_STRIDE_LOG2-1:2]);
  assign path_index  = read_word[PATH_STRIDE_LOG2+:$clog2(MAX_PATHS)];
  assign read_status = path_status_i[path_index];

  always_comb begin
    read_error = 1'b0;
    read_data  = '0;
    if (s_axil_araddr[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (read_word == ADDR_ID) begin
      read_data = ID_VALUE;
    end else if (read_word == ADDR_BUILD) begin
      read_data = {24'd0, 4'(MAX_PATHS), 4'(NUM_PATHS)};
    end else if (read_word == ADDR_COMMAND) begin
      read_data = '0;
    end else if (read_word == ADDR_IRQ_STATUS) begin
      read_data = 32'(irq_status);
    end else if (read_word == ADDR_IRQ_ENABLE) begin
      read_data = 32'(irq_enable);
    end else if (read_word == ADDR_IRQ_RAW) begin
      read_data = 32'(irq_raw);
    end else if ((read_word & ~12'h0FF) == ADDR_PATH_BASE &&
                 32'(path_index) < NUM_PATHS && !read_word[7]) begin
      unique case (int'(path_offset))
        PATH_STATE: begin
          read_data = {
            16'd0,
            decode_busy_i,
            4'd0,
            read_status.rotation,
            read_status.blocked,
            read_status.frame_lock,
            read_status.carrier_lock,
            read_status.timing_lock,
            1'b0,
            read_status.state
          };
        end
        PATH_FCW:           read_data = read_status.fcw;
        PATH_INTEGRATOR:    read_data = read_status.integrator;
        PATH_SATURATIONS:   read_data = read_status.saturations;
        PATH_SAT_MASK:      read_data = read_status.saturation_mask[31:0];
        PATH_SAT_MASK_HIGH: read_data = 32'(read_status.saturation_mask[35:32]);
        default: begin
          if (int'(path_offset) >= PATH_COUNTER_BASE &&
              int'(path_offset) < PATH_COUNTER_BASE + PATH_COUNTERS) begin
            read_data = path_count[path_index][int'(path_offset)-PATH_COUNTER_BASE];
          end else begin
            read_error = 1'b1;
          end
        end
      endcase
    end else if ((read_word & ~12'h01F) == ADDR_DECODE_BASE &&
                 int'(read_word[4:2]) < DECODE_COUNTERS) begin
      read_data = decode_count[read_word[4:2]];
    end else begin
      read_error = 1'b1;
      for (int unsigned r = 0; r < RW_COUNT; r++) begin
        if (read_word == RW_ADDR[r]) begin
          read_error = 1'b0;
          read_data  = rw_q[r];
        end
      end
    end
  end

  // protection bits are accepted and ignored
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
