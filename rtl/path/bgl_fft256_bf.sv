// Radix-2 single-path delay-feedback butterfly of the 256-point FFT.
module bgl_fft256_bf #(
    parameter int unsigned DELAY      = 128,
    parameter int unsigned IN_WIDTH   = 16,
    parameter bit          ROTATE     = 1'b0,          // multiply by -j in the last quarter
    parameter int unsigned OUT_WIDTH  = IN_WIDTH + 1,
    parameter int unsigned MARK_WIDTH = 2              // per-frame tags
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic signed [  IN_WIDTH-1:0] in_re_i,
    input  logic signed [  IN_WIDTH-1:0] in_im_i,
    input  logic        [           7:0] in_index_i,
    input  logic        [MARK_WIDTH-1:0] in_mark_i,
    output logic                         out_valid_o,
    output logic signed [ OUT_WIDTH-1:0] out_re_o,
    output logic signed [ OUT_WIDTH-1:0] out_im_o,
    output logic        [           7:0] out_index_o,
    output logic        [MARK_WIDTH-1:0] out_mark_o
);

  localparam int unsigned HALF_BIT = $clog2(DELAY);
  localparam int unsigned LINE_BITS = 2 * OUT_WIDTH * DELAY;
  localparam bit USE_RAM = (LINE_BITS > 4096);
  localparam int unsigned RAM_WIDTH = 64;
  localparam int unsigned RAM_DEPTH = 128;

  // ---------------------------------------------------------------------------
  // INPUT ALIGNMENT
  // ---------------------------------------------------------------------------
  // The RAM line needs two cycles (read, then the registered macro output), so
  // the input is delayed to meet it. The flop line is read in the same cycle.
  logic                         bf_valid;
  logic signed [  IN_WIDTH-1:0] bf_re;
  logic signed [  IN_WIDTH-1:0] bf_im;
  logic        [           7:0] bf_index;
  logic        [MARK_WIDTH-1:0] bf_mark;
  logic signed [ OUT_WIDTH-1:0] line_re;
  logic signed [ OUT_WIDTH-1:0] line_im;
  logic signed [ OUT_WIDTH-1:0] line_in_re;
  logic signed [ OUT_WIDTH-1:0] line_in_im;

  // ---------------------------------------------------------------------------
  // BUTTERFLY
  // ---------------------------------------------------------------------------
  logic                         second_half;
  logic                         rotate;
  logic signed [ OUT_WIDTH-1:0] x_re;
  logic signed [ OUT_WIDTH-1:0] x_im;
  logic signed [ OUT_WIDTH-1:0] sum_re;
  logic signed [ OUT_WIDTH-1:0] sum_im;
  logic signed [ OUT_WIDTH-1:0] diff_re;
  logic signed [ OUT_WIDTH-1:0] diff_im;

  assign second_half = bf_index[HALF_BIT];
  if (ROTATE) begin : g_rotate
    assign rotate = second_half && bf_index[HALF_BIT+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // -j * x is (im, -re): swap the rails and fold the negation into the adders
  assign x_re = rotate ? OUT_WIDTH'(bf_im) : OUT_WIDTH'(bf_re);
  assign x_im = rotate ? OUT_WIDTH'(bf_re) : OUT_WIDTH'(bf_im);
  assign sum_re = line_re + x_re;
  assign diff_re = line_re - x_re;
  assign sum_im = rotate ? line_im - x_im : line_im + x_im;
  assign diff_im = rotate ? line_im + x_im : line_im - x_im;

  assign line_in_re = second_half ? diff_re : x_re;
  assign line_in_im = second_half ? diff_im : x_im;

  // ---------------------------------------------------------------------------
  // DELAY LINE
  // ---------------------------------------------------------------------------
  if (USE_RAM) begin : g_ram_line
    logic                         stage_valid_q;
    logic signed [  IN_WIDTH-1:0] stage_re_q;
    logic signed [  IN_WIDTH-1:0] stage_im_q;
    logic        [           7:0] stage_index_q;
    logic        [MARK_WIDTH-1:0] stage_mark_q;
    logic                         align_valid_q;
    logic signed [  IN_WIDTH-1:0] align_re_q;
    logic signed [  IN_WIDTH-1:0] align_im_q;
    logic        [           7:0] align_index_q;
    logic        [MARK_WIDTH-1:0] align_mark_q;
    logic        [ RAM_WIDTH-1:0] ram_read_data;
    logic        [ RAM_WIDTH-1:0] ram_read_q;
    logic        [ RAM_WIDTH-1:0] ram_write_data;
    logic                         unused_ram_pad;

    assign ram_write_data = RAM_WIDTH'({line_in_im, line_in_re});

    bgl_ram_1r1w #(
        .WIDTH(RAM_WIDTH),
        .DEPTH(RAM_DEPTH)
    ) u_line (
        .clk_i       (clk_i),
        .write_i     (bf_valid),
        .write_addr_i(bf_index[$clog2(RAM_DEPTH)-1:0]),
        .write_data_i(ram_write_data),
        .read_i      (in_valid_i),
        .read_addr_i (in_index_i[$clog2(RAM_DEPTH)-1:0]),
        .read_data_o (ram_read_data)
    );

    // valid pipeline
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= 1'b0;
        align_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= in_valid_i;
        align_valid_q <= stage_valid_q;
      end
    end

    // data pipeline
    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        stage_re_q    <= in_re_i;
        stage_im_q    <= in_im_i;
        stage_index_q <= in_index_i;
        stage_mark_q  <= in_mark_i;
      end
      if (stage_valid_q) begin
        align_re_q    <= stage_re_q;
        align_im_q    <= stage_im_q;
        align_index_q <= stage_index_q;
        align_mark_q  <= stage_mark_q;
        ram_read_q    <= ram_read_data;
      end
    end

    assign bf_valid = align_valid_q;
    assign bf_re = align_re_q;
    assign bf_im = align_im_q;
    assign bf_index = align_index_q;
    assign bf_mark = align_mark_q;
    assign line_re = ram_read_q[OUT_WIDTH-1:0];
    assign line_im = ram_read_q[2*OUT_WIDTH-1:OUT_WIDTH];
    assign unused_ram_pad = ^ram_read_q[RAM_WIDTH-1:2*OUT_WIDTH];

    if (RAM_DEPTH != DELAY) begin : g_bad_depth
      $error("RAM delay line must be exactly %0d deep", RAM_DEPTH);
    end
  end else begin : g_flop_line
    logic [DELAY-1:0][OUT_WIDTH-1:0] line_re_q;
    logic [DELAY-1:0][OUT_WIDTH-1:0] line_im_q;

    assign bf_valid = in_valid_i;
    assign bf_re = in_re_i;
    assign bf_im = in_im_i;
    assign bf_index = in_index_i;
    assign bf_mark = in_mark_i;
    assign line_re = line_re_q[DELAY-1];
    assign line_im = line_im_q[DELAY-1];

    if (DELAY == 1) begin : g_single
      always_ff @(posedge clk_i) begin
        if (bf_valid) begin
          line_re_q <= line_in_re;
          line_im_q <= line_in_im;
        end
      end
    end else begin : g_shift
      always_ff @(posedge clk_i) begin
        if (bf_valid) begin
          line_re_q <= {line_re_q[DELAY-2:0], line_in_re};
          line_im_q <= {line_im_q[DELAY-2:0], line_in_im};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // An output in the first half of a period belongs to the previous frame, so
  // that frame's tags are kept from its last sample. The frame before the first
  // one after reset has all tags clear.
  logic [MARK_WIDTH-1:0] previous_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o     <= 1'b0;
      previous_mark_q <= '0;
      out_mark_o      <= '0;
    end else begin
      out_valid_o <= bf_valid;
      if (bf_valid) begin
        out_mark_o <= (bf_index < 8'(DELAY)) ? previous_mark_q : bf_mark;
        if (bf_index == 8'hFF) begin
          previous_mark_q <= bf_mark;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bf_valid) begin
      out_re_o    <= second_half ? sum_re : line_re;
      out_im_o    <= second_half ? sum_im : line_im;
      out_index_o <= bf_index - 8'(DELAY);
    end
  end

endmodule
