// One deinterleaver bank of four RAM macros, owned by the write or the read side.
module bgl_deinterleaver_bank
  import bgl_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                read_owner_i,
    // read side
    input  logic                                read_valid_i,
    input  logic      [DIL_WORD_ADDR_WIDTH-1:0] read_addr_i,
    output dil_word_t                           read_word_o,
    // write side
    input  logic                                write_valid_i,
    input  logic      [DIL_WORD_ADDR_WIDTH-1:0] write_addr_i,
    input  dil_word_t                           write_word_i
);

  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(DIL_MACRO_WORDS);
  localparam int unsigned SELECT_WIDTH = $clog2(DIL_MACROS);

  logic      [    SELECT_WIDTH-1:0] read_select;
  logic      [    SELECT_WIDTH-1:0] write_select;
  logic      [    SELECT_WIDTH-1:0] read_select_q;
  logic      [MACRO_ADDR_WIDTH-1:0] macro_addr;
  dil_word_t                        macro_rdata   [DIL_MACROS];

  assign read_select = read_addr_i[DIL_WORD_ADDR_WIDTH-1-:SELECT_WIDTH];
  assign write_select = write_addr_i[DIL_WORD_ADDR_WIDTH-1-:SELECT_WIDTH];
  assign macro_addr   = read_owner_i ? read_addr_i[MACRO_ADDR_WIDTH-1:0] :
                                       write_addr_i[MACRO_ADDR_WIDTH-1:0];

  // MACROS
  for (genvar k = 0; k < DIL_MACROS; k++) begin : g_macro
    logic macro_enable;
    logic macro_write;

    assign macro_enable = read_owner_i ?
        (read_valid_i && (read_select == SELECT_WIDTH'(k))) :
        (write_valid_i && (write_select == SELECT_WIDTH'(k)));
    assign macro_write = !read_owner_i;

    bgl_ram_sp #(
        .WIDTH(DIL_WORD_WIDTH),
        .DEPTH(DIL_MACRO_WORDS)
    ) u_ram (
        .clk_i   (clk_i),
        .enable_i(macro_enable),
        .write_i (macro_write),
        .addr_i  (macro_addr),
        .wdata_i (write_word_i),
        .rdata_o (macro_rdata[k])
    );
  end

  // READ SELECT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q <= '0;
    end else if (read_owner_i && read_valid_i) begin
      read_select_q <= read_select;
    end
  end

  assign read_word_o = macro_rdata[read_select_q];

endmodule
