// Burst header collection, Golay decoding, CRC and validity against the open frame.
module bgl_frame_header
  import bgl_pkg::*;
#(
    parameter int unsigned ROTATE_SYMBOLS = 32,  // header symbols before carrier recovery rotates
    parameter int unsigned SPAN_WIDTH     = 15
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           abort_i,
    // header of the UW ending at start_anchor_i
    input  logic                           start_valid_i,
    input  seq_t                           start_anchor_i,
    input  logic    [ 2:0]                 start_rotation_i,
    // delayed symbols
    input  logic                           symbol_valid_i,
    input  seq_t                           symbol_seq_i,
    input  logic    [ 2:0]                 symbol_sector_i,     // phase[15:13]
    input  logic                           symbol_blocked_i,
    // first Golay word
    output logic                           first_valid_o,
    output logic                           first_ok_o,          // decoded, modulation defined
    output mod_e                           first_modulation_o,
    // whole header
    output logic                           result_valid_o,
    output logic                           result_ok_o,
    output header_t                        result_header_o,
    // open frame, updated with every valid header
    output logic                           open_valid_o,
    output header_t                        open_header_o,
    output logic    [10:0]                 open_bytes_o,        // P = m * n
    output logic    [ 2:0][SPAN_WIDTH-1:0] open_span_o,         // burst symbols per modulation
    output logic                           busy_o
);

  localparam int unsigned WORD_BITS = 24;
  localparam int unsigned BURST_OVERHEAD = UW_LENGTH + HEADER_SYMBOLS;
  localparam int unsigned THIRD_Q16 = 21846;  // ceil(2**16 / 3)

  typedef enum logic [1:0] {
    HDR_IDLE,
    HDR_WAIT,
    HDR_COLLECT,
    HDR_DECODE
  } header_state_e;

  // ---------------------------------------------------------------------------
  // COLLECTION
  // ---------------------------------------------------------------------------
  header_state_e                 state_q;
  seq_t                          anchor_q;
  logic          [          2:0] rotation_q;
  logic          [WORD_BITS-1:0] word_q;
  logic          [          4:0] word_bits_q;
  logic          [          6:0] taken_q;  // header symbols collected
  logic                          word_valid_q;
  logic                          blocked_q;
  seq_t                          offset;
  logic          [          6:0] index;
  // only the half-plane of the rotated sector decides the bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [          2:0] sector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          bit_value;
  logic                          start_reached;
  logic                          symbol_take;

  assign offset = symbol_seq_i - anchor_q;
  assign index = offset[6:0];
  // A start already passed collects from the next symbol, and the header
  // ends on the symbol count, so a late start fails the header instead of hanging.
  assign start_reached = seq_reached(offset, seq_t'(1));
  assign symbol_take = symbol_valid_i && ((state_q == HDR_COLLECT) ||
                       ((state_q == HDR_WAIT) && start_reached));

  // BPSK decision after removing the rotation carrier recovery has not applied yet
  assign sector = (index < 7'(ROTATE_SYMBOLS)) ? symbol_sector_i - rotation_q : symbol_sector_i;
  assign bit_value = sector[2] ^ sector[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= HDR_IDLE;
      word_valid_q <= 1'b0;
      word_bits_q  <= '0;
      taken_q      <= '0;
      blocked_q    <= 1'b0;
    end else begin
      word_valid_q <= 1'b0;
      if (abort_i) begin
        state_q <= HDR_IDLE;
      end else if (start_valid_i) begin
        state_q     <= HDR_WAIT;
        word_bits_q <= '0;
        taken_q     <= '0;
        blocked_q   <= 1'b0;
      end else if (symbol_take) begin
        state_q   <= HDR_COLLECT;
        blocked_q <= blocked_q || symbol_blocked_i;
        if (word_bits_q == 5'(WORD_BITS - 1)) begin
          word_bits_q  <= '0;
          word_valid_q <= 1'b1;
        end else begin
          word_bits_q <= word_bits_q + 5'd1;
        end
        taken_q <= taken_q + 7'd1;
        if (taken_q == 7'(HEADER_SYMBOLS - 1)) begin
          state_q <= HDR_DECODE;
        end
      end else if (result_valid_o) begin
        state_q <= HDR_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      anchor_q   <= start_anchor_i;
      rotation_q <= start_rotation_i;
    end
    if (symbol_take) begin
      word_q <= {word_q[WORD_BITS-2:0], bit_value};
    end
  end

  assign busy_o = state_q != HDR_IDLE;

  // ---------------------------------------------------------------------------
  // GOLAY
  // ---------------------------------------------------------------------------
  logic        decoded_valid;
  logic [11:0] decoded_info;
  logic        decoded_ok;
  logic [ 1:0] decoded_errors;

  bgl_golay_dec u_golay_dec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .word_valid_i    (word_valid_q),
      .word_i          (word_q),
      .decoded_valid_o (decoded_valid),
      .decoded_info_o  (decoded_info),
      .decoded_ok_o    (decoded_ok),
      .decoded_errors_o(decoded_errors)
  );

  // corrected bit counts are not used by the header checks
  logic unused_errors;
  assign unused_errors = ^decoded_errors;

  // ---------------------------------------------------------------------------
  // HEADER ASSEMBLY
  // ---------------------------------------------------------------------------
  logic [HEADER_BITS-1:0] bits_q;
  logic [            1:0] word_index_q;
  logic                   golay_fail_q;
  logic                   assembled_q;
  logic                   decode_take;

  assign decode_take = decoded_valid && (state_q == HDR_COLLECT || state_q == HDR_DECODE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index_q  <= '0;
      golay_fail_q  <= 1'b0;
      assembled_q   <= 1'b0;
      first_valid_o <= 1'b0;
    end else begin
      assembled_q   <= 1'b0;
      first_valid_o <= 1'b0;
      if (abort_i || start_valid_i) begin
        word_index_q <= '0;
        golay_fail_q <= 1'b0;
      end else if (decode_take) begin
        word_index_q  <= word_index_q + 2'd1;
        golay_fail_q  <= golay_fail_q || !decoded_ok;
        assembled_q   <= word_index_q == 2'd3;
        first_valid_o <= word_index_q == 2'd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_take) begin
      unique case (word_index_q)
        2'd0:    bits_q[47:36] <= decoded_info;
        2'd1:    bits_q[35:24] <= decoded_info;
        2'd2:    bits_q[23:12] <= decoded_info;
        default: bits_q[11:0] <= decoded_info;
      endcase
    end
    if (decode_take && (word_index_q == 2'd0)) begin
      first_ok_o         <= decoded_ok && (decoded_info[11:10] != 2'(MOD_RSVD));
      first_modulation_o <= mod_e'(decoded_info[11:10]);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] crc8(logic [HEADER_BITS-9:0] data);
    logic [7:0] crc;
    crc = '0;
    for (int i = HEADER_BITS - 9; i >= 0; i--) begin
      if (crc[7] ^ data[i]) begin
        crc = (crc << 1) ^ HEADER_CRC_POLY;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  header_t        header;
  logic    [ 4:0] depth;  // D
  logic           e1_valid_q;
  header_t        e1_header_q;
  logic           e1_fields_ok_q;
  logic           e1_same_frame_q;
  logic           e1_same_code_q;
  logic    [10:0] e1_bytes_q;

  assign header = header_t'(bits_q);
  assign depth  = {1'b0, header.d_minus1} + 5'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= assembled_q && !abort_i;
    end
  end

  // the reserved bit is ignored
  always_ff @(posedge clk_i) begin
    if (assembled_q) begin
      e1_header_q <= header;
      e1_fields_ok_q <= !golay_fail_q && !blocked_q && (crc8(
          bits_q[HEADER_BITS-1:8]
      ) == header.crc) && (header.modulation != MOD_RSVD) && (header.p >= 6'(MIN_PARITY)) &&
          (header.p <= 6'(MAX_PARITY)) && ({2'b0, header.p} < header.n) &&
          ({3'b0, depth} <= header.n) && ({1'b0, header.b} < depth);
      e1_same_frame_q <= open_valid_o && (header.frame_count == open_header_o.frame_count);
      e1_same_code_q <= (header.n == open_header_o.n) && (header.p == open_header_o.p)
          && (header.m_minus1 == open_header_o.m_minus1)
          && (header.d_minus1 == open_header_o.d_minus1);
      e1_bytes_q <= 11'({1'b0, header.m_minus1} + 4'd1) * 11'(header.n);
    end
  end

  logic           e2_valid_q;
  logic           e2_ok_q;
  header_t        e2_header_q;
  logic    [10:0] e2_bytes_q;
  // the fraction bits of the quotient are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [28:0] e2_third_q;  // (8P + 2) / 3 in Q16
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) begin
      e2_ok_q <= e1_fields_ok_q && (e1_bytes_q <= 11'(MAX_PAYLOAD_BYTES))
          && (!e1_same_frame_q || e1_same_code_q);
      e2_header_q <= e1_header_q;
      e2_bytes_q <= e1_bytes_q;
      e2_third_q <= 29'(({e1_bytes_q, 3'b000} + 14'd2)) * 29'(THIRD_Q16);
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT AND OPEN FRAME
  // ---------------------------------------------------------------------------
  // 8PSK symbols are ceil(8P/3) = floor((8P+2)/3); the Q16 reciprocal is exact
  // for 8P + 2 below 2**15
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_ok_o    <= 1'b0;
      open_valid_o   <= 1'b0;
    end else begin
      result_valid_o <= e2_valid_q && !abort_i;
      result_ok_o    <= e2_ok_q;
      if (e2_valid_q && !abort_i && e2_ok_q) begin
        open_valid_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) begin
      result_header_o <= e2_header_q;
    end
    if (e2_valid_q && e2_ok_q) begin
      open_header_o <= e2_header_q;
      open_bytes_o <= e2_bytes_q;
      open_span_o[MOD_BPSK] <= SPAN_WIDTH'(BURST_OVERHEAD) + SPAN_WIDTH'({e2_bytes_q, 3'b000});
      open_span_o[MOD_QPSK] <= SPAN_WIDTH'(BURST_OVERHEAD) + SPAN_WIDTH'({e2_bytes_q, 2'b00});
      open_span_o[MOD_8PSK] <= SPAN_WIDTH'(BURST_OVERHEAD) + SPAN_WIDTH'(e2_third_q[28:16]);
    end
  end

endmodule
