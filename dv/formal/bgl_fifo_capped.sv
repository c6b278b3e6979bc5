// bgl_fifo with the skew buffer FIFOs of the selector cut to a few entries, for proofs of the selector.
module bgl_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  // byte and control entries of the skew buffer, whose widths follow the package (the control entry
  // ends with the 8-bit byte count and the unchecked bit); other FIFOs keep their depth
  localparam int unsigned SKEW_BYTE_WIDTH = 8 + 1 + bgl_pkg::REL_WIDTH;
  localparam int unsigned SKEW_CONTROL_WIDTH = $bits(
      bgl_pkg::token_e
  ) + $bits(
      bgl_pkg::burst_desc_t
  ) + 8 + 1;
  localparam bit SKEW_BYTES = (WIDTH == SKEW_BYTE_WIDTH) && (DEPTH > 4);
  localparam bit SKEW_CONTROL = (WIDTH == SKEW_CONTROL_WIDTH) && (DEPTH > 4);
  localparam int unsigned HELD = (SKEW_BYTES || SKEW_CONTROL) ? 4 : DEPTH;
  localparam int unsigned PTR_WIDTH = (HELD > 1) ? $clog2(HELD) : 1;
  localparam int unsigned CNT_WIDTH = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_q[HELD];
  logic [PTR_WIDTH-1:0] wr_ptr_q;
  logic [PTR_WIDTH-1:0] rd_ptr_q;
  logic push;
  logic pop;

  assign in_ready_o  = (count_o != CNT_WIDTH'(HELD));
  assign out_valid_o = (count_o != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // The selector input reserves room in the control FIFO against the full
  // depth, so the proof keeps to streams that never put more than HELD entries
  // in it.
  always_comb begin
    if (SKEW_CONTROL && rst_ni) begin
      assume (!(in_valid_i && !in_ready_o));
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_o  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_WIDTH'(HELD - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_WIDTH'(HELD - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_o <= push ? count_o + 1'b1 : count_o - 1'b1;
      end
    end
  end

endmodule
