// Checker of the RS decoder handshakes, framing and buffer word ownership.
module bgl_rs_decoder_sva
  import bgl_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // ports
    input logic                                   cw_valid_i,
    input logic                                   cw_ready_o,
    input cw_beat_t                               cw_i,
    input logic                                   out_valid_o,
    input logic                                   out_ready_i,
    input logic         [                    7:0] out_data_o,
    input data_tuser_t                            out_user_o,
    input logic                                   out_last_o,
    // stage handshakes
    input logic                                   syn_fney_valid,
    input rs_syndrome_t                           syn_fney_result,
    input logic                                   fney_syn_take,
    input logic                                   fney_bm_valid,
    input rs_forney_t                             fney_bm_result,
    input logic                                   bm_fney_take,
    input logic                                   bm_err_valid,
    input rs_locator_t                            bm_err_result,
    input logic                                   err_bm_take,
    input logic                                   err_chien_valid,
    input rs_errata_t                             err_chien_result,
    input logic                                   chien_err_take,
    // FIFOs
    input logic                                   status_push,
    input logic                                   status_ready,
    input logic                                   beat_push,
    input logic                                   beat_ready,
    // data ring
    input logic                                   data_allocate,
    input logic         [ RS_DATA_ADDR_WIDTH-1:0] data_allocate_base,
    input logic         [  RS_CW_WORDS_WIDTH-1:0] data_allocate_words,
    input logic                                   data_write,
    input logic         [ RS_DATA_ADDR_WIDTH-1:0] data_write_addr,
    input logic                                   data_read,
    input logic         [ RS_DATA_ADDR_WIDTH-1:0] data_read_addr,
    input logic                                   data_release,
    input logic         [  RS_CW_WORDS_WIDTH-1:0] data_release_words,
    // error ring
    input logic                                   error_allocate,
    input logic         [RS_ERROR_ADDR_WIDTH-1:0] error_allocate_base,
    input logic         [  RS_CW_WORDS_WIDTH-1:0] error_allocate_words,
    input logic                                   error_write,
    input logic         [RS_ERROR_ADDR_WIDTH-1:0] error_write_addr,
    input logic                                   error_read,
    input logic         [RS_ERROR_ADDR_WIDTH-1:0] error_read_addr,
    input logic                                   error_release,
    input logic         [  RS_CW_WORDS_WIDTH-1:0] error_release_words
);

  localparam int unsigned DATA_WORDS = 1 << RS_DATA_ADDR_WIDTH;
  localparam int unsigned ERROR_WORDS = 1 << RS_ERROR_ADDR_WIDTH;

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // ---------------------------------------------------------------------------
  // RESET AND HANDSHAKES
  // ---------------------------------------------------------------------------
  // samples the reset as data on purpose, to see the port closed during reset
  /* verilator lint_off SYNCASYNCNET */
  a_no_ready_in_reset :
  assert property (armed && !rst_ni |-> !cw_ready_o);
  /* verilator lint_on SYNCASYNCNET */

  a_input_held :
  assert property (disable iff (!rst_ni || !armed) cw_valid_i && !cw_ready_o |=> cw_valid_i && $stable(
      cw_i
  ));

  a_output_held :
  assert property (disable iff (!rst_ni || !armed) out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_data_o, out_user_o, out_last_o}
  ));

  a_output_reserved_zero :
  assert property (disable iff (!rst_ni || !armed) out_valid_o |-> out_user_o.reserved == '0);

  a_syn_take_valid :
  assert property (disable iff (!rst_ni || !armed) fney_syn_take |-> syn_fney_valid);
  a_syn_result_held :
  assert property (disable iff (!rst_ni || !armed)
    syn_fney_valid && !fney_syn_take |=> syn_fney_valid && $stable(
      syn_fney_result
  ));

  a_fney_take_valid :
  assert property (disable iff (!rst_ni || !armed) bm_fney_take |-> fney_bm_valid);
  a_fney_result_held :
  assert property (disable iff (!rst_ni || !armed)
    fney_bm_valid && !bm_fney_take |=> fney_bm_valid && $stable(
      fney_bm_result
  ));

  a_bm_take_valid :
  assert property (disable iff (!rst_ni || !armed) err_bm_take |-> bm_err_valid);
  a_bm_result_held :
  assert property (disable iff (!rst_ni || !armed) bm_err_valid && !err_bm_take |=> bm_err_valid && $stable(
      bm_err_result
  ));

  a_errata_take_valid :
  assert property (disable iff (!rst_ni || !armed) chien_err_take |-> err_chien_valid);
  a_errata_result_held :
  assert property (disable iff (!rst_ni || !armed)
    err_chien_valid && !chien_err_take |=> err_chien_valid && $stable(
      err_chien_result
  ));

  a_status_fifo_room :
  assert property (disable iff (!rst_ni || !armed) status_push |-> status_ready);

  a_output_fifo_room :
  assert property (disable iff (!rst_ni || !armed) beat_push |-> beat_ready);

  // ---------------------------------------------------------------------------
  // INPUT FRAMING
  // ---------------------------------------------------------------------------
  logic       accept;
  logic [7:0] in_count_q;
  logic [7:0] in_first_n_q;
  logic [5:0] in_first_p_q;
  logic       in_first_frame_q;

  assign accept = cw_valid_i && cw_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
    end else if (accept) begin
      in_count_q <= cw_i.cw_last ? '0 : in_count_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && cw_i.cw_first) begin
      in_first_n_q     <= cw_i.n;
      in_first_p_q     <= cw_i.p;
      in_first_frame_q <= cw_i.frame_first;
    end
  end

  a_input_code :
  assert property (disable iff (!rst_ni || !armed)
    accept |-> cw_i.p >= 6'(MIN_PARITY) && cw_i.p <= 6'(MAX_PARITY) && 8'(cw_i.p) < cw_i.n);

  a_input_first :
  assert property (disable iff (!rst_ni || !armed) accept |-> cw_i.cw_first == (in_count_q == '0));

  a_input_last :
  assert property (disable iff (!rst_ni || !armed)
    accept && !cw_i.cw_first |-> cw_i.cw_last == (in_count_q == cw_i.n - 8'd1));

  a_input_code_steady :
  assert property (disable iff (!rst_ni || !armed)
    accept && !cw_i.cw_first |->
      cw_i.n == in_first_n_q && cw_i.p == in_first_p_q && cw_i.frame_first == in_first_frame_q);

  // ---------------------------------------------------------------------------
  // OUTPUT FRAMING
  // ---------------------------------------------------------------------------
  logic        out_inside_q;
  data_tuser_t out_user_q;
  logic        out_fire;

  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_inside_q <= 1'b0;
    end else if (out_fire) begin
      out_inside_q <= !out_last_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) begin
      out_user_q <= out_user_o;
    end
  end

  a_output_user_steady :
  assert property (disable iff (!rst_ni || !armed) out_fire && out_inside_q |-> out_user_o == out_user_q);

  a_output_corrected_not_failed :
  assert property (disable iff (!rst_ni || !armed) out_valid_o && out_user_o.failed |-> out_user_o.corrected == '0);

  // ---------------------------------------------------------------------------
  // CODEWORD ORDER AND LATENCY
  // ---------------------------------------------------------------------------
  // Every codeword taken whole is queued with its k, erasure count and frame
  // flag. The codewords must leave in that order, each with exactly k bytes and
  // its own status. A codeword that found the decoder empty at its first byte,
  // and whose output was never stalled, must send its first byte within
  // 16 + n + p + min(f, p) + p / 2 cycles of the edge that took its last byte.
  localparam int unsigned EXPECT_DEPTH = 32;

  typedef struct packed {
    logic [7:0]  k;
    logic [7:0]  erasures;
    logic        frame_first;
    logic        idle;
    logic [31:0] deadline;
  } expect_t;

  expect_t            expect_q          [EXPECT_DEPTH];
  int unsigned        expect_head_q;
  int unsigned        expect_tail_q;
  int unsigned        expect_count_q;
  logic        [ 7:0] expect_erasures_q;
  logic               expect_idle_q;
  logic        [ 7:0] expect_sent_q;
  logic               expect_stalled_q;
  logic        [31:0] cycle_q;
  logic        [ 7:0] expect_erasures;
  logic        [ 7:0] expect_minimum;
  logic               expect_push;
  logic               expect_pop;
  expect_t            expect_head;

  assign expect_erasures = (cw_i.cw_first ? 8'd0 : expect_erasures_q) + 8'(cw_i.erased);
  assign expect_minimum  = (expect_erasures < 8'(cw_i.p)) ? expect_erasures : 8'(cw_i.p);
  assign expect_push     = accept && cw_i.cw_last;
  assign expect_pop      = out_fire && out_last_o;
  assign expect_head     = expect_q[expect_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_head_q     <= 0;
      expect_tail_q     <= 0;
      expect_count_q    <= 0;
      expect_erasures_q <= '0;
      expect_idle_q     <= 1'b0;
      expect_sent_q     <= '0;
      expect_stalled_q  <= 1'b0;
      cycle_q           <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (accept) begin
        expect_erasures_q <= expect_erasures;
      end
      if (accept && cw_i.cw_first) begin
        expect_idle_q <= (expect_count_q == 0) && !out_valid_o;
      end
      if (expect_push) begin
        expect_q[expect_tail_q] <= '{
            k: cw_i.n - 8'(cw_i.p),
            erasures: expect_erasures,
            frame_first: cw_i.frame_first,
            idle: cw_i.cw_first ? (expect_count_q == 0) && !out_valid_o : expect_idle_q,
            deadline:
            cycle_q
            + 32'd16 + 32'(
            cw_i.n
            ) + 32'(
            cw_i.p
            ) + 32'(
            expect_minimum
            ) + 32'(
            cw_i.p >> 1
            )
        };
        expect_tail_q <= (expect_tail_q == EXPECT_DEPTH - 1) ? 0 : expect_tail_q + 1;
      end
      if (expect_pop) begin
        expect_head_q <= (expect_head_q == EXPECT_DEPTH - 1) ? 0 : expect_head_q + 1;
      end
      expect_count_q <= expect_count_q + (expect_push ? 1 : 0) - (expect_pop ? 1 : 0);
      if (out_fire) begin
        expect_sent_q <= out_last_o ? '0 : expect_sent_q + 8'd1;
      end
      if (expect_pop || (expect_count_q == 0)) begin
        expect_stalled_q <= 1'b0;
      end else if (!out_ready_i) begin
        expect_stalled_q <= 1'b1;
      end
    end
  end

  a_order_room :
  assert property (disable iff (!rst_ni || !armed) expect_count_q < EXPECT_DEPTH);

  a_order_no_early_byte :
  assert property (disable iff (!rst_ni || !armed) out_valid_o |-> expect_count_q != 0);

  a_order_k_bytes :
  assert property (disable iff (!rst_ni || !armed)
    out_valid_o |-> expect_sent_q < expect_head.k &&
      out_last_o == (expect_sent_q == expect_head.k - 8'd1));

  a_order_status :
  assert property (disable iff (!rst_ni || !armed)
    out_valid_o |-> out_user_o.erasures == expect_head.erasures &&
      out_user_o.frame_first == expect_head.frame_first);

  a_latency_idle :
  assert property (disable iff (!rst_ni || !armed)
    expect_count_q != 0 && expect_head.idle && expect_sent_q == '0 && !expect_stalled_q &&
      out_ready_i |-> out_valid_o || cycle_q < expect_head.deadline);

  // ---------------------------------------------------------------------------
  // DATA RING OWNERSHIP
  // ---------------------------------------------------------------------------
  logic [        DATA_WORDS-1:0] data_owned_q;
  logic [RS_DATA_ADDR_WIDTH-1:0] data_tail_q;
  logic                          data_allocate_clash;
  logic                          data_release_clash;
  logic [        DATA_WORDS-1:0] data_allocate_mask;
  logic [        DATA_WORDS-1:0] data_release_mask;

  always_comb begin
    data_allocate_mask = '0;
    data_release_mask  = '0;
    for (int w = 0; w < 32; w++) begin
      if (w < int'(data_allocate_words)) begin
        data_allocate_mask[RS_DATA_ADDR_WIDTH'(data_allocate_base+RS_DATA_ADDR_WIDTH'(w))] = 1'b1;
      end
      if (w < int'(data_release_words)) begin
        data_release_mask[RS_DATA_ADDR_WIDTH'(data_tail_q+RS_DATA_ADDR_WIDTH'(w))] = 1'b1;
      end
    end
    data_allocate_clash = |(data_allocate_mask & data_owned_q);
    data_release_clash  = (data_release_mask & data_owned_q) != data_release_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_owned_q <= '0;
      data_tail_q  <= '0;
    end else begin
      data_owned_q <= (data_owned_q & ~(data_release ? data_release_mask : '0))
                    | (data_allocate ? data_allocate_mask : '0);
      if (data_release) begin
        data_tail_q <= data_tail_q + RS_DATA_ADDR_WIDTH'(data_release_words);
      end
    end
  end

  a_data_allocate_free :
  assert property (disable iff (!rst_ni || !armed) data_allocate |-> !data_allocate_clash && data_allocate_words != '0);
  a_data_write_owned :
  assert property (disable iff (!rst_ni || !armed) data_write |-> data_owned_q[data_write_addr]);
  a_data_read_owned :
  assert property (disable iff (!rst_ni || !armed) data_read |-> data_owned_q[data_read_addr]);
  a_data_release_owned :
  assert property (disable iff (!rst_ni || !armed) data_release |-> !data_release_clash);

  // ---------------------------------------------------------------------------
  // ERROR RING OWNERSHIP
  // ---------------------------------------------------------------------------
  logic [        ERROR_WORDS-1:0] error_owned_q;
  logic [RS_ERROR_ADDR_WIDTH-1:0] error_tail_q;
  logic                           error_allocate_clash;
  logic                           error_release_clash;
  logic [        ERROR_WORDS-1:0] error_allocate_mask;
  logic [        ERROR_WORDS-1:0] error_release_mask;

  always_comb begin
    error_allocate_mask = '0;
    error_release_mask  = '0;
    for (int w = 0; w < 32; w++) begin
      if (w < int'(error_allocate_words)) begin
        error_allocate_mask[RS_ERROR_ADDR_WIDTH'(error_allocate_base + RS_ERROR_ADDR_WIDTH'(w))] = 1'b1;
      end
      if (w < int'(error_release_words)) begin
        error_release_mask[RS_ERROR_ADDR_WIDTH'(error_tail_q+RS_ERROR_ADDR_WIDTH'(w))] = 1'b1;
      end
    end
    error_allocate_clash = |(error_allocate_mask & error_owned_q);
    error_release_clash  = (error_release_mask & error_owned_q) != error_release_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_owned_q <= '0;
      error_tail_q  <= '0;
    end else begin
      error_owned_q <= (error_owned_q & ~(error_release ? error_release_mask : '0))
                     | (error_allocate ? error_allocate_mask : '0);
      if (error_release) begin
        error_tail_q <= error_tail_q + RS_ERROR_ADDR_WIDTH'(error_release_words);
      end
    end
  end

  a_error_allocate_free :
  assert property (disable iff (!rst_ni || !armed) error_allocate |-> !error_allocate_clash && error_allocate_words != '0);
  a_error_write_owned :
  assert property (disable iff (!rst_ni || !armed) error_write |-> error_owned_q[error_write_addr]);
  a_error_read_owned :
  assert property (disable iff (!rst_ni || !armed) error_read |-> error_owned_q[error_read_addr]);
  a_error_release_owned :
  assert property (disable iff (!rst_ni || !armed) error_release |-> !error_release_clash);

endmodule
