// Cover points of the offset store trust rule and of register writes that meet hardware writes.
module bgl_store_cover
  import bgl_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         regs_write,
    input logic [STORE_INDEX_WIDTH-1:0] regs_entry,
    input logic [                  5:0] regs_store_raddr_i,
    input logic                         acq_store_confirm_i,
    input logic [STORE_INDEX_WIDTH-1:0] acq_store_carrier_i,
    input logic [                  4:0] update_stage_q,
    input logic [STORE_INDEX_WIDTH-1:0] update_entry_q,
    input logic                         update_write,
    input logic                         update_anchor_q,
    input logic                         update_killed_q,
    input logic [                 15:0] update_ticks_q,
    input logic                         confirmed_q,
    input logic                         trust_q,
    input logic                         timing_held_q,
    input logic                         crec_held_q,
    input logic                         acq_store_restart_i,
    input logic                         acq_store_timing_gear_i,
    input logic                         acq_store_crec_gear_i,
    input logic                         timing_store_lock_i,
    input logic                         crec_store_lock_i,
    input logic                         same_carrier,
    input logic [                  3:0] saturate_o
);

  // Points count from the first reset on, because the simulator can see a clock edge on its
  // random initial state before the testbench drives rst_ni.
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

  // REGISTER WRITES
  race_write_with_confirm :
  cover property (regs_write && acq_store_confirm_i && regs_entry == acq_store_carrier_i);
  race_write_in_update :
  cover property (regs_write && update_stage_q != '0 && regs_entry == update_entry_q);
  race_write_with_update_write :
  cover property (regs_write && update_stage_q[4] && regs_entry == update_entry_q);
  race_writes_two_entries :
  cover property (regs_write && acq_store_confirm_i && regs_entry != acq_store_carrier_i);
  race_read_of_written_entry :
  cover property (regs_write && regs_store_raddr_i[5:2] == regs_entry);

  // TRUST RULE
  trust_write_anchor :
  cover property (update_write && update_anchor_q);
  trust_write_step :
  cover property (update_write && !update_anchor_q);
  trust_lost_mid_interval :
  cover property ($fell(trust_q) && update_ticks_q != '0);
  trust_withdrawn_lock_loss :
  cover property (confirmed_q && ((timing_held_q && acq_store_timing_gear_i && !timing_store_lock_i) ||
                                  (crec_held_q && acq_store_crec_gear_i && !crec_store_lock_i)));
  trust_withdrawn_gear_drop :
  cover property (confirmed_q && ((timing_held_q && !acq_store_timing_gear_i && timing_store_lock_i) ||
                                  (crec_held_q && !acq_store_crec_gear_i && crec_store_lock_i)));
  trust_withdrawn_carrier_change :
  cover property (confirmed_q && !same_carrier);
  trust_withdrawn_restart :
  cover property (confirmed_q && acq_store_restart_i);
  trust_update_dropped :
  cover property (update_stage_q[4] && update_killed_q);
  drift_saturated :
  cover property (saturate_o[0]);

endmodule

bind bgl_offset_store bgl_store_cover u_store_cover (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .regs_write             (regs_write),
    .regs_entry             (regs_entry),
    .regs_store_raddr_i     (regs_store_raddr_i),
    .acq_store_confirm_i    (acq_store_confirm_i),
    .acq_store_carrier_i    (acq_store_carrier_i),
    .update_stage_q         (update_stage_q),
    .update_entry_q         (update_entry_q),
    .update_write           (update_write),
    .update_anchor_q        (update_anchor_q),
    .update_killed_q        (update_killed_q),
    .update_ticks_q         (update_ticks_q),
    .confirmed_q            (confirmed_q),
    .trust_q                (trust_q),
    .timing_held_q          (timing_held_q),
    .crec_held_q            (crec_held_q),
    .acq_store_restart_i    (acq_store_restart_i),
    .acq_store_timing_gear_i(acq_store_timing_gear_i),
    .acq_store_crec_gear_i  (acq_store_crec_gear_i),
    .timing_store_lock_i    (timing_store_lock_i),
    .crec_store_lock_i      (crec_store_lock_i),
    .same_carrier           (same_carrier),
    .saturate_o             (saturate_o)
);
