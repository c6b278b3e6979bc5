// Gray hard decisions with a log-likelihood reliability and erasure, and per-payload M2M4 Es/N0.
module bgl_demapper
  import bgl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  demap_cfg_t                       cfg_i,
    input  logic                             acq_demap_restart_i,
    input  logic                             symbol_valid_i,
    input  carrier_symbol_t                  symbol_i,
    output logic                             demap_fs_valid_o,
    output demap_symbol_t                    demap_fs_symbol_o,
    output logic                             demap_fs_esn0_valid_o,
    output logic signed     [ESN0_WIDTH-1:0] demap_fs_esn0_o,
    output logic            [           3:0] saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned DISTANCE_WIDTH = PHASE_WIDTH - 1;  // 0 to pi/2
  localparam int unsigned LOG_FRACTION = 11;
  localparam int unsigned LOG_SINE_WIDTH = 15;  // -log2 of the sine, Q4.11
  localparam int unsigned LOG_DISTANCE_WIDTH = 18;  // log2 of the distance, signed Q6.11
  localparam int unsigned WEIGHT_WIDTH = 18;  // log2 of the path weight, signed Q6.11
  localparam int unsigned WEIGHTED_WIDTH = 20;
  localparam int unsigned REL_SHIFT = LOG_FRACTION - 3;  // reliability LSB is 1/8 doubling
  localparam int unsigned SQUARE_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned POWER_WIDTH = 16;  // r^2 / 2**15
  localparam int unsigned POWER_SHIFT = 15;
  localparam int unsigned SYMBOLS_WIDTH = 15;  // payload symbols counted, saturating
  localparam int unsigned SUM2_WIDTH = POWER_WIDTH + SYMBOLS_WIDTH;
  localparam int unsigned SUM4_WIDTH = 2 * POWER_WIDTH + SYMBOLS_WIDTH;
  localparam int unsigned SUM4_LOW_WIDTH = 24;
  localparam int unsigned SUM4_HIGH_WIDTH = SUM4_WIDTH - SUM4_LOW_WIDTH;

  typedef struct packed {
    seq_t                      seq;
    logic                      blocked;
    logic                      unconfirmed;
    section_e                  section;
    mod_e                      modulation;
    logic [2:0]                bits;
    logic [DISTANCE_WIDTH-1:0] distance;
    logic [7:0]                error_index;         // |e| in pi/512 steps
    logic [1:0]                slot;
    logic                      magnitude_zero;
    logic [3:0]                magnitude_exponent;
    logic [7:0]                magnitude_index;
    logic [PHASE_WIDTH-1:0]    phase;
    logic [SAMPLE_WIDTH-1:0]   magnitude;
  } decision_t;

  typedef struct packed {
    seq_t                                 seq;
    logic                                 blocked;
    logic                                 unconfirmed;
    section_e                             section;
    mod_e                                 modulation;
    logic [2:0]                           bits;
    logic [1:0]                           slot;
    logic                                 magnitude_zero;
    logic signed [LOG_DISTANCE_WIDTH-1:0] log_distance;
    logic [PHASE_WIDTH-1:0]               phase;
    logic [SAMPLE_WIDTH-1:0]              magnitude;
  } boundary_t;

  typedef struct packed {
    seq_t                             seq;
    logic                             blocked;
    logic                             unconfirmed;
    section_e                         section;
    mod_e                             modulation;
    logic [2:0]                       bits;
    logic                             magnitude_zero;
    logic signed [WEIGHTED_WIDTH-1:0] weighted;
    logic [QUALITY_WIDTH-1:0]         quality;
    logic                             quality_valid;
    logic [PHASE_WIDTH-1:0]           phase;
    logic [SAMPLE_WIDTH-1:0]          magnitude;
  } product_t;

  // M2M4 pipeline flags
  typedef struct packed {
    logic take;         // payload symbol, not blocked
    logic section_end;  // first symbol after a payload section
  } moment_flags_t;

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  // The point index is the phase rounded to 2*pi/M; QPSK sits on multiples of pi/2, so every
  // modulation uses the same rule. The distance is the angle to the nearest boundary and e the
  // angle to the decided point.
  localparam logic [DISTANCE_WIDTH-1:0] QUARTER_TURN = DISTANCE_WIDTH'(1) << (PHASE_WIDTH - 2);

  function automatic logic [4:0] leading_zeros(logic [SAMPLE_WIDTH-1:0] value);
    logic [4:0] zeros;
    zeros = 5'(SAMPLE_WIDTH);
    for (int unsigned i = 0; i < SAMPLE_WIDTH; i++) begin
      if (value[i]) begin
        zeros = 5'(SAMPLE_WIDTH - 1 - i);
      end
    end
    return zeros;
  endfunction

  logic        [               1:0] log2m;
  logic        [   PHASE_WIDTH-1:0] half_sector;
  logic        [   PHASE_WIDTH-1:0] index_phase;
  logic        [               2:0] index;
  logic        [               2:0] gray;
  logic signed [DISTANCE_WIDTH-1:0] error;
  logic        [DISTANCE_WIDTH-1:0] error_size;
  logic        [               4:0] magnitude_zeros;
  logic        [               7:0] magnitude_index;
  logic        [               1:0] slot_q;
  decision_t                        decision;
  decision_t                        decision_q;
  logic        [               3:0] valid_q;

  assign log2m       = (symbol_i.modulation == MOD_RSVD) ? 2'd3 : 2'(symbol_i.modulation) + 2'd1;
  assign half_sector = PHASE_WIDTH'(1) << (4'(PHASE_WIDTH - 1) - 4'(log2m));
  assign index_phase = symbol_i.phase + half_sector;
  assign index       = 3'(index_phase >> (5'(PHASE_WIDTH) - 5'(log2m)));
  assign gray        = index ^ (index >> 1);

  always_comb begin
    unique case (log2m)
      2'd1:    error = DISTANCE_WIDTH'(signed'(symbol_i.phase[PHASE_WIDTH-2:0]));
      2'd2:    error = DISTANCE_WIDTH'(signed'(symbol_i.phase[PHASE_WIDTH-3:0]));
      default: error = DISTANCE_WIDTH'(signed'(symbol_i.phase[PHASE_WIDTH-4:0]));
    endcase
  end

  // |e| of BPSK reaches a quarter turn, which is one above the signed range
  assign error_size = error[DISTANCE_WIDTH-1] ? DISTANCE_WIDTH'(-error) : DISTANCE_WIDTH'(error);
  assign magnitude_zeros = leading_zeros(symbol_i.magnitude);
  assign magnitude_index = 8'((symbol_i.magnitude << magnitude_zeros) >> (SAMPLE_WIDTH - 9));

  always_comb begin
    decision.seq = symbol_i.seq;
    decision.blocked = symbol_i.blocked;
    decision.unconfirmed = symbol_i.unconfirmed;
    decision.section = symbol_i.section;
    decision.modulation = symbol_i.modulation;
    decision.bits = gray << (2'd3 - log2m);
    decision.error_index = (error_size >= QUARTER_TURN) ? 8'd255 : error_size[PHASE_WIDTH-3-:8];
    decision.slot = slot_q;
    decision.magnitude_zero = (symbol_i.magnitude == '0);
    decision.magnitude_exponent = 4'(5'(SAMPLE_WIDTH - 1) - magnitude_zeros);
    decision.magnitude_index = magnitude_index;
    decision.phase = symbol_i.phase;
    decision.magnitude = symbol_i.magnitude;
    if (error >= 0) begin
      decision.distance = DISTANCE_WIDTH'(half_sector) - DISTANCE_WIDTH'(error);
    end else begin
      decision.distance = DISTANCE_WIDTH'(half_sector) + DISTANCE_WIDTH'(error);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      slot_q  <= '0;
    end else begin
      valid_q <= {valid_q[2:0], symbol_valid_i};
      if (symbol_valid_i) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      decision_q <= decision;
    end
  end

  // ---------------------------------------------------------------------------
  // LOG DISTANCE
  // ---------------------------------------------------------------------------
  // log2 of r * sin(distance), the euclidean distance to the boundary; the sine is taken at the
  // midpoints of pi/512 steps
  logic      [               7:0] sine_address;
  logic      [LOG_SINE_WIDTH-1:0] log_sine;
  logic      [  LOG_FRACTION-1:0] magnitude_fraction;
  boundary_t                      boundary_q;

  assign sine_address = (decision_q.distance >= QUARTER_TURN) ? 8'd255 :
      decision_q.distance[PHASE_WIDTH-3-:8];

  bgl_demap_logsin_rom u_log_sine_rom (
      .addr_i    (sine_address),
      .log_sine_o(log_sine)
  );

  bgl_demap_log2_rom u_magnitude_log2_rom (
      .addr_i(decision_q.magnitude_index),
      .log2_o(magnitude_fraction)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      boundary_q.seq <= decision_q.seq;
      boundary_q.blocked <= decision_q.blocked;
      boundary_q.unconfirmed <= decision_q.unconfirmed;
      boundary_q.section <= decision_q.section;
      boundary_q.modulation <= decision_q.modulation;
      boundary_q.bits <= decision_q.bits;
      boundary_q.slot <= decision_q.slot;
      boundary_q.magnitude_zero <= decision_q.magnitude_zero;
      boundary_q.log_distance   <= LOG_DISTANCE_WIDTH'({decision_q.magnitude_exponent,
                                                        magnitude_fraction}) -
          LOG_DISTANCE_WIDTH'(log_sine);
      boundary_q.phase <= decision_q.phase;
      boundary_q.magnitude <= decision_q.magnitude;
    end
  end

  // ---------------------------------------------------------------------------
  // RUNNING ESTIMATE AND WEIGHT
  // ---------------------------------------------------------------------------
  // log2 of sin(pi/M), so that the weighted value is the log-likelihood ratio of the nearest
  // boundary
  localparam logic signed [WEIGHTED_WIDTH-1:0] SPACING_QPSK = WEIGHTED_WIDTH'(-1024);
  localparam logic signed [WEIGHTED_WIDTH-1:0] SPACING_8PSK = WEIGHTED_WIDTH'(-2839);

  logic signed [  WEIGHT_WIDTH-1:0] weight;
  logic        [ QUALITY_WIDTH-1:0] quality;
  logic                             quality_valid;
  logic                             quality_saturate;
  logic signed [WEIGHTED_WIDTH-1:0] spacing;
  product_t                         product_q;

  bgl_demap_quality #(
      .WEIGHT_WIDTH(WEIGHT_WIDTH)
  ) u_quality (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .restart_i           (acq_demap_restart_i),
      .symbol_valid_i      (valid_q[0]),
      .symbol_take_i       (!decision_q.blocked),
      .symbol_slot_i       (decision_q.slot),
      .symbol_magnitude_i  (decision_q.magnitude),
      .symbol_error_index_i(decision_q.error_index),
      .read_slot_i         (boundary_q.slot),
      .weight_o            (weight),
      .quality_o           (quality),
      .quality_valid_o     (quality_valid),
      .saturate_o          (quality_saturate)
  );

  always_comb begin
    unique case (boundary_q.modulation)
      MOD_BPSK: spacing = '0;
      MOD_QPSK: spacing = SPACING_QPSK;
      default:  spacing = SPACING_8PSK;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      product_q.seq <= boundary_q.seq;
      product_q.blocked <= boundary_q.blocked;
      product_q.unconfirmed <= boundary_q.unconfirmed;
      product_q.section <= boundary_q.section;
      product_q.modulation <= boundary_q.modulation;
      product_q.bits <= boundary_q.bits;
      product_q.magnitude_zero <= boundary_q.magnitude_zero;
      product_q.weighted       <= WEIGHTED_WIDTH'(boundary_q.log_distance) +
          WEIGHTED_WIDTH'(weight) + spacing;
      product_q.quality <= quality;
      product_q.quality_valid <= quality_valid;
      product_q.phase <= boundary_q.phase;
      product_q.magnitude <= boundary_q.magnitude;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // The reliability is 128 + 8 log2 of the log-likelihood ratio; a zero magnitude has no log and
  // takes the lowest code.
  logic signed [REL_WIDTH-1:0] reliability_rounded;
  logic                        reliability_clipped;
  logic        [REL_WIDTH-1:0] reliability;
  logic                        reliability_saturated;
  logic                        erased;

  bgl_round_sat #(
      .IN_WIDTH (WEIGHTED_WIDTH),
      .OUT_WIDTH(REL_WIDTH),
      .SHIFT    (REL_SHIFT)
  ) u_round_reliability (
      .value_i    (product_q.weighted),
      .value_o    (reliability_rounded),
      .saturated_o(reliability_clipped)
  );

  assign reliability = product_q.magnitude_zero ? '0 :
      {~reliability_rounded[REL_WIDTH-1], reliability_rounded[REL_WIDTH-2:0]};
  assign reliability_saturated = product_q.magnitude_zero || reliability_clipped;
  assign erased = product_q.blocked || product_q.unconfirmed ||
      (reliability < cfg_i.erase_threshold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demap_fs_valid_o <= 1'b0;
    end else begin
      demap_fs_valid_o <= valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      demap_fs_symbol_o.seq           <= product_q.seq;
      demap_fs_symbol_o.blocked       <= product_q.blocked;
      demap_fs_symbol_o.erased        <= erased;
      demap_fs_symbol_o.section       <= product_q.section;
      demap_fs_symbol_o.modulation    <= product_q.modulation;
      demap_fs_symbol_o.bits          <= product_q.bits;
      demap_fs_symbol_o.reliability   <= reliability;
      demap_fs_symbol_o.quality       <= product_q.quality;
      demap_fs_symbol_o.quality_valid <= product_q.quality_valid;
      demap_fs_symbol_o.phase         <= product_q.phase;
      demap_fs_symbol_o.magnitude     <= product_q.magnitude;
    end
  end

  // ---------------------------------------------------------------------------
  // M2M4 MOMENTS
  // ---------------------------------------------------------------------------
  // Sums run over the non-blocked symbols of a payload section; the first symbol of any other
  // section closes it. The fourth-power sum is split in two halves over two cycles.
  logic                                             in_payload_q;
  moment_flags_t                                    moment_flags;
  moment_flags_t                                    square_flags_q;
  moment_flags_t                                    power_flags_q;
  moment_flags_t                                    fourth_flags_q;
  moment_flags_t                                    carry_flags_q;
  logic          [                SQUARE_WIDTH-1:0] square_q;
  // sign bit of a non-negative value
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed   [                   POWER_WIDTH:0] power_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             power_saturated;
  logic          [                 POWER_WIDTH-1:0] power_q;
  logic          [               2*POWER_WIDTH-1:0] fourth_q;
  logic          [                  SUM2_WIDTH-1:0] sum2_q;
  logic          [              SUM4_LOW_WIDTH-1:0] sum4_low_q;
  logic          [             SUM4_HIGH_WIDTH-1:0] sum4_high_q;
  logic                                             sum4_carry_q;
  logic          [2*POWER_WIDTH-SUM4_LOW_WIDTH-1:0] fourth_high_q;
  logic          [               SYMBOLS_WIDTH-1:0] symbols_q;
  logic                                             power_take;
  logic          [                SUM4_LOW_WIDTH:0] sum4_low_next;
  // watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             esn0_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             esn0_saturate;
  logic                                             moments_saturate_q;

  assign moment_flags.take        = (symbol_i.section == SEC_PAYLOAD) && !symbol_i.blocked;
  assign moment_flags.section_end = in_payload_q && (symbol_i.section != SEC_PAYLOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_payload_q <= 1'b0;
    end else if (symbol_valid_i) begin
      in_payload_q <= (symbol_i.section == SEC_PAYLOAD);
    end
  end

  // stage 1: square
  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      square_flags_q <= moment_flags;
      square_q       <= symbol_i.magnitude * symbol_i.magnitude;
    end
  end

  // stage 2: scale
  bgl_round_sat #(
      .IN_WIDTH (SQUARE_WIDTH + 1),
      .OUT_WIDTH(POWER_WIDTH + 1),
      .SHIFT    (POWER_SHIFT)
  ) u_round_power (
      .value_i    ({1'b0, square_q}),
      .value_o    (power_rounded),
      .saturated_o(power_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      power_flags_q <= square_flags_q;
      power_q       <= POWER_WIDTH'(power_rounded);
    end
  end

  // stage 3: fourth power and second-moment sum; the count saturates and stops the sums
  assign power_take = valid_q[1] && power_flags_q.take && (symbols_q != '1);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      fourth_flags_q.take        <= power_take;
      fourth_flags_q.section_end <= power_flags_q.section_end;
      fourth_q                   <= power_q * power_q;
    end
  end

  // stage 4: low half of the fourth-moment sum
  assign sum4_low_next = {1'b0, sum4_low_q} + (SUM4_LOW_WIDTH + 1)'(fourth_q[SUM4_LOW_WIDTH-1:0]);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      carry_flags_q <= fourth_flags_q;
      fourth_high_q <= fourth_q[2*POWER_WIDTH-1:SUM4_LOW_WIDTH];
    end
  end

  // stage 5 closes the section with the high half in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum2_q       <= '0;
      symbols_q    <= '0;
      sum4_low_q   <= '0;
      sum4_carry_q <= 1'b0;
      sum4_high_q  <= '0;
    end else if (valid_q[3] && carry_flags_q.section_end) begin
      sum2_q       <= '0;
      symbols_q    <= '0;
      sum4_low_q   <= '0;
      sum4_carry_q <= 1'b0;
      sum4_high_q  <= '0;
    end else begin
      if (power_take) begin
        sum2_q    <= sum2_q + SUM2_WIDTH'(power_q);
        symbols_q <= symbols_q + 1'b1;
      end
      if (valid_q[2] && fourth_flags_q.take) begin
        sum4_low_q   <= sum4_low_next[SUM4_LOW_WIDTH-1:0];
        sum4_carry_q <= sum4_low_next[SUM4_LOW_WIDTH];
      end else if (valid_q[3]) begin
        sum4_carry_q <= 1'b0;
      end
      if (valid_q[3] && carry_flags_q.take) begin
        sum4_high_q <= sum4_high_q + SUM4_HIGH_WIDTH'(fourth_high_q) + SUM4_HIGH_WIDTH'(sum4_carry_q);
      end
    end
  end

  bgl_demap_esn0 #(
      .SUM2_WIDTH   (SUM2_WIDTH),
      .SUM4_WIDTH   (SUM4_WIDTH),
      .SYMBOLS_WIDTH(SYMBOLS_WIDTH)
  ) u_esn0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (valid_q[3] && carry_flags_q.section_end),
      .sum2_i      (sum2_q),
      .sum4_i      ({sum4_high_q, sum4_low_q}),
      .count_i     (symbols_q),
      .busy_o      (esn0_busy),
      .esn0_valid_o(demap_fs_esn0_valid_o),
      .esn0_o      (demap_fs_esn0_o),
      .saturate_o  (esn0_saturate)
  );

  // ---------------------------------------------------------------------------
  // SATURATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moments_saturate_q <= 1'b0;
      saturate_o         <= '0;
    end else begin
      moments_saturate_q <= valid_q[0] && square_flags_q.take && power_saturated;
      saturate_o[0]      <= valid_q[2] && !product_q.blocked && reliability_saturated;
      saturate_o[1]      <= moments_saturate_q;
      saturate_o[2]      <= esn0_saturate;
      saturate_o[3]      <= quality_saturate;
    end
  end

endmodule
