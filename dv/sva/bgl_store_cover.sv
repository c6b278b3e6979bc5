// Cover points of offset store register writes that meet hardware writes.
module bgl_store_cover
  import bgl_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         regs_write,
    input logic [STORE_INDEX_WIDTH-1:0] regs_entry,
    input logic [                  5:0] regs_store_raddr_i,
    input logic                         acq_store_confirm_i,
    input logic                         acq_store_track_i,
    input logic [STORE_INDEX_WIDTH-1:0] acq_store_carrier_i,
    input logic [                  4:0] update_stage_q,
    input logic [STORE_INDEX_WIDTH-1:0] update_entry_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic confirm;

  assign confirm = acq_store_confirm_i && !acq_store_track_i;

  race_write_with_confirm :
  cover property (regs_write && confirm && regs_entry == acq_store_carrier_i);
  race_write_in_update :
  cover property (regs_write && update_stage_q != '0 && regs_entry == update_entry_q);
  race_write_with_update_write :
  cover property (regs_write && update_stage_q[4] && regs_entry == update_entry_q);
  race_writes_two_entries :
  cover property (regs_write && confirm && regs_entry != acq_store_carrier_i);
  race_read_of_written_entry :
  cover property (regs_write && regs_store_raddr_i[5:2] == regs_entry);

endmodule

bind bgl_offset_store bgl_store_cover u_store_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .regs_write         (regs_write),
    .regs_entry         (regs_entry),
    .regs_store_raddr_i (regs_store_raddr_i),
    .acq_store_confirm_i(acq_store_confirm_i),
    .acq_store_track_i  (acq_store_track_i),
    .acq_store_carrier_i(acq_store_carrier_i),
    .update_stage_q     (update_stage_q),
    .update_entry_q     (update_entry_q)
);
