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
    output logic                        search_acq_done_o,
    output logic                        search_acq_found_o,
    output logic signed [FCW_WIDTH-1:0] search_acq_offset_o,
    output logic        [          3:0] saturate_o
);

  // The gain block that a start begins covers the derotator and filter flush,
  // so the guard only clears the M-th power pipeline of the previous gain.
  localparam int unsigned GUARD_SAMPLES = 16;
  localparam int unsigned ACC_WIDTH = 30;
  localparam int unsigned SUM_WIDTH = 38;
  localparam int unsigned POWER_SHIFT = 8;
  localparam int unsigned POWER_WIDTH = 2 * SAMPLE_WIDTH + 1;
  localparam int unsigned BIN_POWER_WIDTH = POWER_WIDTH - POWER_SHIFT;
  localparam int unsigned ACC_DEPTH = 131;  // bins -65 .. 65
  localparam int unsigned ADDR_WIDTH = $clog2(ACC_DEPTH);
  localparam int unsigned BIN_OFFSET = 65;
  localparam int unsigned BIN_FCW_LOG2 = 24;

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
  logic  [1:0] power_saturate;
  logic        power_gain_ready;
  logic        unused_blocked;
  logic  [1:0] unused_m_acq;

  // Samples are taken whatever their blocked tag, because the controller runs
  // acquisition trials through a blockage that may be false.
  assign unused_blocked = sample_i.blocked;

  // M comes with each start, the controller owns M_acq
  assign unused_m_acq   = cfg_i.m_acq_log2;

  bgl_freq_power u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i.iq),
      .latch_i       (acq_search_start_i),
      .m_log2_i      (acq_search_m_log2_i),
      .gain_ready_o  (power_gain_ready),
      .power_valid_o (power_valid),
      .power_o       (power),
      .saturate_o    (power_saturate)
  );

  // ---------------------------------------------------------------------------
  // SEARCH CONTROL
  // ---------------------------------------------------------------------------
  state_e        state_q;
  logic   [ 1:0] m_log2_q;
  logic   [ 5:0] frames_q;
  logic   [ 6:0] range_q;  // accumulated bins, 8 M + 1
  logic   [ 6:0] span_q;  // bins of +-Rs/8, 8 M, which give the mean
  logic   [ 6:0] limit_q;  // bins searched for the peak, at most 8 M
  logic   [ 7:0] guard_count_q;
  logic   [ 5:0] marked_in_q;  // input frames marked
  logic   [ 5:0] marked_out_q;  // output frames taken
  logic   [ 2:0] in_flight_q;  // marked frames inside the FFT
  logic          frame_mark;
  logic          frame_next;
  logic          fft_valid;
  cplx_t         fft_bin;
  logic   [ 7:0] fft_index;
  logic          fft_mark;
  logic   [ 1:0] fft_saturate;
  logic          frame_in;
  logic          frame_out;
  logic          take_bin;
  logic   [ 1:0] m_log2_start;
  logic   [ 6:0] window_bins;
  logic   [31:0] window_shifted;
  logic          interp_start;

  assign m_log2_start = (acq_search_m_log2_i == 2'd0) ? 2'd2 : acq_search_m_log2_i;
  assign window_shifted = cfg_i.warm_window >> (BIN_FCW_LOG2 - 32'(m_log2_start));
  assign window_bins = (window_shifted > 32'(8 << m_log2_start)) ? 7'(8 << m_log2_start) :
      7'(window_shifted);

  assign frame_mark = (state_q == S_MARK) && (marked_in_q != frames_q);
  assign frame_in = power_valid && frame_next && frame_mark;
  assign take_bin = fft_valid && fft_mark && (state_q == S_MARK || state_q == S_DRAIN);
  assign frame_out = take_bin && (fft_index == 8'hFF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= S_IDLE;
      m_log2_q      <= 2'd2;
      frames_q      <= 6'd1;
      range_q       <= '0;
      span_q        <= '0;
      limit_q       <= '0;
      guard_count_q <= '0;
      marked_in_q   <= '0;
      marked_out_q  <= '0;
    end else begin
      if (acq_search_start_i) begin
        state_q       <= S_GUARD;
        m_log2_q      <= m_log2_start;
        frames_q      <= (cfg_i.search_frames == '0) ? 6'd1 : cfg_i.search_frames;
        range_q       <= 7'((8 << m_log2_start) + 1);
        span_q        <= 7'(8 << m_log2_start);
        limit_q       <= acq_search_warm_i ? window_bins : 7'(8 << m_log2_start);
        guard_count_q <= '0;
        marked_in_q   <= '0;
        marked_out_q  <= '0;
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
      .sample_i      (power),
      .frame_mark_i  (frame_mark),
      .frame_next_o  (frame_next),
      .fft_valid_o   (fft_valid),
      .fft_bin_o     (fft_bin),
      .fft_index_o   (fft_index),
      .fft_mark_o    (fft_mark),
      .saturate_o    (fft_saturate)
  );

  // ---------------------------------------------------------------------------
  // BIN POWER
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  searched;   // bin may hold the peak
    logic                  averaged;   // bin counts in the mean
    logic                  first;      // first frame of the search
    logic                  last;       // last frame of the search
    logic                  final_bin;  // last bin of the last frame
    logic [ADDR_WIDTH-1:0] addr;
    logic signed [7:0]     bin;
  } bin_tag_t;

  logic signed [                7:0] bin_signed;
  logic                              bin_accumulated;  // inside +-(8 M + 1)
  logic        [                7:0] bin_magnitude;
  bin_tag_t                          tag;
  logic        [                3:0] bin_valid_q;
  logic signed [ 2*SAMPLE_WIDTH-1:0] re_re_q;
  logic signed [ 2*SAMPLE_WIDTH-1:0] im_im_q;
  bin_tag_t                          tag_s1_q;
  logic signed [    POWER_WIDTH-1:0] power_s2_q;
  bin_tag_t                          tag_s2_q;
  logic signed [BIN_POWER_WIDTH-1:0] bin_power;
  logic                              bin_power_saturated;
  logic        [BIN_POWER_WIDTH-1:0] bin_power_s3_q;
  bin_tag_t                          tag_s3_q;
  logic                              bin_saturate_q;

  assign bin_signed = fft_index;
  assign bin_magnitude = bin_signed[7] ? 8'(-bin_signed) : 8'(bin_signed);
  assign bin_accumulated = (bin_magnitude <= 8'(range_q));

  always_comb begin
    tag.searched  = (bin_magnitude <= 8'(limit_q));
    tag.averaged  = (bin_magnitude <= 8'(span_q));
    tag.first     = (marked_out_q == '0);
    tag.last      = (marked_out_q == frames_q - 1'b1);
    tag.final_bin = tag.last && (fft_index == 8'hFF);
    tag.addr      = ADDR_WIDTH'(bin_signed + 8'sd65);
    tag.bin       = bin_signed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q    <= '0;
      bin_saturate_q <= 1'b0;
    end else if (acq_search_start_i) begin
      bin_valid_q    <= '0;
      bin_saturate_q <= 1'b0;
    end else begin
      bin_valid_q    <= {bin_valid_q[2:0], take_bin && bin_accumulated};
      bin_saturate_q <= bin_valid_q[1] && bin_power_saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_bin) begin
      re_re_q  <= (2 * SAMPLE_WIDTH)'(fft_bin.re * fft_bin.re);
      im_im_q  <= (2 * SAMPLE_WIDTH)'(fft_bin.im * fft_bin.im);
      tag_s1_q <= tag;
    end
    if (bin_valid_q[0]) begin
      power_s2_q <= POWER_WIDTH'(re_re_q) + POWER_WIDTH'(im_im_q);
      tag_s2_q   <= tag_s1_q;
    end
    if (bin_valid_q[1]) begin
      bin_power_s3_q <= bin_power;
      tag_s3_q       <= tag_s2_q;
    end
  end

  // At most 2**31 before the shift, so the signed result is never negative and
  // its bits are taken as unsigned.
  bgl_round_sat #(
      .IN_WIDTH (POWER_WIDTH),
      .OUT_WIDTH(BIN_POWER_WIDTH),
      .SHIFT    (POWER_SHIFT)
  ) u_bin_power (
      .value_i    (power_s2_q),
      .value_o    (bin_power),
      .saturated_o(bin_power_saturated)
  );

  // ---------------------------------------------------------------------------
  // ACCUMULATOR
  // ---------------------------------------------------------------------------
  logic                  acc_read;
  logic [ADDR_WIDTH-1:0] acc_read_addr;
  logic [ ACC_WIDTH-1:0] acc_read_data;
  logic [ ACC_WIDTH-1:0] acc_sum;
  logic                  interp_read;
  logic [ADDR_WIDTH-1:0] interp_read_addr;

  // The read for a bin is issued while its power is rounded, and the write
  // follows one cycle later. A bin comes back only 256 samples later.
  assign acc_read = bin_valid_q[1] || interp_read;
  assign acc_read_addr = interp_read ? interp_read_addr : tag_s2_q.addr;
  assign acc_sum = tag_s3_q.first ? ACC_WIDTH'(bin_power_s3_q) :
      acc_read_data + ACC_WIDTH'(bin_power_s3_q);

  bgl_ram_1r1w #(
      .WIDTH(ACC_WIDTH),
      .DEPTH(ACC_DEPTH)
  ) u_accumulator (
      .clk_i       (clk_i),
      .write_i     (bin_valid_q[2]),
      .write_addr_i(tag_s3_q.addr),
      .write_data_i(acc_sum),
      .read_i      (acc_read),
      .read_addr_i (acc_read_addr),
      .read_data_o (acc_read_data)
  );

  // ---------------------------------------------------------------------------
  // PEAK AND MEAN
  // ---------------------------------------------------------------------------
  logic        [ACC_WIDTH-1:0] total_q;
  logic                        searched_s4_q;
  logic                        averaged_s4_q;
  logic                        last_s4_q;
  logic                        final_bin_s4_q;
  logic signed [          7:0] bin_s4_q;
  logic        [ACC_WIDTH-1:0] peak_q;
  logic signed [          7:0] peak_bin_q;
  logic        [SUM_WIDTH-1:0] sum_q;
  logic        [          7:0] count_q;
  logic                        peak_seen_q;

  always_ff @(posedge clk_i) begin
    if (bin_valid_q[2]) begin
      total_q        <= acc_sum;
      searched_s4_q  <= tag_s3_q.searched;
      averaged_s4_q  <= tag_s3_q.averaged;
      last_s4_q      <= tag_s3_q.last;
      final_bin_s4_q <= tag_s3_q.final_bin;
      bin_s4_q       <= tag_s3_q.bin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q       <= '0;
      peak_bin_q   <= '0;
      sum_q        <= '0;
      count_q      <= '0;
      peak_seen_q  <= 1'b0;
      interp_start <= 1'b0;
    end else begin
      interp_start <= 1'b0;
      if (acq_search_start_i) begin
        peak_q      <= '0;
        peak_bin_q  <= '0;
        sum_q       <= '0;
        count_q     <= '0;
        peak_seen_q <= 1'b0;
      end else if (bin_valid_q[3] && last_s4_q) begin
        if (searched_s4_q && (total_q > peak_q || !peak_seen_q)) begin
          peak_q      <= total_q;
          peak_bin_q  <= bin_s4_q;
          peak_seen_q <= 1'b1;
        end
        if (averaged_s4_q) begin
          sum_q   <= sum_q + SUM_WIDTH'(total_q);
          count_q <= count_q + 1'b1;
        end
        interp_start <= final_bin_s4_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DETECTION AND INTERPOLATION
  // ---------------------------------------------------------------------------
  bgl_freq_interp #(
      .ACC_WIDTH (ACC_WIDTH),
      .SUM_WIDTH (SUM_WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .BIN_OFFSET(BIN_OFFSET)
  ) u_interp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (interp_start),
      .cancel_i   (acq_search_start_i),
      .peak_i     (peak_q),
      .peak_bin_i (peak_bin_q),
      .sum_i      (sum_q),
      .count_i    (count_q),
      .threshold_i(cfg_i.peak_threshold),
      .m_log2_i   (m_log2_q),
      .read_o     (interp_read),
      .read_addr_o(interp_read_addr),
      .read_data_i(acc_read_data),
      .done_o     (search_acq_done_o),
      .found_o    (search_acq_found_o),
      .offset_o   (search_acq_offset_o)
  );

  // ---------------------------------------------------------------------------
  // SATURATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= '0;
    end else begin
      saturate_o <= {bin_saturate_q, |fft_saturate, power_saturate};
    end
  end

endmodule
