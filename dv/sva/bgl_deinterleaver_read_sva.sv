// Skid buffer credit and incremental burst tracking of the deinterleaver read walk.
module bgl_deinterleaver_read_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        walk_valid_q,
    input logic [14:0] walk_addr_q,
    input logic [ 3:0] walk_burst_q,
    input logic [14:0] walk_boundary_q,
    input logic [10:0] walk_payload_q,
    input logic [ 7:0] walk_codewords_q,
    input logic        s2_valid_q,
    input logic        skid_ready,
    input logic        skid_pop,
    input logic        skid_valid
);

  // checks start at the first reset, so the random state before it is ignored
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !reset_seen);

  // SKID BUFFER
  a_skid_room :
  assert property (s2_valid_q |-> skid_ready)
  else $error("skid buffer written while full");

  a_skid_pop :
  assert property (skid_pop |-> skid_valid)
  else $error("skid buffer read while empty");

  // BURST OF EACH ADDRESS
  // one carry per step is enough only while C <= P
  a_step_one_burst :
  assert property (walk_valid_q |-> 11'(walk_codewords_q) <= walk_payload_q)
  else $error("codewords per frame exceed the burst payload");

  a_burst_tracks_addr :
  assert property (walk_valid_q |->
      (int'(walk_burst_q) * int'(walk_payload_q) <= int'(walk_addr_q)) &&
      (int'(walk_addr_q) < int'(walk_boundary_q)) &&
      (int'(walk_boundary_q) == (int'(walk_burst_q) + 1) * int'(walk_payload_q)))
  else $error("burst %0d does not hold address %0d", walk_burst_q, walk_addr_q);

endmodule
