// Skew buffer checks of one selector input: no push into a full FIFO, byte counts of each burst.
module bgl_div_select_input_sva
  import bgl_pkg::*;
#(
    parameter int unsigned CTRL_DEPTH = 16
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          byte_push,
    input logic                                          byte_ready,
    input logic                                          ctrl_push,
    input logic                                          ctrl_ready,
    // only the kind and the byte count are checked; the entry ends with the count and the unchecked bit
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$bits(token_e)+$bits(burst_desc_t)+8:0] ctrl_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [              $clog2(CTRL_DEPTH+1)-1:0] ctrl_count_o,
    input logic [              $clog2(CTRL_DEPTH+1)-1:0] ctrl_missing_o
);

  logic reset_seen = 1'b0;

  always_ff @(negedge rst_ni) begin
    reset_seen <= 1'b1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // NO PUSH WHEN FULL
  // The control FIFO is pushed without looking at its ready, because START
  // reserves room for END and the verdict.
  assert property (!(byte_push && !byte_ready));
  assert property (!(ctrl_push && !ctrl_ready));
  assert property (ctrl_missing_o <= ctrl_count_o);

  // BYTE COUNT OF A BURST
  token_e       entry_kind;
  logic   [7:0] entry_count;
  logic   [7:0] burst_bytes_q;

  assign entry_kind  = token_e'(ctrl_entry[$bits(ctrl_entry)-1-:$bits(token_e)]);
  assign entry_count = ctrl_entry[8:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_bytes_q <= '0;
    end else if (ctrl_push && (entry_kind == TOK_START)) begin
      burst_bytes_q <= '0;
    end else if (byte_push) begin
      burst_bytes_q <= burst_bytes_q + 8'd1;
    end
  end

  assert property (ctrl_push && (entry_kind inside {TOK_END, TOK_ABORT})
                   |-> entry_count == burst_bytes_q);

endmodule

bind bgl_div_select_input bgl_div_select_input_sva #(
    .CTRL_DEPTH(CTRL_DEPTH)
) u_input_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .byte_push     (byte_push),
    .byte_ready    (byte_ready),
    .ctrl_push     (ctrl_push),
    .ctrl_ready    (ctrl_ready),
    .ctrl_entry    (ctrl_entry),
    .ctrl_count_o  (ctrl_count_o),
    .ctrl_missing_o(ctrl_missing_o)
);
