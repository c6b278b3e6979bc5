// One-read one-write RAM wrapper with one cycle of read latency.
module bgl_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] write_data_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] read_data_o
);

`ifdef BGL_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH == 64) && (DEPTH == 128);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef BGL_ASAP7_MACROS
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in ('1)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    // a read of the address being written returns the old data
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= mem_q[read_addr_i];
      end
    end
  end

endmodule
