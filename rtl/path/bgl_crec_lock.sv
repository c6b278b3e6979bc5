// Carrier lock detector on the mean of cos(M * error) with separate enter and leave counts.
module bgl_crec_lock
  import bgl_pkg::*;
#(
    parameter int unsigned TERM_WIDTH  = 16,  // cosine, Q1.15
    parameter int unsigned WINDOW_LOG2 = 5
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [          15:0] threshold_i,
    input  logic        [           3:0] enter_i,
    input  logic        [           3:0] leave_i,
    input  logic                         clear_i,
    input  logic                         term_valid_i,
    input  logic signed [TERM_WIDTH-1:0] term_i,
    output logic                         lock_o,
    output logic                         steady_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_WIDTH = TERM_WIDTH + WINDOW_LOG2;
  localparam int unsigned RUN_WIDTH = 4;
  localparam int unsigned HISTORY_WINDOWS = 8;
  localparam int unsigned STEADY_WINDOWS = 6;
  localparam int unsigned HISTORY_COUNT_WIDTH = $clog2(HISTORY_WINDOWS + 1);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic        [        WINDOW_LOG2-1:0] term_count_q;
  logic signed [          SUM_WIDTH-1:0] sum_q;
  logic signed [          SUM_WIDTH-1:0] sum_next;
  logic signed [          SUM_WIDTH-1:0] limit;
  logic                                  window_done;
  logic                                  above;
  logic        [          RUN_WIDTH-1:0] enter_windows;
  logic        [          RUN_WIDTH-1:0] leave_windows;
  logic        [          RUN_WIDTH-1:0] run_q;
  logic                                  lock_q;
  logic        [    HISTORY_WINDOWS-1:0] history_q;  // window verdicts, newest in bit 0
  logic        [HISTORY_COUNT_WIDTH-1:0] history_count;

  // ---------------------------------------------------------------------------
  // WINDOW SUM
  // ---------------------------------------------------------------------------
  assign sum_next    = sum_q + SUM_WIDTH'(term_i);
  assign limit       = SUM_WIDTH'(signed'(threshold_i)) <<< WINDOW_LOG2;
  assign window_done = term_valid_i && (term_count_q == '1);
  assign above       = sum_next >= limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_count_q <= '0;
      sum_q        <= '0;
    end else if (clear_i) begin
      term_count_q <= '0;
      sum_q        <= '0;
    end else if (term_valid_i) begin
      term_count_q <= term_count_q + 1'b1;
      sum_q        <= window_done ? '0 : sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // HYSTERESIS
  // ---------------------------------------------------------------------------
  // A run counts consecutive windows on the other side of the threshold from
  // the present state. A setting of 0 acts as 1.
  assign enter_windows = (enter_i == '0) ? RUN_WIDTH'(1) : enter_i;
  assign leave_windows = (leave_i == '0) ? RUN_WIDTH'(1) : leave_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= '0;
      lock_q <= 1'b0;
    end else if (clear_i) begin
      run_q  <= '0;
      lock_q <= 1'b0;
    end else if (window_done) begin
      if (above == lock_q) begin
        run_q <= '0;
      end else if (run_q + 1'b1 >= (lock_q ? leave_windows : enter_windows)) begin
        run_q  <= '0;
        lock_q <= !lock_q;
      end else begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STEADY LOCK
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (window_done) begin
      history_q <= {history_q[HISTORY_WINDOWS-2:0], above};
    end
  end

  always_comb begin
    history_count = '0;
    for (int unsigned index = 0; index < HISTORY_WINDOWS; index++) begin
      history_count = history_count + HISTORY_COUNT_WIDTH'(history_q[index]);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign lock_o   = lock_q;
  assign steady_o = lock_q && (history_count >= HISTORY_COUNT_WIDTH'(STEADY_WINDOWS));

endmodule
