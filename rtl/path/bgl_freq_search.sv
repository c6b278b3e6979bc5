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

  // The gain block that a start begins covers the derotator and filter flush,
  // so the guard only clears the M-th power pipeline of the previous gain.
  localparam int unsigned GUARD_SAMPLES = 16;
  localparam int unsigned BIN_FCW_LOG2 = 24;
  localparam logic [1:0] M8_LOG2 = 2'd3;
  // An eighth-power line at the Es/N0 of 8PSK traffic stands only a few dB above the noise of one
  // frame, so one frame often shows a noise bin of the warm window as its peak or leaves the line
  // under the threshold. A warm search with M = 8 therefore accumulates at least eight frames.
  localparam logic [5:0] WARM_M8_FRAMES = 6'd8;
  // A warm search with M = 4 accumulates at least two frames, because in about one frame in a
  // hundred the fourth-power line of QPSK at Es/N0 8.5 dB reads under a threshold of 2.0.
  localparam logic [5:0] WARM_M4_FRAMES = 6'd2;
  // An alternating search gives its M = 4 accumulation at least four frames. With one, the fourth
  // power of 8PSK, which holds no line, beat the eighth-power line in about one search in eight.
  localparam logic [5:0] ALTERNATE_M4_FRAMES = 6'd4;
  localparam logic [1:0] M4_LOG2 = 2'd2;
  // Bins of the two accumulations of an alternating search share the 131 words. The M = 8 bins
  // lie around address 88 and the M = 4 bins around address 21, so each window is clamped to
  // keep its neighbours apart from the other.
  localparam logic [6:0] ALTERNATE_M8_BINS = 7'd41;
  localparam logic [6:0] ALTERNATE_M4_BINS = 7'd20;
  localparam logic [7:0] CENTRE_ADDR = 8'd65;
  localparam logic [7:0] ALTERNATE_M8_ADDR = 8'd88;
  localparam logic [7:0] ALTERNATE_M4_ADDR = 8'd21;
  localparam int unsigned BANKS = 2;  // [0] the search's M or M = 8, [1] M = 4 of an alternation

  typedef enum logic [1:0] {
    S_IDLE,
    S_GUARD,  // flush samples taken before the start and any frames in the FFT
    S_MARK,   // mark input frames until enough are in
    S_DRAIN   // wait for the last marked frame to leave the FFT
  } state_e;

  // ---------------------------------------------------------------------------
  // M-TH POWER
  // ---------------------------------------------------------------------------
  logic        power_valid;
  cplx_t       power;
  cplx_t       power_fourth;
  logic  [1:0] power_saturate;
  logic        power_gain_ready;
  logic        unused_blocked;
  logic  [1:0] unused_m_acq;
  logic        alternate_start;
  logic  [1:0] m_log2_start;  // M = 8 for an alternation, of which M = 4 is taken beside it

  // Samples are taken whatever their blocked tag, because the controller runs
  // acquisition trials through a blockage that may be false.
  assign unused_blocked = sample_i.blocked;

  // M comes with each start, the controller owns M_acq
  assign unused_m_acq = cfg_i.m_acq_log2;

  assign alternate_start = acq_search_alternate_i && acq_search_warm_i;
  assign m_log2_start = alternate_start ? M8_LOG2 :
      (acq_search_m_log2_i == 2'd0) ? M4_LOG2 : acq_search_m_log2_i;

  bgl_freq_power u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i.iq),
      .latch_i       (acq_search_start_i),
      .m_log2_i      (m_log2_start),
      .gain_ready_o  (power_gain_ready),
      .power_valid_o (power_valid),
      .power_o       (power),
      .fourth_o      (power_fourth),
      .saturate_o    (power_saturate)
  );

  // ---------------------------------------------------------------------------
  // SEARCH CONTROL
  // ---------------------------------------------------------------------------
  state_e                  state_q;
  logic                    alternate_q;
  logic   [      6:0]      frames_q;  // marked frames of the search
  logic   [      6:0]      alternation_end_q;  // even frames below this take M = 4
  logic   [BANKS-1:0][1:0] bank_m_log2_q;
  logic   [BANKS-1:0][6:0] range_q;  // bins kept in the accumulator
  logic   [BANKS-1:0][6:0] span_q;  // bins of +-Rs/8, 8 M, which give the mean
  logic   [BANKS-1:0][6:0] limit_q;  // bins searched for the peak
  logic   [BANKS-1:0][7:0] base_q;  // accumulator address of bin 0
  logic   [      7:0]      guard_count_q;
  logic   [      6:0]      marked_in_q;  // input frames marked
  logic   [      6:0]      marked_out_q;  // output frames taken
  logic   [      2:0]      in_flight_q;  // marked frames inside the FFT
  logic                    in_fourth_q;  // the input frame takes the fourth power
  logic                    frame_mark;
  logic                    frame_next;
  logic                    fft_valid;
  cplx_t                   fft_bin;
  logic   [      7:0]      fft_index;
  logic                    fft_mark;
  logic   [      1:0]      fft_saturate;
  logic                    frame_in;
  logic                    frame_out;
  logic                    take_bin;
  logic   [      6:0]      window_bins;
  logic   [      6:0]      fourth_window_bins;
  logic   [     31:0]      window_shifted;
  logic   [     31:0]      fourth_window_shifted;
  logic   [      5:0]      frames_config;
  logic   [      5:0]      warm_frames;
  logic                    frames_widen;
  logic   [      5:0]      frames_start;
  logic   [      5:0]      fourth_frames_start;
  logic                    in_fourth_next;
  logic                    fft_fourth;
  cplx_t                   fft_sample;

  // start settings
  assign frames_config = (cfg_i.search_frames == '0) ? 6'd1 : cfg_i.search_frames;
  assign warm_frames = (m_log2_start == M8_LOG2) ? WARM_M8_FRAMES :
      (m_log2_start == M4_LOG2) ? WARM_M4_FRAMES : 6'd1;
  assign frames_widen = acq_search_warm_i && (frames_config < warm_frames);
  assign frames_start = frames_widen ? warm_frames : frames_config;
  assign fourth_frames_start = (frames_config < ALTERNATE_M4_FRAMES) ? ALTERNATE_M4_FRAMES :
      frames_config;

  // window bins, clamped to +-Rs/8 and in an alternation to the shared words
  assign window_shifted = cfg_i.warm_window >> (BIN_FCW_LOG2 - 32'(m_log2_start));
  assign fourth_window_shifted = cfg_i.warm_window >> (BIN_FCW_LOG2 - 32'(M4_LOG2));
  always_comb begin
    window_bins = (window_shifted > 32'(8 << m_log2_start)) ? 7'(8 << m_log2_start) :
        7'(window_shifted);
    if (alternate_start && window_bins > ALTERNATE_M8_BINS) begin
      window_bins = ALTERNATE_M8_BINS;
    end
    fourth_window_bins = (fourth_window_shifted > 32'(ALTERNATE_M4_BINS)) ? ALTERNATE_M4_BINS :
        7'(fourth_window_shifted);
  end

  // Marked frame k of an alternation takes M = 4 when k is even and below twice the M = 4
  // frames, and M = 8 otherwise. The M = 8 frames are at least as many, so the last frame of the
  // search is always one of them.
  assign frame_mark = (state_q == S_MARK) && (marked_in_q != frames_q);
  assign frame_in = power_valid && frame_next && frame_mark;
  assign take_bin = fft_valid && fft_mark && (state_q == S_MARK || state_q == S_DRAIN);
  assign frame_out = take_bin && (fft_index == 8'hFF);
  assign in_fourth_next = alternate_q && frame_mark && (marked_in_q < alternation_end_q) &&
      !marked_in_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= S_IDLE;
      alternate_q       <= 1'b0;
      frames_q          <= 7'd1;
      alternation_end_q <= '0;
      bank_m_log2_q     <= {BANKS{M4_LOG2}};
      range_q           <= '0;
      span_q            <= '0;
      limit_q           <= '0;
      base_q            <= {BANKS{CENTRE_ADDR}};
      guard_count_q     <= '0;
      marked_in_q       <= '0;
      marked_out_q      <= '0;
    end else begin
      if (acq_search_start_i) begin
        state_q <= S_GUARD;
        alternate_q <= alternate_start;
        frames_q <= alternate_start ? 7'(frames_start) + 7'(fourth_frames_start) : 7'(frames_start);
        alternation_end_q <= alternate_start ? 7'(fourth_frames_start) << 1 : '0;
        bank_m_log2_q[0] <= m_log2_start;
        span_q[0] <= 7'(8 << m_log2_start);
        limit_q[0] <= acq_search_warm_i ? window_bins : 7'(8 << m_log2_start);
        range_q[0] <= alternate_start ? window_bins + 1'b1 : 7'((8 << m_log2_start) + 1);
        base_q[0] <= alternate_start ? ALTERNATE_M8_ADDR : CENTRE_ADDR;
        bank_m_log2_q[1] <= M4_LOG2;
        span_q[1] <= 7'(8 << M4_LOG2);
        limit_q[1] <= fourth_window_bins;
        range_q[1] <= fourth_window_bins + 1'b1;
        base_q[1] <= ALTERNATE_M4_ADDR;
        guard_count_q <= '0;
        marked_in_q <= '0;
        marked_out_q <= '0;
      end else begin
        unique case (state_q)
          S_GUARD: begin
            // the guard counts only samples taken with this search's gain
            if (!power_gain_ready) begin
              guard_count_q <= '0;
            end else if (power_valid && guard_count_q != 8'(GUARD_SAMPLES)) begin
              guard_count_q <= guard_count_q + 1'b1;
            end
            if (guard_count_q == 8'(GUARD_SAMPLES) && in_flight_q == '0) begin
              state_q <= S_MARK;
            end
          end
          S_MARK: begin
            if (frame_in) begin
              marked_in_q <= marked_in_q + 1'b1;
            end
            if (marked_in_q == frames_q) begin
              state_q <= S_DRAIN;
            end
          end
          S_DRAIN: begin
            if (frame_out && marked_out_q == frames_q - 1'b1) begin
              state_q <= S_IDLE;
            end
          end
          default: ;
        endcase
        if (frame_out) begin
          marked_out_q <= marked_out_q + 1'b1;
        end
      end
    end
  end

  // power of the frame at the FFT input, held from its first sample
  assign fft_fourth = frame_next ? in_fourth_next : in_fourth_q;
  assign fft_sample = fft_fourth ? power_fourth : power;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fourth_q <= 1'b0;
    end else if (power_valid && frame_next) begin
      in_fourth_q <= in_fourth_next;
    end
  end

  // frames marked at the input and not yet out, whatever search marked them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (frame_in != (fft_valid && fft_mark && fft_index == 8'hFF)) begin
      in_flight_q <= frame_in ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------
  bgl_fft256 u_fft (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(power_valid),
      .sample_i      (fft_sample),
      .frame_mark_i  (frame_mark),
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
  logic out_fourth;
  logic first_frame;
  logic last_frame;
  logic final_frame;
  logic bin_saturate;

  // bank, first and last frame of the bank for the output frame
  assign out_fourth  = alternate_q && (marked_out_q < alternation_end_q) && !marked_out_q[0];
  assign final_frame = (marked_out_q == frames_q - 1'b1);
  assign first_frame = out_fourth ? (marked_out_q == '0) : (marked_out_q == {6'd0, alternate_q});
  assign last_frame  = out_fourth ? (marked_out_q == alternation_end_q - 7'd2) : final_frame;

  bgl_freq_accumulator u_accumulator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (acq_search_start_i),
      .bin_valid_i  (take_bin),
      .bin_i        (fft_bin),
      .bin_index_i  (fft_index),
      .fourth_i     (out_fourth),
      .first_frame_i(first_frame),
      .last_frame_i (last_frame),
      .final_frame_i(final_frame),
      .alternate_i  (alternate_q),
      .range_i      (range_q),
      .span_i       (span_q),
      .limit_i      (limit_q),
      .base_i       (base_q),
      .m_log2_i     (bank_m_log2_q),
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
