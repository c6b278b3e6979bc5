// Bin power, accumulation, peak and interpolation of the frequency search.
module bgl_freq_accumulator
  import bgl_pkg::*;
#(
    parameter int unsigned BANKS = 2  // [0] the search's M, [1] M = 4 of an alternation
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // clears the bins in flight and the result
    // FFT bins of marked frames
    input logic bin_valid_i,
    input cplx_t bin_i,
    input logic [7:0] bin_index_i,
    input logic fourth_i,  // frame of bank 1
    input logic first_frame_i,  // first frame of its bank
    input logic last_frame_i,  // last frame of its bank
    input logic final_frame_i,  // last frame of the search
    // bins of each bank
    input logic alternate_i,  // bank 1 is tested too
    input logic [BANKS-1:0][6:0] range_i,  // kept, at most 8 M + 1
    input logic [BANKS-1:0][6:0] span_i,  // in the mean, 8 M
    input logic [BANKS-1:0][6:0] limit_i,  // searched for the peak
    input logic [BANKS-1:0][7:0] base_i,  // address of bin 0
    input logic [BANKS-1:0][1:0] m_log2_i,
    input logic [15:0] threshold_i,
    // result
    output logic done_o,
    output logic found_o,
    output logic signed [FCW_WIDTH-1:0] offset_o,
    output logic [1:0] m_log2_o,  // M of the line, held from done
    output logic saturate_o  // bin power
);

  localparam int unsigned ACC_WIDTH = 30;
  localparam int unsigned SUM_WIDTH = 38;
  localparam int unsigned POWER_SHIFT = 8;
  localparam int unsigned POWER_WIDTH = 2 * SAMPLE_WIDTH + 1;
  localparam int unsigned BIN_POWER_WIDTH = POWER_WIDTH - POWER_SHIFT;
  localparam int unsigned ACC_DEPTH = 131;
  localparam int unsigned ADDR_WIDTH = $clog2(ACC_DEPTH);

  if (BANKS != 2) begin : g_banks_check
    $error("bgl_freq_accumulator: a bank is picked by one bit, so BANKS must be 2");
  end

  // ---------------------------------------------------------------------------
  // BIN POWER
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  kept;       // bin is accumulated in the RAM
    logic                  searched;   // bin may hold the peak
    logic                  averaged;   // bin counts in the mean
    logic                  fourth;     // bank 1
    logic                  first;      // first frame of the bank
    logic                  last;       // last frame of the bank
    logic                  final_bin;  // last bin of the search
    logic [ADDR_WIDTH-1:0] addr;
    logic signed [7:0]     bin;
  } bin_tag_t;

  logic signed [                7:0] bin_signed;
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

  assign bin_signed = bin_index_i;
  assign bin_magnitude = bin_signed[7] ? 8'(-bin_signed) : 8'(bin_signed);

  always_comb begin
    tag.kept      = (bin_magnitude <= 8'(range_i[fourth_i]));
    tag.searched  = (bin_magnitude <= 8'(limit_i[fourth_i]));
    tag.averaged  = (bin_magnitude <= 8'(span_i[fourth_i]));
    tag.fourth    = fourth_i;
    tag.first     = first_frame_i;
    tag.last      = last_frame_i;
    tag.final_bin = final_frame_i && (bin_index_i == 8'hFF);
    tag.addr      = ADDR_WIDTH'(base_i[fourth_i] + bin_signed);
    tag.bin       = bin_signed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= '0;
      saturate_o  <= 1'b0;
    end else if (start_i) begin
      bin_valid_q <= '0;
      saturate_o  <= 1'b0;
    end else begin
      bin_valid_q <= {bin_valid_q[2:0], bin_valid_i && (tag.kept || tag.averaged)};
      saturate_o  <= bin_valid_q[1] && bin_power_saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bin_valid_i) begin
      re_re_q  <= (2 * SAMPLE_WIDTH)'(bin_i.re * bin_i.re);
      im_im_q  <= (2 * SAMPLE_WIDTH)'(bin_i.im * bin_i.im);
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
  logic                  acc_write;
  logic [ ACC_WIDTH-1:0] acc_sum;
  logic                  interp_read;
  logic [ADDR_WIDTH-1:0] interp_read_addr;

  // The read for a bin is issued while its power is rounded, and the write
  // follows one cycle later. A bin of the same bank comes back only 256 samples
  // later, and the two banks of an alternation never share an address.
  assign acc_read = (bin_valid_q[1] && tag_s2_q.kept) || interp_read;
  assign acc_read_addr = interp_read ? interp_read_addr : tag_s2_q.addr;
  assign acc_write = bin_valid_q[2] && tag_s3_q.kept;
  assign acc_sum = tag_s3_q.first ? ACC_WIDTH'(bin_power_s3_q) :
      acc_read_data + ACC_WIDTH'(bin_power_s3_q);

  bgl_ram_1r1w #(
      .WIDTH(ACC_WIDTH),
      .DEPTH(ACC_DEPTH)
  ) u_accumulator (
      .clk_i       (clk_i),
      .write_i     (acc_write),
      .write_addr_i(tag_s3_q.addr),
      .write_data_i(acc_sum),
      .read_i      (acc_read),
      .read_addr_i (acc_read_addr),
      .read_data_o (acc_read_data)
  );

  // ---------------------------------------------------------------------------
  // PEAK AND MEAN
  // ---------------------------------------------------------------------------
  // The mean sums the bin powers of every frame as they pass, so a bank keeps
  // only its window bins and their neighbours in the RAM.
  logic        [      ACC_WIDTH-1:0]                total_q;
  logic        [BIN_POWER_WIDTH-1:0]                power_s4_q;
  logic                                             searched_s4_q;
  logic                                             averaged_s4_q;
  logic                                             fourth_s4_q;
  logic                                             last_s4_q;
  logic                                             final_bin_s4_q;
  logic signed [                7:0]                bin_s4_q;
  logic        [          BANKS-1:0][ACC_WIDTH-1:0] peak_q;
  logic        [          BANKS-1:0][          7:0] peak_bin_q;
  logic        [          BANKS-1:0][SUM_WIDTH-1:0] sum_q;
  logic        [          BANKS-1:0][          7:0] count_q;
  logic        [          BANKS-1:0]                peak_seen_q;
  logic                                             interp_start;

  always_ff @(posedge clk_i) begin
    if (bin_valid_q[2]) begin
      total_q        <= acc_sum;
      power_s4_q     <= bin_power_s3_q;
      searched_s4_q  <= tag_s3_q.searched;
      averaged_s4_q  <= tag_s3_q.averaged;
      fourth_s4_q    <= tag_s3_q.fourth;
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
      peak_seen_q  <= '0;
      interp_start <= 1'b0;
    end else begin
      interp_start <= 1'b0;
      if (start_i) begin
        peak_q      <= '0;
        peak_bin_q  <= '0;
        sum_q       <= '0;
        count_q     <= '0;
        peak_seen_q <= '0;
      end else if (bin_valid_q[3]) begin
        if (averaged_s4_q) begin
          sum_q[fourth_s4_q] <= sum_q[fourth_s4_q] + SUM_WIDTH'(power_s4_q);
        end
        if (last_s4_q) begin
          if (searched_s4_q && (total_q > peak_q[fourth_s4_q] || !peak_seen_q[fourth_s4_q])) begin
            peak_q[fourth_s4_q]      <= total_q;
            peak_bin_q[fourth_s4_q]  <= bin_s4_q;
            peak_seen_q[fourth_s4_q] <= 1'b1;
          end
          if (averaged_s4_q) begin
            count_q[fourth_s4_q] <= count_q[fourth_s4_q] + 1'b1;
          end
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
      .BANKS     (BANKS)
  ) u_interp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (interp_start),
      .cancel_i   (start_i),
      .alternate_i(alternate_i),
      .peak_i     (peak_q),
      .peak_bin_i (peak_bin_q),
      .sum_i      (sum_q),
      .count_i    (count_q),
      .base_i     (base_i),
      .m_log2_i   (m_log2_i),
      .threshold_i(threshold_i),
      .read_o     (interp_read),
      .read_addr_o(interp_read_addr),
      .read_data_i(acc_read_data),
      .done_o     (done_o),
      .found_o    (found_o),
      .offset_o   (offset_o),
      .m_log2_o   (m_log2_o)
  );

endmodule
