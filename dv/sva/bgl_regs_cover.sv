// Cover points of register requests that meet hardware events.
module bgl_regs_cover
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 write_fire,
    input logic           [AXIL_ADDR_WIDTH-1:0] write_addr,
    input logic                                 read_fire,
    input logic           [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input logic                                 stat_clear_o,
    input path_events_t   [      NUM_PATHS-1:0] path_events_i,
    input decode_events_t                       decode_events_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // the counter that a read addresses counts in this cycle
  logic read_counting;

  always_comb begin
    unique case (s_axil_araddr)
      12'h200: read_counting = decode_events_i.cw_ok;
      12'h204: read_counting = decode_events_i.cw_corrected;
      12'h208: read_counting = decode_events_i.cw_failed;
      12'h20C: read_counting = decode_events_i.erasures != '0;
      // path 0 counters
      12'h118: read_counting = path_events_i[0].unverified;
      12'h120: read_counting = path_events_i[0].burst;
      12'h124: read_counting = path_events_i[0].uw_miss;
      12'h128: read_counting = path_events_i[0].header_fail;
      12'h12C: read_counting = path_events_i[0].slip;
      12'h130: read_counting = path_events_i[0].blockage;
      12'h134: read_counting = path_events_i[0].cold_acq;
      12'h138: read_counting = path_events_i[0].warm_acq;
      12'h13C: read_counting = path_events_i[0].warm_fail;
      default: read_counting = 1'b0;
    endcase
  end

  race_counter_read_with_increment :
  cover property (read_fire && read_counting);
  race_clear_with_increment :
  cover property (stat_clear_o && ((|path_events_i[0]) || decode_events_i.cw_ok
                                   || decode_events_i.cw_corrected || decode_events_i.cw_failed));
  race_write_with_read_same_address :
  cover property (write_fire && read_fire && write_addr == s_axil_araddr);

endmodule

bind bgl_regs bgl_regs_cover #(
    .NUM_PATHS(NUM_PATHS)
) u_regs_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .write_fire     (write_fire),
    .write_addr     (write_addr),
    .read_fire      (read_fire),
    .s_axil_araddr  (s_axil_araddr),
    .stat_clear_o   (stat_clear_o),
    .path_events_i  (path_events_i),
    .decode_events_i(decode_events_i)
);
