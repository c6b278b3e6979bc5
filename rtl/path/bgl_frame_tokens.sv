// Token merge queue with three ordered push ports and one registered output per cycle.
module bgl_frame_tokens
  import bgl_pkg::*;
#(
    parameter int unsigned PORTS = 3,
    parameter int unsigned DEPTH = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic   [          PORTS-1:0] push_valid_i,
    input  token_t [          PORTS-1:0] push_token_i,
    output logic                         token_valid_o,
    output token_t                       token_o,
    output logic   [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);

  token_t [      DEPTH-1:0] entries_q;
  logic   [LEVEL_WIDTH-1:0] count_q;
  token_t [      DEPTH-1:0] entries;
  logic   [LEVEL_WIDTH-1:0] count;

  // pop the head, then append this cycle's pushes in port order; a push into
  // a full queue is lost and flagged by the checker
  always_comb begin
    entries = entries_q;
    count   = count_q;
    if (count_q != '0) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        entries[i] = entries_q[i+1];
      end
      count = count_q - LEVEL_WIDTH'(1);
    end
    for (int i = 0; i < PORTS; i++) begin
      if (push_valid_i[i] && (count < LEVEL_WIDTH'(DEPTH))) begin
        entries[INDEX_WIDTH'(count)] = push_token_i[i];
        count = count + LEVEL_WIDTH'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      token_valid_o <= 1'b0;
    end else begin
      count_q       <= count;
      token_valid_o <= count_q != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((count_q != '0) || (push_valid_i != '0)) begin
      entries_q <= entries;
    end
    if (count_q != '0) begin
      token_o <= entries_q[0];
    end
  end

  assign count_o = count_q;

endmodule
