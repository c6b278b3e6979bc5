// Reed-Solomon errors-and-erasures decoder, one codeword byte per cycle.
module bgl_rs_decoder
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY  // largest p decoded
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // codewords from the deinterleaver
    input  logic              cw_valid_i,
    output logic              cw_ready_o,
    input  cw_beat_t          cw_i,
    // data bytes
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic        [7:0] out_data_o,
    output data_tuser_t       out_user_o,
    output logic              out_last_o,
    // codeword status, once per codeword
    output logic              cw_done_o,
    output logic              cw_failed_o,
    output logic              cw_corrected_o,
    output logic        [7:0] cw_erasures_o
);

  localparam int unsigned STATUS_DEPTH = 8;
  localparam int unsigned STATUS_COUNT_WIDTH = $clog2(STATUS_DEPTH + 1);
  localparam int unsigned BANK_WORDS = 1 << (RS_DATA_ADDR_WIDTH - 1);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                   syn_buf_write;
  logic         [ RS_DATA_ADDR_WIDTH-1:0] syn_buf_addr;
  logic         [      RS_WORD_WIDTH-1:0] syn_buf_data;
  logic                                   syn_fney_valid;
  rs_syndrome_t                           syn_fney_result;
  logic                                   fney_syn_take;

  logic                                   fney_bm_valid;
  rs_forney_t                             fney_bm_result;
  logic                                   bm_fney_take;

  logic                                   bm_err_valid;
  rs_locator_t                            bm_err_result;
  logic                                   err_bm_take;

  logic                                   err_chien_valid;
  rs_errata_t                             err_chien_result;
  logic                                   chien_err_take;

  logic                                   chien_buf_write;
  logic         [RS_ERROR_ADDR_WIDTH-1:0] chien_buf_addr;
  logic         [      RS_WORD_WIDTH-1:0] chien_buf_data;
  logic                                   chien_out_status_valid;
  rs_status_t                             chien_out_status;

  logic         [ STATUS_COUNT_WIDTH-1:0] status_count;
  logic                                   status_valid;
  rs_status_t                             status;
  logic                                   status_pop;

  logic                                   out_buf_read;
  logic         [ RS_DATA_ADDR_WIDTH-1:0] out_buf_addr;
  logic         [      RS_WORD_WIDTH-1:0] buf_out_bank0_data;
  logic         [      RS_WORD_WIDTH-1:0] buf_out_bank1_data;
  logic                                   out_err_read;
  logic         [RS_ERROR_ADDR_WIDTH-1:0] out_err_addr;
  logic         [      RS_WORD_WIDTH-1:0] err_out_data;
  logic                                   out_syn_release;
  logic         [  RS_CW_WORDS_WIDTH-1:0] out_syn_release_words;
  logic                                   out_chien_release;
  logic         [  RS_CW_WORDS_WIDTH-1:0] out_chien_release_words;

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  bgl_rs_syndrome #(
      .PARITY_CAPACITY(PARITY_CAPACITY)
  ) u_syndrome (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cw_valid_i             (cw_valid_i),
      .cw_ready_o             (cw_ready_o),
      .cw_i                   (cw_i),
      .syn_buf_write_o        (syn_buf_write),
      .syn_buf_addr_o         (syn_buf_addr),
      .syn_buf_data_o         (syn_buf_data),
      .out_syn_release_i      (out_syn_release),
      .out_syn_release_words_i(out_syn_release_words),
      .syn_fney_valid_o       (syn_fney_valid),
      .syn_fney_result_o      (syn_fney_result),
      .fney_syn_take_i        (fney_syn_take)
  );

  bgl_rs_forney_syn #(
      .PARITY_CAPACITY(PARITY_CAPACITY)
  ) u_forney_syn (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .syn_fney_valid_i (syn_fney_valid),
      .syn_fney_result_i(syn_fney_result),
      .fney_syn_take_o  (fney_syn_take),
      .fney_bm_valid_o  (fney_bm_valid),
      .fney_bm_result_o (fney_bm_result),
      .bm_fney_take_i   (bm_fney_take)
  );

  bgl_rs_bm #(
      .PARITY_CAPACITY(PARITY_CAPACITY)
  ) u_bm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fney_bm_valid_i (fney_bm_valid),
      .fney_bm_result_i(fney_bm_result),
      .bm_fney_take_o  (bm_fney_take),
      .bm_err_valid_o  (bm_err_valid),
      .bm_err_result_o (bm_err_result),
      .err_bm_take_i   (err_bm_take)
  );

  bgl_rs_errata #(
      .PARITY_CAPACITY(PARITY_CAPACITY)
  ) u_errata (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bm_err_valid_i    (bm_err_valid),
      .bm_err_result_i   (bm_err_result),
      .err_bm_take_o     (err_bm_take),
      .err_chien_valid_o (err_chien_valid),
      .err_chien_result_o(err_chien_result),
      .chien_err_take_i  (chien_err_take)
  );

  bgl_rs_chien #(
      .PARITY_CAPACITY(PARITY_CAPACITY),
      .STATUS_DEPTH   (STATUS_DEPTH)
  ) u_chien (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .err_chien_valid_i        (err_chien_valid),
      .err_chien_result_i       (err_chien_result),
      .chien_err_take_o         (chien_err_take),
      .chien_buf_write_o        (chien_buf_write),
      .chien_buf_addr_o         (chien_buf_addr),
      .chien_buf_data_o         (chien_buf_data),
      .out_chien_release_i      (out_chien_release),
      .out_chien_release_words_i(out_chien_release_words),
      .status_count_i           (status_count),
      .chien_out_status_valid_o (chien_out_status_valid),
      .chien_out_status_o       (chien_out_status)
  );

  // the Chien stage reserves an entry before it admits a codeword; the
  // checker asserts that a push always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic status_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bgl_fifo #(
      .WIDTH($bits(rs_status_t)),
      .DEPTH(STATUS_DEPTH)
  ) u_status_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chien_out_status_valid),
      .in_ready_o (status_ready),
      .in_data_i  (chien_out_status),
      .out_valid_o(status_valid),
      .out_ready_i(status_pop),
      .out_data_o (status),
      .count_o    (status_count)
  );

  bgl_rs_output u_output (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .status_valid_i           (status_valid),
      .status_i                 (status),
      .status_pop_o             (status_pop),
      .out_buf_read_o           (out_buf_read),
      .out_buf_addr_o           (out_buf_addr),
      .buf_out_bank0_data_i     (buf_out_bank0_data),
      .buf_out_bank1_data_i     (buf_out_bank1_data),
      .out_err_read_o           (out_err_read),
      .out_err_addr_o           (out_err_addr),
      .err_out_data_i           (err_out_data),
      .out_syn_release_o        (out_syn_release),
      .out_syn_release_words_o  (out_syn_release_words),
      .out_chien_release_o      (out_chien_release),
      .out_chien_release_words_o(out_chien_release_words),
      .out_valid_o              (out_valid_o),
      .out_ready_i              (out_ready_i),
      .out_data_o               (out_data_o),
      .out_user_o               (out_user_o),
      .out_last_o               (out_last_o)
  );

  // ---------------------------------------------------------------------------
  // CODEWORD AND ERROR BUFFERS
  // ---------------------------------------------------------------------------
  // data ring of 256 words in two banks, error ring of 128 words
  bgl_ram_1r1w #(
      .WIDTH(RS_WORD_WIDTH),
      .DEPTH(BANK_WORDS)
  ) u_data_bank0 (
      .clk_i       (clk_i),
      .write_i     (syn_buf_write && !syn_buf_addr[RS_DATA_ADDR_WIDTH-1]),
      .write_addr_i(syn_buf_addr[RS_DATA_ADDR_WIDTH-2:0]),
      .write_data_i(syn_buf_data),
      .read_i      (out_buf_read && !out_buf_addr[RS_DATA_ADDR_WIDTH-1]),
      .read_addr_i (out_buf_addr[RS_DATA_ADDR_WIDTH-2:0]),
      .read_data_o (buf_out_bank0_data)
  );

  bgl_ram_1r1w #(
      .WIDTH(RS_WORD_WIDTH),
      .DEPTH(BANK_WORDS)
  ) u_data_bank1 (
      .clk_i       (clk_i),
      .write_i     (syn_buf_write && syn_buf_addr[RS_DATA_ADDR_WIDTH-1]),
      .write_addr_i(syn_buf_addr[RS_DATA_ADDR_WIDTH-2:0]),
      .write_data_i(syn_buf_data),
      .read_i      (out_buf_read && out_buf_addr[RS_DATA_ADDR_WIDTH-1]),
      .read_addr_i (out_buf_addr[RS_DATA_ADDR_WIDTH-2:0]),
      .read_data_o (buf_out_bank1_data)
  );

  bgl_ram_1r1w #(
      .WIDTH(RS_WORD_WIDTH),
      .DEPTH(1 << RS_ERROR_ADDR_WIDTH)
  ) u_error_ring (
      .clk_i       (clk_i),
      .write_i     (chien_buf_write),
      .write_addr_i(chien_buf_addr),
      .write_data_i(chien_buf_data),
      .read_i      (out_err_read),
      .read_addr_i (out_err_addr),
      .read_data_o (err_out_data)
  );

  // ---------------------------------------------------------------------------
  // CODEWORD STATUS
  // ---------------------------------------------------------------------------
  assign cw_done_o      = chien_out_status_valid;
  assign cw_failed_o    = chien_out_status.failed;
  assign cw_corrected_o = chien_out_status.corrected != '0;
  assign cw_erasures_o  = chien_out_status.info.erasures;

endmodule
