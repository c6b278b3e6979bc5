// Double-buffered byte block deinterleaver from the token stream to the codeword stream.
module bgl_deinterleaver
  import bgl_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    // symbol pulses of the path feeding the token stream
    input  logic     symbol_i,
    // token stream
    input  logic     tok_valid_i,
    input  token_t   tok_i,
    // codeword stream
    output logic     cw_valid_o,
    input  logic     cw_ready_i,
    output cw_beat_t cw_o,
    // events and status
    output logic     frame_overflow_o,
    output logic     burst_dropped_o,
    output logic     busy_o
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  dil_bank_e  [          DIL_BANKS-1:0] bank_state_q;
  dil_frame_t [          DIL_BANKS-1:0] bank_frame_q;
  logic       [          DIL_BANKS-1:0] bank_write_free;
  logic       [          DIL_BANKS-1:0] bank_read_ready;
  dil_word_t  [          DIL_BANKS-1:0] bank_read_word;

  logic                                 write_bank_open_valid;
  logic                                 write_bank_open_bank;
  logic                                 write_bank_close_valid;
  logic                                 write_bank_close_bank;
  dil_frame_t                           write_bank_close_frame;

  logic                                 write_pack_byte_valid;
  logic                                 write_pack_flush;
  logic                                 write_pack_clear;
  logic                                 write_pack_bank;
  logic       [     DIL_ADDR_WIDTH-1:0] write_pack_addr;
  logic       [                    7:0] write_pack_data;
  logic                                 write_pack_erased;

  logic                                 pack_bank_write_valid;
  logic                                 pack_bank_write_bank;
  logic       [DIL_WORD_ADDR_WIDTH-1:0] pack_bank_write_addr;
  dil_word_t                            pack_bank_write_word;

  logic                                 read_bank_start_valid;
  logic                                 read_bank_start_bank;
  logic                                 read_bank_done_valid;
  logic                                 read_bank_done_bank;
  logic                                 read_bank_read_valid;
  logic                                 read_bank_read_bank;
  logic       [DIL_WORD_ADDR_WIDTH-1:0] read_bank_read_addr;
  logic                                 read_busy;
  logic                                 busy_q;

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  bgl_deinterleaver_write u_write (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .symbol_i                (symbol_i),
      .tok_valid_i             (tok_valid_i),
      .tok_i                   (tok_i),
      .bank_write_free_i       (bank_write_free),
      .write_bank_open_valid_o (write_bank_open_valid),
      .write_bank_open_bank_o  (write_bank_open_bank),
      .write_bank_close_valid_o(write_bank_close_valid),
      .write_bank_close_bank_o (write_bank_close_bank),
      .write_bank_close_frame_o(write_bank_close_frame),
      .write_pack_byte_valid_o (write_pack_byte_valid),
      .write_pack_flush_o      (write_pack_flush),
      .write_pack_clear_o      (write_pack_clear),
      .write_pack_bank_o       (write_pack_bank),
      .write_pack_addr_o       (write_pack_addr),
      .write_pack_data_o       (write_pack_data),
      .write_pack_erased_o     (write_pack_erased),
      .frame_overflow_o        (frame_overflow_o),
      .burst_dropped_o         (burst_dropped_o)
  );

  bgl_deinterleaver_pack u_pack (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .write_pack_byte_valid_i(write_pack_byte_valid),
      .write_pack_flush_i     (write_pack_flush),
      .write_pack_clear_i     (write_pack_clear),
      .write_pack_bank_i      (write_pack_bank),
      .write_pack_addr_i      (write_pack_addr),
      .write_pack_data_i      (write_pack_data),
      .write_pack_erased_i    (write_pack_erased),
      .pack_bank_write_valid_o(pack_bank_write_valid),
      .pack_bank_write_bank_o (pack_bank_write_bank),
      .pack_bank_write_addr_o (pack_bank_write_addr),
      .pack_bank_write_word_o (pack_bank_write_word)
  );

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < DIL_BANKS; k++) begin : g_bank
    assign bank_write_free[k] = (bank_state_q[k] == DIL_BANK_FREE);
    assign bank_read_ready[k] = (bank_state_q[k] == DIL_BANK_READY);

    // state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_state_q[k] <= DIL_BANK_FREE;
      end else if (write_bank_open_valid && (write_bank_open_bank == k)) begin
        bank_state_q[k] <= DIL_BANK_FILL;
      end else if (write_bank_close_valid && (write_bank_close_bank == k)) begin
        bank_state_q[k] <= DIL_BANK_READY;
      end else if (read_bank_start_valid && (read_bank_start_bank == k)) begin
        bank_state_q[k] <= DIL_BANK_READ;
      end else if (read_bank_done_valid && (read_bank_done_bank == k)) begin
        bank_state_q[k] <= DIL_BANK_FREE;
      end
    end

    // frame parameters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_frame_q[k] <= '0;
      end else if (write_bank_close_valid && (write_bank_close_bank == k)) begin
        bank_frame_q[k] <= write_bank_close_frame;
      end
    end

    bgl_deinterleaver_bank u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .read_owner_i (bank_state_q[k] == DIL_BANK_READ),
        .read_valid_i (read_bank_read_valid && (read_bank_read_bank == k)),
        .read_addr_i  (read_bank_read_addr),
        .read_word_o  (bank_read_word[k]),
        .write_valid_i(pack_bank_write_valid && (pack_bank_write_bank == k)),
        .write_addr_i (pack_bank_write_addr),
        .write_word_i (pack_bank_write_word)
    );
  end

  // ---------------------------------------------------------------------------
  // READ SIDE
  // ---------------------------------------------------------------------------
  bgl_deinterleaver_read u_read (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bank_read_ready_i      (bank_read_ready),
      .bank_read_frame_i      (bank_frame_q),
      .read_bank_start_valid_o(read_bank_start_valid),
      .read_bank_start_bank_o (read_bank_start_bank),
      .read_bank_done_valid_o (read_bank_done_valid),
      .read_bank_done_bank_o  (read_bank_done_bank),
      .read_bank_read_valid_o (read_bank_read_valid),
      .read_bank_read_bank_o  (read_bank_read_bank),
      .read_bank_read_addr_o  (read_bank_read_addr),
      .bank_read_word_i       (bank_read_word),
      .cw_valid_o             (cw_valid_o),
      .cw_ready_i             (cw_ready_i),
      .cw_o                   (cw_o),
      .read_busy_o            (read_busy)
  );

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !(&bank_write_free) || read_busy;
    end
  end

  assign busy_o = busy_q;

endmodule
