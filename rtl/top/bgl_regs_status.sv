// Status, counter and interrupt registers of the register file.
module bgl_regs_status
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // write request
    input  logic                                 write_fire_i,
    input  logic           [AXIL_ADDR_WIDTH-1:0] write_addr_i,
    input  logic           [AXIL_DATA_WIDTH-1:0] write_data_i,
    input  logic           [                3:0] write_strb_i,
    output logic                                 write_hit_o,
    // read decode, word address
    input  logic           [AXIL_ADDR_WIDTH-1:0] read_addr_i,
    output logic                                 read_hit_o,
    output logic           [AXIL_DATA_WIDTH-1:0] read_data_o,
    // status and events
    input  path_status_t   [      NUM_PATHS-1:0] path_status_i,
    input  path_events_t   [      NUM_PATHS-1:0] path_events_i,
    input  decode_events_t                       decode_events_i,
    input  sel_events_t                          sel_events_i,
    input  logic           [                1:0] report_drops_i,
    input  logic                                 decode_busy_i,
    input  logic           [     TICK_WIDTH-1:0] tick_count_i,
    input  logic                                 stat_clear_i,
    output logic                                 irq_o
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ADDR_TICK_COUNT = 12'h060;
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
  localparam int unsigned PATH_UNVERIFIED = 6;
  localparam int unsigned PATH_TIMING_RATE = 7;
  localparam int unsigned PATH_COUNTER_BASE = 8;
  localparam int unsigned PATH_BLOCK_COUNTERS = 8;  // the others have their own offsets

  localparam int unsigned SEL_COUNTERS = $bits(sel_events_t);
  localparam int unsigned SEL_COUNTER_BASE = DECODE_COUNTERS;  // word offsets from 0x200
  localparam int unsigned DECODE_WORDS = (NUM_PATHS > 1) ? DECODE_COUNTERS + SEL_COUNTERS
                                                           : DECODE_COUNTERS;

  localparam logic [31:0] ID_VALUE = 32'h4247_4C01;  // "BGL", version 1

  localparam int unsigned IRQ_SOURCES = 4 + 4 * NUM_PATHS;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [      NUM_PATHS-1:0][PATH_COUNTERS-1:0][COUNT_WIDTH-1:0] path_count;
  logic [DECODE_COUNTERS-1:0][  COUNT_WIDTH-1:0]                  decode_count;
  logic [   SEL_COUNTERS-1:0][  COUNT_WIDTH-1:0]                  sel_count;

  bgl_stats #(
      .NUM_PATHS(NUM_PATHS)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stat_clear_i),
      .path_events_i  (path_events_i),
      .decode_events_i(decode_events_i),
      .report_drops_i (report_drops_i),
      .sel_events_i   (sel_events_i),
      .path_count_o   (path_count),
      .decode_count_o (decode_count),
      .sel_count_o    (sel_count)
  );

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  logic [  NUM_PATHS-1:0] frame_lock_q;
  logic [IRQ_SOURCES-1:0] irq_event;
  logic [IRQ_SOURCES-1:0] irq_raw;
  logic [IRQ_SOURCES-1:0] irq_enable;
  logic [IRQ_SOURCES-1:0] irq_status;
  logic [IRQ_SOURCES-1:0] strobe_mask;

  // byte strobes of the IRQ_STATUS and IRQ_ENABLE writes
  for (genvar i = 0; i < IRQ_SOURCES; i++) begin : g_strobe
    assign strobe_mask[i] = write_strb_i[i/8];
  end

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
    irq_event[1] = |report_drops_i;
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
      .enable_write_i(write_fire_i && (write_addr_i == ADDR_IRQ_ENABLE)),
      .clear_write_i (write_fire_i && (write_addr_i == ADDR_IRQ_STATUS)),
      .write_data_i  (write_data_i[IRQ_SOURCES-1:0]),
      .write_mask_i  (strobe_mask),
      .raw_o         (irq_raw),
      .enable_o      (irq_enable),
      .status_o      (irq_status),
      .irq_o         (irq_o)
  );

  assign write_hit_o = (write_addr_i == ADDR_IRQ_STATUS) || (write_addr_i == ADDR_IRQ_ENABLE);

  // ---------------------------------------------------------------------------
  // READ DECODE
  // ---------------------------------------------------------------------------
  logic         [                  5:0] path_offset;
  logic         [$clog2(MAX_PATHS)-1:0] path_index;
  logic         [                  3:0] decode_index;
  path_status_t                         read_status;

  assign path_offset  = 6'(read_addr_i[PATH_STRIDE_LOG2-1:2]);
  assign path_index   = read_addr_i[PATH_STRIDE_LOG2+:$clog2(MAX_PATHS)];
  assign decode_index = read_addr_i[5:2];
  assign read_status  = path_status_i[path_index];

  always_comb begin
    read_hit_o  = 1'b1;
    read_data_o = '0;
    if (read_addr_i == ADDR_ID) begin
      read_data_o = ID_VALUE;
    end else if (read_addr_i == ADDR_BUILD) begin
      read_data_o = {24'd0, 4'(MAX_PATHS), 4'(NUM_PATHS)};
    end else if (read_addr_i == ADDR_TICK_COUNT) begin
      read_data_o = tick_count_i;
    end else if (read_addr_i == ADDR_IRQ_STATUS) begin
      read_data_o = 32'(irq_status);
    end else if (read_addr_i == ADDR_IRQ_ENABLE) begin
      read_data_o = 32'(irq_enable);
    end else if (read_addr_i == ADDR_IRQ_RAW) begin
      read_data_o = 32'(irq_raw);
    end else if ((read_addr_i & ~12'h0FF) == ADDR_PATH_BASE &&
                 32'(path_index) < NUM_PATHS && !read_addr_i[7]) begin
      unique case (int'(path_offset))
        PATH_STATE: begin
          read_data_o = {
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
        PATH_FCW:           read_data_o = read_status.fcw;
        PATH_INTEGRATOR:    read_data_o = read_status.integrator;
        PATH_SATURATIONS:   read_data_o = read_status.saturations;
        PATH_SAT_MASK:      read_data_o = read_status.saturation_mask[31:0];
        PATH_SAT_MASK_HIGH: read_data_o = 32'(read_status.saturation_mask[SAT_MASK_WIDTH-1:32]);
        PATH_UNVERIFIED:    read_data_o = path_count[path_index][PATH_BLOCK_COUNTERS];
        PATH_TIMING_RATE:   read_data_o = 32'(read_status.timing_rate);
        default: begin
          if (int'(path_offset) >= PATH_COUNTER_BASE &&
              int'(path_offset) < PATH_COUNTER_BASE + PATH_BLOCK_COUNTERS) begin
            read_data_o = path_count[path_index][int'(path_offset)-PATH_COUNTER_BASE];
          end else begin
            read_hit_o = 1'b0;
          end
        end
      endcase
    end else if ((read_addr_i & ~12'h03F) == ADDR_DECODE_BASE &&
                 int'(decode_index) < DECODE_WORDS) begin
      if (int'(decode_index) < DECODE_COUNTERS) begin
        read_data_o = decode_count[decode_index[2:0]];
      end else begin
        read_data_o = sel_count[2'(int'(decode_index)-SEL_COUNTER_BASE)];
      end
    end else begin
      read_hit_o = 1'b0;
    end
  end

  // the byte address bits of a read are checked by the caller
  localparam int unsigned IRQ_BYTES = (IRQ_SOURCES + 7) / 8;

  logic unused_bits;
  assign unused_bits = ^{read_addr_i[1:0], write_data_i[31:IRQ_SOURCES], write_strb_i[3:IRQ_BYTES]};

endmodule
