// Proof harness of bgl_div_select: output grammar, each tracked byte from one of its copies, bursts end in time.
module bgl_div_select_formal
  import bgl_pkg::*;
#(
    parameter int unsigned N          = 3,     // code of every burst, m = 1, D = 1
    parameter int unsigned P          = 2,
    parameter int unsigned GAP        = 2,     // a path sends a token at least every GAP cycles
    parameter int unsigned BOUND      = 14,    // START on the output to the last token of its burst
    parameter bit          UNVERIFIED = 1'b0,  // paths also send kind 7 as a verdict
    parameter bit          EVENTS     = 1'b1   // paths may report missing bursts and abort them
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic   [2:0]      timeout_i,      // timeout in bytes, held from reset
    input logic   [1:0]      tok_valid_i,
    input logic   [1:0]      missing_i,      // report the next burst missing
    input logic   [1:0]      abort_i,        // cut the burst short
    input token_e [1:0]      verdict_i,
    input logic   [1:0][1:0] data_i,         // two bits of data and reliability are free
    input logic   [1:0]      erased_i,
    input logic   [1:0][1:0] reliability_i,
    input logic   [3:0]      track_burst_i,  // burst and byte followed, held from reset
    input logic   [1:0]      track_index_i
);

  localparam int unsigned AGE_WIDTH = 6;

  typedef enum logic [1:0] {
    STEP_START,
    STEP_BYTE,
    STEP_END,
    STEP_VERDICT
  } step_e;

  function automatic logic verdict_kind(token_e kind);
    return (kind == TOK_CLEAN) || (kind == TOK_SLIPPED) || (UNVERIFIED && (kind == token_e'(3'd7)));
  endfunction

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  logic     [3:0] track_burst_q;
  logic     [1:0] track_index_q;
  logic     [2:0] timeout_q;
  div_cfg_t       cfg;

  assign cfg.timeout_bytes = 9'(timeout_q);

  always_ff @(posedge clk_i) begin
    track_burst_q <= track_burst_i;
    track_index_q <= track_index_i;
    timeout_q     <= timeout_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (track_burst_i == track_burst_q && track_index_i == track_index_q);
      assume (timeout_i == timeout_q);
    end
    assume (track_index_i < 2'(N * 1 - 1) + 1'b1);
  end

  // ---------------------------------------------------------------------------
  // PATH STREAMS
  // ---------------------------------------------------------------------------
  // Both paths send the same bursts in the same order, one frame each, and each
  // path may report a burst missing, cut it short, and pause up to GAP - 1 cycles.
  step_e  [1:0]      step_q;
  logic   [1:0][3:0] burst_q;  // burst number, also its frame counter
  logic   [1:0][1:0] position_q;
  logic   [1:0][1:0] idle_q;  // cycles without a token
  token_t [1:0]      tok;
  logic   [1:0]      recorded_q;  // the path sent the tracked byte
  token_t [1:0]      record_q;

  for (genvar p = 0; p < 2; p++) begin : g_path
    always_comb begin
      tok[p]                  = '0;
      tok[p].desc.frame_count = 12'(burst_q[p]);
      tok[p].desc.n           = 8'(N);
      tok[p].desc.p           = 6'(P);
      tok[p].desc.modulation  = MOD_QPSK;
      tok[p].data             = 8'(data_i[p]);
      tok[p].erased           = erased_i[p];
      tok[p].reliability      = 8'(reliability_i[p]);
      unique case (step_q[p])
        STEP_START:   tok[p].kind = (EVENTS && missing_i[p]) ? TOK_MISSING : TOK_START;
        STEP_BYTE:    tok[p].kind = (EVENTS && abort_i[p]) ? TOK_ABORT : TOK_BYTE;
        STEP_END:     tok[p].kind = TOK_END;
        STEP_VERDICT: tok[p].kind = verdict_i[p];
        default:      tok[p].kind = TOK_ABORT;
      endcase
    end

    always_comb begin
      if (step_q[p] == STEP_VERDICT) begin
        assume (verdict_kind(verdict_i[p]));
      end
      if (idle_q[p] == 2'(GAP - 1)) begin
        assume (tok_valid_i[p]);
      end
      // a short run of bursts, so the burst number does not wrap
      if (step_q[p] == STEP_START) begin
        assume (burst_q[p] != 4'hF);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[p]     <= STEP_START;
        burst_q[p]    <= '0;
        position_q[p] <= '0;
        idle_q[p]     <= '0;
        recorded_q[p] <= 1'b0;
      end else begin
        idle_q[p] <= tok_valid_i[p] ? '0 : idle_q[p] + 1'b1;
        if (tok_valid_i[p]) begin
          unique case (tok[p].kind)
            TOK_START: begin
              step_q[p]     <= STEP_BYTE;
              position_q[p] <= '0;
            end
            TOK_MISSING, TOK_ABORT: begin
              step_q[p]  <= STEP_START;
              burst_q[p] <= burst_q[p] + 1'b1;
            end
            TOK_BYTE: begin
              position_q[p] <= position_q[p] + 1'b1;
              if (position_q[p] == 2'(N - 1)) begin
                step_q[p] <= STEP_END;
              end
              if (burst_q[p] == track_burst_q && position_q[p] == track_index_q) begin
                recorded_q[p] <= 1'b1;
              end
            end
            TOK_END: step_q[p] <= STEP_VERDICT;
            default: begin
              step_q[p]  <= STEP_START;
              burst_q[p] <= burst_q[p] + 1'b1;
            end
          endcase
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (tok_valid_i[p] && tok[p].kind == TOK_BYTE && burst_q[p] == track_burst_q &&
          position_q[p] == track_index_q) begin
        record_q[p] <= tok[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SELECTOR
  // ---------------------------------------------------------------------------
  logic        out_valid;
  token_t      out;
  logic        out_symbol;
  logic        report_valid;
  sel_report_t report;
  sel_events_t events;

  bgl_div_select u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .path_sel_tok_valid_i(tok_valid_i),
      .path_sel_tok_i      (tok),
      .path_sel_symbol_i   (2'b00),
      .sel_dil_tok_valid_o (out_valid),
      .sel_dil_tok_o       (out),
      .sel_dil_symbol_o    (out_symbol),
      .sel_report_valid_o  (report_valid),
      .sel_report_o        (report),
      .sel_stat_events_o   (events)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT GRAMMAR
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_BYTES,
    OUT_VERDICT
  } out_state_e;

  out_state_e                 out_state_q;
  logic                       out_any_q;  // a burst has left since reset
  logic       [         11:0] out_key_q;  // frame counter of the last burst
  logic       [          1:0] out_index_q;
  logic       [AGE_WIDTH-1:0] out_age_q;  // cycles since START left
  logic                       tracked_byte;

  assign tracked_byte = out_valid && out.kind == TOK_BYTE && out_key_q == 12'(track_burst_q) &&
      out_index_q == track_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
      out_any_q   <= 1'b0;
      out_key_q   <= '0;
      out_index_q <= '0;
      out_age_q   <= '0;
    end else begin
      if (out_state_q != OUT_IDLE && out_age_q != '1) begin
        out_age_q <= out_age_q + 1'b1;
      end
      if (out_valid) begin
        unique case (out.kind)
          TOK_START: begin
            out_state_q <= OUT_BYTES;
            out_any_q   <= 1'b1;
            out_key_q   <= out.desc.frame_count;
            out_index_q <= '0;
            out_age_q   <= '0;
          end
          TOK_MISSING: begin
            out_any_q <= 1'b1;
            out_key_q <= out.desc.frame_count;
          end
          TOK_BYTE: out_index_q <= out_index_q + 1'b1;
          TOK_END:  out_state_q <= OUT_VERDICT;
          default:  out_state_q <= OUT_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        // start, bytes, then end and a verdict, or abort; bursts in order, each once
        unique case (out.kind)
          TOK_START, TOK_MISSING: begin
            assert (out_state_q == OUT_IDLE);
            assert (!out_any_q || out.desc.frame_count > out_key_q);
          end
          TOK_BYTE: begin
            assert (out_state_q == OUT_BYTES && out_index_q < 2'(N));
            assert (out.desc.frame_count == out_key_q);
          end
          TOK_END: begin
            assert (out_state_q == OUT_BYTES && out_index_q == 2'(N));
          end
          TOK_ABORT: begin
            assert (out_state_q == OUT_BYTES);
          end
          default: begin
            assert (out_state_q == OUT_VERDICT && verdict_kind(out.kind));
          end
        endcase
      end

      // a byte leaves from one of its own copies
      if (tracked_byte) begin
        assert ((recorded_q[0] && out.data == record_q[0].data &&
                 out.erased == record_q[0].erased) ||
                (recorded_q[1] && out.data == record_q[1].data &&
                 out.erased == record_q[1].erased));
      end

      // a started burst ends in time while both paths keep sending
      if (out_state_q != OUT_IDLE) begin
        assert (out_age_q < AGE_WIDTH'(BOUND));
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{out_symbol, report_valid, report, events};

endmodule
