// AXI4-Lite slave handshake checks.
module bgl_regs_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  default clocking @(posedge clk_i);
  endclocking

  // NOTHING ACCEPTED IN RESET
  assert property (@(posedge clk_i) !rst_ni |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // RESPONSES HELD UNTIL TAKEN
  assert property (disable iff (!rst_ni)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  assert property (disable iff (!rst_ni)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
                   && $stable(s_axil_rresp));

  // ONLY OKAY OR SLVERR
  assert property (disable iff (!rst_ni) s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  assert property (disable iff (!rst_ni) s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

endmodule

bind bgl_regs bgl_regs_sva u_bgl_regs_sva (.*);
