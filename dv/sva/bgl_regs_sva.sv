// AXI4-Lite slave handshake and offset store window checks.
module bgl_regs_sva #(
    parameter int unsigned NUM_PATHS = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [         11:0] s_axil_awaddr,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [         31:0] s_axil_wdata,
    input logic [          3:0] s_axil_wstrb,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [         31:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,
    input logic [NUM_PATHS-1:0] regs_store_write_o,
    input logic                 write_fire,
    input logic [         11:0] write_addr,
    input logic [         31:0] write_data,
    input logic [          3:0] write_strb,
    input logic                 write_error,
    input logic                 read_error,
    input logic [         31:0] read_data,
    input logic                 store_read_hit,
    input logic [         31:0] store_read_data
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

  // ONE RESPONSE PER REQUEST, IN ORDER, NEVER EARLY
  // A write is applied once, after both its beats, with their contents, and is
  // answered by the next B beat with its own response. Each read is answered
  // by the next R beat with the data of its accept cycle.
  logic        aw_accept;
  logic        w_accept;
  logic        b_accept;
  logic        ar_accept;
  logic        r_accept;
  logic [ 1:0] aw_unfired_q;
  logic [ 1:0] w_unfired_q;
  logic [ 1:0] b_due_q;
  logic [ 1:0] ar_open_q;
  logic [11:0] last_awaddr_q;
  logic [31:0] last_wdata_q;
  logic [ 3:0] last_wstrb_q;
  logic [ 1:0] expect_bresp_q;
  logic        expect_late_q;
  logic [31:0] expect_rdata_q;
  logic [ 1:0] expect_rresp_q;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept  = s_axil_wvalid && s_axil_wready;
  assign b_accept  = s_axil_bvalid && s_axil_bready;
  assign ar_accept = s_axil_arvalid && s_axil_arready;
  assign r_accept  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_unfired_q <= '0;
      w_unfired_q  <= '0;
      b_due_q      <= '0;
      ar_open_q    <= '0;
    end else begin
      aw_unfired_q <= aw_unfired_q + 2'(aw_accept) - 2'(write_fire);
      w_unfired_q  <= w_unfired_q + 2'(w_accept) - 2'(write_fire);
      b_due_q      <= b_due_q + 2'(write_fire) - 2'(b_accept);
      ar_open_q    <= ar_open_q + 2'(ar_accept) - 2'(r_accept);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      last_awaddr_q <= s_axil_awaddr;
    end
    if (w_accept) begin
      last_wdata_q <= s_axil_wdata;
      last_wstrb_q <= s_axil_wstrb;
    end
    if (write_fire) begin
      expect_bresp_q <= write_error ? 2'b10 : 2'b00;
    end
    if (ar_accept) begin
      expect_late_q  <= store_read_hit && !read_error;
      expect_rdata_q <= read_error ? '0 : read_data;
      expect_rresp_q <= read_error ? 2'b10 : 2'b00;
    end else if (expect_late_q) begin
      expect_late_q  <= 1'b0;
      expect_rdata_q <= store_read_data;
    end
  end

  assert property (aw_unfired_q <= 2'd1 && w_unfired_q <= 2'd1);
  assert property (b_due_q <= 2'd1 && ar_open_q <= 2'd1);
  assert property (write_fire |-> aw_unfired_q == 2'd1 && w_unfired_q == 2'd1);
  assert property (write_fire |-> write_addr == last_awaddr_q && write_data == last_wdata_q
                   && write_strb == last_wstrb_q);
  assert property (aw_unfired_q != '0 && w_unfired_q != '0 && !s_axil_bvalid |-> write_fire);
  assert property (s_axil_bvalid == (b_due_q != '0));
  assert property (s_axil_bvalid |-> s_axil_bresp == expect_bresp_q);
  assert property (s_axil_rvalid |-> ar_open_q == 2'd1);
  assert property (ar_open_q != '0 && !s_axil_rvalid ##1 ar_open_q != '0 |-> s_axil_rvalid);
  assert property (s_axil_rvalid |-> s_axil_rdata == expect_rdata_q
                   && s_axil_rresp == expect_rresp_q);

  // STORE WRITES
  // a window write goes to one path and completes with OKAY in the next cycle
  assert property ($onehot0(regs_store_write_o));
  assert property (regs_store_write_o != '0 |=> s_axil_bvalid && s_axil_bresp == 2'b00);
  assert property (regs_store_write_o != '0 |-> !s_axil_bvalid);

endmodule

bind bgl_regs bgl_regs_sva #(.NUM_PATHS(NUM_PATHS)) u_bgl_regs_sva (.*);
