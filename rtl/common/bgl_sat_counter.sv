// Saturating count of requantization saturation flags with a sticky mask.
module bgl_sat_counter #(
    parameter int unsigned FLAGS = 4,
    parameter int unsigned COUNT_WIDTH = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic [      FLAGS-1:0] flags_i,
    output logic [COUNT_WIDTH-1:0] count_o,
    output logic [      FLAGS-1:0] sticky_o
);

  localparam int unsigned POP_WIDTH = $clog2(FLAGS + 1);

  logic [    FLAGS-1:0] flags_q;
  logic [  POP_WIDTH:0] popcount;
  logic [  POP_WIDTH:0] popcount_q;
  logic [COUNT_WIDTH:0] sum;

  // POPULATION COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_i;
    end
  end

  always_comb begin
    popcount = '0;
    for (int unsigned i = 0; i < FLAGS; i++) begin
      popcount = popcount + (POP_WIDTH + 1)'(flags_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popcount_q <= '0;
    end else begin
      popcount_q <= popcount;
    end
  end

  // SATURATING COUNT
  assign sum = {1'b0, count_o} + (COUNT_WIDTH + 1)'(popcount_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o  <= '0;
      sticky_o <= '0;
    end else if (clear_i) begin
      count_o  <= '0;
      sticky_o <= '0;
    end else begin
      if (popcount_q != '0) begin
        count_o <= sum[COUNT_WIDTH] ? '1 : sum[COUNT_WIDTH-1:0];
      end
      sticky_o <= sticky_o | flags_q;
    end
  end

endmodule
