// Frame marking, guard and bank settings of the frequency search.
module bgl_search_ctrl
  import bgl_pkg::*;
#(
    parameter int unsigned BANKS = 2  // [0] the search's M or M = 8, [1] M = 4 of an alternation
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [5:0] search_frames_i,
    input logic [31:0] warm_window_i,  // +- window in FCW units
    input logic acq_search_start_i,
    input logic acq_search_warm_i,
    input logic [1:0] acq_search_m_log2_i,
    input logic acq_search_alternate_i,
    // M-th power stage
    output logic [1:0] ctrl_power_m_log2_o,
    input logic power_ctrl_gain_ready_i,
    input logic power_ctrl_valid_i,
    input cplx_t power_ctrl_power_i,
    input cplx_t power_ctrl_fourth_i,
    // FFT
    output cplx_t ctrl_fft_sample_o,
    output logic ctrl_fft_mark_o,
    input logic fft_ctrl_frame_next_i,
    input logic fft_ctrl_valid_i,
    input logic [7:0] fft_ctrl_index_i,
    input logic fft_ctrl_mark_i,
    // accumulator
    output logic ctrl_acc_bin_valid_o,
    output logic ctrl_acc_fourth_o,
    output logic ctrl_acc_first_frame_o,
    output logic ctrl_acc_last_frame_o,
    output logic ctrl_acc_final_frame_o,
    output logic ctrl_acc_alternate_o,
    output logic [BANKS-1:0][6:0] ctrl_acc_range_o,  // bins kept in the accumulator
    output logic [BANKS-1:0][6:0] ctrl_acc_span_o,  // bins of +-Rs/8, 8 M, which give the mean
    output logic [BANKS-1:0][6:0] ctrl_acc_limit_o,  // bins searched for the peak
    output logic [BANKS-1:0][7:0] ctrl_acc_base_o,  // accumulator address of bin 0
    output logic [BANKS-1:0][1:0] ctrl_acc_m_log2_o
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

  typedef enum logic [1:0] {
    S_IDLE,
    S_GUARD,  // flush samples taken before the start and any frames in the FFT
    S_MARK,   // mark input frames until enough are in
    S_DRAIN   // wait for the last marked frame to leave the FFT
  } state_e;

  state_e state_q;
  logic alternate_q;
  logic [6:0] frames_q;  // marked frames of the search
  logic [6:0] alternation_end_q;  // even frames below this take M = 4
  logic [BANKS-1:0][1:0] bank_m_log2_q;
  logic [BANKS-1:0][6:0] range_q;
  logic [BANKS-1:0][6:0] span_q;
  logic [BANKS-1:0][6:0] limit_q;
  logic [BANKS-1:0][7:0] base_q;
  logic [7:0] guard_count_q;
  logic [6:0] marked_in_q;  // input frames marked
  logic [6:0] marked_out_q;  // output frames taken
  logic [2:0] in_flight_q;  // marked frames inside the FFT
  logic in_fourth_q;  // the input frame takes the fourth power
  logic alternate_start;
  logic [1:0] m_log2_start;  // M = 8 for an alternation, of which M = 4 is taken beside it
  logic frame_mark;
  logic frame_in;
  logic frame_out;
  logic take_bin;
  logic [6:0] window_bins;
  logic [6:0] fourth_window_bins;
  logic [31:0] window_shifted;
  logic [31:0] fourth_window_shifted;
  logic [5:0] frames_config;
  logic [5:0] warm_frames;
  logic frames_widen;
  logic [5:0] frames_start;
  logic [5:0] fourth_frames_start;
  logic in_fourth_next;
  logic fft_fourth;

  // ---------------------------------------------------------------------------
  // START SETTINGS
  // ---------------------------------------------------------------------------
  assign alternate_start = acq_search_alternate_i && acq_search_warm_i;
  assign m_log2_start = alternate_start ? M8_LOG2 :
      (acq_search_m_log2_i == 2'd0) ? M4_LOG2 : acq_search_m_log2_i;
  assign ctrl_power_m_log2_o = m_log2_start;

  assign frames_config = (search_frames_i == '0) ? 6'd1 : search_frames_i;
  assign warm_frames = (m_log2_start == M8_LOG2) ? WARM_M8_FRAMES :
      (m_log2_start == M4_LOG2) ? WARM_M4_FRAMES : 6'd1;
  assign frames_widen = acq_search_warm_i && (frames_config < warm_frames);
  assign frames_start = frames_widen ? warm_frames : frames_config;
  assign fourth_frames_start = (frames_config < ALTERNATE_M4_FRAMES) ? ALTERNATE_M4_FRAMES :
      frames_config;

  // window bins, clamped to +-Rs/8 and in an alternation to the shared words
  assign window_shifted = warm_window_i >> (BIN_FCW_LOG2 - 32'(m_log2_start));
  assign fourth_window_shifted = warm_window_i >> (BIN_FCW_LOG2 - 32'(M4_LOG2));
  always_comb begin
    window_bins = (window_shifted > 32'(8 << m_log2_start)) ? 7'(8 << m_log2_start) :
        7'(window_shifted);
    if (alternate_start && window_bins > ALTERNATE_M8_BINS) begin
      window_bins = ALTERNATE_M8_BINS;
    end
    fourth_window_bins = (fourth_window_shifted > 32'(ALTERNATE_M4_BINS)) ? ALTERNATE_M4_BINS :
        7'(fourth_window_shifted);
  end

  // ---------------------------------------------------------------------------
  // FRAME MARKS
  // ---------------------------------------------------------------------------
  // Marked frame k of an alternation takes M = 4 when k is even and below twice the M = 4
  // frames, and M = 8 otherwise. The M = 8 frames are at least as many, so the last frame of the
  // search is always one of them.
  assign frame_mark = (state_q == S_MARK) && (marked_in_q != frames_q);
  assign frame_in = power_ctrl_valid_i && fft_ctrl_frame_next_i && frame_mark;
  assign take_bin = fft_ctrl_valid_i && fft_ctrl_mark_i && (state_q == S_MARK || state_q == S_DRAIN);
  assign frame_out = take_bin && (fft_ctrl_index_i == 8'hFF);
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
            if (!power_ctrl_gain_ready_i) begin
              guard_count_q <= '0;
            end else if (power_ctrl_valid_i && guard_count_q != 8'(GUARD_SAMPLES)) begin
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
  assign fft_fourth = fft_ctrl_frame_next_i ? in_fourth_next : in_fourth_q;
  assign ctrl_fft_sample_o = fft_fourth ? power_ctrl_fourth_i : power_ctrl_power_i;
  assign ctrl_fft_mark_o = frame_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fourth_q <= 1'b0;
    end else if (power_ctrl_valid_i && fft_ctrl_frame_next_i) begin
      in_fourth_q <= in_fourth_next;
    end
  end

  // frames marked at the input and not yet out, whatever search marked them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (frame_in != (fft_ctrl_valid_i && fft_ctrl_mark_i && fft_ctrl_index_i == 8'hFF)) begin
      in_flight_q <= frame_in ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATOR SETTINGS
  // ---------------------------------------------------------------------------
  // bank, first and last frame of the bank for the output frame
  assign ctrl_acc_bin_valid_o = take_bin;
  assign ctrl_acc_fourth_o = alternate_q && (marked_out_q < alternation_end_q) && !marked_out_q[0];
  assign ctrl_acc_final_frame_o = (marked_out_q == frames_q - 1'b1);
  assign ctrl_acc_first_frame_o = ctrl_acc_fourth_o ? (marked_out_q == '0) :
      (marked_out_q == {6'd0, alternate_q});
  assign ctrl_acc_last_frame_o = ctrl_acc_fourth_o ? (marked_out_q == alternation_end_q - 7'd2) :
      ctrl_acc_final_frame_o;
  assign ctrl_acc_alternate_o = alternate_q;
  assign ctrl_acc_range_o = range_q;
  assign ctrl_acc_span_o = span_q;
  assign ctrl_acc_limit_o = limit_q;
  assign ctrl_acc_base_o = base_q;
  assign ctrl_acc_m_log2_o = bank_m_log2_q;

endmodule
