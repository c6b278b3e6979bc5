// Single-port RAM wrapper with one cycle of read latency.
module bgl_ram_sp #(
    parameter int unsigned WIDTH = 39,
    parameter int unsigned DEPTH = 2048
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef BGL_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH == 39) && (DEPTH == 2048);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef BGL_ASAP7_MACROS
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
