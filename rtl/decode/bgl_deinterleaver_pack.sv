// Packs received bytes into RAM words of the deinterleaver write bank.
module bgl_deinterleaver_pack
  import bgl_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // bytes from the tracker
    input  logic                                write_pack_byte_valid_i,
    input  logic                                write_pack_flush_i,
    input  logic                                write_pack_clear_i,
    input  logic                                write_pack_bank_i,
    input  logic      [     DIL_ADDR_WIDTH-1:0] write_pack_addr_i,
    input  logic      [                    7:0] write_pack_data_i,
    input  logic                                write_pack_erased_i,
    // word writes
    output logic                                pack_bank_write_valid_o,
    output logic                                pack_bank_write_bank_o,
    output logic      [DIL_WORD_ADDR_WIDTH-1:0] pack_bank_write_addr_o,
    output dil_word_t                           pack_bank_write_word_o
);

  localparam logic [1:0] LAST_SLOT = 2'd3;
  localparam dil_word_t EMPTY_WORD = '{spare: '0, erased: '1, data: '0};

  // ---------------------------------------------------------------------------
  // WORD REGISTER
  // ---------------------------------------------------------------------------
  // A word shared by the tail of one burst and the head of the next stays in
  // the register between them, because the macro has no byte write mask.
  dil_word_t                           word_q;
  logic      [DIL_WORD_ADDR_WIDTH-1:0] word_addr_q;
  logic                                word_valid_q;
  logic                                word_dirty_q;
  logic                                word_bank_q;

  logic      [                    1:0] byte_slot;
  logic      [DIL_WORD_ADDR_WIDTH-1:0] byte_word_addr;
  logic                                byte_merge;
  dil_word_t                           byte_word;
  logic                                write_full;
  logic                                write_flush;

  assign byte_slot      = write_pack_addr_i[1:0];
  assign byte_word_addr = write_pack_addr_i[DIL_ADDR_WIDTH-1:2];
  assign byte_merge     = word_valid_q && (word_addr_q == byte_word_addr);

  always_comb begin
    byte_word                      = byte_merge ? word_q : EMPTY_WORD;
    byte_word.data[byte_slot*8+:8] = write_pack_data_i;
    byte_word.erased[byte_slot]    = write_pack_erased_i;
  end

  assign write_full  = write_pack_byte_valid_i && (byte_slot == LAST_SLOT);
  assign write_flush = write_pack_flush_i && word_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_dirty_q <= 1'b0;
      word_bank_q  <= 1'b0;
      word_addr_q  <= '0;
    end else if (write_pack_clear_i) begin
      word_valid_q <= 1'b0;
      word_dirty_q <= 1'b0;
      word_bank_q  <= write_pack_bank_i;
    end else if (write_pack_byte_valid_i) begin
      word_valid_q <= 1'b1;
      word_dirty_q <= !write_full;
      word_bank_q  <= write_pack_bank_i;
      word_addr_q  <= byte_word_addr;
    end else if (write_flush) begin
      word_dirty_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_pack_byte_valid_i) begin
      word_q <= byte_word;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_bank_write_valid_o <= 1'b0;
    end else begin
      pack_bank_write_valid_o <= write_full || write_flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_full) begin
      pack_bank_write_bank_o <= write_pack_bank_i;
      pack_bank_write_addr_o <= byte_word_addr;
      pack_bank_write_word_o <= byte_word;
    end else if (write_flush) begin
      pack_bank_write_bank_o <= word_bank_q;
      pack_bank_write_addr_o <= word_addr_q;
      pack_bank_write_word_o <= word_q;
    end
  end

endmodule
