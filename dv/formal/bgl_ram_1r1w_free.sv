// Stand-in for the one-read one-write RAM that returns a free word on every read, for proofs of control.
module bgl_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] write_data_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] read_data_o
);

  // the unknown value is made a free value by the proof script
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= 'x;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{write_i, write_addr_i, write_data_i, read_addr_i};

endmodule
