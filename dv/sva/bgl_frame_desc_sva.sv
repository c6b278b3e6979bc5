// Descriptor request checks: the start in flight stays near, and only a hunt request replaces a waiting one.
module bgl_frame_desc_sva
  import bgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input seq_t newest_seq_i,
    input logic hunt_i,
    input logic outstanding,
    input seq_t last_start_q,
    input logic request_valid_q,
    input logic new_request_valid,
    input logic send
);

  // farthest start a descriptor can have: the next UW of the longest burst
  localparam int unsigned MAX_AHEAD = UW_LENGTH + HEADER_SYMBOLS + 8 * MAX_PAYLOAD_BYTES;

  // checks start once a reset has been seen, not from the random initial state
  logic reset_seen = 1'b0;

  // also set by a clock edge in reset, for a reset that is low from time 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  seq_t ahead;

  assign ahead = last_start_q - newest_seq_i;

  // a start that holds requests back lies ahead of the newest symbol
  assert property (outstanding |-> ahead <= seq_t'(MAX_AHEAD));

  // a request still waiting is replaced only on a restart or a return to hunting
  assert property (request_valid_q && !send && new_request_valid |-> hunt_i);

endmodule
