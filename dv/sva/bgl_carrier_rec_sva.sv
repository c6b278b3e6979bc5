// Carrier recovery symbol spacing, descriptor order, step handshake, warm seed and gear checks.
module bgl_carrier_rec_sva
  import bgl_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            symbol_valid_i,
    input seq_t                            symbol_seq,
    input logic                            fs_crec_desc_valid_i,
    input seq_t                            desc_start_seq,
    input logic                            desc_fifo_ready,
    input logic                            acq_crec_step_valid_i,
    input logic                            acq_crec_reseed_i,
    input logic                            acq_crec_seed_warm_i,
    input logic            [FCW_WIDTH-1:0] acq_crec_rate_bound_i,
    input logic                            acq_crec_gear_i,
    input logic                            track_gear_q,
    input logic                            settle_window_done,
    input logic                            settled,
    input logic                            settled_q,
    input logic                            gear_give_back,
    input logic                            seed_apply,
    input logic                            stage1_valid_q,
    input logic                            loop_write,
    input logic signed     [  FCW_WIDTH:0] integrator_stepped,
    input logic signed     [FCW_WIDTH-2:0] integrator_next,
    input logic                            loop_symbol,
    input logic                            loop_symbol_step,
    input logic                            crec_demap_valid_o,
    input carrier_symbol_t                 crec_demap_symbol_o,
    input logic                            crec_acq_lock_o,
    input logic signed     [FCW_WIDTH-1:0] crec_acq_integrator_o,
    input logic                            crec_fs_hold_o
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

  seq_t last_seq_q;
  logic seen_symbol_q;
  seq_t last_start_q;
  logic start_ahead_q;  // last start not yet reached by a symbol
  logic step_in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_q       <= '0;
      seen_symbol_q    <= 1'b0;
      last_start_q     <= '0;
      start_ahead_q    <= 1'b0;
      step_in_flight_q <= 1'b0;
    end else begin
      if (symbol_valid_i) begin
        last_seq_q    <= symbol_seq;
        seen_symbol_q <= 1'b1;
      end
      if (fs_crec_desc_valid_i) begin
        last_start_q  <= desc_start_seq;
        start_ahead_q <= 1'b1;
      end else if (symbol_valid_i && seq_reached(symbol_seq, last_start_q)) begin
        start_ahead_q <= 1'b0;
      end
      if (acq_crec_step_valid_i && !acq_crec_reseed_i) begin
        step_in_flight_q <= 1'b1;
      end else if (acq_crec_reseed_i || (loop_symbol && loop_symbol_step)) begin
        step_in_flight_q <= 1'b0;
      end
    end
  end

  // SYMBOL SPACING
  assert property (symbol_valid_i |-> ##1 !symbol_valid_i ##1 !symbol_valid_i);
  assert property (crec_demap_valid_o |-> ##1 !crec_demap_valid_o ##1 !crec_demap_valid_o);

  // DESCRIPTORS
  // Every descriptor arrives before its start symbol enters and in start order. The last start
  // is kept for the order check only until a symbol reaches it, because frame sync may send no
  // descriptor for more than half the sequence range. A later start then only has to lie beyond
  // the last symbol, which still puts it after the last start.
  assert property (fs_crec_desc_valid_i |-> desc_fifo_ready);
  assert property (fs_crec_desc_valid_i && seen_symbol_q |-> !seq_reached(
      last_seq_q, desc_start_seq
  ));
  assert property (fs_crec_desc_valid_i && symbol_valid_i |-> !seq_reached(
      symbol_seq, desc_start_seq
  ));
  assert property (fs_crec_desc_valid_i && start_ahead_q |-> !seq_reached(
      last_start_q, desc_start_seq
  ));

  // FCW STEP
  // one step at a time until its symbol reaches the loop
  assert property (acq_crec_step_valid_i |-> !step_in_flight_q);

  // WARM SEED
  // After a warm reseed the seed symbol moves the integrator, less any FCW step, by at most the
  // rate bound.
  logic                      warm_q;
  logic                      seed_write_q;
  logic signed [FCW_WIDTH:0] bound_wide;
  logic signed [FCW_WIDTH:0] seed_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q       <= 1'b0;
      seed_write_q <= 1'b0;
    end else begin
      if (acq_crec_reseed_i) begin
        warm_q <= acq_crec_seed_warm_i;
      end
      seed_write_q <= stage1_valid_q && seed_apply;
    end
  end

  assign bound_wide  = signed'({1'b0, acq_crec_rate_bound_i});
  assign seed_change = (FCW_WIDTH + 1)'(integrator_next) - integrator_stepped;

  assert property (seed_write_q && loop_write && warm_q |->
                   seed_change <= bound_wide && seed_change >= -bound_wide);

  // TRACKING GEAR
  // taken only on request and when the latest window was settled, and given up with the request, a
  // reseed or a second far window, never otherwise
  assert property (!acq_crec_gear_i || acq_crec_reseed_i || gear_give_back |=> !track_gear_q);
  assert property (!track_gear_q ##1 track_gear_q |-> $past(
      settle_window_done ? settled : settled_q
  ));
  assert property (track_gear_q ##1 !track_gear_q |-> $past(
      !acq_crec_gear_i || acq_crec_reseed_i || gear_give_back
  ));
  assert property (gear_give_back |-> settle_window_done && !settled);
  assert property (acq_crec_reseed_i |=> !settled_q);
  assert property (settle_window_done && !acq_crec_reseed_i |=> settled_q == $past(settled));

  // FRAME SYNC HOLD
  // raised with every reseed and lowered only by the seed's jump after it
  assert property (acq_crec_reseed_i |-> crec_fs_hold_o);
  assert property (crec_fs_hold_o ##1 !crec_fs_hold_o |-> $past(seed_apply));
  assert property (!crec_fs_hold_o ##1 crec_fs_hold_o |-> acq_crec_reseed_i);

  // KNOWN VALUES
  assert property (!$isunknown(
      {crec_demap_valid_o, crec_acq_lock_o, crec_acq_integrator_o, crec_fs_hold_o}
  ));
  assert property (crec_demap_valid_o |-> !$isunknown(crec_demap_symbol_o));

endmodule

bind bgl_carrier_rec bgl_carrier_rec_sva u_bgl_carrier_rec_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .symbol_valid_i       (symbol_valid_i),
    .symbol_seq           (symbol_i.seq),
    .fs_crec_desc_valid_i (fs_crec_desc_valid_i),
    .desc_start_seq       (fs_crec_desc_i.start_seq),
    .desc_fifo_ready      (desc_fifo_ready),
    .acq_crec_step_valid_i(acq_crec_step_valid_i),
    .acq_crec_reseed_i    (acq_crec_reseed_i),
    .acq_crec_seed_warm_i (acq_crec_seed_warm_i),
    .acq_crec_rate_bound_i(acq_crec_rate_bound_i),
    .acq_crec_gear_i      (acq_crec_gear_i),
    .track_gear_q         (track_gear_q),
    .settle_window_done   (settle_window_done),
    .settled              (settled),
    .settled_q            (settled_q),
    .gear_give_back       (gear_give_back),
    .seed_apply           (seed_apply),
    .stage1_valid_q       (stage1_valid_q),
    .loop_write           (loop_write),
    .integrator_stepped   (stage2_q.integrator_stepped),
    .integrator_next      (integrator_next),
    .loop_symbol          (loop_symbol),
    .loop_symbol_step     (cordic_out_tag.step),
    .crec_demap_valid_o   (crec_demap_valid_o),
    .crec_demap_symbol_o  (crec_demap_symbol_o),
    .crec_acq_lock_o      (crec_acq_lock_o),
    .crec_acq_integrator_o(crec_acq_integrator_o),
    .crec_fs_hold_o       (crec_fs_hold_o)
);
