// Checker of the decisions that carrier recovery sends to the DC loop of ingest.
module bgl_crec_decision_sva
  import bgl_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   loop_symbol,
    input logic   symbol_freeze,
    input logic   crec_acq_lock_o,
    input phase_t nco_rounded_rotated,
    input logic   crec_ingest_decision_valid_o,
    input phase_t crec_ingest_decision_phase_o
);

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
  default disable iff (!rst_ni || !armed);

  // ONE PER UNFROZEN SYMBOL IN LOCK
  assert property (crec_ingest_decision_valid_o |-> $past(
      loop_symbol && !symbol_freeze && crec_acq_lock_o
  ));
  assert property (loop_symbol && !symbol_freeze && crec_acq_lock_o |=> crec_ingest_decision_valid_o);
  assert property (crec_ingest_decision_valid_o |=> !crec_ingest_decision_valid_o ##1
                   !crec_ingest_decision_valid_o);

  // ON THE 8PSK GRID OF THE LOOP'S NCO
  // so a point of every constellation, whichever point the loop has taken as zero
  assert property (crec_ingest_decision_valid_o |-> ((crec_ingest_decision_phase_o - $past(
      nco_rounded_rotated
  )) & 16'h1FFF) == 16'h0000);

  decision_sent :
  cover property (crec_ingest_decision_valid_o);

  // KNOWN VALUES
  assert property (!$isunknown(crec_ingest_decision_valid_o));
  assert property (crec_ingest_decision_valid_o |-> !$isunknown(crec_ingest_decision_phase_o));

endmodule

bind bgl_carrier_rec bgl_crec_decision_sva u_bgl_crec_decision_sva (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .loop_symbol                 (loop_symbol),
    .symbol_freeze               (cordic_out_tag.freeze),
    .crec_acq_lock_o             (crec_acq_lock_o),
    .nco_rounded_rotated         (nco_rounded_rotated),
    .crec_ingest_decision_valid_o(crec_ingest_decision_valid_o),
    .crec_ingest_decision_phase_o(crec_ingest_decision_phase_o)
);
