// Convergent rounding of a right shift followed by saturation to the output width.
module bgl_round_sat #(
    parameter int unsigned IN_WIDTH  = 32,
    parameter int unsigned OUT_WIDTH = 16,
    parameter int unsigned SHIFT     = 16
) (
    input  logic signed [ IN_WIDTH-1:0] value_i,
    output logic signed [OUT_WIDTH-1:0] value_o,
    output logic                        saturated_o
);

  localparam int unsigned SUM_WIDTH = IN_WIDTH - SHIFT + 1;
  localparam logic signed [SUM_WIDTH-1:0] MAX_OUT = SUM_WIDTH'((1 << (OUT_WIDTH - 1)) - 1);
  localparam logic signed [SUM_WIDTH-1:0] MIN_OUT = -SUM_WIDTH'(1 << (OUT_WIDTH - 1));

  logic signed [SUM_WIDTH-1:0] truncated;
  logic                        round_up;
  logic signed [SUM_WIDTH-1:0] rounded;

  // ROUND HALF TO EVEN
  generate
    if (SHIFT == 0) begin : g_no_shift
      assign truncated = SUM_WIDTH'(value_i);
      assign round_up  = 1'b0;
    end else if (SHIFT == 1) begin : g_shift_one
      assign truncated = SUM_WIDTH'(value_i >>> 1);
      assign round_up  = value_i[0] && truncated[0];
    end else begin : g_shift
      // above half, or exactly half with an odd result
      assign truncated = SUM_WIDTH'(value_i >>> SHIFT);
      assign round_up  = value_i[SHIFT-1] && ((|value_i[SHIFT-2:0]) || truncated[0]);
    end
  endgenerate

  assign rounded = truncated + SUM_WIDTH'(round_up);

  // SATURATE
  always_comb begin
    saturated_o = 1'b0;
    value_o     = OUT_WIDTH'(rounded);
    if (rounded > MAX_OUT) begin
      saturated_o = 1'b1;
      value_o     = OUT_WIDTH'(MAX_OUT);
    end else if (rounded < MIN_OUT) begin
      saturated_o = 1'b1;
      value_o     = OUT_WIDTH'(MIN_OUT);
    end
  end

endmodule
