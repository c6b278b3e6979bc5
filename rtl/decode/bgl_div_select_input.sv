// Input register, burst grammar and skew FIFOs of one path of the diversity selector.
module bgl_div_select_input
  import bgl_pkg::*;
#(
    parameter int unsigned BYTE_DEPTH = 192,
    parameter int unsigned CTRL_DEPTH = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // token stream of the path
    input  logic                              tok_valid_i,
    input  token_t                            tok_i,
    // byte FIFO head, kind BYTE, no descriptor
    output logic                              byte_valid_o,
    output token_t                            byte_o,
    input  logic                              byte_pop_i,
    output logic   [$clog2(BYTE_DEPTH+1)-1:0] byte_count_o,
    // control FIFO head, the byte count of END and ABORT in data
    output logic                              ctrl_valid_o,
    output token_t                            ctrl_o,
    input  logic                              ctrl_pop_i,
    output logic   [$clog2(CTRL_DEPTH+1)-1:0] ctrl_count_o,
    output logic   [$clog2(CTRL_DEPTH+1)-1:0] ctrl_missing_o,  // MISSING entries in the FIFO
    // a burst or a token dropped for lack of room
    output logic                              overflow_o
);

  localparam int unsigned BYTE_WIDTH = 8 + 1 + REL_WIDTH;
  localparam int unsigned COUNT_WIDTH_BYTES = 8;
  localparam int unsigned CTRL_WIDTH = $bits(token_e) + $bits(burst_desc_t) + COUNT_WIDTH_BYTES + 1;
  localparam int unsigned CTRL_LEVEL_WIDTH = $clog2(CTRL_DEPTH + 1);
  localparam int unsigned START_ROOM = 3;  // START, END and verdict

  // the reader compares byte counts modulo 256, which holds only while every
  // byte still to come fits in the FIFO
  if (BYTE_DEPTH > 255) begin : g_depth_check
    $error("bgl_div_select_input: BYTE_DEPTH must stay below 256");
  end

  // one path's buffer stays within the memory limit of the layout flow
  if (BYTE_DEPTH * BYTE_WIDTH + CTRL_DEPTH * CTRL_WIDTH > SEL_FIFO_BITS) begin : g_size_check
    $error("bgl_div_select_input: skew buffer over SEL_FIFO_BITS");
  end

  typedef struct packed {
    logic [7:0]           data;
    logic                 erased;
    logic [REL_WIDTH-1:0] reliability;
  } byte_entry_t;

  typedef struct packed {
    token_e                       kind;
    burst_desc_t                  desc;
    logic [COUNT_WIDTH_BYTES-1:0] count;
    logic                         unchecked;  // SLIPPED with no UW that showed the slip
  } ctrl_entry_t;

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic   in_valid_q;
  token_t in_tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= tok_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i) begin
      in_tok_q <= tok_i;
    end
  end

  // ---------------------------------------------------------------------------
  // GRAMMAR AND PUSH
  // ---------------------------------------------------------------------------
  logic                                in_burst_q;  // between START and END or ABORT
  logic                                drop_q;  // START found no room, drop the burst
  logic                                cut_q;  // a byte found the FIFO full
  logic                                verdict_due_q;  // END pushed, verdict expected
  logic        [COUNT_WIDTH_BYTES-1:0] count_q;  // bytes pushed, modulo 256
  logic                                in_burst;
  logic                                drop;
  logic                                cut;
  logic                                verdict_due;
  logic        [COUNT_WIDTH_BYTES-1:0] count;
  logic                                byte_push;
  logic                                byte_ready;
  logic                                ctrl_push;
  logic                                ctrl_ready;
  ctrl_entry_t                         ctrl_entry;
  logic                                overflow;
  logic                                start_room;
  logic                                ctrl_room;

  assign start_room = ctrl_count_o <= CTRL_LEVEL_WIDTH'(CTRL_DEPTH - START_ROOM);
  assign ctrl_room  = ctrl_count_o != CTRL_LEVEL_WIDTH'(CTRL_DEPTH);

  always_comb begin
    in_burst             = in_burst_q;
    drop                 = drop_q;
    cut                  = cut_q;
    verdict_due          = verdict_due_q;
    count                = count_q;
    byte_push            = 1'b0;
    ctrl_push            = 1'b0;
    overflow             = 1'b0;
    ctrl_entry.kind      = in_tok_q.kind;
    ctrl_entry.desc      = in_tok_q.desc;
    ctrl_entry.count     = count_q;
    ctrl_entry.unchecked = (in_tok_q.kind == TOK_SLIPPED) && in_tok_q.erased;

    if (in_valid_q) begin
      unique case (in_tok_q.kind)
        TOK_BYTE: begin
          if (in_burst_q && !drop_q && !cut_q) begin
            if (byte_ready) begin
              byte_push = 1'b1;
              count     = count_q + 1'b1;
            end else begin
              cut      = 1'b1;
              overflow = 1'b1;
            end
          end
        end

        TOK_END, TOK_ABORT: begin
          if (in_burst_q) begin
            in_burst  = 1'b0;
            ctrl_push = !drop_q;
            if (cut_q) begin
              ctrl_entry.kind = TOK_ABORT;
            end
            verdict_due = (in_tok_q.kind == TOK_END) && !drop_q && !cut_q;
          end
        end

        TOK_CLEAN, TOK_SLIPPED, TOK_UNVERIFIED: begin
          ctrl_push   = verdict_due_q;
          verdict_due = 1'b0;
        end

        // START or MISSING inside a burst closes it with ABORT and is lost,
        // so the reader never waits for an END that cannot come
        TOK_START: begin
          verdict_due = 1'b0;
          if (in_burst_q) begin
            in_burst        = 1'b0;
            ctrl_push       = !drop_q;
            ctrl_entry.kind = TOK_ABORT;
          end else begin
            in_burst  = 1'b1;
            cut       = 1'b0;
            count     = '0;
            drop      = !start_room;
            ctrl_push = start_room;
            overflow  = !start_room;
          end
        end

        TOK_MISSING: begin
          verdict_due = 1'b0;
          if (in_burst_q) begin
            in_burst        = 1'b0;
            ctrl_push       = !drop_q;
            ctrl_entry.kind = TOK_ABORT;
          end else begin
            ctrl_push = ctrl_room;
            overflow  = !ctrl_room;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q    <= 1'b0;
      drop_q        <= 1'b0;
      cut_q         <= 1'b0;
      verdict_due_q <= 1'b0;
      count_q       <= '0;
      overflow_o    <= 1'b0;
    end else begin
      in_burst_q    <= in_burst;
      drop_q        <= drop;
      cut_q         <= cut;
      verdict_due_q <= verdict_due;
      count_q       <= count;
      overflow_o    <= overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // BYTE FIFO
  // ---------------------------------------------------------------------------
  byte_entry_t byte_in;
  byte_entry_t byte_out;

  assign byte_in.data        = in_tok_q.data;
  assign byte_in.erased      = in_tok_q.erased;
  assign byte_in.reliability = in_tok_q.reliability;

  bgl_fifo #(
      .WIDTH(BYTE_WIDTH),
      .DEPTH(BYTE_DEPTH)
  ) u_byte_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (byte_push),
      .in_ready_o (byte_ready),
      .in_data_i  (byte_in),
      .out_valid_o(byte_valid_o),
      .out_ready_i(byte_pop_i),
      .out_data_o (byte_out),
      .count_o    (byte_count_o)
  );

  always_comb begin
    byte_o             = '0;
    byte_o.kind        = TOK_BYTE;
    byte_o.data        = byte_out.data;
    byte_o.erased      = byte_out.erased;
    byte_o.reliability = byte_out.reliability;
  end

  // ---------------------------------------------------------------------------
  // CONTROL FIFO
  // ---------------------------------------------------------------------------
  ctrl_entry_t ctrl_out;

  bgl_fifo #(
      .WIDTH(CTRL_WIDTH),
      .DEPTH(CTRL_DEPTH)
  ) u_ctrl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctrl_push),
      .in_ready_o (ctrl_ready),
      .in_data_i  (ctrl_entry),
      .out_valid_o(ctrl_valid_o),
      .out_ready_i(ctrl_pop_i),
      .out_data_o (ctrl_out),
      .count_o    (ctrl_count_o)
  );

  always_comb begin
    ctrl_o        = '0;
    ctrl_o.kind   = ctrl_out.kind;
    ctrl_o.desc   = ctrl_out.desc;
    ctrl_o.data   = ctrl_out.count;
    ctrl_o.erased = ctrl_out.unchecked;
  end

  // MISSING COUNT
  logic ctrl_missing_push;
  logic ctrl_missing_pop;

  assign ctrl_missing_push = ctrl_push && (ctrl_entry.kind == TOK_MISSING);
  assign ctrl_missing_pop  = ctrl_valid_o && ctrl_pop_i && (ctrl_out.kind == TOK_MISSING);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_missing_o <= '0;
    end else if (ctrl_missing_push != ctrl_missing_pop) begin
      ctrl_missing_o <= ctrl_missing_push ? ctrl_missing_o + 1'b1 : ctrl_missing_o - 1'b1;
    end
  end

  // room for every control push is reserved at START
  logic unused_ctrl_ready;
  assign unused_ctrl_ready = ctrl_ready;

endmodule
