// State of one path's copy of the burst being selected, and the flush of dropped copies.
module bgl_div_select_reader
  import bgl_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // FIFO heads of the path
    input  logic         byte_valid_i,
    input  logic         ctrl_valid_i,
    input  token_e       ctrl_kind_i,
    input  logic   [7:0] ctrl_count_i,      // byte count of END and ABORT
    input  logic         ctrl_unchecked_i,  // SLIPPED with no UW that showed the slip
    output logic         byte_pop_o,
    output logic         ctrl_pop_o,
    // head decision
    output logic         head_valid_o,      // START or MISSING waiting for a decision
    input  logic         head_take_i,       // START becomes this path's copy of the burst
    input  logic         head_drop_i,       // head is dropped, a START with its burst
    input  logic         head_drop_late_i,  // with head_drop_i: its bytes are late
    // copy in the burst
    output logic         live_o,            // copy may still deliver bytes
    output logic         byte_ready_o,      // next byte of the copy is at the head
    input  logic         byte_take_i,
    output logic         busy_o,            // copy has not ended or its verdict is still to come
    output logic         done_o,            // copy ended and its verdict, if any, is known
    output logic         verdict_ready_o,   // the verdict is at the head, taken this cycle
    output logic         verdict_o,         // with done_o: the copy sent its verdict
    output logic         slipped_o,         // with verdict_o: the verdict was SLIPPED at a UW
    output logic         unchecked_o,       // with verdict_o: SLIPPED with no UW that showed it
    output logic         unverified_o,      // with verdict_o: the verdict was UNVERIFIED
    input  logic         cut_i,             // stop the copy, flush the rest of it
    input  logic         release_i,         // the burst has left
    // flush
    output logic         flush_request_o,
    input  logic         flush_grant_i,
    output logic         late_byte_o        // a late byte is popped this cycle
);

  typedef enum logic [2:0] {
    READ_HEAD,
    READ_LIVE,
    READ_VERDICT,
    READ_DONE,
    READ_FLUSH,
    READ_FLUSH_VERDICT
  } read_e;

  read_e       state_q;
  read_e       state;
  logic  [7:0] taken_q;  // bytes of the copy popped, modulo 256
  logic        flush_late_q;
  logic        verdict_q;
  logic        slipped_q;
  logic        unchecked_q;
  logic        unverified_q;
  logic        head_start;
  logic        head_verdict;
  logic        head_close;
  logic        copy_complete;
  logic        byte_pop;
  logic        flush_pop;

  assign head_start = ctrl_valid_i && (ctrl_kind_i inside {TOK_START, TOK_MISSING});
  assign head_verdict = ctrl_valid_i && (ctrl_kind_i inside {TOK_CLEAN, TOK_SLIPPED, TOK_UNVERIFIED});
  assign head_close = ctrl_valid_i && (ctrl_kind_i inside {TOK_END, TOK_ABORT});

  // every byte of the copy is popped once its END or ABORT is at the head
  // and the byte counts agree; the count is modulo 256, which is enough
  // because the bytes still to come all sit in the FIFO by then
  assign copy_complete = head_close && (ctrl_count_i == taken_q);

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign head_valid_o = (state_q == READ_HEAD) && head_start;
  assign live_o = (state_q == READ_LIVE) && !copy_complete;
  assign byte_ready_o = live_o && byte_valid_i;
  assign busy_o = (state_q == READ_LIVE) || (state_q == READ_VERDICT);
  assign done_o = state_q == READ_DONE;
  assign verdict_ready_o = (state_q == READ_VERDICT) && head_verdict;
  assign verdict_o = verdict_q;
  assign slipped_o = slipped_q;
  assign unchecked_o = unchecked_q;
  assign unverified_o = unverified_q;

  assign flush_request_o = (state_q == READ_FLUSH) && !copy_complete && byte_valid_i;
  assign flush_pop = flush_request_o && flush_grant_i;
  assign byte_pop = (byte_ready_o && byte_take_i) || flush_pop;
  assign byte_pop_o = byte_pop;
  assign late_byte_o = flush_pop && flush_late_q;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state      = state_q;
    ctrl_pop_o = 1'b0;

    unique case (state_q)
      READ_HEAD: begin
        if (head_start) begin
          ctrl_pop_o = head_take_i || head_drop_i;
          if (head_take_i) begin
            state = READ_LIVE;
          end else if (head_drop_i && (ctrl_kind_i == TOK_START)) begin
            state = READ_FLUSH;
          end
        end else begin
          // a stray token is never written by the input stage; drop it
          ctrl_pop_o = ctrl_valid_i;
        end
      end

      READ_LIVE: begin
        if (cut_i || release_i) begin
          state = READ_FLUSH;
        end else if (copy_complete) begin
          ctrl_pop_o = 1'b1;
          state      = (ctrl_kind_i == TOK_END) ? READ_VERDICT : READ_DONE;
        end
      end

      READ_VERDICT: begin
        if (cut_i || release_i) begin
          state = READ_FLUSH_VERDICT;
        end else if (head_verdict) begin
          ctrl_pop_o = 1'b1;
          state      = READ_DONE;
        end else if (head_start) begin
          state = READ_DONE;
        end
      end

      READ_DONE: begin
        if (release_i) begin
          state = READ_HEAD;
        end
      end

      READ_FLUSH: begin
        if (copy_complete) begin
          ctrl_pop_o = 1'b1;
          state      = (ctrl_kind_i == TOK_END) ? READ_FLUSH_VERDICT : READ_HEAD;
        end
      end

      READ_FLUSH_VERDICT: begin
        if (head_verdict) begin
          ctrl_pop_o = 1'b1;
          state      = READ_HEAD;
        end else if (head_start) begin
          state = READ_HEAD;
        end
      end

      default: state = READ_HEAD;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= READ_HEAD;
      taken_q      <= '0;
      flush_late_q <= 1'b0;
      verdict_q    <= 1'b0;
      slipped_q    <= 1'b0;
      unchecked_q  <= 1'b0;
      unverified_q <= 1'b0;
    end else begin
      state_q <= state;

      if ((state_q == READ_HEAD) && head_start && (head_take_i || head_drop_i)) begin
        taken_q <= '0;
      end else if (byte_pop) begin
        taken_q <= taken_q + 1'b1;
      end

      if ((state_q == READ_HEAD) && head_start && head_drop_i) begin
        flush_late_q <= head_drop_late_i;
      end else if ((state_q == READ_LIVE) && (cut_i || release_i)) begin
        flush_late_q <= 1'b1;
      end

      if ((state_q == READ_HEAD) && head_take_i) begin
        verdict_q    <= 1'b0;
        slipped_q    <= 1'b0;
        unchecked_q  <= 1'b0;
        unverified_q <= 1'b0;
      end else if ((state_q == READ_VERDICT) && head_verdict && !cut_i && !release_i) begin
        verdict_q    <= 1'b1;
        slipped_q    <= (ctrl_kind_i == TOK_SLIPPED) && !ctrl_unchecked_i;
        unchecked_q  <= (ctrl_kind_i == TOK_SLIPPED) && ctrl_unchecked_i;
        unverified_q <= ctrl_kind_i == TOK_UNVERIFIED;
      end
    end
  end

endmodule
