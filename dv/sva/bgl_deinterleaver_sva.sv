// Handshake, bank ownership and once-only codeword-order checks of the deinterleaver.
module bgl_deinterleaver_sva
  import bgl_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 tok_valid_i,
    // only the code fields of a token and of a closing frame are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input token_t                               tok_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 cw_valid_o,
    input logic                                 cw_ready_i,
    input cw_beat_t                             cw_o,
    input logic                                 frame_overflow_o,
    input logic                                 burst_dropped_o,
    input logic                                 busy_o,
    input dil_bank_e  [          DIL_BANKS-1:0] bank_state_q,
    input dil_frame_t [          DIL_BANKS-1:0] bank_frame_q,
    input logic                                 write_bank_open_valid,
    input logic                                 write_bank_open_bank,
    input logic                                 write_bank_close_valid,
    input logic                                 write_bank_close_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    input dil_frame_t                           write_bank_close_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 write_pack_byte_valid,
    input logic                                 write_pack_bank,
    input logic       [     DIL_ADDR_WIDTH-1:0] write_pack_addr,
    input logic       [                    7:0] write_pack_data,
    input logic                                 write_pack_erased,
    input logic                                 pack_bank_write_valid,
    input logic                                 pack_bank_write_bank,
    input logic                                 read_bank_start_valid,
    input logic                                 read_bank_start_bank,
    input logic                                 read_bank_done_valid,
    input logic                                 read_bank_done_bank,
    input logic                                 read_bank_read_valid,
    input logic                                 read_bank_read_bank,
    input logic       [DIL_WORD_ADDR_WIDTH-1:0] read_bank_read_addr
);

  localparam int unsigned BANK_BYTES = 1 << DIL_ADDR_WIDTH;
  localparam int unsigned PIPELINE_BEATS = 8;  // walk to output, with margin

  // checks start at the first reset, so the random state before it is ignored
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen);

  // ---------------------------------------------------------------------------
  // OUTPUT HANDSHAKE
  // ---------------------------------------------------------------------------
  a_cw_hold :
  assert property (cw_valid_o && !cw_ready_i |=> cw_valid_o && $stable(cw_o))
  else $error("codeword beat changed or withdrawn under backpressure");

  a_known :
  assert property (!$isunknown({cw_valid_o, frame_overflow_o, burst_dropped_o, busy_o}))
  else $error("control output unknown");

  a_cw_known :
  assert property (cw_valid_o |-> !$isunknown(cw_o))
  else $error("codeword beat unknown");

  a_busy_output :
  assert property (cw_valid_o |-> ##1 busy_o)
  else $error("busy low while a beat was waiting");

  // ---------------------------------------------------------------------------
  // TOKENS ON ENTRY
  // ---------------------------------------------------------------------------
  int unsigned tok_m;
  int unsigned tok_depth;
  assign tok_m     = int'(tok_i.desc.m_minus1) + 1;
  assign tok_depth = int'(tok_i.desc.d_minus1) + 1;

  // every kind value is defined, so only an unknown one is flagged
  a_tok_kind :
  assert property (tok_valid_i |-> !$isunknown(tok_i.kind))
  else $error("unknown token kind");

  a_tok_code :
  assert property (tok_valid_i && (tok_i.kind == TOK_START) |->
      (tok_i.desc.p >= 6'(MIN_PARITY)) && (tok_i.desc.p <= 6'(MAX_PARITY)) &&
      (8'(tok_i.desc.p) < tok_i.desc.n) && (tok_depth <= int'(tok_i.desc.n)) &&
      (tok_m * int'(tok_i.desc.n) <= MAX_PAYLOAD_BYTES) && (int'(tok_i.desc.b) < tok_depth))
  else $error("burst start outside the header validity rules");

  // ---------------------------------------------------------------------------
  // BANK OWNERSHIP
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < DIL_BANKS; k++) begin : g_bank
    a_open_free :
    assert property (write_bank_open_valid && (write_bank_open_bank == k) |->
                     bank_state_q[k] == DIL_BANK_FREE)
    else $error("bank %0d opened while not free", k);

    a_close_fill :
    assert property (write_bank_close_valid && (write_bank_close_bank == k) |->
                     bank_state_q[k] == DIL_BANK_FILL)
    else $error("bank %0d closed while not filling", k);

    a_start_ready :
    assert property (read_bank_start_valid && (read_bank_start_bank == k) |->
                     bank_state_q[k] == DIL_BANK_READY)
    else $error("bank %0d read before it was ready", k);

    a_done_read :
    assert property (read_bank_done_valid && (read_bank_done_bank == k) |->
                     bank_state_q[k] == DIL_BANK_READ)
    else $error("bank %0d released while not read", k);

    a_write_owner :
    assert property (pack_bank_write_valid && (pack_bank_write_bank == k) |->
                     (bank_state_q[k] == DIL_BANK_FILL) || (bank_state_q[k] == DIL_BANK_READY))
    else $error("word written to bank %0d while it is free or read", k);

    a_read_owner :
    assert property (read_bank_read_valid && (read_bank_read_bank == k) |->
                     bank_state_q[k] == DIL_BANK_READ)
    else $error("bank %0d read while not owned by the read side", k);
  end

  // frame parameters on entry to a bank; C <= P is what the read walk needs
  a_close_code :
  assert property (write_bank_close_valid |->
      (write_bank_close_frame.p >= 6'(MIN_PARITY)) &&
      (8'(write_bank_close_frame.p) < write_bank_close_frame.n) &&
      (write_bank_close_frame.codewords != '0) &&
      (11'(write_bank_close_frame.codewords) <= write_bank_close_frame.payload_bytes) &&
      (write_bank_close_frame.payload_bytes <= 11'(MAX_PAYLOAD_BYTES)) &&
      (write_bank_close_frame.payload_bytes % 11'(write_bank_close_frame.n) == '0))
  else $error("frame parameters out of range at bank entry");

  // ---------------------------------------------------------------------------
  // SHADOW OF THE RECEIVED BYTES
  // ---------------------------------------------------------------------------
  logic       shadow_written[DIL_BANKS][BANK_BYTES];
  logic [8:0] shadow_byte   [DIL_BANKS][BANK_BYTES];  // {erased, data}

  always_ff @(posedge clk_i) begin
    if (write_bank_open_valid) begin
      for (int unsigned j = 0; j < BANK_BYTES; j++) begin
        shadow_written[write_bank_open_bank][j] <= 1'b0;
      end
    end
    if (write_pack_byte_valid) begin
      shadow_written[write_pack_bank][write_pack_addr] <= 1'b1;
      shadow_byte[write_pack_bank][write_pack_addr]    <= {write_pack_erased, write_pack_data};
    end
  end

  a_byte_once :
  assert property (write_pack_byte_valid |-> !shadow_written[write_pack_bank][write_pack_addr])
  else $error("frame byte %0d written twice", write_pack_addr);

  // ---------------------------------------------------------------------------
  // READ WALK IN CODEWORD ORDER
  // ---------------------------------------------------------------------------
  logic        walk_active_q;
  logic        walk_bank_q;
  dil_frame_t  walk_frame_q;
  int unsigned walk_codeword_q;
  int unsigned walk_byte_q;
  int unsigned walk_addr;
  int unsigned walk_burst;
  logic        walk_present;
  logic        walk_last;
  cw_beat_t    walk_beat;
  cw_beat_t    expected_q      [$];
  int unsigned expected_count;
  logic        expected_valid;
  cw_beat_t    expected_beat;
  logic        cw_fire;

  assign walk_addr = walk_byte_q * int'(walk_frame_q.codewords) + walk_codeword_q;
  assign walk_burst = (walk_frame_q.payload_bytes != '0) ?
                      walk_addr / int'(walk_frame_q.payload_bytes) : 0;
  assign walk_present = (walk_burst < 16) && walk_frame_q.present[walk_burst[3:0]];
  assign walk_last = (walk_codeword_q + 1 == int'(walk_frame_q.codewords)) &&
                     (walk_byte_q + 1 == int'(walk_frame_q.n));
  assign cw_fire = cw_valid_o && cw_ready_i;

  always_comb begin
    walk_beat        = '0;
    walk_beat.data   = 8'd0;
    walk_beat.erased = 1'b1;
    if (walk_present) begin
      walk_beat.data   = shadow_byte[walk_bank_q][walk_addr][7:0];
      walk_beat.erased = shadow_byte[walk_bank_q][walk_addr][8];
    end
    walk_beat.cw_first    = (walk_byte_q == 0);
    walk_beat.cw_last     = (walk_byte_q + 1 == int'(walk_frame_q.n));
    walk_beat.frame_first = (walk_codeword_q == 0);
    walk_beat.n           = walk_frame_q.n;
    walk_beat.p           = walk_frame_q.p;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q   <= 1'b0;
      walk_bank_q     <= 1'b0;
      walk_frame_q    <= '0;
      walk_codeword_q <= 0;
      walk_byte_q     <= 0;
      expected_q.delete();
    end else begin
      if (read_bank_read_valid) begin
        expected_q.push_back(walk_beat);
        if (walk_last) begin
          walk_active_q <= 1'b0;
        end else if (walk_byte_q + 1 == int'(walk_frame_q.n)) begin
          walk_byte_q     <= 0;
          walk_codeword_q <= walk_codeword_q + 1;
        end else begin
          walk_byte_q <= walk_byte_q + 1;
        end
      end
      if (read_bank_start_valid) begin
        walk_active_q   <= 1'b1;
        walk_bank_q     <= read_bank_start_bank;
        walk_frame_q    <= bank_frame_q[read_bank_start_bank];
        walk_codeword_q <= 0;
        walk_byte_q     <= 0;
      end
      if (cw_fire && (expected_q.size() != 0)) begin
        void'(expected_q.pop_front());
      end
    end
  end

  always_comb begin
    expected_count = expected_q.size();
    expected_valid = (expected_count != 0);
    expected_beat  = expected_valid ? expected_q[0] : '0;
  end

  a_start_idle :
  assert property (read_bank_start_valid |-> !walk_active_q || (read_bank_read_valid && walk_last))
  else $error("read walk restarted before its frame was complete");

  a_ready_start :
  assert property (!walk_active_q && ((bank_state_q[0] == DIL_BANK_READY) ||
                                      (bank_state_q[1] == DIL_BANK_READY)) |-> read_bank_start_valid)
  else $error("readable bank left waiting by an idle read walk");

  a_read_order :
  assert property (read_bank_read_valid |->
      walk_active_q && (read_bank_read_bank == walk_bank_q) &&
      (int'(read_bank_read_addr) == walk_addr / 4))
  else $error("read address is not byte %0d of codeword %0d", walk_byte_q, walk_codeword_q);

  a_read_stale :
  assert property (read_bank_read_valid && walk_present |-> shadow_written[walk_bank_q][walk_addr])
  else $error("byte %0d of a present burst read before it was written", walk_addr);

  a_done_last :
  assert property (read_bank_done_valid |-> read_bank_read_valid && walk_last &&
                                            (read_bank_done_bank == walk_bank_q))
  else $error("bank released before its last byte was read");

  a_last_done :
  assert property (read_bank_read_valid && walk_last |-> read_bank_done_valid)
  else $error("last byte read without releasing the bank");

  a_beat_expected :
  assert property (cw_fire |-> expected_valid && (cw_o == expected_beat))
  else $error("codeword beat out of order, duplicated or corrupted");

  a_in_flight :
  assert property (expected_count <= PIPELINE_BEATS)
  else $error("more beats in flight than the pipeline holds");

endmodule
