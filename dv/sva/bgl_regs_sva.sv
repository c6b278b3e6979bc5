// AXI4-Lite slave handshake and offset store window checks.
module bgl_regs_sva #(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_axil_awready,
    input logic                 s_axil_wready,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [         31:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,
    input logic [NUM_PATHS-1:0] regs_store_write_o
);

  default clocking @(posedge clk_i);
  endclocking

  // A reset held from time zero has no edge, so the flops take it at the
  // first clock edge. The checks start once a reset has been seen there.
  logic reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !reset_seen_q);

  // NOTHING ACCEPTED IN RESET
  assert property (disable iff (!reset_seen_q)
                   !rst_ni |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // RESPONSES HELD UNTIL TAKEN
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  assert property (s_axil_rvalid && !s_axil_rready |=> $stable(s_axil_rresp));

  // ONLY OKAY OR SLVERR
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  assert property (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});
  assert property (s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == '0);

  // ONE READ AT A TIME, ANSWERED WITHIN TWO CYCLES
  assert property (s_axil_rvalid |-> !s_axil_arready);
  assert property (s_axil_arvalid && s_axil_arready ##1 !s_axil_rvalid |=> s_axil_rvalid);

  // STORE WRITES
  // a window write goes to one path and completes with OKAY in the next cycle
  assert property ($onehot0(regs_store_write_o));
  assert property (regs_store_write_o != '0 |=> s_axil_bvalid && s_axil_bresp == 2'b00);
  assert property (regs_store_write_o != '0 |-> !s_axil_bvalid);

endmodule

bind bgl_regs bgl_regs_sva #(.NUM_PATHS(NUM_PATHS)) u_bgl_regs_sva (.*);
