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
  localparam int unsigned WIDE_WIDTH = ((SUM_WIDTH > OUT_WIDTH) ? SUM_WIDTH : OUT_WIDTH) + 1;
  localparam logic signed [WIDE_WIDTH-1:0] MAX_OUT = WIDE_WIDTH'({1'b0, {(OUT_WIDTH - 1) {1'b1}}});
  localparam logic signed [WIDE_WIDTH-1:0] MIN_OUT = ~MAX_OUT;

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
  logic signed [WIDE_WIDTH-1:0] rounded_wide;

  assign rounded_wide = WIDE_WIDTH'(rounded);

  always_comb begin
    saturated_o = 1'b0;
    value_o     = OUT_WIDTH'(rounded);
    if (rounded_wide > MAX_OUT) begin
      saturated_o = 1'b1;
      value_o     = OUT_WIDTH'(MAX_OUT);
    end else if (rounded_wide < MIN_OUT) begin
      saturated_o = 1'b1;
      value_o     = OUT_WIDTH'(MIN_OUT);
    end
  end

endmodule
