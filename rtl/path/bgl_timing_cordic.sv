// Sequential vectoring CORDIC, one micro-rotation per cycle, angle of (x, y).
module bgl_timing_cordic #(
    parameter int unsigned DATA_WIDTH  = 32,
    parameter int unsigned ANGLE_WIDTH = 20,
    parameter int unsigned ITERATIONS  = 18
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          start_i,
    input  logic signed [ DATA_WIDTH-1:0] x_i,
    input  logic signed [ DATA_WIDTH-1:0] y_i,
    output logic                          busy_o,
    output logic                          done_o,
    output logic        [ANGLE_WIDTH-1:0] angle_o
);

  localparam int unsigned STEP_WIDTH = $clog2(ITERATIONS + 1);

  // round(atan(2**-i) / (2*pi) * 2**20), i = 0..19
  localparam logic [19:0] ATAN_TABLE[20] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5,
      20'd3,
      20'd1,
      20'd1,
      20'd0
  };

  logic signed [ DATA_WIDTH-1:0] x_q;
  logic signed [ DATA_WIDTH-1:0] y_q;
  logic        [ANGLE_WIDTH-1:0] z_q;
  logic        [ STEP_WIDTH-1:0] step_q;
  logic                          busy_q;

  logic signed [ DATA_WIDTH-1:0] x_shifted;
  logic signed [ DATA_WIDTH-1:0] y_shifted;
  logic        [ANGLE_WIDTH-1:0] atan_step;
  logic                          last_step;

  // MICRO-ROTATION
  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> step_q;
  assign atan_step = ANGLE_WIDTH'(ATAN_TABLE[step_q] >> (20 - ANGLE_WIDTH));
  assign last_step = (step_q == STEP_WIDTH'(ITERATIONS - 1));

  // Inputs in the left half-plane are turned by pi first, so the iterations
  // only have to cover +-pi/2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (clear_i) begin
        busy_q <= 1'b0;
        step_q <= '0;
      end else if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (last_step) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      if (x_i < 0) begin
        x_q <= -x_i;
        y_q <= -y_i;
        z_q <= ANGLE_WIDTH'(1) << (ANGLE_WIDTH - 1);
      end else begin
        x_q <= x_i;
        y_q <= y_i;
        z_q <= '0;
      end
    end else if (busy_q) begin
      if (y_q < 0) begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - atan_step;
      end else begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + atan_step;
      end
    end
  end

  assign busy_o  = busy_q;
  assign angle_o = z_q;

endmodule
