// AXI4-Lite slave handshake of the register file.
module bgl_regs_axil
  import bgl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // AXI4-Lite
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    // write request, applied at the edge that raises bvalid
    output logic                       write_fire_o,
    output logic [AXIL_ADDR_WIDTH-1:0] write_addr_o,
    output logic [AXIL_DATA_WIDTH-1:0] write_data_o,
    output logic [                3:0] write_strb_o,
    input  logic                       write_error_i,
    // read request, decoded in the cycle it is accepted
    output logic                       read_fire_o,
    input  logic                       read_error_i,
    input  logic [AXIL_DATA_WIDTH-1:0] read_data_i,
    input  logic                       read_late_i,      // data comes one cycle later
    input  logic [AXIL_DATA_WIDTH-1:0] read_late_data_i
);

  // ---------------------------------------------------------------------------
  // WRITE CHANNELS
  // ---------------------------------------------------------------------------
  // ready is held low until the first clock after reset, so no channel
  // accepts a transfer during reset
  logic active_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic late_pending_q;

  assign s_axil_awready = active_q && !aw_pending_q;
  assign s_axil_wready  = active_q && !w_pending_q;
  assign write_fire_o   = aw_pending_q && w_pending_q && !s_axil_bvalid;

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
      end else if (write_fire_o) begin
        aw_pending_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_pending_q <= 1'b1;
      end else if (write_fire_o) begin
        w_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_addr_o <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_o <= s_axil_wdata;
      write_strb_o <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= 2'b00;
    end else if (write_fire_o) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_error_i ? 2'b10 : 2'b00;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // READ CHANNELS
  // ---------------------------------------------------------------------------
  // A late read presents its address to a registered read port in the accept
  // cycle and answers one cycle later, so it too returns the state of the
  // accept cycle.
  assign s_axil_arready = active_q && !s_axil_rvalid && !late_pending_q;
  assign read_fire_o    = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_pending_q <= 1'b0;
    end else begin
      late_pending_q <= read_fire_o && read_late_i && !read_error_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= 2'b00;
      s_axil_rdata  <= '0;
    end else if (late_pending_q) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= 2'b00;
      s_axil_rdata  <= read_late_data_i;
    end else if (read_fire_o && !(read_late_i && !read_error_i)) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= read_error_i ? 2'b10 : 2'b00;
      s_axil_rdata  <= read_error_i ? '0 : read_data_i;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
