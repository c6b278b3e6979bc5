// Restoring shift-subtract divider, one quotient bit per cycle.
module bgl_seq_divider #(
    parameter int unsigned DIVIDEND_WIDTH = 38,
    parameter int unsigned DIVISOR_WIDTH  = 30
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic [DIVIDEND_WIDTH-1:0] dividend_i,
    input  logic [ DIVISOR_WIDTH-1:0] divisor_i,
    output logic                      done_o,      // quotient valid for one cycle
    output logic [DIVIDEND_WIDTH-1:0] quotient_o   // all ones for a zero divisor
);

  localparam int unsigned COUNT_WIDTH = $clog2(DIVIDEND_WIDTH + 1);

  logic                     busy_q;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic [DIVISOR_WIDTH-1:0] remainder_q;  // below the divisor
  logic [  DIVISOR_WIDTH:0] shifted;
  logic [  DIVISOR_WIDTH:0] difference;
  logic [DIVISOR_WIDTH-1:0] divisor_q;
  logic                     take;

  assign shifted = {remainder_q, quotient_o[DIVIDEND_WIDTH-1]};
  assign difference = shifted - {1'b0, divisor_q};
  assign take = (shifted >= {1'b0, divisor_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_o  <= 1'b0;
      count_q <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= COUNT_WIDTH'(DIVIDEND_WIDTH);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == COUNT_WIDTH'(1)) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remainder_q <= '0;
      quotient_o  <= dividend_i;
      divisor_q   <= divisor_i;
    end else if (busy_q) begin
      remainder_q <= DIVISOR_WIDTH'(take ? difference : shifted);
      quotient_o  <= {quotient_o[DIVIDEND_WIDTH-2:0], take};
    end
  end

endmodule
