// Codeword-order read walk of the deinterleaver banks with a skid buffer on the output.
module bgl_deinterleaver_read
  import bgl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // bank handoff
    input  logic       [          DIL_BANKS-1:0] bank_read_ready_i,
    input  dil_frame_t [          DIL_BANKS-1:0] bank_read_frame_i,
    output logic                                 read_bank_start_valid_o,
    output logic                                 read_bank_start_bank_o,
    output logic                                 read_bank_done_valid_o,
    output logic                                 read_bank_done_bank_o,
    // RAM reads
    output logic                                 read_bank_read_valid_o,
    output logic                                 read_bank_read_bank_o,
    output logic       [DIL_WORD_ADDR_WIDTH-1:0] read_bank_read_addr_o,
    input  dil_word_t  [          DIL_BANKS-1:0] bank_read_word_i,
    // codeword stream
    output logic                                 cw_valid_o,
    input  logic                                 cw_ready_i,
    output cw_beat_t                             cw_o,
    output logic                                 read_busy_o
);

  localparam int unsigned SKID_DEPTH = 4;  // covers the two stages behind the walk
  localparam int unsigned SKID_COUNT_WIDTH = $clog2(SKID_DEPTH + 1);
  localparam int unsigned WALK_WIDTH = DIL_ADDR_WIDTH + 1;

  // ---------------------------------------------------------------------------
  // WALK STATE
  // ---------------------------------------------------------------------------
  logic                              walk_valid_q;
  logic                              walk_bank_q;
  logic       [                 7:0] walk_n_q;
  logic       [                 5:0] walk_p_q;
  logic       [                 7:0] walk_codewords_q;  // C
  logic       [                10:0] walk_payload_q;  // P
  logic       [                15:0] walk_present_q;
  logic       [                 7:0] walk_last_byte_q;  // n - 1
  logic       [                 7:0] walk_last_codeword_q;  // C - 1
  logic       [                 7:0] walk_codeword_q;  // c
  logic       [                 7:0] walk_byte_q;  // i
  logic       [  DIL_ADDR_WIDTH-1:0] walk_addr_q;  // i * C + c
  logic       [                 3:0] walk_burst_q;  // burst of walk_addr_q
  logic       [  DIL_ADDR_WIDTH-1:0] walk_boundary_q;  // start of the next burst

  logic       [SKID_COUNT_WIDTH-1:0] skid_count;
  logic       [SKID_COUNT_WIDTH+1:0] skid_committed;
  logic                              s1_valid_q;
  logic                              s2_valid_q;

  logic                              walk_issue;
  logic                              walk_last_byte;
  logic                              walk_last_codeword;
  logic                              walk_frame_end;
  logic       [      WALK_WIDTH-1:0] walk_step_addr;
  logic                              walk_step_carry;
  logic       [  DIL_ADDR_WIDTH-1:0] walk_step_boundary;
  logic                              walk_next_bank;
  logic                              walk_load;
  dil_frame_t                        walk_next_frame;

  // credit for every read in flight
  assign skid_committed = (SKID_COUNT_WIDTH + 2)'(skid_count) + (SKID_COUNT_WIDTH + 2)'(s1_valid_q) +
                          (SKID_COUNT_WIDTH + 2)'(s2_valid_q);
  assign walk_issue = walk_valid_q && (skid_committed < (SKID_COUNT_WIDTH + 2)'(SKID_DEPTH));

  assign walk_last_byte = (walk_byte_q == walk_last_byte_q);
  assign walk_last_codeword = (walk_codeword_q == walk_last_codeword_q);
  assign walk_frame_end = walk_issue && walk_last_byte && walk_last_codeword;

  // next byte of the codeword; C <= P, so at most one burst boundary is crossed
  assign walk_step_addr = {1'b0, walk_addr_q} + WALK_WIDTH'(walk_codewords_q);
  assign walk_step_carry = (walk_step_addr >= {1'b0, walk_boundary_q});
  assign walk_step_boundary = walk_boundary_q + DIL_ADDR_WIDTH'(walk_payload_q);

  // next frame
  assign walk_next_bank = walk_valid_q ? !walk_bank_q : !bank_read_ready_i[0];
  assign walk_load = bank_read_ready_i[walk_next_bank] && (!walk_valid_q || walk_frame_end);
  assign walk_next_frame = bank_read_frame_i[walk_next_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q         <= 1'b0;
      walk_bank_q          <= 1'b0;
      walk_n_q             <= '0;
      walk_p_q             <= '0;
      walk_codewords_q     <= '0;
      walk_payload_q       <= '0;
      walk_present_q       <= '0;
      walk_last_byte_q     <= '0;
      walk_last_codeword_q <= '0;
      walk_codeword_q      <= '0;
      walk_byte_q          <= '0;
      walk_addr_q          <= '0;
      walk_burst_q         <= '0;
      walk_boundary_q      <= '0;
    end else if (walk_load) begin
      walk_valid_q         <= 1'b1;
      walk_bank_q          <= walk_next_bank;
      walk_n_q             <= walk_next_frame.n;
      walk_p_q             <= walk_next_frame.p;
      walk_codewords_q     <= walk_next_frame.codewords;
      walk_payload_q       <= walk_next_frame.payload_bytes;
      walk_present_q       <= walk_next_frame.present;
      walk_last_byte_q     <= walk_next_frame.n - 8'd1;
      walk_last_codeword_q <= walk_next_frame.codewords - 8'd1;
      walk_codeword_q      <= '0;
      walk_byte_q          <= '0;
      walk_addr_q          <= '0;
      walk_burst_q         <= '0;
      walk_boundary_q      <= DIL_ADDR_WIDTH'(walk_next_frame.payload_bytes);
    end else if (walk_frame_end) begin
      walk_valid_q <= 1'b0;
    end else if (walk_issue) begin
      if (walk_last_byte) begin
        walk_codeword_q <= walk_codeword_q + 8'd1;
        walk_byte_q     <= '0;
        walk_addr_q     <= DIL_ADDR_WIDTH'(walk_codeword_q) + 1'b1;
        walk_burst_q    <= '0;
        walk_boundary_q <= DIL_ADDR_WIDTH'(walk_payload_q);
      end else begin
        walk_byte_q <= walk_byte_q + 8'd1;
        walk_addr_q <= walk_step_addr[DIL_ADDR_WIDTH-1:0];
        if (walk_step_carry) begin
          walk_burst_q    <= walk_burst_q + 4'd1;
          walk_boundary_q <= walk_step_boundary;
        end
      end
    end
  end

  assign read_bank_start_valid_o = walk_load;
  assign read_bank_start_bank_o  = walk_next_bank;
  assign read_bank_done_valid_o  = walk_frame_end;
  assign read_bank_done_bank_o   = walk_bank_q;
  assign read_bank_read_valid_o  = walk_issue;
  assign read_bank_read_bank_o   = walk_bank_q;
  assign read_bank_read_addr_o   = walk_addr_q[DIL_ADDR_WIDTH-1:2];

  // ---------------------------------------------------------------------------
  // RAM READ STAGE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0] slot;
    logic       present;
    logic       cw_first;
    logic       cw_last;
    logic       frame_first;
    logic [7:0] n;
    logic [5:0] p;
  } read_tag_t;

  logic s1_bank_q;
  read_tag_t s1_tag_q;
  read_tag_t s2_tag_q;
  logic [3:0] s2_erased_q;
  logic [31:0] s2_data_q;
  // spare bits of the RAM word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  dil_word_t s1_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= walk_issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      s1_tag_q.slot        <= walk_addr_q[1:0];
      s1_tag_q.present     <= walk_present_q[walk_burst_q];
      s1_tag_q.cw_first    <= (walk_byte_q == '0);
      s1_tag_q.cw_last     <= walk_last_byte;
      s1_tag_q.frame_first <= (walk_codeword_q == '0);
      s1_tag_q.n           <= walk_n_q;
      s1_tag_q.p           <= walk_p_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_bank_q <= 1'b0;
    end else if (walk_issue) begin
      s1_bank_q <= walk_bank_q;
    end
  end

  // OUTPUT WORD REGISTER
  assign s1_word = bank_read_word_i[s1_bank_q];

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q    <= s1_tag_q;
      s2_erased_q <= s1_word.erased;
      s2_data_q   <= s1_word.data;
    end
  end

  // ---------------------------------------------------------------------------
  // BYTE SELECT AND SKID BUFFER
  // ---------------------------------------------------------------------------
  // Bytes of a burst that is not present leave as zero with the erasure flag.
  cw_beat_t s2_beat;
  logic     skid_valid;
  cw_beat_t skid_beat;
  logic     skid_pop;
  // The credit check keeps the buffer from filling, so in_ready_o is only
  // watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     skid_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     out_valid_q;
  cw_beat_t out_beat_q;

  always_comb begin
    s2_beat             = '0;
    s2_beat.data        = s2_tag_q.present ? s2_data_q[s2_tag_q.slot*8+:8] : 8'd0;
    s2_beat.erased      = !s2_tag_q.present || s2_erased_q[s2_tag_q.slot];
    s2_beat.cw_first    = s2_tag_q.cw_first;
    s2_beat.cw_last     = s2_tag_q.cw_last;
    s2_beat.frame_first = s2_tag_q.frame_first;
    s2_beat.n           = s2_tag_q.n;
    s2_beat.p           = s2_tag_q.p;
  end

  bgl_fifo #(
      .WIDTH($bits(cw_beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s2_valid_q),
      .in_ready_o (skid_ready),
      .in_data_i  (s2_beat),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_beat),
      .count_o    (skid_count)
  );

  // OUTPUT REGISTER
  assign skid_pop = skid_valid && (!out_valid_q || cw_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (skid_pop) begin
      out_valid_q <= 1'b1;
    end else if (cw_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      out_beat_q <= skid_beat;
    end
  end

  assign cw_valid_o  = out_valid_q;
  assign cw_o        = out_beat_q;
  assign read_busy_o = walk_valid_q || s1_valid_q || s2_valid_q || skid_valid || out_valid_q;

endmodule
