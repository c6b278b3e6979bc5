// Proof harness of bgl_regs_axil: one response per request, in order, never early.
module bgl_regs_axil_formal
  import bgl_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       s_axil_awvalid,
    input logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic                       s_axil_wvalid,
    input logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input logic [                3:0] s_axil_wstrb,
    input logic                       s_axil_bready,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_rready,
    input logic                       write_error_i,
    input logic                       read_error_i,
    input logic [AXIL_DATA_WIDTH-1:0] read_data_i,
    input logic                       read_late_i,
    input logic [AXIL_DATA_WIDTH-1:0] read_late_data_i
);

  logic                       s_axil_awready;
  logic                       s_axil_wready;
  logic                       s_axil_bvalid;
  logic [                1:0] s_axil_bresp;
  logic                       s_axil_arready;
  logic                       s_axil_rvalid;
  logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  logic [                1:0] s_axil_rresp;
  logic                       write_fire;
  logic [AXIL_ADDR_WIDTH-1:0] write_addr;
  logic [AXIL_DATA_WIDTH-1:0] write_data;
  logic [                3:0] write_strb;
  logic                       read_fire;

  bgl_regs_axil u_dut (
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
      .write_error_i   (write_error_i),
      .read_fire_o     (read_fire),
      .read_error_i    (read_error_i),
      .read_data_i     (read_data_i),
      .read_late_i     (read_late_i),
      .read_late_data_i(read_late_data_i)
  );

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // OPEN REQUESTS
  logic                       aw_accept;
  logic                       w_accept;
  logic                       b_accept;
  logic                       ar_accept;
  logic                       r_accept;
  logic [                1:0] aw_unfired_q;  // address accepted, not yet applied
  logic [                1:0] w_unfired_q;
  logic [                1:0] b_due_q;  // applied, response not yet taken
  logic [                1:0] ar_open_q;  // address accepted, response not yet taken
  logic [                1:0] r_wait_q;  // cycles a read has waited for rvalid
  logic [AXIL_ADDR_WIDTH-1:0] last_awaddr_q;
  logic [AXIL_DATA_WIDTH-1:0] last_wdata_q;
  logic [                3:0] last_wstrb_q;
  logic [                1:0] expect_bresp_q;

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
      r_wait_q     <= '0;
    end else begin
      aw_unfired_q <= aw_unfired_q + 2'(aw_accept) - 2'(write_fire);
      w_unfired_q  <= w_unfired_q + 2'(w_accept) - 2'(write_fire);
      b_due_q      <= b_due_q + 2'(write_fire) - 2'(b_accept);
      ar_open_q    <= ar_open_q + 2'(ar_accept) - 2'(r_accept);
      r_wait_q     <= (ar_open_q != '0 && !s_axil_rvalid) ? r_wait_q + 1'b1 : '0;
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
      expect_bresp_q <= write_error_i ? 2'b10 : 2'b00;
    end
  end

  // EXPECTED READ RESPONSE
  logic                       late_q;
  logic [AXIL_DATA_WIDTH-1:0] expect_data_q;
  logic [                1:0] expect_resp_q;

  always_ff @(posedge clk_i) begin
    if (ar_accept) begin
      late_q        <= read_late_i && !read_error_i;
      expect_data_q <= read_error_i ? '0 : read_data_i;
      expect_resp_q <= read_error_i ? 2'b10 : 2'b00;
    end else if (late_q) begin
      late_q        <= 1'b0;
      expect_data_q <= read_late_data_i;
    end
  end

  // HELD RESPONSES
  logic                       past_valid_q = 1'b0;
  logic                       past_b_stall_q;
  logic                       past_r_stall_q;
  logic [                1:0] past_bresp_q;
  logic [                1:0] past_rresp_q;
  logic [AXIL_DATA_WIDTH-1:0] past_rdata_q;

  always_ff @(posedge clk_i) begin
    past_valid_q   <= rst_ni;
    past_b_stall_q <= s_axil_bvalid && !s_axil_bready;
    past_r_stall_q <= s_axil_rvalid && !s_axil_rready;
    past_bresp_q   <= s_axil_bresp;
    past_rresp_q   <= s_axil_rresp;
    past_rdata_q   <= s_axil_rdata;
  end

  // PROPERTIES
  always_comb begin
    if (!rst_ni) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
    if (rst_ni && !init_q) begin
      // one write and one read in hand at a time, so responses keep request order
      assert (aw_unfired_q <= 2'd1);
      assert (w_unfired_q <= 2'd1);
      assert (b_due_q <= 2'd1);
      assert (ar_open_q <= 2'd1);
      assert (!(ar_accept && ar_open_q != '0));

      // a write is applied once, after both its beats, with their contents
      if (write_fire) begin
        assert (aw_unfired_q == 2'd1 && w_unfired_q == 2'd1);
        assert (write_addr == last_awaddr_q);
        assert (write_data == last_wdata_q && write_strb == last_wstrb_q);
      end

      // a whole write is applied at once unless a response is still held
      assert (!(aw_unfired_q != '0 && w_unfired_q != '0 && !s_axil_bvalid && !write_fire));

      // no response before its request, and every request answered in time
      assert (s_axil_bvalid == (b_due_q != '0));
      assert (!s_axil_bvalid || s_axil_bresp == expect_bresp_q);
      assert (!s_axil_rvalid || ar_open_q == 2'd1);
      assert (r_wait_q <= 2'd1);

      // the read answer is the one of its own request
      if (s_axil_rvalid) begin
        assert (s_axil_rdata == expect_data_q);
        assert (s_axil_rresp == expect_resp_q);
      end
    end
    if (rst_ni && past_valid_q) begin
      if (past_b_stall_q) begin
        assert (s_axil_bvalid && s_axil_bresp == past_bresp_q);
      end
      if (past_r_stall_q) begin
        assert (s_axil_rvalid && s_axil_rresp == past_rresp_q && s_axil_rdata == past_rdata_q);
      end
    end
  end

endmodule
