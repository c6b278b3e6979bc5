// Line check: block count, verdict timing, clear and rounding without saturation.
module bgl_acq_line_check_sva
  import bgl_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           sample_valid_i,
    input sample_t        sample_i,
    input logic           run_i,
    input logic           clear_i,
    input logic    [11:0] block_count_q,
    input logic           block_end,
    input logic           block_end_s3,
    input logic           verdict_strobe,
    input logic           operand_re_saturated,
    input logic           operand_im_saturated,
    input logic           vector_re_saturated,
    input logic           vector_im_saturated,
    input logic    [ 2:0] state_q,
    input logic           verdict_valid_o,
    input logic           off_o
);

  localparam int unsigned BLOCK_SAMPLES = 4096;
  localparam int unsigned SKIP_SAMPLES = 128;
  // three product stages, the snapshot, 34 shift cycles, 16 rotations and the compare
  localparam int unsigned VERDICT_LATENCY = 55;

  // Checks start at the first reset, because two-state simulation begins with random values.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed);

  // OWN BLOCK COUNT
  // Counted from the ports alone: run_i high, unblocked and past the skip.
  logic [ 7:0] skip_q;
  logic [12:0] counted_q;
  logic        counted;
  logic        own_end;

  assign counted = sample_valid_i && run_i && !sample_i.blocked && !clear_i &&
      (skip_q == 8'(SKIP_SAMPLES));
  assign own_end = counted && (counted_q == 13'(BLOCK_SAMPLES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q    <= '0;
      counted_q <= '0;
    end else if (clear_i) begin
      skip_q    <= '0;
      counted_q <= '0;
    end else if (sample_valid_i && run_i) begin
      if (skip_q != 8'(SKIP_SAMPLES)) begin
        skip_q <= skip_q + 1'b1;
      end
      if (counted) begin
        counted_q <= own_end ? '0 : counted_q + 1'b1;
      end
    end
  end

  assert property (block_end == own_end);
  assert property (block_count_q == counted_q[11:0]);
  assert property (!run_i |=> $stable(block_count_q) || $past(clear_i));

  // VERDICT ONLY AFTER A BLOCK END
  // One verdict per block end, within the latency, and none pending at the next end.
  logic       pending_q;
  logic [6:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      waited_q  <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      waited_q  <= '0;
    end else if (own_end) begin
      pending_q <= 1'b1;
      waited_q  <= '0;
    end else if (verdict_strobe) begin
      pending_q <= 1'b0;
    end else if (pending_q) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  assert property (verdict_strobe |-> pending_q);
  assert property (pending_q |-> waited_q <= 7'(VERDICT_LATENCY));
  assert property (own_end |-> !pending_q);
  assert property (block_end_s3 |-> state_q == 3'd0);

  // OUTPUTS MOVE ONLY ON A VERDICT OR A CLEAR
  assert property ($changed({verdict_valid_o, off_o}) |-> $past(verdict_strobe || clear_i));
  assert property (clear_i |=> !verdict_valid_o && !off_o);
  assert property (verdict_strobe && !clear_i |=> verdict_valid_o);
  assert property (off_o |-> verdict_valid_o);

  // ROUNDING NEVER SATURATES
  // 16-bit samples less 6 bits fit 11 bits, and 35-bit sums less 19 bits fit 17
  assert property (!operand_re_saturated && !operand_im_saturated);
  assert property (!vector_re_saturated && !vector_im_saturated);

  // KNOWN VALUES
  assert property (!$isunknown({verdict_valid_o, off_o}));

endmodule

bind bgl_acq_line_check bgl_acq_line_check_sva u_bgl_acq_line_check_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .sample_valid_i      (sample_valid_i),
    .sample_i            (sample_i),
    .run_i               (run_i),
    .clear_i             (clear_i),
    .block_count_q       (block_count_q),
    .block_end           (block_end),
    .block_end_s3        (block_end_s3),
    .verdict_strobe      (verdict_strobe),
    .operand_re_saturated(operand_re_saturated),
    .operand_im_saturated(operand_im_saturated),
    .vector_re_saturated (vector_re_saturated),
    .vector_im_saturated (vector_im_saturated),
    .state_q             (state_q),
    .verdict_valid_o     (verdict_valid_o),
    .off_o               (off_o)
);
