// Stale mark of a lock or verdict input, held from a restart of its source until the input falls.
module bgl_acq_stale_flag (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic restart_i,  // the source clears its flag some cycles later
    input  logic flag_i,
    output logic stale_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_o <= 1'b0;
    end else if (restart_i) begin
      stale_o <= 1'b1;
    end else if (!flag_i) begin
      stale_o <= 1'b0;
    end
  end

endmodule
