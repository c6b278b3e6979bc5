// Peak test against the spectrum mean and three-point interpolation of the peak.
module bgl_freq_interp
  import bgl_pkg::*;
#(
    parameter int unsigned ACC_WIDTH  = 30,
    parameter int unsigned SUM_WIDTH  = 38,
    parameter int unsigned ADDR_WIDTH = 8,
    parameter int unsigned BANKS      = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic                                        cancel_i,
    input  logic                                        alternate_i,  // test bank 1, then bank 0
    input  logic        [     BANKS-1:0][ACC_WIDTH-1:0] peak_i,
    input  logic        [     BANKS-1:0][          7:0] peak_bin_i,
    input  logic        [     BANKS-1:0][SUM_WIDTH-1:0] sum_i,
    input  logic        [     BANKS-1:0][          7:0] count_i,      // bins in the sum
    input  logic        [     BANKS-1:0][          7:0] base_i,       // address of bin 0
    input  logic        [     BANKS-1:0][          1:0] m_log2_i,
    input  logic        [          15:0]                threshold_i,  // peak over mean, Q8.8
    // accumulator read port
    output logic                                        read_o,
    output logic        [ADDR_WIDTH-1:0]                read_addr_o,
    input  logic        [ ACC_WIDTH-1:0]                read_data_i,
    // result
    output logic                                        done_o,
    output logic                                        found_o,
    output logic signed [ FCW_WIDTH-1:0]                offset_o,
    output logic        [           1:0]                m_log2_o
);

  localparam int unsigned ROOT_WIDTH = ACC_WIDTH / 2;
  localparam int unsigned FRACTION_BITS = 10;  // of the bin offset
  localparam int unsigned RATIO_FRACTION = 8;
  localparam int unsigned BIN_FCW_LOG2 = 24;  // one bin is 2**24 / M in FCW units
  localparam int unsigned DELTA_WIDTH = FRACTION_BITS + 1;
  localparam int unsigned POSITION_WIDTH = 8 + FRACTION_BITS + 1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_MEAN,
    S_RATIO,
    S_TEST,
    S_READ_LOW,
    S_READ_HIGH,
    S_EXCESS,
    S_ROOT_LOW,
    S_ROOT_PEAK,
    S_ROOT_HIGH,
    S_SIDE,
    S_DELTA,
    S_OFFSET,
    S_DONE
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  logic                    enter_q;  // first cycle in a state launches its divide or root

  // ---------------------------------------------------------------------------
  // SHARED DIVIDER AND ROOT
  // ---------------------------------------------------------------------------
  logic                    divide_start;
  logic   [ SUM_WIDTH-1:0] dividend;
  logic   [ ACC_WIDTH-1:0] divisor;
  logic                    divide_done;
  logic   [ SUM_WIDTH-1:0] quotient;
  logic                    root_start;
  logic   [ ACC_WIDTH-1:0] radicand;
  logic                    root_done;
  logic   [ROOT_WIDTH-1:0] root;

  bgl_seq_divider #(
      .DIVIDEND_WIDTH(SUM_WIDTH),
      .DIVISOR_WIDTH (ACC_WIDTH)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(dividend),
      .divisor_i (divisor),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  bgl_seq_sqrt #(
      .WIDTH(ACC_WIDTH)
  ) u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(root_start),
      .value_i(radicand),
      .done_o (root_done),
      .root_o (root)
  );

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  // Each bank is tested against its own mean, and the one that passes with the
  // larger ratio is interpolated. Bank 1 goes first, so a tie goes to it.
  logic        [      BANKS-1:0][ACC_WIDTH-1:0] bank_peak_q;
  logic        [      BANKS-1:0][          7:0] bank_bin_q;
  logic        [      BANKS-1:0][SUM_WIDTH-1:0] bank_sum_q;
  logic        [      BANKS-1:0][          7:0] bank_count_q;
  logic        [      BANKS-1:0][          7:0] bank_base_q;
  logic        [      BANKS-1:0][          1:0] bank_m_log2_q;
  logic                                         bank_q;  // bank under test
  logic        [  ACC_WIDTH-1:0]                bank_mean_q;
  logic                                         bank_pass;
  logic                                         bank_wins;
  logic                                         winner_q;  // a bank has passed
  logic        [  SUM_WIDTH-1:0]                winner_ratio_q;
  logic        [  ACC_WIDTH-1:0]                peak_q;
  logic signed [            7:0]                bin_q;
  logic        [            7:0]                base_q;
  logic        [           15:0]                threshold_q;
  logic        [            1:0]                m_log2_q;
  logic        [  ACC_WIDTH-1:0]                mean_q;
  logic        [  SUM_WIDTH-1:0]                ratio_q;
  logic        [  ACC_WIDTH-1:0]                low_q;
  logic        [  ACC_WIDTH-1:0]                high_q;
  logic        [  ACC_WIDTH-1:0]                excess_low_q;
  logic        [  ACC_WIDTH-1:0]                excess_peak_q;
  logic        [  ACC_WIDTH-1:0]                excess_high_q;
  logic        [ ROOT_WIDTH-1:0]                root_low_q;
  logic        [ ROOT_WIDTH-1:0]                root_peak_q;
  logic        [ ROOT_WIDTH-1:0]                root_high_q;
  logic                                         upper_side_q;
  logic        [ ROOT_WIDTH-1:0]                side_root_q;
  logic        [   ROOT_WIDTH:0]                side_sum_q;
  logic        [DELTA_WIDTH-1:0]                delta_q;
  logic                                         read_pending_q;

  function automatic logic [ACC_WIDTH-1:0] excess(logic [ACC_WIDTH-1:0] value,
                                                  logic [ACC_WIDTH-1:0] mean);
    return (value > mean) ? value - mean : '0;
  endfunction

  always_comb begin
    divide_start = 1'b0;
    dividend     = '0;
    divisor      = '0;
    root_start   = 1'b0;
    radicand     = '0;
    unique case (state_q)
      S_MEAN: begin
        divide_start = enter_q;
        dividend     = bank_sum_q[bank_q];
        divisor      = ACC_WIDTH'(bank_count_q[bank_q]);
      end
      S_RATIO: begin
        divide_start = enter_q;
        dividend     = SUM_WIDTH'(bank_peak_q[bank_q]) << RATIO_FRACTION;
        divisor      = bank_mean_q;
      end
      S_ROOT_LOW: begin
        root_start = enter_q;
        radicand   = excess_low_q;
      end
      S_ROOT_PEAK: begin
        root_start = enter_q;
        radicand   = excess_peak_q;
      end
      S_ROOT_HIGH: begin
        root_start = enter_q;
        radicand   = excess_high_q;
      end
      S_DELTA: begin
        divide_start = enter_q;
        dividend     = SUM_WIDTH'(side_root_q) << FRACTION_BITS;
        divisor      = ACC_WIDTH'(side_sum_q);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Each neighbour is read alone: address, then one cycle for the read.
  assign read_o = (state_q == S_READ_LOW || state_q == S_READ_HIGH) && !read_pending_q;
  assign read_addr_o = ADDR_WIDTH'(base_q) +
      ADDR_WIDTH'((state_q == S_READ_LOW) ? bin_q - 8'sd1 : bin_q + 8'sd1);

  logic signed [POSITION_WIDTH-1:0] position_q;
  logic signed [     FCW_WIDTH-1:0] offset_fcw;
  logic                             divide_ready;
  logic                             root_ready;

  assign divide_ready = divide_done && !enter_q;
  assign root_ready   = root_done && !enter_q;
  assign bank_pass    = (ratio_q >= SUM_WIDTH'(threshold_q)) && (bank_peak_q[bank_q] != '0);
  assign bank_wins    = bank_pass && (!winner_q || ratio_q > winner_ratio_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_MEAN:      if (divide_ready) state_d = S_RATIO;
      S_RATIO:     if (divide_ready) state_d = S_TEST;
      S_TEST: begin
        if (bank_q) begin
          state_d = S_MEAN;
        end else if (bank_wins || winner_q) begin
          state_d = S_READ_LOW;
        end else begin
          state_d = S_IDLE;
        end
      end
      S_READ_LOW:  if (read_pending_q) state_d = S_READ_HIGH;
      S_READ_HIGH: if (read_pending_q) state_d = S_EXCESS;
      S_EXCESS:    state_d = S_ROOT_LOW;
      S_ROOT_LOW:  if (root_ready) state_d = S_ROOT_PEAK;
      S_ROOT_PEAK: if (root_ready) state_d = S_ROOT_HIGH;
      S_ROOT_HIGH: if (root_ready) state_d = S_SIDE;
      S_SIDE:      state_d = S_DELTA;
      S_DELTA:     if (divide_ready) state_d = S_OFFSET;
      S_OFFSET:    state_d = S_DONE;
      S_DONE:      state_d = S_IDLE;
      default:     state_d = S_IDLE;
    endcase
    if (cancel_i) begin
      state_d = S_IDLE;
    end else if (start_i) begin
      state_d = S_MEAN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_IDLE;
      enter_q        <= 1'b0;
      read_pending_q <= 1'b0;
      done_o         <= 1'b0;
      found_o        <= 1'b0;
      offset_o       <= '0;
      m_log2_o       <= 2'd2;
    end else begin
      state_q        <= state_d;
      enter_q        <= (state_d != state_q) || start_i;
      read_pending_q <= read_o;
      done_o         <= 1'b0;
      if (state_q == S_TEST && state_d == S_IDLE && !cancel_i) begin
        done_o   <= 1'b1;
        found_o  <= 1'b0;
        offset_o <= '0;
        m_log2_o <= bank_m_log2_q[0];
      end
      if (state_q == S_DONE && !cancel_i) begin
        done_o   <= 1'b1;
        found_o  <= 1'b1;
        offset_o <= offset_fcw;
        m_log2_o <= m_log2_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH
  // ---------------------------------------------------------------------------

  // bin b with fraction d is (b + d) 2**(24 - m) in FCW units, exactly
  assign offset_fcw = FCW_WIDTH'(position_q) <<< (BIN_FCW_LOG2 - FRACTION_BITS - 32'(m_log2_q));

  // bank under test and the winner so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q   <= 1'b0;
      winner_q <= 1'b0;
    end else if (start_i) begin
      bank_q   <= alternate_i;
      winner_q <= 1'b0;
    end else if (state_q == S_TEST) begin
      bank_q <= 1'b0;
      if (bank_wins) begin
        winner_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bank_peak_q   <= peak_i;
      bank_bin_q    <= peak_bin_i;
      bank_sum_q    <= sum_i;
      bank_count_q  <= count_i;
      bank_base_q   <= base_i;
      bank_m_log2_q <= m_log2_i;
      threshold_q   <= threshold_i;
    end

    if (state_q == S_MEAN && divide_ready) begin
      // a mean of bin totals fits the accumulator width
      bank_mean_q <= ACC_WIDTH'(quotient);
    end
    if (state_q == S_RATIO && divide_ready) begin
      ratio_q <= quotient;
    end

    if (state_q == S_TEST && bank_wins) begin
      winner_ratio_q <= ratio_q;
      peak_q         <= bank_peak_q[bank_q];
      bin_q          <= bank_bin_q[bank_q];
      base_q         <= bank_base_q[bank_q];
      m_log2_q       <= bank_m_log2_q[bank_q];
      mean_q         <= bank_mean_q;
    end

    if (state_q == S_READ_LOW && read_pending_q) begin
      low_q <= read_data_i;
    end
    if (state_q == S_READ_HIGH && read_pending_q) begin
      high_q <= read_data_i;
    end

    // neighbours and peak above the noise mean
    if (state_q == S_EXCESS) begin
      excess_low_q  <= excess(low_q, mean_q);
      excess_peak_q <= excess(peak_q, mean_q);
      excess_high_q <= excess(high_q, mean_q);
    end

    if (root_ready) begin
      unique case (state_q)
        S_ROOT_LOW:  root_low_q <= root;
        S_ROOT_PEAK: root_peak_q <= root;
        default:     root_high_q <= root;
      endcase
    end

    // rectangular window: the magnitude ratio gives d = |X+1| / (|X0| + |X+1|)
    if (state_q == S_SIDE) begin
      upper_side_q <= (root_high_q >= root_low_q);
      side_root_q <= (root_high_q >= root_low_q) ? root_high_q : root_low_q;
      side_sum_q   <= {1'b0, root_peak_q} +
          {1'b0, (root_high_q >= root_low_q) ? root_high_q : root_low_q};
    end

    if (state_q == S_DELTA && divide_ready) begin
      // a zero sum leaves the all-ones quotient, which means no offset here
      delta_q <= (side_sum_q == '0) ? '0 : DELTA_WIDTH'(quotient);
    end

    if (state_q == S_OFFSET) begin
      position_q <= (POSITION_WIDTH'(bin_q) <<< FRACTION_BITS) +
          (upper_side_q ? POSITION_WIDTH'(delta_q) : -POSITION_WIDTH'(delta_q));
    end
  end

endmodule
