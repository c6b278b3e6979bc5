// Proof harness of bgl_fifo: any pushed entry leaves once, in order and unchanged.
module bgl_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i       // follow the entry pushed in this cycle
);

  localparam int unsigned CNT_WIDTH = $clog2(DEPTH + 1);

  logic                 in_ready;
  logic                 out_valid;
  logic [    WIDTH-1:0] out_data;
  logic [CNT_WIDTH-1:0] count;

  bgl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // TRACKED ENTRY
  logic                 push;
  logic                 pop;
  logic                 tracked_q;
  logic [    WIDTH-1:0] tracked_data_q;
  logic [CNT_WIDTH-1:0] ahead_q;  // entries to leave before it

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else if (!tracked_q) begin
      if (push && track_i) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= in_data_i;
        ahead_q        <= count - CNT_WIDTH'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (count <= CNT_WIDTH'(DEPTH));
      assert (out_valid == (count != '0));
      assert (in_ready == (count != CNT_WIDTH'(DEPTH)));
      assert (!(push && (count == CNT_WIDTH'(DEPTH))));
      if (tracked_q) begin
        assert (ahead_q < count);
        if (pop && (ahead_q == '0)) begin
          assert (out_data == tracked_data_q);
        end
      end
    end
  end

  logic                 past_valid_q = 1'b0;
  logic                 past_push_q;
  logic                 past_pop_q;
  logic [CNT_WIDTH-1:0] past_count_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_push_q  <= push;
    past_pop_q   <= pop;
    past_count_q <= count;
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (count == past_count_q + CNT_WIDTH'(past_push_q) - CNT_WIDTH'(past_pop_q));
    end
  end

endmodule
