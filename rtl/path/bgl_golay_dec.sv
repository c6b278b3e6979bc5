// Pipelined extended Golay(24,12) decoder, three errors corrected and four detected.
module bgl_golay_dec
  import bgl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        word_valid_i,
    input  logic [23:0] word_i,           // cw[23] received first
    output logic        decoded_valid_o,
    output logic [11:0] decoded_info_o,
    output logic        decoded_ok_o,     // at most three errors found
    output logic [ 1:0] decoded_errors_o  // bits corrected, 0 when not ok
);

  localparam int unsigned INFO_BITS = 12;
  localparam int unsigned WEIGHT_WIDTH = 4;

  // ---------------------------------------------------------------------------
  // CODE TABLES
  // ---------------------------------------------------------------------------
  // check bits {remainder, parity} of one info word
  function automatic logic [INFO_BITS-1:0] check_bits(logic [INFO_BITS-1:0] info);
    logic [22:0] remainder;
    remainder = {info, 11'b0};
    for (int i = 22; i >= 11; i--) begin
      if (remainder[i]) begin
        remainder[i-:12] = remainder[i-:12] ^ GOLAY_POLY;
      end
    end
    return {remainder[10:0], ^{info, remainder[10:0]}};
  endfunction

  function automatic logic [INFO_BITS-1:0][INFO_BITS-1:0] check_rows();
    logic [INFO_BITS-1:0][INFO_BITS-1:0] rows;
    for (int j = 0; j < INFO_BITS; j++) begin
      rows[j] = check_bits(INFO_BITS'(1) << j);
    end
    return rows;
  endfunction

  function automatic logic [INFO_BITS-1:0][INFO_BITS-1:0] transpose(
      logic [INFO_BITS-1:0][INFO_BITS-1:0] rows);
    logic [INFO_BITS-1:0][INFO_BITS-1:0] columns;
    for (int j = 0; j < INFO_BITS; j++) begin
      for (int k = 0; k < INFO_BITS; k++) begin
        columns[k][j] = rows[j][k];
      end
    end
    return columns;
  endfunction

  // The code is self-dual, so the check matrix A is orthogonal and the
  // syndrome s*A^T of the second decoding step needs no inverse.
  localparam logic [INFO_BITS-1:0][INFO_BITS-1:0] CHECK_ROW = check_rows();
  localparam logic [INFO_BITS-1:0][INFO_BITS-1:0] CHECK_COLUMN = transpose(CHECK_ROW);

  function automatic logic [WEIGHT_WIDTH-1:0] weight(logic [INFO_BITS-1:0] value);
    logic [WEIGHT_WIDTH-1:0] count;
    count = '0;
    for (int i = 0; i < INFO_BITS; i++) begin
      count = count + WEIGHT_WIDTH'(value[i]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE 1: SYNDROME s = info*A + check
  // ---------------------------------------------------------------------------
  logic                 s1_valid_q;
  logic [INFO_BITS-1:0] s1_info_q;
  logic [INFO_BITS-1:0] s1_syndrome_q;
  logic [INFO_BITS-1:0] syndrome;

  always_comb begin
    syndrome = word_i[INFO_BITS-1:0];
    for (int j = 0; j < INFO_BITS; j++) begin
      if (word_i[INFO_BITS+j]) begin
        syndrome = syndrome ^ CHECK_ROW[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= word_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      s1_info_q     <= word_i[23:INFO_BITS];
      s1_syndrome_q <= syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: PATTERNS FROM s, SECOND SYNDROME s*A^T
  // ---------------------------------------------------------------------------
  logic                 s2_valid_q;
  logic [INFO_BITS-1:0] s2_info_q;
  logic [INFO_BITS-1:0] s2_syndrome_q;
  logic                 s2_light_q;  // weight(s) <= 3
  logic [INFO_BITS-1:0] s2_near_q;  // weight(s ^ row j) <= 2
  logic [INFO_BITS-1:0] s2_dual_q;  // s * A^T
  logic [INFO_BITS-1:0] near_row;
  logic [INFO_BITS-1:0] dual_syndrome;

  always_comb begin
    for (int j = 0; j < INFO_BITS; j++) begin
      near_row[j]      = weight(s1_syndrome_q ^ CHECK_ROW[j]) <= WEIGHT_WIDTH'(2);
      dual_syndrome[j] = ^(s1_syndrome_q & CHECK_ROW[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_info_q     <= s1_info_q;
      s2_syndrome_q <= s1_syndrome_q;
      s2_light_q    <= weight(s1_syndrome_q) <= WEIGHT_WIDTH'(3);
      s2_near_q     <= near_row;
      s2_dual_q     <= dual_syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: PATTERNS FROM s*A^T
  // ---------------------------------------------------------------------------
  logic                 s3_valid_q;
  logic [INFO_BITS-1:0] s3_info_q;
  logic [INFO_BITS-1:0] s3_syndrome_q;
  logic                 s3_light_q;
  logic [INFO_BITS-1:0] s3_near_q;
  logic [INFO_BITS-1:0] s3_dual_q;
  logic                 s3_dual_light_q;
  logic [INFO_BITS-1:0] s3_dual_near_q;
  logic [INFO_BITS-1:0] near_column;

  always_comb begin
    for (int k = 0; k < INFO_BITS; k++) begin
      near_column[k] = weight(s2_dual_q ^ CHECK_COLUMN[k]) <= WEIGHT_WIDTH'(2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_info_q       <= s2_info_q;
      s3_syndrome_q   <= s2_syndrome_q;
      s3_light_q      <= s2_light_q;
      s3_near_q       <= s2_near_q;
      s3_dual_q       <= s2_dual_q;
      s3_dual_light_q <= weight(s2_dual_q) <= WEIGHT_WIDTH'(3);
      s3_dual_near_q  <= near_column;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: ERROR PATTERN SELECT
  // ---------------------------------------------------------------------------
  logic                 s4_valid_q;
  logic [INFO_BITS-1:0] s4_info_q;
  logic [INFO_BITS-1:0] s4_info_error_q;
  logic [INFO_BITS-1:0] s4_check_error_q;
  logic                 s4_ok_q;
  logic [INFO_BITS-1:0] info_error;
  logic [INFO_BITS-1:0] check_error;
  logic                 pattern_found;

  // lowest index wins when two single-bit candidates match
  always_comb begin
    info_error    = '0;
    check_error   = '0;
    pattern_found = 1'b1;
    if (s3_light_q) begin
      check_error = s3_syndrome_q;
    end else if (|s3_near_q) begin
      for (int j = INFO_BITS - 1; j >= 0; j--) begin
        if (s3_near_q[j]) begin
          info_error  = INFO_BITS'(1) << j;
          check_error = s3_syndrome_q ^ CHECK_ROW[j];
        end
      end
    end else if (s3_dual_light_q) begin
      info_error = s3_dual_q;
    end else if (|s3_dual_near_q) begin
      for (int k = INFO_BITS - 1; k >= 0; k--) begin
        if (s3_dual_near_q[k]) begin
          info_error  = s3_dual_q ^ CHECK_COLUMN[k];
          check_error = INFO_BITS'(1) << k;
        end
      end
    end else begin
      pattern_found = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_info_q        <= s3_info_q;
      s4_info_error_q  <= info_error;
      s4_check_error_q <= check_error;
      s4_ok_q          <= pattern_found;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: CORRECTION AND OUTPUT
  // ---------------------------------------------------------------------------
  logic [1:0] error_count;

  // both weights are at most three whenever the pattern was found
  assign error_count = 2'(weight(s4_info_error_q)) + 2'(weight(s4_check_error_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_valid_o <= 1'b0;
    end else begin
      decoded_valid_o <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      decoded_info_o   <= s4_info_q ^ s4_info_error_q;
      decoded_ok_o     <= s4_ok_q;
      decoded_errors_o <= s4_ok_q ? error_count : 2'd0;
    end
  end

endmodule
