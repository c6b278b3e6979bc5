// Stale age of the offset store: the age at which the prediction's error bound reaches half the warm window.
module bgl_store_limit
  import bgl_pkg::*;
#(
    parameter int unsigned ERROR_WIDTH = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [  FCW_WIDTH-2:0] half_window_i,  // SEARCH_WINDOW / 2
    input  logic [ERROR_WIDTH-1:0] freq_error_i,
    input  logic [ERROR_WIDTH-1:0] drift_error_i,
    output logic                   limit_ready_o,  // a limit has been computed since reset
    output logic [ TICK_WIDTH-1:0] limit_o,
    output logic [ERROR_WIDTH-1:0] freq_error_o,   // operands of limit_o
    output logic [ERROR_WIDTH-1:0] drift_error_o
);

  localparam int unsigned HALF_WIDTH = FCW_WIDTH - 1;
  localparam int unsigned DIVIDEND_WIDTH = FCW_WIDTH + DRIFT_FRAC_BITS;

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  // A run starts whenever the registers differ from the operands of the last
  // run, and the limit in use holds until the run ends.
  logic [ HALF_WIDTH-1:0] half_window_q;
  logic [ERROR_WIDTH-1:0] freq_error_q;
  logic [ERROR_WIDTH-1:0] drift_error_q;
  logic                   changed;
  logic                   busy_q;
  logic                   launch_q;
  logic                   divide_done;

  assign changed = {half_window_i, freq_error_i, drift_error_i} !=
      {half_window_q, freq_error_q, drift_error_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      launch_q      <= 1'b0;
      half_window_q <= '0;
      freq_error_q  <= '0;
      drift_error_q <= '0;
    end else begin
      launch_q <= 1'b0;
      if (!busy_q && (changed || !limit_ready_o)) begin
        busy_q        <= 1'b1;
        launch_q      <= 1'b1;
        half_window_q <= half_window_i;
        freq_error_q  <= freq_error_i;
        drift_error_q <= drift_error_i;
      end else if (divide_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DIVISION
  // ---------------------------------------------------------------------------
  // The bound fe + floor(de * age / 2**16) reaches the half window H at
  // age = ceil((H - fe) * 2**16 / de), taken as floor(((H - fe) * 2**16 + de - 1) / de).
  // The low 16 bits of (H - fe) * 2**16 are zero, so adding de - 1 is a concatenation.
  logic [    HALF_WIDTH-1:0] margin;
  logic                      no_margin;  // fe >= H, stale at any age
  logic [   ERROR_WIDTH-1:0] drift_error_minus_one;
  logic [DIVIDEND_WIDTH-1:0] quotient;

  assign no_margin = (half_window_q[HALF_WIDTH-1:ERROR_WIDTH] == '0) &&
      (freq_error_q >= half_window_q[ERROR_WIDTH-1:0]);
  assign margin = half_window_q - HALF_WIDTH'(freq_error_q);
  assign drift_error_minus_one = drift_error_q - 1'b1;

  bgl_seq_divider #(
      .DIVIDEND_WIDTH(DIVIDEND_WIDTH),
      .DIVISOR_WIDTH (ERROR_WIDTH)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (launch_q),
      .dividend_i({1'b0, margin, drift_error_minus_one}),
      .divisor_i (drift_error_q),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  // ---------------------------------------------------------------------------
  // LIMIT
  // ---------------------------------------------------------------------------
  // A quotient past 32 bits, a zero drift error included, saturates at the
  // largest age, so the sticky stale flag still catches the age before it wraps.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_ready_o <= 1'b0;
      limit_o       <= '0;
      freq_error_o  <= '0;
      drift_error_o <= '0;
    end else if (divide_done) begin
      limit_ready_o <= 1'b1;
      freq_error_o  <= freq_error_q;
      drift_error_o <= drift_error_q;
      if (no_margin) begin
        limit_o <= '0;
      end else if (quotient[DIVIDEND_WIDTH-1:TICK_WIDTH] != '0) begin
        limit_o <= '1;
      end else begin
        limit_o <= quotient[TICK_WIDTH-1:0];
      end
    end
  end

endmodule
