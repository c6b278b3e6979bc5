// Cover points of one path: roll-offs at lock, strobe wraps in a payload and a cold search forced by a return.
module bgl_path_cover
  import bgl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input rolloff_e            acq_mf_rolloff,
    input logic                timing_acq_lock,
    input logic                crec_acq_lock,
    input logic                interp_emit,
    input logic          [2:0] interp_interval,
    input logic                demap_fs_valid,
    input demap_symbol_t       demap_fs_symbol,
    input acq_state_e          acq_stat_state,
    input path_events_t        acq_stat_events
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ROLL-OFFS
  logic locked;

  assign locked = timing_acq_lock && crec_acq_lock;

  rolloff_005_lock :
  cover property ($rose(locked) && acq_mf_rolloff == ROLLOFF_005);
  rolloff_010_lock :
  cover property ($rose(locked) && acq_mf_rolloff == ROLLOFF_010);
  rolloff_020_lock :
  cover property ($rose(locked) && acq_mf_rolloff == ROLLOFF_020);
  rolloff_035_lock :
  cover property ($rose(locked) && acq_mf_rolloff == ROLLOFF_035);

  // STROBE SKIP AND INSERT IN A PAYLOAD
  // the interval after a strobe is five samples at a skip and three at an insert
  logic payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= 1'b0;
    end else if (demap_fs_valid) begin
      payload_q <= demap_fs_symbol.section == SEC_PAYLOAD && !demap_fs_symbol.blocked;
    end
  end

  strobe_skip_in_payload :
  cover property (interp_emit && interp_interval == 3'd5 && payload_q);
  strobe_insert_in_payload :
  cover property (interp_emit && interp_interval == 3'd3 && payload_q);

  // RETURN OUTSIDE THE STORED WINDOW
  // a warm search that found nothing, followed by a cold search
  logic warm_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_failed_q <= 1'b0;
    end else if (acq_stat_events.warm_fail) begin
      warm_failed_q <= 1'b1;
    end else if (acq_stat_state != ACQ_WARM) begin
      warm_failed_q <= warm_failed_q && acq_stat_state != ACQ_COLD && acq_stat_state != ACQ_TRACK;
    end
  end

  warm_fail_then_cold :
  cover property (warm_failed_q && acq_stat_state == ACQ_COLD);

endmodule

bind bgl_demod_path bgl_path_cover u_path_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .acq_mf_rolloff (acq_mf_rolloff),
    .timing_acq_lock(timing_acq_lock),
    .crec_acq_lock  (crec_acq_lock),
    .interp_emit    (u_interpolator.emit),
    .interp_interval(u_interpolator.interval_q),
    .demap_fs_valid (demap_fs_valid),
    .demap_fs_symbol(demap_fs_symbol),
    .acq_stat_state (acq_stat_state),
    .acq_stat_events(acq_stat_events)
);
