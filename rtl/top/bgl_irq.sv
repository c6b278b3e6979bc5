// Interrupt status with write-one-to-clear, enable mask and one level output.
module bgl_irq #(
    parameter int unsigned SOURCES = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [SOURCES-1:0] event_i,
    input  logic               enable_write_i,
    input  logic               clear_write_i,
    input  logic [SOURCES-1:0] write_data_i,
    input  logic [SOURCES-1:0] write_mask_i,    // byte strobe of each bit
    output logic [SOURCES-1:0] raw_o,
    output logic [SOURCES-1:0] enable_o,
    output logic [SOURCES-1:0] status_o,
    output logic               irq_o
);

  logic [SOURCES-1:0] clear_bits;
  logic [SOURCES-1:0] enable_next;

  assign clear_bits  = write_data_i & write_mask_i;
  assign enable_next = (enable_o & ~write_mask_i) | (write_data_i & write_mask_i);

  // a hardware set in the same cycle as a clear wins, so no event is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_o <= '0;
    end else if (clear_write_i || |event_i) begin
      raw_o <= (raw_o & ~(clear_write_i ? clear_bits : '0)) | event_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_o <= '0;
    end else if (enable_write_i) begin
      enable_o <= enable_next;
    end
  end

  assign status_o = raw_o & enable_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |status_o;
    end
  end

endmodule
