// Cover point of a status clear that meets a hardware set of the same bit.
module bgl_irq_cover #(
    parameter int unsigned SOURCES = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SOURCES-1:0] event_i,
    input logic               clear_write_i,
    input logic [SOURCES-1:0] write_data_i,
    input logic [SOURCES-1:0] write_mask_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); race_clear_with_set :
  cover property (clear_write_i && (|(write_data_i & write_mask_i & event_i)));

endmodule

bind bgl_irq bgl_irq_cover #(
    .SOURCES(SOURCES)
) u_irq_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .event_i      (event_i),
    .clear_write_i(clear_write_i),
    .write_data_i (write_data_i),
    .write_mask_i (write_mask_i)
);
