// Single-port RAM stand-in that keeps one word at a free fixed address and returns free data elsewhere.
module bgl_ram_sp #(
    parameter int unsigned WIDTH = 39,
    parameter int unsigned DEPTH = 2048
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // the word followed by the proof harness, a free value held from reset
  logic [$clog2(DEPTH)-1:0] tracked_addr;
  logic [        WIDTH-1:0] word_q;

  assign tracked_addr = bgl_deinterleaver_formal.track_word_i;

  always_ff @(posedge clk_i) begin
    if (enable_i && write_i && (addr_i == tracked_addr)) begin
      word_q <= wdata_i;
    end
  end

  // the unknown value is made a free value by the proof script
  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) begin
      rdata_o <= (addr_i == tracked_addr) ? word_q : 'x;
    end
  end

endmodule
