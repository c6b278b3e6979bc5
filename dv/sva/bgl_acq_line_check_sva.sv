// Line check: block count, verdict and search reading timing, clear and rounding without saturation.
module bgl_acq_line_check_sva
  import bgl_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            sample_valid_i,
    input sample_t                         sample_i,
    input logic                            run_i,
    input logic                            search_i,
    input logic                            clear_i,
    input logic    [                 11:0] block_count_q,
    input logic                            block_end,
    input logic                            snapshot_s3,
    input logic                            verdict_strobe,
    input logic                            search_strobe,
    input logic                            operand_re_saturated,
    input logic                            operand_im_saturated,
    input logic                            vector_re_saturated,
    input logic                            vector_im_saturated,
    input logic    [                  2:0] state_q,
    input logic                            verdict_valid_o,
    input logic                            verdict_strobe_o,
    input logic                            off_o,
    input logic                            quarter_taken_q,
    input logic                            search_valid_o,
    input logic    [CHECK_ANGLE_WIDTH-1:0] search_recent_o,
    input logic    [CHECK_ANGLE_WIDTH-1:0] search_early_o
);

  localparam int unsigned BLOCK_SAMPLES = 4096;
  localparam int unsigned SKIP_SAMPLES = 128;
  localparam int unsigned QUARTER_LOG2 = 9;  // 512 samples
  localparam int unsigned SEARCH_MIN_QUARTERS = 5;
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
  // Counted from the ports alone: run_i high, unblocked once a clear sample has been seen after
  // reset, and past the skip. A cold search is read every 512 samples, and its reading exists
  // from the fifth quarter on.
  logic [ 7:0] skip_q;
  logic [12:0] counted_q;
  logic        clear_seen_q;
  logic        counted;
  logic        own_end;
  logic        own_mark;
  logic [ 3:0] marks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_seen_q <= 1'b0;
    end else if (sample_valid_i && !sample_i.blocked) begin
      clear_seen_q <= 1'b1;
    end
  end

  assign counted = sample_valid_i && run_i && !(sample_i.blocked && clear_seen_q) && !clear_i &&
      (skip_q == 8'(SKIP_SAMPLES));
  assign own_end = counted && (counted_q == 13'(BLOCK_SAMPLES - 1));
  assign own_mark = counted && search_i && (counted_q[QUARTER_LOG2-1:0] == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q    <= '0;
      counted_q <= '0;
      marks_q   <= '0;
    end else if (clear_i) begin
      skip_q    <= '0;
      counted_q <= '0;
      marks_q   <= '0;
    end else begin
      if (sample_valid_i && run_i) begin
        if (skip_q != 8'(SKIP_SAMPLES)) begin
          skip_q <= skip_q + 1'b1;
        end
        if (counted) begin
          counted_q <= own_end ? '0 : counted_q + 1'b1;
        end
      end
      if (quarter_taken_q && marks_q != 4'd15) begin
        marks_q <= marks_q + 1'b1;
      end
    end
  end

  assert property (block_end == own_end);
  assert property (block_count_q == counted_q[11:0]);
  assert property (!run_i |=> $stable(block_count_q) || $past(clear_i));

  // VERDICT ONLY AFTER A BLOCK END
  // One verdict or search reading per block end or search mark, within the latency, and none
  // pending at the next. A block of a search gives a reading and never a verdict.
  logic       pending_q;
  logic       pending_search_q;
  logic [6:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= 1'b0;
      pending_search_q <= 1'b0;
      waited_q         <= '0;
    end else if (clear_i) begin
      pending_q        <= 1'b0;
      pending_search_q <= 1'b0;
      waited_q         <= '0;
    end else if (own_end || own_mark) begin
      pending_q        <= 1'b1;
      pending_search_q <= search_i;
      waited_q         <= '0;
    end else if (verdict_strobe || search_strobe) begin
      pending_q <= 1'b0;
    end else if (pending_q) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  assert property (verdict_strobe |-> pending_q && !pending_search_q);
  assert property (search_strobe |-> pending_q && pending_search_q);
  assert property (pending_q |-> waited_q <= 7'(VERDICT_LATENCY));
  assert property ((own_end || own_mark) |-> !pending_q);
  assert property (snapshot_s3 |-> state_q == 3'd0);

  // OUTPUTS MOVE ONLY ON A VERDICT OR A CLEAR
  assert property ($changed({verdict_valid_o, off_o}) |-> $past(verdict_strobe || clear_i));
  assert property (clear_i |=> !verdict_valid_o && !off_o);
  assert property (verdict_strobe && !clear_i |=> verdict_valid_o);
  assert property (off_o |-> verdict_valid_o);
  assert property (verdict_strobe_o == $past(verdict_strobe && !clear_i));
  assert property (verdict_strobe_o |-> verdict_valid_o);
  assert property ($changed(
      {search_valid_o, search_recent_o, search_early_o}
  ) |-> $past(
      quarter_taken_q || clear_i
  ));
  assert property (quarter_taken_q == $past(search_strobe && !clear_i));
  assert property (clear_i |=> !search_valid_o);
  assert property (quarter_taken_q && !clear_i |=>
                   search_valid_o == (marks_q >= 4'(SEARCH_MIN_QUARTERS)));

  // ROUNDING NEVER SATURATES
  // 16-bit samples less 6 bits fit 11 bits, and 35-bit sums less 19 bits fit 17
  assert property (!operand_re_saturated && !operand_im_saturated);
  assert property (!vector_re_saturated && !vector_im_saturated);

  // KNOWN VALUES
  assert property (!$isunknown({verdict_valid_o, verdict_strobe_o, off_o, search_valid_o}));

endmodule

bind bgl_acq_line_check bgl_acq_line_check_sva u_bgl_acq_line_check_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .sample_valid_i      (sample_valid_i),
    .sample_i            (sample_i),
    .run_i               (run_i),
    .search_i            (search_i),
    .clear_i             (clear_i),
    .block_count_q       (block_count_q),
    .block_end           (block_end),
    .snapshot_s3         (snapshot_s3),
    .verdict_strobe      (verdict_strobe),
    .search_strobe       (search_strobe),
    .operand_re_saturated(operand_re_saturated),
    .operand_im_saturated(operand_im_saturated),
    .vector_re_saturated (vector_re_saturated),
    .vector_im_saturated (vector_im_saturated),
    .state_q             (state_q),
    .verdict_valid_o     (verdict_valid_o),
    .verdict_strobe_o    (verdict_strobe_o),
    .off_o               (off_o),
    .quarter_taken_q     (quarter_taken_q),
    .search_valid_o      (search_valid_o),
    .search_recent_o     (search_recent_o),
    .search_early_o      (search_early_o)
);
