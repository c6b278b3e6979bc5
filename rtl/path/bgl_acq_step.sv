// FCW step to the carrier loop, sent when the first re-derotated symbol reaches it.
module bgl_acq_step
  import bgl_pkg::*;
#(
    // sample valids and then cycles from an FCW move to its step
    parameter int unsigned STEP_DELAY_SAMPLES = 0,
    parameter int unsigned STEP_DELAY_CYCLES  = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        sample_valid_i,
    input  logic signed [FCW_WIDTH-1:0] fcw_i,           // present derotator FCW
    input  logic signed [FCW_WIDTH-1:0] next_fcw_i,
    input  logic                        fcw_move_i,      // next_fcw_i differs and is loaded
    input  logic                        reseed_i,
    output logic signed [FCW_WIDTH-1:0] credited_fcw_o,  // FCW the loop integrator is relative to
    output logic                        step_valid_o,
    output logic signed [FCW_WIDTH-1:0] step_o
);

  localparam int unsigned STEP_SAMPLES_WIDTH = $clog2(STEP_DELAY_SAMPLES + 2);
  localparam int unsigned STEP_CYCLES_WIDTH = $clog2(STEP_DELAY_CYCLES + 2);

  // The step must reach carrier recovery with the symbol centred on the first
  // sample derotated with the new FCW, so it waits for a number of samples and
  // then of pipeline cycles. A move in that time starts the wait again, and the
  // step is then the FCW change since the last one sent, so one step is out at
  // a time. A reseed clears the integrator, so its own move and any waiting
  // step are dropped.
  logic                          step_pending_q;
  logic [STEP_SAMPLES_WIDTH-1:0] step_samples_q;
  logic [ STEP_CYCLES_WIDTH-1:0] step_cycles_q;
  logic                          step_due;

  assign step_due = step_pending_q && (step_samples_q == '0) && (step_cycles_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
      credited_fcw_o <= '0;
      step_samples_q <= '0;
      step_cycles_q  <= '0;
      step_valid_o   <= 1'b0;
      step_o         <= '0;
    end else begin
      step_valid_o <= 1'b0;
      if (reseed_i) begin
        step_pending_q <= 1'b0;
        credited_fcw_o <= next_fcw_i;
      end else if (fcw_move_i) begin
        step_pending_q <= 1'b1;
        step_samples_q <= STEP_SAMPLES_WIDTH'(STEP_DELAY_SAMPLES);
        step_cycles_q  <= STEP_CYCLES_WIDTH'(STEP_DELAY_CYCLES);
      end else if (step_due) begin
        step_pending_q <= 1'b0;
        credited_fcw_o <= fcw_i;
        step_valid_o   <= (fcw_i != credited_fcw_o);
        step_o         <= fcw_i - credited_fcw_o;
      end else if (step_pending_q && step_samples_q != '0) begin
        if (sample_valid_i) begin
          step_samples_q <= step_samples_q - 1'b1;
        end
      end else if (step_pending_q) begin
        step_cycles_q <= step_cycles_q - 1'b1;
      end
    end
  end

endmodule
