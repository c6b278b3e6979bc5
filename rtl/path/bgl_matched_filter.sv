// Root-raised-cosine matched filter, one real FIR per rail, with the blocked tag widened by the span.
module bgl_matched_filter
  import bgl_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  rolloff_e       rolloff_i,
    input  logic           sample_valid_i,
    input  sample_t        sample_i,
    output logic           mf_valid_o,
    output sample_t        mf_sample_o,
    output logic     [3:0] saturate_o
);

  localparam int unsigned TAPS = 65;
  localparam int unsigned FOLDED = 33;
  localparam int unsigned COEFF_WIDTH = 15;
  localparam int unsigned RAIL_STAGES = 5;  // valid to output register of bgl_fir_rail
  localparam int unsigned SPAN_WIDTH = $clog2(TAPS + 1);

  // ---------------------------------------------------------------------------
  // COEFFICIENTS
  // ---------------------------------------------------------------------------
  // The set follows rolloff_i two cycles later. Each output is built from one
  // set, because the whole bank loads in one cycle.
  rolloff_e                               rolloff_q;
  logic                                   coeff_load_q;
  logic     [FOLDED-1:0][COEFF_WIDTH-1:0] table_coeff;
  logic     [FOLDED-1:0][COEFF_WIDTH-1:0] coeff_re_q;
  logic     [FOLDED-1:0][COEFF_WIDTH-1:0] coeff_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rolloff_q    <= ROLLOFF_035;
      coeff_load_q <= 1'b1;
    end else begin
      rolloff_q    <= rolloff_i;
      coeff_load_q <= (rolloff_i != rolloff_q);
    end
  end

  bgl_mf_coeff_table u_coeff_table (
      .rolloff_i(rolloff_q),
      .coeff_o  (table_coeff)
  );

  // Each rail gets its own copy of the bank, which halves the fan-out of a
  // coefficient bit into the tap multipliers. The keep attribute stops
  // synthesis from merging the two identical registers back into one.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (coeff_load_q) begin
      coeff_re_q <= table_coeff;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (coeff_load_q) begin
      coeff_im_q <= table_coeff;
    end
  end

  // ---------------------------------------------------------------------------
  // RAILS
  // ---------------------------------------------------------------------------
  logic  re_valid;
  // the rails run in step, so the im rail's valid is only checked by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic  im_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  re_saturate;
  logic  im_saturate;
  cplx_t filtered;

  bgl_fir_rail #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .COEFF_WIDTH (COEFF_WIDTH)
  ) u_rail_re (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .coeff_i         (coeff_re_q),
      .sample_valid_i  (sample_valid_i),
      .sample_i        (sample_i.iq.re),
      .rail_mf_valid_o (re_valid),
      .rail_mf_sample_o(filtered.re),
      .saturate_o      (re_saturate)
  );

  bgl_fir_rail #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .COEFF_WIDTH (COEFF_WIDTH)
  ) u_rail_im (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .coeff_i         (coeff_im_q),
      .sample_valid_i  (sample_valid_i),
      .sample_i        (sample_i.iq.im),
      .rail_mf_valid_o (im_valid),
      .rail_mf_sample_o(filtered.im),
      .saturate_o      (im_saturate)
  );

  // ---------------------------------------------------------------------------
  // BLOCKED TAG
  // ---------------------------------------------------------------------------
  // An output is blocked when any of the 65 samples under the filter was.
  // clear_q counts unblocked samples in a row and starts from zero, so the
  // first outputs after reset, built on a stale delay line, are blocked too.
  logic [ SPAN_WIDTH-1:0] clear_q;
  logic [ SPAN_WIDTH-1:0] clear_next;
  logic [RAIL_STAGES-1:0] valid_q;
  logic [RAIL_STAGES-1:0] blocked_q;
  logic                   blocked_out_q;

  assign clear_next = sample_i.blocked ? '0
                    : (clear_q == SPAN_WIDTH'(TAPS)) ? clear_q : clear_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (sample_valid_i) begin
      clear_q <= clear_next;
    end
  end

  // same depth as the rails, so the tag meets its output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      blocked_q     <= '1;
      blocked_out_q <= 1'b1;
    end else begin
      valid_q <= {valid_q[RAIL_STAGES-2:0], sample_valid_i};
      if (sample_valid_i) begin
        blocked_q[0] <= (clear_next != SPAN_WIDTH'(TAPS));
      end
      for (int stage = 1; stage < RAIL_STAGES; stage++) begin
        if (valid_q[stage-1]) begin
          blocked_q[stage] <= blocked_q[stage-1];
        end
      end
      if (valid_q[RAIL_STAGES-1]) begin
        blocked_out_q <= blocked_q[RAIL_STAGES-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign mf_valid_o          = re_valid;
  assign mf_sample_o.iq      = filtered;
  assign mf_sample_o.blocked = blocked_out_q;
  assign saturate_o          = {2'b00, im_saturate, re_saturate};

endmodule
