// Proof harness of bgl_rs_decoder: codewords leave in order with their k data bytes, in time.
module bgl_rs_decoder_formal
  import bgl_pkg::*;
#(
    parameter int unsigned MAX_N      = 4,    // longest code driven
    parameter bit          READY_HIGH = 1'b0  // output never stalled
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       cw_valid_i,
    input logic [7:0] data_i,
    input logic       erased_i,
    input logic       frame_first_i,
    input logic [7:0] n_i,
    input logic [5:0] p_i,
    input logic       out_ready_i,
    input logic       track_i         // follow the codeword completed in this cycle
);

  // ---------------------------------------------------------------------------
  // INPUT STREAM
  // ---------------------------------------------------------------------------
  logic           cw_ready;
  cw_beat_t       cw;
  logic     [7:0] index_q;  // byte of the codeword being sent
  logic     [7:0] n_q;
  logic     [5:0] p_q;
  logic           frame_first_q;
  logic     [7:0] erasures_q;
  logic           cw_take;

  // code and frame flag chosen at byte 0 and held for the codeword
  always_comb begin
    cw             = '0;
    cw.data        = data_i;
    cw.erased      = erased_i;
    cw.n           = (index_q == '0) ? n_i : n_q;
    cw.p           = (index_q == '0) ? p_i : p_q;
    cw.frame_first = (index_q == '0) ? frame_first_i : frame_first_q;
    cw.cw_first    = (index_q == '0);
    cw.cw_last     = (index_q == cw.n - 1'b1);
  end

  assign cw_take = cw_valid_i && cw_ready;

  always_comb begin
    if (cw_valid_i) begin
      assume (cw.p >= 6'(MIN_PARITY));
      assume (8'(cw.p) < cw.n);
      assume (cw.n <= 8'(MAX_N));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (cw_take) begin
      index_q <= cw.cw_last ? '0 : index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cw_take && cw.cw_first) begin
      n_q           <= cw.n;
      p_q           <= cw.p;
      frame_first_q <= cw.frame_first;
    end
  end

  // ---------------------------------------------------------------------------
  // DECODER
  // ---------------------------------------------------------------------------
  logic              out_valid;
  logic        [7:0] out_data;
  data_tuser_t       out_user;
  logic              out_last;
  logic              cw_done;
  logic              cw_failed;
  logic              cw_corrected;
  logic        [7:0] cw_erasures;

  bgl_rs_decoder u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cw_valid_i    (cw_valid_i),
      .cw_ready_o    (cw_ready),
      .cw_i          (cw),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready_i),
      .out_data_o    (out_data),
      .out_user_o    (out_user),
      .out_last_o    (out_last),
      .cw_done_o     (cw_done),
      .cw_failed_o   (cw_failed),
      .cw_corrected_o(cw_corrected),
      .cw_erasures_o (cw_erasures)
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
    if (READY_HIGH) begin
      assume (out_ready_i);
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKED CODEWORD
  // ---------------------------------------------------------------------------
  logic       tracked_q;
  logic [3:0] ahead_q;  // codewords to leave before it
  logic [3:0] in_flight_q;  // codewords taken whole and not yet left
  logic [7:0] k_q;
  logic [7:0] tracked_erasures_q;
  logic       tracked_frame_first_q;
  logic [7:0] age_q;  // edges since the one that took its last input byte
  logic [7:0] latency_q;  // bound on age_q at the first output byte
  logic       idle_q;  // nothing was in the decoder at its first byte
  logic       tracked_idle_q;
  logic [7:0] latency;
  logic [7:0] sent_q;  // data bytes of the leaving codeword already out
  logic [7:0] erasures;
  logic       push;
  logic       pop;
  logic       out_take;
  logic       head;  // the leaving codeword is the tracked one

  assign erasures = (cw.cw_first ? '0 : erasures_q) + 8'(cw.erased);
  assign push = cw_take && cw.cw_last;
  assign out_take = out_valid && out_ready_i;
  assign pop = out_take && out_last;
  assign head = tracked_q && (ahead_q == '0);

  // 16 + n + p + min(f, p) + p / 2 for a codeword entering an idle decoder
  assign latency = 8'd16 + cw.n + 8'(cw.p) + ((erasures < 8'(cw.p)) ? erasures : 8'(cw.p)) +
      8'(cw.p >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erasures_q            <= '0;
      idle_q                <= 1'b0;
      tracked_idle_q        <= 1'b0;
      latency_q             <= '0;
      tracked_q             <= 1'b0;
      ahead_q               <= '0;
      in_flight_q           <= '0;
      k_q                   <= '0;
      tracked_erasures_q    <= '0;
      tracked_frame_first_q <= 1'b0;
      age_q                 <= '0;
      sent_q                <= '0;
    end else begin
      if (cw_take) begin
        erasures_q <= erasures;
      end
      if (cw_take && cw.cw_first) begin
        idle_q <= (in_flight_q == '0) && !out_valid;
      end
      in_flight_q <= in_flight_q + 4'(push) - 4'(pop);
      if (out_take) begin
        sent_q <= out_last ? '0 : sent_q + 1'b1;
      end
      if (!tracked_q) begin
        if (push && track_i) begin
          tracked_q             <= 1'b1;
          ahead_q               <= in_flight_q - 4'(pop);
          k_q                   <= cw.n - 8'(cw.p);
          tracked_erasures_q    <= erasures;
          tracked_frame_first_q <= cw.frame_first;
          age_q                 <= 8'd1;
          latency_q             <= latency;
          tracked_idle_q        <= cw.cw_first ? ((in_flight_q == '0) && !out_valid) : idle_q;
        end
      end else begin
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        if (pop) begin
          if (ahead_q == '0) begin
            tracked_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic              past_valid_q = 1'b0;
  logic              past_stall_q;
  logic        [7:0] past_data_q;
  data_tuser_t       past_user_q;
  logic              past_last_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_stall_q <= out_valid && !out_ready_i;
    past_data_q  <= out_data;
    past_user_q  <= out_user;
    past_last_q  <= out_last;
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (in_flight_q <= 4'd12);
      if (out_valid) begin
        assert (in_flight_q != '0);
      end
      if (tracked_q) begin
        assert (ahead_q < in_flight_q);
      end

      // the tracked codeword leaves in its turn with exactly k bytes and its own status
      if (out_valid && head) begin
        assert (sent_q < k_q);
        assert (out_last == (sent_q == k_q - 1'b1));
        assert (out_user.erasures == tracked_erasures_q);
        assert (out_user.frame_first == tracked_frame_first_q);
      end

      // its first byte within the latency bound, when it found the decoder idle
      if (READY_HIGH && head && tracked_idle_q && sent_q == '0) begin
        assert (age_q <= latency_q);
      end
    end

    // AXI4-Stream: valid and payload held until taken
    if (rst_ni && past_valid_q && past_stall_q) begin
      assert (out_valid);
      assert (out_data == past_data_q && out_user == past_user_q && out_last == past_last_q);
    end
  end

endmodule
