// Checker of the DC loop hold that frame sync gives ingest.
module bgl_frame_dc_hold_sva
  import bgl_pkg::*;
#(
    parameter int unsigned HOLD_LENGTH = 192
) (
    input logic clk_i,
    input logic rst_ni,
    input logic symbol_valid_i,
    input logic restart,
    input logic header_good,
    input logic dc_hold_armed_q,
    input logic fs_ingest_dc_hold_o
);

  localparam int unsigned COUNT_WIDTH = $clog2(HOLD_LENGTH + 2);

  // Checks start with the first reset, because the simulator may see a clock
  // edge on its random initial state before the testbench drives rst_ni.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // symbols received while the hold is high
  logic [COUNT_WIDTH-1:0] held_symbols_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_symbols_q <= '0;
    end else if (!fs_ingest_dc_hold_o) begin
      held_symbols_q <= '0;
    end else if (symbol_valid_i && (held_symbols_q != '1)) begin
      held_symbols_q <= held_symbols_q + 1'b1;
    end
  end

  // ARMING
  assert property (restart |=> !dc_hold_armed_q);
  assert property (!dc_hold_armed_q && !header_good |=> !dc_hold_armed_q);
  assert property (fs_ingest_dc_hold_o |-> $past(dc_hold_armed_q));

  // ONE HOLD PER UNIQUE WORD AND HEADER
  assert property (held_symbols_q <= COUNT_WIDTH'(HOLD_LENGTH));

endmodule

bind bgl_frame_sync bgl_frame_dc_hold_sva #(
    .HOLD_LENGTH(DC_HOLD_LENGTH)
) u_dc_hold_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .symbol_valid_i     (symbol_valid_i),
    .restart            (restart),
    .header_good        (header_good),
    .dc_hold_armed_q    (dc_hold_armed_q),
    .fs_ingest_dc_hold_o(fs_ingest_dc_hold_o)
);
