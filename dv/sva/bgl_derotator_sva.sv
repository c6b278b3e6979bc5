// Checker of the derotator.
module bgl_derotator_sva
  import bgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sample_valid_i,
    input logic sample_blocked,
    input logic derot_mf_valid_o,
    input logic out_blocked
);

  localparam int unsigned LATENCY = 8;

  // Checks start with the first reset, because the simulator may see a clock
  // edge on its random initial state before the testbench drives rst_ni. A
  // reset held from time zero has no falling edge, so it is taken at a clock
  // edge as well.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  // Cycles since the last reset, for $past over the latency. Each reset clears
  // the count, because a short reset flushes the pipeline while $past still
  // holds the samples from before it.
  logic [3:0] history;

  initial history = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history <= '0;
    end else if (reset_seen && history != '1) begin
      history <= history + 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // fixed latency, tag passed through with its sample
  assert property (disable iff (!rst_ni || history <= 4'(LATENCY)) derot_mf_valid_o == $past(
      sample_valid_i, LATENCY
  ));
  assert property (disable iff (!rst_ni || history <= 4'(LATENCY))
      derot_mf_valid_o |-> out_blocked == $past(
      sample_blocked, LATENCY
  ));

endmodule

bind bgl_derotator bgl_derotator_sva u_bgl_derotator_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sample_valid_i  (sample_valid_i),
    .sample_blocked  (sample_i.blocked),
    .derot_mf_valid_o(derot_mf_valid_o),
    .out_blocked     (derot_mf_sample_o.blocked)
);
