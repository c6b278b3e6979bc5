// Saturating event counter with synchronous clear.
module bgl_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_WIDTH = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic [STEP_WIDTH-1:0] step_i,
    output logic [     WIDTH-1:0] count_o
);

  logic [WIDTH:0] sum;

  assign sum = {1'b0, count_o} + (WIDTH + 1)'(step_i);

  // a clear in the same cycle as an increment leaves zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else if (clear_i) begin
      count_o <= '0;
    end else if (step_i != '0) begin
      count_o <= sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    end
  end

endmodule
