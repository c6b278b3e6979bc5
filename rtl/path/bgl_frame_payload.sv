// Payload descrambling, byte packing and the start, byte, end and abort tokens of a burst.
module bgl_frame_payload
  import bgl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        abort_i,
    // burst whose payload starts at start_seq_i
    input  logic                        start_valid_i,
    input  seq_t                        start_seq_i,
    input  burst_desc_t                 start_desc_i,
    input  logic        [         10:0] start_bytes_i,
    // delayed symbols
    input  logic                        symbol_valid_i,
    input  seq_t                        symbol_seq_i,
    input  logic        [          2:0] symbol_bits_i,
    input  logic                        symbol_erased_i,
    input  logic        [REL_WIDTH-1:0] symbol_reliability_i,
    input  logic                        symbol_blocked_i,
    input  logic                        symbol_quality_i,      // quality at the verdict threshold
    // carrier loop for the walk rule
    input  logic                        crec_valid_i,
    input  phase_t                      crec_phase_i,
    // whole cycles per symbol drop out of the modular walk
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [FCW_WIDTH-1:0] crec_integrator_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [          7:0] walk_threshold_i,      // 256ths of 2*pi/M, 0 for no check
    // tokens
    output logic                        token_valid_o,
    output token_t                      token_o,
    output logic                        done_o,                // end token sent
    output logic                        quality_ok_o,          // with done_o
    output logic                        walk_ok_o,             // with done_o
    output logic                        busy_o
);

  typedef enum logic [1:0] {
    PAY_IDLE,
    PAY_WAIT,
    PAY_RUN,
    PAY_END
  } payload_state_e;

  payload_state_e                 state_q;
  seq_t                           first_q;
  mod_e                           modulation_q;
  logic           [         10:0] bytes_left_q;
  logic           [         14:0] scrambler_q;
  logic           [          7:0] byte_q;
  logic           [          2:0] byte_bits_q;
  logic                           byte_erased_q;
  logic           [REL_WIDTH-1:0] byte_reliability_q;
  logic                           first_reached;
  logic                           symbol_take;

  // a start already passed takes the next symbol, so it is never missed
  assign first_reached = seq_reached(symbol_seq_i, first_q);
  assign symbol_take = symbol_valid_i && ((state_q == PAY_RUN) ||
                       ((state_q == PAY_WAIT) && first_reached));

  // ---------------------------------------------------------------------------
  // DESCRAMBLE AND PACK
  // ---------------------------------------------------------------------------
  logic [          1:0] symbol_bits;  // bits per symbol - 1
  logic [         14:0] scrambler;
  logic [          7:0] packed_byte;
  logic [          2:0] packed_bits;
  logic                 byte_done;
  logic [          7:0] done_byte;
  logic                 bits_after;  // symbol bits left over for the next byte
  logic [REL_WIDTH-1:0] lowest_reliability;

  assign symbol_bits = modulation_q == MOD_8PSK ? 2'd2 : modulation_q == MOD_QPSK ? 2'd1 : 2'd0;

  always_comb begin
    logic data_bit;
    data_bit    = 1'b0;
    scrambler   = scrambler_q;
    packed_byte = byte_q;
    packed_bits = byte_bits_q;
    byte_done   = 1'b0;
    done_byte   = '0;
    bits_after  = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (i <= int'(symbol_bits)) begin
        data_bit    = symbol_bits_i[2-i] ^ scrambler[14] ^ scrambler[13];
        scrambler   = {scrambler[13:0], scrambler[14] ^ scrambler[13]};
        packed_byte = {packed_byte[6:0], data_bit};
        if (byte_done) begin
          bits_after = 1'b1;
        end
        if (packed_bits == 3'd7) begin
          byte_done = 1'b1;
          done_byte = packed_byte;
        end
        packed_bits = packed_bits + 3'd1;
      end
    end
  end

  assign lowest_reliability = (symbol_reliability_i < byte_reliability_q) ? symbol_reliability_i
                                                                          : byte_reliability_q;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PAY_IDLE;
      token_valid_o <= 1'b0;
      done_o        <= 1'b0;
      bytes_left_q  <= '0;
      byte_bits_q   <= '0;
    end else begin
      token_valid_o <= 1'b0;
      done_o        <= 1'b0;
      if (abort_i) begin
        if (state_q != PAY_IDLE) begin
          token_valid_o <= 1'b1;
        end
        state_q <= PAY_IDLE;
      end else if (start_valid_i) begin
        token_valid_o <= 1'b1;
        state_q       <= PAY_WAIT;
        bytes_left_q  <= start_bytes_i;
        byte_bits_q   <= '0;
      end else if (state_q == PAY_END) begin
        token_valid_o <= 1'b1;
        done_o        <= 1'b1;
        state_q       <= PAY_IDLE;
      end else if (symbol_take) begin
        state_q     <= PAY_RUN;
        byte_bits_q <= packed_bits;
        if (byte_done) begin
          token_valid_o <= 1'b1;
          bytes_left_q  <= bytes_left_q - 11'd1;
          if (bytes_left_q == 11'd1) begin
            state_q <= PAY_END;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      first_q            <= start_seq_i;
      modulation_q       <= start_desc_i.modulation;
      scrambler_q        <= SCRAMBLER_SEED;
      byte_erased_q      <= 1'b0;
      byte_reliability_q <= '1;
    end else if (symbol_take) begin
      scrambler_q <= scrambler;
      byte_q      <= packed_byte;
      if (byte_done) begin
        byte_erased_q      <= bits_after && symbol_erased_i;
        byte_reliability_q <= bits_after ? symbol_reliability_i : '1;
      end else begin
        byte_erased_q      <= byte_erased_q || symbol_erased_i;
        byte_reliability_q <= lowest_reliability;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TOKEN
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (abort_i) begin
      token_o.kind <= TOK_ABORT;
    end else if (start_valid_i) begin
      token_o.kind <= TOK_START;
      token_o.desc <= start_desc_i;
    end else if (state_q == PAY_END) begin
      token_o.kind <= TOK_END;
    end else if (symbol_take && byte_done) begin
      token_o.kind        <= TOK_BYTE;
      token_o.data        <= done_byte;
      token_o.erased      <= byte_erased_q || symbol_erased_i;
      token_o.reliability <= lowest_reliability;
    end
  end

  assign busy_o = state_q != PAY_IDLE;

  // ---------------------------------------------------------------------------
  // QUALITY OVER THE LAST SYMBOLS
  // ---------------------------------------------------------------------------
  // The quality holds when the last QUALITY_SYMBOLS unblocked symbols of the
  // payload, or all of them in a shorter payload, had it. Blocked symbols are
  // skipped. A run count does this without a window of past values.
  localparam int unsigned QUALITY_SYMBOLS = 64;
  localparam int unsigned RUN_WIDTH = $clog2(QUALITY_SYMBOLS + 1);

  logic [RUN_WIDTH-1:0] quality_run_q;
  logic                 quality_broken_q;  // an unblocked symbol of this payload lacked it

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_run_q    <= '0;
      quality_broken_q <= 1'b0;
    end else if (start_valid_i) begin
      quality_run_q    <= '0;
      quality_broken_q <= 1'b0;
    end else if (symbol_take && !symbol_blocked_i) begin
      if (!symbol_quality_i) begin
        quality_run_q    <= '0;
        quality_broken_q <= 1'b1;
      end else if (quality_run_q != RUN_WIDTH'(QUALITY_SYMBOLS)) begin
        quality_run_q <= quality_run_q + RUN_WIDTH'(1);
      end
    end
  end

  assign quality_ok_o = (quality_run_q == RUN_WIDTH'(QUALITY_SYMBOLS)) ||
                        (!quality_broken_q && (quality_run_q != '0));

  // ---------------------------------------------------------------------------
  // LOOP WALK OVER THE PAYLOAD
  // ---------------------------------------------------------------------------
  // Carrier recovery runs ahead of the payload tap, so the walk spans the loop updates from the
  // first symbol's take to the cycle before done_o, as many as the payload's symbols but later
  // ones. An update is counted in the cycle carrier recovery presents its symbol, which is the
  // cycle in which its NCO and integrator registers are written.
  localparam int unsigned WALK_WIDTH = 30;  // 2*pi = 2**30, the integrator's unit per symbol
  localparam int unsigned WALK_SHIFT = WALK_WIDTH - PHASE_WIDTH;

  logic                         walk_first;
  phase_t                       walk_phase_q;
  logic        [WALK_WIDTH-1:0] walk_rate_q;
  logic        [WALK_WIDTH-1:0] walk_line_q;
  logic signed [WALK_WIDTH-1:0] walk_q;
  logic        [WALK_WIDTH-1:0] walk_limit;

  assign walk_first = symbol_take && (state_q == PAY_WAIT);

  always_ff @(posedge clk_i) begin
    if (walk_first) begin
      walk_phase_q <= crec_phase_i;
      walk_rate_q  <= crec_integrator_i[WALK_WIDTH-1:0];
      walk_line_q  <= crec_valid_i ? crec_integrator_i[WALK_WIDTH-1:0] : '0;
    end else if (crec_valid_i) begin
      walk_line_q <= walk_line_q + walk_rate_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != PAY_IDLE) begin
      walk_q <= signed'({crec_phase_i - walk_phase_q, WALK_SHIFT'(0)} - walk_line_q);
    end
  end

  // threshold * 2*pi / (256 * M)
  always_comb begin
    unique case (modulation_q)
      MOD_BPSK: walk_limit = WALK_WIDTH'(walk_threshold_i) << (WALK_WIDTH - 9);
      MOD_QPSK: walk_limit = WALK_WIDTH'(walk_threshold_i) << (WALK_WIDTH - 10);
      default:  walk_limit = WALK_WIDTH'(walk_threshold_i) << (WALK_WIDTH - 11);
    endcase
  end

  assign walk_ok_o = (walk_threshold_i == '0) ||
                     ((walk_q < signed'(walk_limit)) && (walk_q > -signed'(walk_limit)));

endmodule
