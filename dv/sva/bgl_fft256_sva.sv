// FFT stream checks: fixed latency, bit-reversed order, one mark per frame.
module bgl_fft256_sva
  import bgl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       sample_valid_i,
    input logic       fft_valid_o,
    input logic [7:0] fft_index_o,
    input logic       fft_mark_o,
    input logic [1:0] saturate_o
);

  localparam int unsigned LATENCY = 30;  // cycles from input to output valid

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  // the simulator settles random initial values at time 0, before any reset
  default disable iff (!rst_ni || !armed);

  logic [7:0] position;
  logic [7:0] expected_q;
  logic       seen_q;
  logic       mark_q;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      position[i] = fft_index_o[7-i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      seen_q     <= 1'b0;
      mark_q     <= 1'b0;
    end else if (fft_valid_o) begin
      expected_q <= position + 1'b1;
      seen_q     <= 1'b1;
      mark_q     <= fft_mark_o;
    end
  end

  // one bin out for every sample in, after a fixed number of cycles
  assert property (##LATENCY 1'b1 |-> fft_valid_o == $past(sample_valid_i, LATENCY));

  // bins in bit-reversed order, the mark constant over a frame
  assert property (fft_valid_o && seen_q |-> position == expected_q);
  assert property (fft_valid_o && seen_q && position != '0 |-> fft_mark_o == mark_q);

  assert property (!$isunknown({fft_valid_o, saturate_o}));

endmodule

bind bgl_fft256 bgl_fft256_sva u_bgl_fft256_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sample_valid_i(sample_valid_i),
    .fft_valid_o   (fft_valid_o),
    .fft_index_o   (fft_index_o),
    .fft_mark_o    (fft_mark_o),
    .saturate_o    (saturate_o)
);
