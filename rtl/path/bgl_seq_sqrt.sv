// Digit-by-digit integer square root, one result bit per cycle.
module bgl_seq_sqrt #(
    parameter int unsigned WIDTH = 30  // even
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic [  WIDTH-1:0] value_i,
    output logic               done_o,   // root valid for one cycle
    output logic [WIDTH/2-1:0] root_o    // floor(sqrt(value_i))
);

  localparam int unsigned ROOT_WIDTH = WIDTH / 2;
  localparam int unsigned REM_WIDTH = ROOT_WIDTH + 2;
  localparam int unsigned COUNT_WIDTH = $clog2(ROOT_WIDTH + 1);

  logic                   busy_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [      WIDTH-1:0] value_q;
  logic [ ROOT_WIDTH-1:0] remainder_q;  // at most twice the partial root
  logic [  REM_WIDTH-1:0] shifted;
  logic [  REM_WIDTH-1:0] trial;
  logic                   take;

  assign shifted = {remainder_q, value_q[WIDTH-1-:2]};
  assign trial = {root_o, 2'b01};
  assign take = (shifted >= trial);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_o  <= 1'b0;
      count_q <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= COUNT_WIDTH'(ROOT_WIDTH);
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
      value_q     <= value_i;
      remainder_q <= '0;
      root_o      <= '0;
    end else if (busy_q) begin
      value_q     <= value_q << 2;
      remainder_q <= ROOT_WIDTH'(take ? shifted - trial : shifted);
      root_o      <= {root_o[ROOT_WIDTH-2:0], take};
    end
  end

endmodule
