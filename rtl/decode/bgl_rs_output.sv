// RS output stage: reads data and error words, applies the corrections, sends the data bytes.
module bgl_rs_output
  import bgl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // codeword status from the status FIFO
    input  logic                                  status_valid_i,
    input  rs_status_t                            status_i,
    output logic                                  status_pop_o,
    // data ring reads, both banks
    output logic                                  out_buf_read_o,
    output logic        [ RS_DATA_ADDR_WIDTH-1:0] out_buf_addr_o,
    input  logic        [      RS_WORD_WIDTH-1:0] buf_out_bank0_data_i,
    input  logic        [      RS_WORD_WIDTH-1:0] buf_out_bank1_data_i,
    // error ring reads
    output logic                                  out_err_read_o,
    output logic        [RS_ERROR_ADDR_WIDTH-1:0] out_err_addr_o,
    input  logic        [      RS_WORD_WIDTH-1:0] err_out_data_i,
    // words given back
    output logic                                  out_syn_release_o,
    output logic        [  RS_CW_WORDS_WIDTH-1:0] out_syn_release_words_o,
    output logic                                  out_chien_release_o,
    output logic        [  RS_CW_WORDS_WIDTH-1:0] out_chien_release_words_o,
    // data bytes
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output logic        [                    7:0] out_data_o,
    output data_tuser_t                           out_user_o,
    output logic                                  out_last_o
);

  localparam int unsigned LANE_WIDTH = $clog2(RS_WORD_BYTES);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic                last;
    data_tuser_t         user;
    logic [GF_WIDTH-1:0] data;
  } out_beat_t;

  typedef struct packed {
    logic [LANE_WIDTH-1:0] lane;
    logic                  failed;
    logic                  last;
    data_tuser_t           user;
  } read_tag_t;

  // ---------------------------------------------------------------------------
  // READ ISSUE
  // ---------------------------------------------------------------------------
  logic                               active_q;
  rs_status_t                         current_q;
  logic        [                 7:0] index_q;
  logic        [                 7:0] last_index_q;
  logic                               issue;
  logic                               issue_last;
  logic                               credit;
  logic        [FIFO_COUNT_WIDTH-1:0] fifo_count;
  logic                               valid_s1_q;
  logic                               valid_s2_q;
  read_tag_t                          tag_issue;
  data_tuser_t                        user;

  // a read is issued only when the FIFO has room for it and all reads ahead
  assign credit = (FIFO_COUNT_WIDTH + 1)'(fifo_count) + (FIFO_COUNT_WIDTH + 1)'(valid_s1_q)
                + (FIFO_COUNT_WIDTH + 1)'(valid_s2_q) < (FIFO_COUNT_WIDTH + 1)'(FIFO_DEPTH);
  assign issue = active_q && credit;
  assign issue_last = issue && (index_q == last_index_q);
  assign status_pop_o = status_valid_i && (!active_q || issue_last);

  always_comb begin
    user             = '0;
    user.frame_first = current_q.info.frame_first;
    user.failed      = current_q.failed;
    user.erasures    = current_q.info.erasures;
    user.corrected   = current_q.corrected;
  end

  assign tag_issue.lane   = index_q[LANE_WIDTH-1:0];
  assign tag_issue.failed = current_q.failed;
  assign tag_issue.last   = (index_q == last_index_q);
  assign tag_issue.user   = user;

  assign out_buf_read_o   = issue;
  assign out_err_read_o   = issue;
  assign out_buf_addr_o   = current_q.info.data_base + RS_DATA_ADDR_WIDTH'(index_q[7:LANE_WIDTH]);
  assign out_err_addr_o   = current_q.error_base + RS_ERROR_ADDR_WIDTH'(index_q[7:LANE_WIDTH]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else begin
      if (status_pop_o) begin
        active_q <= 1'b1;
        index_q  <= '0;
      end else if (issue) begin
        active_q <= !issue_last;
        index_q  <= index_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (status_pop_o) begin
      current_q    <= status_i;
      last_index_q <= status_i.info.n - 8'(status_i.info.p) - 8'd1;
    end
  end

  // all reads of a codeword are issued, so its words can be reused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_syn_release_o   <= 1'b0;
      out_chien_release_o <= 1'b0;
    end else begin
      out_syn_release_o   <= issue_last;
      out_chien_release_o <= issue_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_last) begin
      out_syn_release_words_o   <= RS_CW_WORDS_WIDTH'((9'(current_q.info.n) + 9'd7) >> LANE_WIDTH);
      out_chien_release_words_o <= RS_CW_WORDS_WIDTH'((9'(current_q.info.n) + 9'd7) >> LANE_WIDTH);
    end
  end

  // ---------------------------------------------------------------------------
  // READ PIPELINE
  // ---------------------------------------------------------------------------
  logic                                        bank_s1_q;
  read_tag_t                                   tag_s1_q;
  read_tag_t                                   tag_s2_q;
  logic      [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] data_word_s2_q;
  logic      [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] error_word_s2_q;
  out_beat_t                                   beat_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= issue;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      bank_s1_q <= out_buf_addr_o[RS_DATA_ADDR_WIDTH-1];
      tag_s1_q  <= tag_issue;
    end
    if (valid_s1_q) begin
      tag_s2_q        <= tag_s1_q;
      data_word_s2_q  <= bank_s1_q ? buf_out_bank1_data_i : buf_out_bank0_data_i;
      error_word_s2_q <= err_out_data_i;
    end
  end

  // a failed codeword leaves as received
  assign beat_s2.last = tag_s2_q.last;
  assign beat_s2.user = tag_s2_q.user;
  assign beat_s2.data = data_word_s2_q[tag_s2_q.lane]
                      ^ (tag_s2_q.failed ? '0 : error_word_s2_q[tag_s2_q.lane]);

  // ---------------------------------------------------------------------------
  // OUTPUT FIFO AND REGISTER
  // ---------------------------------------------------------------------------
  logic      fifo_valid;
  logic      fifo_pop;
  out_beat_t fifo_beat;
  // the read credit keeps the FIFO from overflowing; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic      fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bgl_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_s2_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat_s2),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_beat),
      .count_o    (fifo_count)
  );

  assign fifo_pop = !out_valid_o || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (fifo_pop) begin
      out_valid_o <= fifo_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop && fifo_valid) begin
      out_data_o <= fifo_beat.data;
      out_user_o <= fifo_beat.user;
      out_last_o <= fifo_beat.last;
    end
  end

endmodule
