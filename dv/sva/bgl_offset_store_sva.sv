// Offset store checks: prediction latency and hold, register writes, sticky stale.
module bgl_offset_store_sva
  import bgl_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic         [                 23:0] stale_ticks_i,
    input logic                                 acq_store_predict_i,
    input logic                                 store_acq_predict_done_o,
    input logic                                 store_acq_hit_o,
    input logic signed  [        FCW_WIDTH-1:0] store_acq_fcw_o,
    input mod_e                                 store_acq_order_o,
    input logic                                 regs_write,
    input logic         [STORE_INDEX_WIDTH-1:0] regs_entry,
    input store_word_e                          regs_word,
    input logic         [                 31:0] regs_store_wdata_i,
    input logic         [                  3:0] regs_store_wstrb_i,
    input logic         [       TICK_WIDTH-1:0] tick_count_i,
    input store_entry_t [    STORE_ENTRIES-1:0] entries_q,
    input logic         [    STORE_ENTRIES-1:0] stale_q,
    input logic         [                  4:0] update_stage_q,
    input logic         [                 31:0] store_regs_rdata_o
);

  localparam int unsigned PREDICT_LIMIT = 40;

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

  // PREDICTION
  logic       pending_q;
  logic [5:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      waited_q  <= '0;
    end else if (acq_store_predict_i) begin
      pending_q <= 1'b1;
      waited_q  <= '0;
    end else if (store_acq_predict_done_o) begin
      pending_q <= 1'b0;
    end else if (pending_q && waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  assert property (store_acq_predict_done_o |-> pending_q && !acq_store_predict_i);
  assert property (pending_q |-> waited_q < 6'(PREDICT_LIMIT));
  assert property (store_acq_predict_done_o |=> !store_acq_predict_done_o);
  assert property (!store_acq_predict_done_o |-> $stable(
      {store_acq_hit_o, store_acq_fcw_o, store_acq_order_o}
  ));

  // REGISTER WRITES
  assert property (regs_write && regs_word == STORE_WORD_FCW && regs_store_wstrb_i == 4'hF |=>
                   entries_q[$past(
      regs_entry
  )].fcw == $past(
      regs_store_wdata_i
  ) && entries_q[$past(
      regs_entry
  )].stamp == $past(
      tick_count_i
  ) && !stale_q[$past(
      regs_entry
  )]);
  assert property (regs_write && regs_word == STORE_WORD_DRIFT && regs_store_wstrb_i == 4'hF |=>
                   entries_q[$past(
      regs_entry
  )].drift == $past(
      regs_store_wdata_i
  ) && entries_q[$past(
      regs_entry
  )].stamp == $past(
      tick_count_i
  ));
  assert property (regs_write && regs_word == STORE_WORD_INFO && regs_store_wstrb_i[0] |=>
                   entries_q[$past(
      regs_entry
  )].valid == $past(
      regs_store_wdata_i[0]
  ) && entries_q[$past(
      regs_entry
  )].order == $past(
      regs_store_wdata_i[2:1]
  ));

  // STALE AND PIPELINE
  for (genvar e = 0; e < STORE_ENTRIES; e++) begin : g_entry
    // stale falls only with a write, which stamps the entry
    assert property ($fell(stale_q[e]) |-> entries_q[e].stamp == $past(tick_count_i));
    assert property ($rose(stale_q[e]) |-> $past(stale_ticks_i) != '0);
  end

  assert property ($onehot0(update_stage_q));

  // KNOWN VALUES
  assert property (!$isunknown(
      {store_acq_predict_done_o, store_acq_hit_o, store_acq_fcw_o, store_regs_rdata_o, stale_q}
  ));

endmodule

bind bgl_offset_store bgl_offset_store_sva u_bgl_offset_store_sva (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .stale_ticks_i           (cfg_i.stale_ticks),
    .acq_store_predict_i     (acq_store_predict_i),
    .store_acq_predict_done_o(store_acq_predict_done_o),
    .store_acq_hit_o         (store_acq_hit_o),
    .store_acq_fcw_o         (store_acq_fcw_o),
    .store_acq_order_o       (store_acq_order_o),
    .regs_write              (regs_write),
    .regs_entry              (regs_entry),
    .regs_word               (regs_word),
    .regs_store_wdata_i      (regs_store_wdata_i),
    .regs_store_wstrb_i      (regs_store_wstrb_i),
    .tick_count_i            (tick_count_i),
    .entries_q               (entries_q),
    .stale_q                 (stale_q),
    .update_stage_q          (update_stage_q),
    .store_regs_rdata_o      (store_regs_rdata_o)
);
