// Verdict vote of the copies of a selected burst and the give-up timer of a missing verdict.
module bgl_div_select_verdict #(
    parameter int unsigned PATHS = 2,
    parameter int unsigned VERDICT_SYMBOLS = 104
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             end_i,                // END leaves this cycle
    input  logic             wait_i,               // waiting for the verdicts
    input  logic             open_i,               // a new burst opens
    input  logic             symbol_i,
    input  logic [PATHS-1:0] copy_cut_i,           // missing verdicts given up
    input  logic [PATHS-1:0] part_i,               // copies of the burst
    input  logic [PATHS-1:0] supplier_i,           // copies that supplied bytes
    input  logic [PATHS-1:0] reader_done_i,
    input  logic [PATHS-1:0] reader_verdict_i,
    input  logic [PATHS-1:0] reader_slipped_i,     // slip shown at a UW
    input  logic [PATHS-1:0] reader_unchecked_i,   // slipped with no UW that showed it
    input  logic [PATHS-1:0] reader_unverified_i,
    output logic             verdict_in_o,         // some copy of the burst has its verdict
    output logic             give_up_o,
    output logic             slipped_o,
    output logic             unverified_o
);

  localparam int unsigned VERDICT_WIDTH = $clog2(VERDICT_SYMBOLS + 1);

  // ---------------------------------------------------------------------------
  // TIMER
  // ---------------------------------------------------------------------------
  // A copy's verdict comes one UW after its END. Once another copy's verdict is
  // in, a verdict still missing after VERDICT_SYMBOLS is given up, which ends
  // the wait before the next header of the path that is still delivering, and
  // so before the backstop. With no verdict in, the wait goes on as on one path,
  // and a first verdict after the limit starts it again, so the verdict of the
  // other path, one skew later, is still taken.
  logic [VERDICT_WIDTH-1:0] verdict_symbols_q;
  logic                     verdict_expired;
  logic [        PATHS-1:0] unknown_q;  // copies whose verdict was given up
  logic                     verdict_in;
  logic                     verdict_in_q;
  logic                     verdict_restart;

  assign verdict_expired = verdict_symbols_q == VERDICT_WIDTH'(VERDICT_SYMBOLS);
  assign verdict_restart = verdict_expired && verdict_in && !verdict_in_q;
  assign give_up_o       = verdict_expired && verdict_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_symbols_q <= '0;
      verdict_in_q      <= 1'b0;
      unknown_q         <= '0;
    end else begin
      verdict_in_q <= verdict_in;
      if (end_i || verdict_restart) begin
        verdict_symbols_q <= '0;
      end else if (wait_i && symbol_i && !verdict_expired) begin
        verdict_symbols_q <= verdict_symbols_q + 1'b1;
      end
      if (open_i) begin
        unknown_q <= '0;
      end else if (wait_i) begin
        unknown_q <= unknown_q | copy_cut_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VOTE
  // ---------------------------------------------------------------------------
  // Suppliers vote, and once a supplier's verdict is given up the other copy's
  // verdict decides, with none the burst is taken as slipped. A slip shown at a
  // UW wins, then a verified copy. A slip given with no UW to show it (blocked
  // UW, restart) loses to a verified copy, because its bytes were weighed by the
  // same short-window Es/N0 that failed the quality rule.
  logic [PATHS-1:0] witness;  // copies with a verdict that stands
  logic [PATHS-1:0] voter;
  logic [PATHS-1:0] verified;

  assign witness = part_i & reader_done_i & reader_verdict_i & ~unknown_q;
  assign verdict_in = |(part_i & reader_done_i & reader_verdict_i);
  assign voter = (unknown_q != '0) ? witness : (supplier_i & reader_done_i & reader_verdict_i);
  assign verified = voter & ~reader_slipped_i & ~reader_unchecked_i & ~reader_unverified_i;
  assign slipped_o = ((unknown_q != '0) && (witness == '0)) || |(voter & reader_slipped_i)
      || ((verified == '0) && |(voter & reader_unchecked_i));
  assign unverified_o = (verified == '0) && |(voter & reader_unverified_i);
  assign verdict_in_o = verdict_in;

endmodule
