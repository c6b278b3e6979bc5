// Proof harness of the selector skew buffer: no push into a full FIFO, and every END counts its bytes.
module bgl_div_select_input_formal
  import bgl_pkg::*;
#(
    parameter int unsigned BYTE_DEPTH = 4,
    parameter int unsigned CTRL_DEPTH = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   tok_valid_i,
    input token_t tok_i,        // any token kind, verdicts included
    input logic   byte_pop_i,
    input logic   ctrl_pop_i
);

  localparam int unsigned BYTE_LEVEL_WIDTH = $clog2(BYTE_DEPTH + 1);
  localparam int unsigned CTRL_LEVEL_WIDTH = $clog2(CTRL_DEPTH + 1);

  logic                          byte_valid;
  token_t                        byte_head;
  logic   [BYTE_LEVEL_WIDTH-1:0] byte_count;
  logic                          ctrl_valid;
  token_t                        ctrl_head;
  logic   [CTRL_LEVEL_WIDTH-1:0] ctrl_count;
  logic   [CTRL_LEVEL_WIDTH-1:0] ctrl_missing;
  logic                          overflow;

  bgl_div_select_input #(
      .BYTE_DEPTH(BYTE_DEPTH),
      .CTRL_DEPTH(CTRL_DEPTH)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tok_valid_i   (tok_valid_i),
      .tok_i         (tok_i),
      .byte_valid_o  (byte_valid),
      .byte_o        (byte_head),
      .byte_pop_i    (byte_pop_i),
      .byte_count_o  (byte_count),
      .ctrl_valid_o  (ctrl_valid),
      .ctrl_o        (ctrl_head),
      .ctrl_pop_i    (ctrl_pop_i),
      .ctrl_count_o  (ctrl_count),
      .ctrl_missing_o(ctrl_missing),
      .overflow_o    (overflow)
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

  // BYTES OF THE BURST IN THE FIFO
  logic [7:0] burst_bytes_q;
  logic [7:0] burst_bytes;

  assign burst_bytes = burst_bytes_q + 8'(u_dut.byte_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_bytes_q <= '0;
    end else if (u_dut.ctrl_push && u_dut.ctrl_entry.kind == TOK_START) begin
      burst_bytes_q <= '0;
    end else begin
      burst_bytes_q <= burst_bytes;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (!(u_dut.byte_push && !u_dut.byte_ready));
      assert (!(u_dut.ctrl_push && !u_dut.ctrl_ready));
      assert (ctrl_missing <= ctrl_count);
      if (u_dut.ctrl_push && u_dut.ctrl_entry.kind inside {TOK_END, TOK_ABORT}) begin
        assert (u_dut.ctrl_entry.count == burst_bytes_q);
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{byte_valid, byte_head, byte_count, ctrl_valid, ctrl_head, overflow};

endmodule
