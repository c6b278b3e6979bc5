// Checker of the ingest blockage detector.
module bgl_ingest_blockage_sva #(
    parameter int unsigned ENERGY_WIDTH = 30
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           sample_valid_i,
    input logic                           reload_i,
    input logic                           blocked_q,
    input logic                           entry_confirmed,      // window before also below entry
    input logic        [ENERGY_WIDTH-1:0] reference_q,
    input logic                           reference_update_s9,
    input logic signed [  ENERGY_WIDTH:0] reference_next,
    input logic                           tag_o,
    input logic        [ENERGY_WIDTH-1:0] energy_q
);

  // Checks start with the first reset, because the simulator may see a clock
  // edge on its random initial state before the testbench drives rst_ni.
  logic reset_seen;

  initial reset_seen = 1'b0;

  // also set by a clock edge in reset, for a reset that is low from time 0
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // HOLD WHILE BLOCKED
  assert property (blocked_q && !reload_i |=> $stable(reference_q));

  // RELOAD
  assert property (reload_i |=> !blocked_q && (reference_q == $past(energy_q)));

  // RANGES
  assert property (reference_update_s9 |-> !reference_next[ENERGY_WIDTH]);

  // an entry needs the window before it below the entry threshold too
  assert property ($rose(blocked_q) |-> $past(entry_confirmed));

  // a blocked decision tags the sample path
  assert property (blocked_q && sample_valid_i |=> tag_o);

endmodule

bind bgl_ingest_blockage bgl_ingest_blockage_sva #(
    .ENERGY_WIDTH(ENERGY_WIDTH)
) u_bgl_ingest_blockage_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .sample_valid_i     (sample_valid_i),
    .reload_i           (reload_i),
    .blocked_q          (blocked_q),
    .entry_confirmed    (below_history_q[WINDOW-1]),
    .reference_q        (reference_q),
    .reference_update_s9(reference_update_s9),
    .reference_next     (reference_next),
    .tag_o              (tag_o),
    .energy_q           (energy_q)
);
