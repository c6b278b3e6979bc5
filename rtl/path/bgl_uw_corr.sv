// Non-coherent unique-word correlator with threshold, peak pick and grid rotation.
module bgl_uw_corr
  import bgl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [15:0] threshold_i,       // |C| in symbols, at most 64 can be reached
    input  logic        clear_i,           // drop history and any open pick
    // symbols
    input  logic        symbol_valid_i,
    input  seq_t        symbol_seq_i,
    input  logic [ 2:0] symbol_point_i,    // nearest 8PSK point of the phase
    input  logic        symbol_blocked_i,
    // search control
    input  logic        hunt_i,
    input  logic        window_valid_i,
    input  seq_t        window_first_i,
    input  seq_t        window_last_i,
    // peak report at the end of a hunting pick or of a window
    output logic        peak_valid_o,
    output logic        peak_found_o,
    output seq_t        peak_seq_o,        // last UW symbol
    output logic [ 2:0] peak_rotation_o,   // grid rotation in pi/4 steps
    output logic [31:0] peak_power_o       // |C|^2, Q16
);

  localparam int unsigned HUNT_SPAN = 3;  // positions compared after a crossing
  localparam int signed INV_SQRT2 = 181;  // 1/sqrt(2), Q8
  localparam int signed TAN_PI_8 = 106;  // tan(pi/8), Q8
  localparam int unsigned GROUP = 4;
  localparam int unsigned PART1 = UW_LENGTH / GROUP;  // 16
  localparam int unsigned PART2 = PART1 / GROUP;  // 4
  localparam int unsigned COMPONENTS = 4;  // a, b, c, d

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  // Entry j holds the symbol j places before the newest, already multiplied by
  // UW bit j. A sign flip of an 8PSK point is its MSB inverted.
  logic [UW_LENGTH-1:0]      history_valid_q;
  logic [UW_LENGTH-1:0][2:0] history_point_q;
  logic                      s0_valid_q;
  seq_t                      s0_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
      s0_valid_q      <= 1'b0;
    end else begin
      s0_valid_q <= symbol_valid_i && !clear_i;
      if (clear_i) begin
        history_valid_q <= '0;
      end else if (symbol_valid_i) begin
        history_valid_q <= {history_valid_q[UW_LENGTH-2:0], !symbol_blocked_i};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      history_point_q <= {history_point_q[UW_LENGTH-2:0], symbol_point_i};
      s0_seq_q        <= symbol_seq_i;
    end
  end

  // ---------------------------------------------------------------------------
  // TERNARY TERMS
  // ---------------------------------------------------------------------------
  // C = (a + b/sqrt2) + j(c + d/sqrt2); each weighted point adds -1, 0 or +1
  // to every component
  typedef logic signed [1:0] term_t;
  term_t [COMPONENTS-1:0][UW_LENGTH-1:0] term;

  always_comb begin
    for (int j = 0; j < UW_LENGTH; j++) begin
      logic [2:0] point;
      point = history_point_q[j] ^ {UW_PATTERN[j], 2'b00};
      term[0][j] = '0;
      term[1][j] = '0;
      term[2][j] = '0;
      term[3][j] = '0;
      if (history_valid_q[j]) begin
        unique case (point)
          3'd0: term[0][j] = 2'sd1;
          3'd1: begin
            term[1][j] = 2'sd1;
            term[3][j] = 2'sd1;
          end
          3'd2: term[2][j] = 2'sd1;
          3'd3: begin
            term[1][j] = -2'sd1;
            term[3][j] = 2'sd1;
          end
          3'd4: term[0][j] = -2'sd1;
          3'd5: begin
            term[1][j] = -2'sd1;
            term[3][j] = -2'sd1;
          end
          3'd6: term[2][j] = -2'sd1;
          default: begin
            term[1][j] = 2'sd1;
            term[3][j] = -2'sd1;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADDER TREE
  // ---------------------------------------------------------------------------
  // Every pattern weight moves with the window, so no running sum applies.
  // Three stages of four-input sums.
  typedef logic signed [3:0] sum1_t;  // -4..4
  typedef logic signed [5:0] sum2_t;  // -16..16
  typedef logic signed [7:0] sum3_t;  // -64..64

  logic                              s1_valid_q;
  seq_t                              s1_seq_q;
  sum1_t [COMPONENTS-1:0][PART1-1:0] s1_sum_q;
  logic                              s2_valid_q;
  seq_t                              s2_seq_q;
  sum2_t [COMPONENTS-1:0][PART2-1:0] s2_sum_q;
  logic                              s3_valid_q;
  seq_t                              s3_seq_q;
  sum3_t [COMPONENTS-1:0]            s3_sum_q;
  sum1_t [COMPONENTS-1:0][PART1-1:0] sum1;
  sum2_t [COMPONENTS-1:0][PART2-1:0] sum2;
  sum3_t [COMPONENTS-1:0]            sum3;

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      for (int g = 0; g < PART1; g++) begin
        sum1[c][g] = (4'(term[c][GROUP*g]) + 4'(term[c][GROUP*g+1]))
                   + (4'(term[c][GROUP*g+2]) + 4'(term[c][GROUP*g+3]));
      end
      for (int g = 0; g < PART2; g++) begin
        sum2[c][g] = (6'(s1_sum_q[c][GROUP*g]) + 6'(s1_sum_q[c][GROUP*g+1]))
                   + (6'(s1_sum_q[c][GROUP*g+2]) + 6'(s1_sum_q[c][GROUP*g+3]));
      end
      sum3[c] = (8'(s2_sum_q[c][0]) + 8'(s2_sum_q[c][1]))
              + (8'(s2_sum_q[c][2]) + 8'(s2_sum_q[c][3]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q && !clear_i;
      s2_valid_q <= s1_valid_q && !clear_i;
      s3_valid_q <= s2_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_seq_q <= s0_seq_q;
      s1_sum_q <= sum1;
    end
    if (s1_valid_q) begin
      s2_seq_q <= s1_seq_q;
      s2_sum_q <= sum2;
    end
    if (s2_valid_q) begin
      s3_seq_q <= s2_seq_q;
      s3_sum_q <= sum3;
    end
  end

  // ---------------------------------------------------------------------------
  // CARTESIAN FORM
  // ---------------------------------------------------------------------------
  // |a| + |b| <= 64, so 256*a + 181*b stays within +-16384
  localparam int unsigned CART_WIDTH = 16;

  logic                         s4_valid_q;
  seq_t                         s4_seq_q;
  sum3_t                        s4_a_q;
  sum3_t                        s4_c_q;
  logic signed [CART_WIDTH-1:0] s4_b_scaled_q;  // 181*b
  logic signed [CART_WIDTH-1:0] s4_d_scaled_q;  // 181*d
  logic                         s5_valid_q;
  seq_t                         s5_seq_q;
  logic        [CART_WIDTH-1:0] s5_re_magnitude_q;
  logic        [CART_WIDTH-1:0] s5_im_magnitude_q;
  logic                         s5_re_negative_q;
  logic                         s5_im_negative_q;
  logic signed [CART_WIDTH-1:0] re;
  logic signed [CART_WIDTH-1:0] im;

  assign re = (CART_WIDTH'(s4_a_q) <<< 8) + s4_b_scaled_q;
  assign im = (CART_WIDTH'(s4_c_q) <<< 8) + s4_d_scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !clear_i;
      s5_valid_q <= s4_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_seq_q      <= s3_seq_q;
      s4_a_q        <= s3_sum_q[0];
      s4_c_q        <= s3_sum_q[2];
      s4_b_scaled_q <= CART_WIDTH'(s3_sum_q[1]) * CART_WIDTH'(INV_SQRT2);
      s4_d_scaled_q <= CART_WIDTH'(s3_sum_q[3]) * CART_WIDTH'(INV_SQRT2);
    end
    if (s4_valid_q) begin
      s5_seq_q          <= s4_seq_q;
      s5_re_magnitude_q <= re[CART_WIDTH-1] ? CART_WIDTH'(-re) : CART_WIDTH'(re);
      s5_im_magnitude_q <= im[CART_WIDTH-1] ? CART_WIDTH'(-im) : CART_WIDTH'(im);
      s5_re_negative_q  <= re[CART_WIDTH-1];
      s5_im_negative_q  <= im[CART_WIDTH-1];
    end
  end

  // ---------------------------------------------------------------------------
  // SQUARES AND SECTOR PRODUCTS
  // ---------------------------------------------------------------------------
  logic        s6_valid_q;
  seq_t        s6_seq_q;
  logic [29:0] s6_re_square_q;
  logic [29:0] s6_im_square_q;
  logic        s6_re_negative_q;
  logic        s6_im_negative_q;
  logic [23:0] s6_re_scaled_q;  // 256|re|
  logic [23:0] s6_im_scaled_q;
  logic [23:0] s6_re_tan_q;  // 106|re|, tan(pi/8) in Q8
  logic [23:0] s6_im_tan_q;
  logic [31:0] threshold_square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_seq_q         <= s5_seq_q;
      s6_re_square_q   <= 30'(32'(s5_re_magnitude_q) * 32'(s5_re_magnitude_q));
      s6_im_square_q   <= 30'(32'(s5_im_magnitude_q) * 32'(s5_im_magnitude_q));
      s6_re_negative_q <= s5_re_negative_q;
      s6_im_negative_q <= s5_im_negative_q;
      s6_re_scaled_q   <= 24'(s5_re_magnitude_q) << 8;
      s6_im_scaled_q   <= 24'(s5_im_magnitude_q) << 8;
      s6_re_tan_q      <= 24'(s5_re_magnitude_q) * 24'(TAN_PI_8);
      s6_im_tan_q      <= 24'(s5_im_magnitude_q) * 24'(TAN_PI_8);
    end
  end

  // |C| is Q8.8, so the threshold square moves up 16 bits; from 128 on no
  // correlation can reach it
  always_ff @(posedge clk_i) begin
    if (threshold_i[15:7] != '0) begin
      threshold_square_q <= '1;
    end else begin
      threshold_square_q <= {2'b00, 14'(threshold_i[6:0]) * 14'(threshold_i[6:0]), 16'h0000};
    end
  end

  // ---------------------------------------------------------------------------
  // POWER AND ROTATION
  // ---------------------------------------------------------------------------
  logic        s7_valid_q;
  seq_t        s7_seq_q;
  logic [31:0] s7_power_q;
  logic        s7_above_q;
  logic [ 2:0] s7_rotation_q;
  logic [31:0] power;
  logic [ 2:0] rotation;

  assign power = 32'(s6_re_square_q) + 32'(s6_im_square_q);

  // nearest multiple of pi/4: within pi/8 of an axis, otherwise a diagonal
  always_comb begin
    if (s6_im_scaled_q < s6_re_tan_q) begin
      rotation = s6_re_negative_q ? 3'd4 : 3'd0;
    end else if (s6_re_scaled_q < s6_im_tan_q) begin
      rotation = s6_im_negative_q ? 3'd6 : 3'd2;
    end else begin
      unique case ({
        s6_re_negative_q, s6_im_negative_q
      })
        2'b00:   rotation = 3'd1;
        2'b10:   rotation = 3'd3;
        2'b11:   rotation = 3'd5;
        default: rotation = 3'd7;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_seq_q      <= s6_seq_q;
      s7_power_q    <= power;
      s7_above_q    <= power >= threshold_square_q;
      s7_rotation_q <= rotation;
    end
  end

  // ---------------------------------------------------------------------------
  // PEAK PICK
  // ---------------------------------------------------------------------------
  // A hunting pick opens at the first crossing and keeps the largest of the
  // next HUNT_SPAN positions. A window keeps the largest crossing between its
  // first and last positions and reports at the last one. Ties keep the
  // earlier position.
  logic        best_valid_q;
  seq_t        best_seq_q;
  logic [31:0] best_power_q;
  logic [ 2:0] best_rotation_q;
  logic        hunt_open_q;
  logic [ 1:0] hunt_left_q;
  logic        in_window;
  logic        window_end;
  logic        window_done_q;  // the loaded window has reported
  seq_t        window_done_last_q;
  logic        last_reached;
  logic        window_reported;
  logic        better;
  logic        take;
  logic        report;

  assign in_window       = (s7_seq_q - window_first_i) <= (window_last_i - window_first_i);
  // A window loaded after its last position reports at the next one, once.
  assign last_reached    = seq_reached(s7_seq_q, window_last_i);
  assign window_reported = window_done_q && (window_done_last_q == window_last_i);
  assign window_end      = last_reached && !window_reported;
  assign better          = s7_above_q && (!best_valid_q || (s7_power_q > best_power_q));

  always_comb begin
    take   = 1'b0;
    report = 1'b0;
    if (s7_valid_q) begin
      if (window_valid_i) begin
        take   = in_window && better;
        report = window_end;
      end else if (hunt_i) begin
        take   = better;
        report = hunt_open_q && (hunt_left_q == 2'd1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      hunt_open_q  <= 1'b0;
      hunt_left_q  <= '0;
      peak_valid_o <= 1'b0;
      peak_found_o <= 1'b0;
    end else begin
      peak_valid_o <= report && !clear_i;
      peak_found_o <= best_valid_q || take;
      if (clear_i || (!hunt_i && !window_valid_i)) begin
        best_valid_q <= 1'b0;
        hunt_open_q  <= 1'b0;
      end else if (report) begin
        best_valid_q <= 1'b0;
        hunt_open_q  <= 1'b0;
      end else begin
        if (take) begin
          best_valid_q <= 1'b1;
        end
        if (s7_valid_q && hunt_i && !window_valid_i) begin
          if (hunt_open_q) begin
            hunt_left_q <= hunt_left_q - 2'd1;
          end else if (s7_above_q) begin
            hunt_open_q <= 1'b1;
            hunt_left_q <= 2'(HUNT_SPAN - 1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_done_q <= 1'b0;
    end else if (clear_i || !window_valid_i) begin
      window_done_q <= 1'b0;
    end else if (report) begin
      window_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report) begin
      window_done_last_q <= window_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      best_seq_q      <= s7_seq_q;
      best_power_q    <= s7_power_q;
      best_rotation_q <= s7_rotation_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report) begin
      peak_seq_o      <= take ? s7_seq_q : best_seq_q;
      peak_rotation_o <= take ? s7_rotation_q : best_rotation_q;
      peak_power_o    <= take ? s7_power_q : best_power_q;
    end
  end

endmodule
