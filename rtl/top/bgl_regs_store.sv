// Register window onto the offset store of each path.
module bgl_regs_store
  import bgl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic clk_i,
    input logic rst_ni,
    // write request
    input logic write_fire_i,
    input logic [AXIL_ADDR_WIDTH-1:2] write_addr_i,
    input logic [AXIL_DATA_WIDTH-1:0] write_data_i,
    input logic [3:0] write_strb_i,
    output logic write_hit_o,
    // read request
    input logic read_fire_i,
    input logic [AXIL_ADDR_WIDTH-1:2] read_addr_i,
    output logic read_hit_o,
    output logic [AXIL_DATA_WIDTH-1:0] read_data_o,  // cycle after read_fire_i
    // store ports of the paths
    output logic [NUM_PATHS-1:0] regs_store_write_o,
    output logic [5:0] regs_store_addr_o,
    output logic [AXIL_DATA_WIDTH-1:0] regs_store_wdata_o,
    output logic [3:0] regs_store_wstrb_o,
    output logic [5:0] regs_store_raddr_o,
    input logic [NUM_PATHS-1:0][AXIL_DATA_WIDTH-1:0] store_regs_rdata_i
);

  // 0x400 + 0x100 path + 0x10 entry + 4 word
  localparam logic [1:0] WINDOW_PAGE = 2'b01;  // address bits [11:10]
  localparam int unsigned PATH_SELECT_WIDTH = 2;  // address bits [9:8]

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  logic        [PATH_SELECT_WIDTH-1:0] write_path;
  store_word_e                         write_word;

  assign write_path = write_addr_i[8+:PATH_SELECT_WIDTH];
  assign write_word = store_word_e'(write_addr_i[3:2]);

  // the stamp is read-only, so a write to it is refused
  assign write_hit_o = (write_addr_i[11:10] == WINDOW_PAGE) && (32'(write_path) < NUM_PATHS)
      && (write_word != STORE_WORD_STAMP);

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_write
    assign regs_store_write_o[p] = write_fire_i && write_hit_o
        && (write_path == PATH_SELECT_WIDTH'(p));
  end

  assign regs_store_addr_o  = write_addr_i[7:2];
  assign regs_store_wdata_o = write_data_i;
  assign regs_store_wstrb_o = write_strb_i;

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  // The address goes to every path's registered read port in the accept
  // cycle, and the path is picked from the port outputs a cycle later.
  logic [PATH_SELECT_WIDTH-1:0] read_path;
  logic [PATH_SELECT_WIDTH-1:0] read_path_q;

  assign read_path          = read_addr_i[8+:PATH_SELECT_WIDTH];
  assign read_hit_o         = (read_addr_i[11:10] == WINDOW_PAGE) && (32'(read_path) < NUM_PATHS);
  assign regs_store_raddr_o = read_addr_i[7:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_path_q <= '0;
    end else if (read_fire_i && read_hit_o) begin
      read_path_q <= read_path;
    end
  end

  always_comb begin
    read_data_o = store_regs_rdata_i[0];
    for (int unsigned p = 1; p < NUM_PATHS; p++) begin
      if (read_path_q == PATH_SELECT_WIDTH'(p)) begin
        read_data_o = store_regs_rdata_i[p];
      end
    end
  end

endmodule
