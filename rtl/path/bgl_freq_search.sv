// FFT frequency search on the M-th power of the matched-filter output.
module bgl_freq_search
  import bgl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  search_cfg_t                 cfg_i,
    input  logic                        sample_valid_i,
    input  sample_t                     sample_i,
    input  logic                        acq_search_start_i,
    input  logic                        acq_search_warm_i,
    input  logic        [          1:0] acq_search_m_log2_i,
    input  logic                        acq_search_alternate_i,
    output logic                        search_acq_done_o,
    output logic                        search_acq_found_o,
    output logic signed [FCW_WIDTH-1:0] search_acq_offset_o,
    output logic        [          1:0] search_acq_m_log2_o,
    output logic        [          3:0] saturate_o
);

  localparam int unsigned BANKS = 2;  // [0] the search's M or M = 8, [1] M = 4 of an alternation

  logic                   power_valid;
  cplx_t                  power;
  cplx_t                  power_fourth;
  logic  [      1:0]      power_saturate;
  logic                   power_gain_ready;
  logic                   unused_blocked;
  logic  [      1:0]      unused_m_acq;
  logic  [      1:0]      ctrl_power_m_log2;
  cplx_t                  ctrl_fft_sample;
  logic                   ctrl_fft_mark;
  logic                   frame_next;
  logic                   fft_valid;
  cplx_t                  fft_bin;
  logic  [      7:0]      fft_index;
  logic                   fft_mark;
  logic  [      1:0]      fft_saturate;
  logic                   ctrl_acc_bin_valid;
  logic                   ctrl_acc_fourth;
  logic                   ctrl_acc_first_frame;
  logic                   ctrl_acc_last_frame;
  logic                   ctrl_acc_final_frame;
  logic                   ctrl_acc_alternate;
  logic  [BANKS-1:0][6:0] ctrl_acc_range;
  logic  [BANKS-1:0][6:0] ctrl_acc_span;
  logic  [BANKS-1:0][6:0] ctrl_acc_limit;
  logic  [BANKS-1:0][7:0] ctrl_acc_base;
  logic  [BANKS-1:0][1:0] ctrl_acc_m_log2;
  logic                   bin_saturate;

  // Samples are taken whatever their blocked tag, because the controller runs
  // acquisition trials through a blockage that may be false.
  assign unused_blocked = sample_i.blocked;

  // M comes with each start, the controller owns M_acq
  assign unused_m_acq   = cfg_i.m_acq_log2;

  // ---------------------------------------------------------------------------
  // M-TH POWER
  // ---------------------------------------------------------------------------
  bgl_freq_power u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i.iq),
      .latch_i       (acq_search_start_i),
      .m_log2_i      (ctrl_power_m_log2),
      .gain_ready_o  (power_gain_ready),
      .power_valid_o (power_valid),
      .power_o       (power),
      .fourth_o      (power_fourth),
      .saturate_o    (power_saturate)
  );

  // ---------------------------------------------------------------------------
  // SEARCH CONTROL
  // ---------------------------------------------------------------------------
  bgl_search_ctrl #(
      .BANKS(BANKS)
  ) u_control (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .search_frames_i        (cfg_i.search_frames),
      .warm_window_i          (cfg_i.warm_window),
      .acq_search_start_i     (acq_search_start_i),
      .acq_search_warm_i      (acq_search_warm_i),
      .acq_search_m_log2_i    (acq_search_m_log2_i),
      .acq_search_alternate_i (acq_search_alternate_i),
      .ctrl_power_m_log2_o    (ctrl_power_m_log2),
      .power_ctrl_gain_ready_i(power_gain_ready),
      .power_ctrl_valid_i     (power_valid),
      .power_ctrl_power_i     (power),
      .power_ctrl_fourth_i    (power_fourth),
      .ctrl_fft_sample_o      (ctrl_fft_sample),
      .ctrl_fft_mark_o        (ctrl_fft_mark),
      .fft_ctrl_frame_next_i  (frame_next),
      .fft_ctrl_valid_i       (fft_valid),
      .fft_ctrl_index_i       (fft_index),
      .fft_ctrl_mark_i        (fft_mark),
      .ctrl_acc_bin_valid_o   (ctrl_acc_bin_valid),
      .ctrl_acc_fourth_o      (ctrl_acc_fourth),
      .ctrl_acc_first_frame_o (ctrl_acc_first_frame),
      .ctrl_acc_last_frame_o  (ctrl_acc_last_frame),
      .ctrl_acc_final_frame_o (ctrl_acc_final_frame),
      .ctrl_acc_alternate_o   (ctrl_acc_alternate),
      .ctrl_acc_range_o       (ctrl_acc_range),
      .ctrl_acc_span_o        (ctrl_acc_span),
      .ctrl_acc_limit_o       (ctrl_acc_limit),
      .ctrl_acc_base_o        (ctrl_acc_base),
      .ctrl_acc_m_log2_o      (ctrl_acc_m_log2)
  );

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------
  bgl_fft256 u_fft (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(power_valid),
      .sample_i      (ctrl_fft_sample),
      .frame_mark_i  (ctrl_fft_mark),
      .frame_next_o  (frame_next),
      .fft_valid_o   (fft_valid),
      .fft_bin_o     (fft_bin),
      .fft_index_o   (fft_index),
      .fft_mark_o    (fft_mark),
      .saturate_o    (fft_saturate)
  );

  // ---------------------------------------------------------------------------
  // ACCUMULATOR
  // ---------------------------------------------------------------------------
  bgl_freq_accumulator #(
      .BANKS(BANKS)
  ) u_accumulator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (acq_search_start_i),
      .bin_valid_i  (ctrl_acc_bin_valid),
      .bin_i        (fft_bin),
      .bin_index_i  (fft_index),
      .fourth_i     (ctrl_acc_fourth),
      .first_frame_i(ctrl_acc_first_frame),
      .last_frame_i (ctrl_acc_last_frame),
      .final_frame_i(ctrl_acc_final_frame),
      .alternate_i  (ctrl_acc_alternate),
      .range_i      (ctrl_acc_range),
      .span_i       (ctrl_acc_span),
      .limit_i      (ctrl_acc_limit),
      .base_i       (ctrl_acc_base),
      .m_log2_i     (ctrl_acc_m_log2),
      .threshold_i  (cfg_i.peak_threshold),
      .done_o       (search_acq_done_o),
      .found_o      (search_acq_found_o),
      .offset_o     (search_acq_offset_o),
      .m_log2_o     (search_acq_m_log2_o),
      .saturate_o   (bin_saturate)
  );

  // ---------------------------------------------------------------------------
  // SATURATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {bin_saturate, |fft_saturate, power_saturate};
    end
  end

endmodule
