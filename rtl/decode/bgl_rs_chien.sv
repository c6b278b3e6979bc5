// RS Chien search over the transmitted positions and Forney error values.
module bgl_rs_chien
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY,
    parameter int unsigned STATUS_DEPTH = 8,
    localparam int unsigned STATUS_COUNT_WIDTH = $clog2(STATUS_DEPTH + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // from the errata stage
    input  logic                                 err_chien_valid_i,
    input  rs_errata_t                           err_chien_result_i,
    output logic                                 chien_err_take_o,
    // error ring writes
    output logic                                 chien_buf_write_o,
    output logic       [RS_ERROR_ADDR_WIDTH-1:0] chien_buf_addr_o,
    output logic       [      RS_WORD_WIDTH-1:0] chien_buf_data_o,
    // error ring words given back by the output stage
    input  logic                                 out_chien_release_i,
    input  logic       [  RS_CW_WORDS_WIDTH-1:0] out_chien_release_words_i,
    // final codeword status, into the status FIFO
    input  logic       [ STATUS_COUNT_WIDTH-1:0] status_count_i,
    output logic                                 chien_out_status_valid_o,
    output rs_status_t                           chien_out_status_o
);

  localparam int unsigned SYNDROMES = PARITY_CAPACITY;  // terms above stay zero in the structs
  localparam int unsigned ERRATA_TERMS = PARITY_CAPACITY + 1;
  localparam int unsigned RING_WORDS = 1 << RS_ERROR_ADDR_WIDTH;
  localparam int unsigned FREE_WIDTH = RS_ERROR_ADDR_WIDTH + 1;
  localparam int unsigned LANE_WIDTH = $clog2(RS_WORD_BYTES);
  localparam int unsigned PENDING_WIDTH = 3;  // codewords in the search, at most three
  localparam int unsigned DEGREE_WIDTH = 9;
  localparam gf_t ALPHA_INVERSE = gf256_alpha_power(254);

  // inverse of every field element, 0 maps to 0
  function automatic gf_t [255:0] inverse_table();
    gf_t [255:0] entries;
    gf_t value;
    gf_t inverse;
    value   = 8'h01;
    inverse = 8'h01;
    entries = '0;
    for (int k = 0; k < 255; k++) begin
      entries[value] = inverse;
      value = gf256_mul(value, 8'h02);
      inverse = gf256_mul(inverse, ALPHA_INVERSE);
    end
    return entries;
  endfunction

  localparam gf_t [255:0] INVERSE_ROM = inverse_table();

  typedef struct packed {
    rs_cw_info_t                    info;
    logic [RS_ERROR_ADDR_WIDTH-1:0] error_base;
    logic                           over_capacity;
    logic [DEGREE_WIDTH-1:0]        degree;
  } chien_tag_t;

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  logic                                 front_active_q;
  logic       [                    7:0] front_index_q;
  chien_tag_t                           front_tag_q;
  logic                                 front_last;
  logic                                 take;
  logic       [  RS_CW_WORDS_WIDTH-1:0] words_needed;
  logic       [         FREE_WIDTH-1:0] free_words_q;
  logic       [RS_ERROR_ADDR_WIDTH-1:0] head_q;
  logic       [      PENDING_WIDTH-1:0] pending_q;
  logic                                 credit;

  assign front_last = front_active_q && (front_index_q == '0);
  assign words_needed = RS_CW_WORDS_WIDTH'((9'(err_chien_result_i.info.n) + 9'd7) >> LANE_WIDTH);

  // every admitted codeword has a status FIFO entry reserved for it
  assign credit = (STATUS_COUNT_WIDTH + 1)'(status_count_i) + (STATUS_COUNT_WIDTH + 1)'(pending_q)
                < (STATUS_COUNT_WIDTH + 1)'(STATUS_DEPTH);

  assign chien_err_take_o = err_chien_valid_i && (!front_active_q || front_last) && credit
                          && (free_words_q >= FREE_WIDTH'(words_needed));
  assign take = chien_err_take_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_words_q <= FREE_WIDTH'(RING_WORDS);
      head_q       <= '0;
      pending_q    <= '0;
    end else begin
      if (take || out_chien_release_i) begin
        free_words_q <= free_words_q
                      - (take ? FREE_WIDTH'(words_needed) : '0)
                      + (out_chien_release_i ? FREE_WIDTH'(out_chien_release_words_i) : '0);
      end
      if (take) begin
        head_q <= head_q + RS_ERROR_ADDR_WIDTH'(words_needed);
      end
      if (take != chien_out_status_valid_o) begin
        pending_q <= take ? pending_q + PENDING_WIDTH'(1) : pending_q - PENDING_WIDTH'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEARCH TERMS
  // ---------------------------------------------------------------------------
  // positions go from x^0 (last parity byte) up to x^(n-1) (byte 0), so term
  // j is multiplied by alpha^-j each cycle
  gf_t [ERRATA_TERMS-1:0] locator_terms_q;
  gf_t [ERRATA_TERMS-1:0] locator_stepped;
  gf_t [   SYNDROMES-1:0] evaluator_terms_q;
  gf_t [   SYNDROMES-1:0] evaluator_stepped;
  gf_t [   SYNDROMES-1:0] evaluator_masked;

  for (genvar j = 0; j < ERRATA_TERMS; j++) begin : g_locator
    localparam gf_t STEP = gf256_alpha_power((255 - j) % 255);

    bgl_gf256_mul u_step (
        .a_i      (locator_terms_q[j]),
        .b_i      (STEP),
        .product_o(locator_stepped[j])
    );
  end

  for (genvar j = 0; j < SYNDROMES; j++) begin : g_evaluator
    localparam gf_t STEP = gf256_alpha_power((255 - j) % 255);

    bgl_gf256_mul u_step (
        .a_i      (evaluator_terms_q[j]),
        .b_i      (STEP),
        .product_o(evaluator_stepped[j])
    );

    // only the evaluator terms below x^p are defined
    assign evaluator_masked[j] = (j < int'(err_chien_result_i.info.p))
                               ? err_chien_result_i.errata_evaluator[j] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_active_q <= 1'b0;
      front_index_q  <= '0;
    end else begin
      if (take) begin
        front_active_q <= 1'b1;
        front_index_q  <= err_chien_result_i.info.n - 8'd1;
      end else if (front_active_q) begin
        front_active_q <= !front_last;
        front_index_q  <= front_index_q - 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      locator_terms_q           <= err_chien_result_i.errata_locator[ERRATA_TERMS-1:0];
      evaluator_terms_q         <= evaluator_masked;
      front_tag_q.info          <= err_chien_result_i.info;
      front_tag_q.error_base    <= head_q;
      front_tag_q.over_capacity <= err_chien_result_i.over_capacity;
      front_tag_q.degree        <= err_chien_result_i.degree;
    end else if (front_active_q) begin
      locator_terms_q   <= locator_stepped;
      evaluator_terms_q <= evaluator_stepped;
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS
  // ---------------------------------------------------------------------------
  gf_t locator_sum;
  gf_t locator_odd_sum;
  gf_t evaluator_sum;

  always_comb begin
    locator_sum     = '0;
    locator_odd_sum = '0;
    evaluator_sum   = '0;
    for (int j = 0; j < ERRATA_TERMS; j++) begin
      locator_sum = locator_sum ^ locator_terms_q[j];
      if (j % 2 == 1) begin
        locator_odd_sum = locator_odd_sum ^ locator_terms_q[j];
      end
    end
    for (int j = 0; j < SYNDROMES; j++) begin
      evaluator_sum = evaluator_sum ^ evaluator_terms_q[j];
    end
  end

  // ---------------------------------------------------------------------------
  // TAIL PIPELINE
  // ---------------------------------------------------------------------------
  logic             valid_s1_q;
  logic             valid_s2_q;
  logic             valid_s3_q;
  logic       [7:0] index_s1_q;
  logic       [7:0] index_s2_q;
  logic       [7:0] index_s3_q;
  chien_tag_t       tag_s1_q;
  chien_tag_t       tag_s2_q;
  chien_tag_t       tag_s3_q;
  gf_t              locator_s1_q;
  gf_t              locator_odd_s1_q;
  gf_t              evaluator_s1_q;
  logic             root_s2_q;
  gf_t              inverse_s2_q;
  gf_t              evaluator_s2_q;
  gf_t              value_s2;
  gf_t              error_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= front_active_q;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  // position sums
  always_ff @(posedge clk_i) begin
    if (front_active_q) begin
      index_s1_q       <= front_index_q;
      tag_s1_q         <= front_tag_q;
      locator_s1_q     <= locator_sum;
      locator_odd_s1_q <= locator_odd_sum;
      evaluator_s1_q   <= evaluator_sum;
    end
  end

  // root test and inverse of x times the locator derivative
  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      index_s2_q     <= index_s1_q;
      tag_s2_q       <= tag_s1_q;
      root_s2_q      <= (locator_s1_q == '0);
      inverse_s2_q   <= INVERSE_ROM[locator_odd_s1_q];
      evaluator_s2_q <= evaluator_s1_q;
    end
  end

  // Forney value, first consecutive root alpha^0
  bgl_gf256_mul u_value (
      .a_i      (evaluator_s2_q),
      .b_i      (inverse_s2_q),
      .product_o(value_s2)
  );

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      index_s3_q <= index_s2_q;
      tag_s3_q   <= tag_s2_q;
      error_s3_q <= root_s2_q ? value_s2 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // COLLECTION
  // ---------------------------------------------------------------------------
  logic                                   position_first;
  logic                                   position_last;
  logic [              7:0]               roots_q;
  logic [              7:0]               roots_next;
  logic [              7:0]               corrected_q;
  logic [              7:0]               corrected_next;
  logic                                   root_s3_q;
  logic [   LANE_WIDTH-1:0]               lane;
  logic [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] word_q;
  logic [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] word_next;
  logic                                   word_write;
  logic                                   failed;

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      root_s3_q <= root_s2_q;
    end
  end

  assign position_first = (index_s3_q == tag_s3_q.info.n - 8'd1);
  assign position_last = (index_s3_q == '0);
  assign roots_next = (position_first ? '0 : roots_q) + 8'(root_s3_q);
  assign corrected_next = (position_first ? '0 : corrected_q) + 8'(error_s3_q != '0);
  assign lane = index_s3_q[LANE_WIDTH-1:0];
  assign word_write = valid_s3_q && (lane == '0);

  // the locator degree must match the roots found among the n positions
  assign failed = tag_s3_q.over_capacity || (DEGREE_WIDTH'(roots_next) != tag_s3_q.degree);

  always_comb begin
    word_next = word_q;
    word_next[lane] = error_s3_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roots_q     <= '0;
      corrected_q <= '0;
    end else if (valid_s3_q) begin
      roots_q     <= roots_next;
      corrected_q <= corrected_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      word_q <= word_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chien_buf_write_o        <= 1'b0;
      chien_out_status_valid_o <= 1'b0;
    end else begin
      chien_buf_write_o        <= word_write;
      chien_out_status_valid_o <= valid_s3_q && position_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_write) begin
      chien_buf_addr_o <= tag_s3_q.error_base + RS_ERROR_ADDR_WIDTH'(index_s3_q[7:LANE_WIDTH]);
      chien_buf_data_o <= word_next;
    end
    if (valid_s3_q && position_last) begin
      chien_out_status_o.info       <= tag_s3_q.info;
      chien_out_status_o.error_base <= tag_s3_q.error_base;
      chien_out_status_o.failed     <= failed;
      chien_out_status_o.corrected  <= failed ? '0 : corrected_next;
    end
  end

endmodule
