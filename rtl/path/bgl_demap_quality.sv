// Running Es/N0 and likelihood weight of one path from leaky sums over about 64 symbols.
module bgl_demap_quality
  import bgl_pkg::*;
#(
    parameter int unsigned WEIGHT_WIDTH = 18
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            restart_i,
    input  logic                            symbol_valid_i,
    input  logic                            symbol_take_i,
    input  logic        [              1:0] symbol_slot_i,
    input  logic        [ SAMPLE_WIDTH-1:0] symbol_magnitude_i,
    input  logic        [              7:0] symbol_error_index_i,
    input  logic        [              1:0] read_slot_i,
    output logic signed [ WEIGHT_WIDTH-1:0] weight_o,
    output logic        [QUALITY_WIDTH-1:0] quality_o,
    output logic                            quality_valid_o,
    output logic                            saturate_o
);

  // ---------------------------------------------------------------------------
  // FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned TRIG_WIDTH = 16;  // Q1.15
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + TRIG_WIDTH;
  localparam int unsigned ENERGY_WIDTH = 24;  // q^2 / 2**8
  localparam int unsigned ENERGY_SHIFT = 8;
  localparam int unsigned LEAK_SHIFT = 6;  // time constant of 64 symbols
  localparam int unsigned AMPLITUDE_SUM_WIDTH = SAMPLE_WIDTH + LEAK_SHIFT;
  localparam int unsigned ENERGY_SUM_WIDTH = ENERGY_WIDTH + LEAK_SHIFT;
  localparam int unsigned LOG_FRACTION = 11;
  localparam int unsigned LOG_WIDTH = 5 + LOG_FRACTION;
  localparam int unsigned FINE_WIDTH = 20;
  localparam int unsigned FILL_WIDTH = LEAK_SHIFT + 1;
  localparam int unsigned QUALITY_SHIFT = LOG_FRACTION - 4;
  localparam int unsigned SLOTS = 4;

  // weight = A / (2 sigma^2) * 4 = SA / (128 SE), Es/N0 = SA^2 / (2**15 SE)
  localparam logic signed [WEIGHT_WIDTH-1:0] WEIGHT_OFFSET = WEIGHT_WIDTH'(-(7 << LOG_FRACTION));
  // quality code 0 is 0 dB, so the code is taken 128 below and its sign bit inverted
  localparam logic signed [FINE_WIDTH-1:0] QUALITY_OFFSET =
      FINE_WIDTH'(-(15 << LOG_FRACTION) - (128 << QUALITY_SHIFT));
  // Es/N0 of 10 dB with symbols at magnitude 8192, used until the sums have filled
  localparam logic signed [WEIGHT_WIDTH-1:0] NEUTRAL_WEIGHT = WEIGHT_WIDTH'(-15584);

  function automatic logic [4:0] leading_zeros(logic [ENERGY_SUM_WIDTH-1:0] value);
    logic [4:0] zeros;
    zeros = 5'(ENERGY_SUM_WIDTH - 1);
    for (int unsigned i = 0; i < ENERGY_SUM_WIDTH; i++) begin
      if (value[i]) begin
        zeros = 5'(ENERGY_SUM_WIDTH - 1 - i);
      end
    end
    return zeros;
  endfunction

  typedef struct packed {
    logic                    take;
    logic [1:0]              slot;
    logic [SAMPLE_WIDTH-1:0] magnitude;
    logic [TRIG_WIDTH-1:0]   cosine;
    logic [TRIG_WIDTH-1:0]   sine;
  } trig_t;

  typedef struct packed {
    logic                     take;
    logic [1:0]               slot;
    logic [PRODUCT_WIDTH-1:0] in_phase;
    logic [PRODUCT_WIDTH-1:0] quadrature;
  } product_t;

  typedef struct packed {
    logic                    take;
    logic [1:0]              slot;
    logic [SAMPLE_WIDTH-1:0] amplitude;
    logic [SAMPLE_WIDTH-1:0] quadrature;
  } projection_t;

  typedef struct packed {
    logic                      take;
    logic [1:0]                slot;
    logic [SAMPLE_WIDTH-1:0]   amplitude;
    logic [2*SAMPLE_WIDTH-1:0] square;
  } square_t;

  typedef struct packed {
    logic                    take;
    logic [1:0]              slot;
    logic [SAMPLE_WIDTH-1:0] amplitude;
    logic [ENERGY_WIDTH-1:0] energy;
  } term_t;

  typedef struct packed {
    logic       take;
    logic [1:0] slot;
  } tag_t;

  typedef struct packed {
    logic signed [WEIGHT_WIDTH-1:0] weight;
    logic [QUALITY_WIDTH-1:0]       quality;
    logic                           valid;
  } slot_t;

  // ---------------------------------------------------------------------------
  // PROJECTION ONTO THE DECIDED POINT
  // ---------------------------------------------------------------------------
  logic        [           9:0] valid_q;
  logic signed [TRIG_WIDTH-1:0] cosine;
  logic signed [TRIG_WIDTH-1:0] sine;
  trig_t                        trig_q;
  product_t                     product_q;
  projection_t                  projection_q;
  square_t                      square_q;
  term_t                        term_q;
  // sign bits of non-negative values
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SAMPLE_WIDTH:0] amplitude_rounded;
  logic signed [SAMPLE_WIDTH:0] quadrature_rounded;
  logic signed [ENERGY_WIDTH:0] energy_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         amplitude_saturated;
  logic                         quadrature_saturated;
  logic                         energy_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[8:0], symbol_valid_i};
    end
  end

  bgl_cos_rom u_cosine_rom (
      .addr_i(symbol_error_index_i),
      .cos_o (cosine)
  );

  bgl_cos_rom u_sine_rom (
      .addr_i(~symbol_error_index_i),
      .cos_o (sine)
  );

  always_ff @(posedge clk_i) begin
    if (symbol_valid_i) begin
      trig_q.take      <= symbol_take_i;
      trig_q.slot      <= symbol_slot_i;
      trig_q.magnitude <= symbol_magnitude_i;
      trig_q.cosine    <= cosine;
      trig_q.sine      <= sine;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      product_q.take       <= trig_q.take;
      product_q.slot       <= trig_q.slot;
      product_q.in_phase   <= trig_q.magnitude * trig_q.cosine;
      product_q.quadrature <= trig_q.magnitude * trig_q.sine;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH + 1),
      .SHIFT    (TRIG_WIDTH - 1)
  ) u_round_amplitude (
      .value_i    ({1'b0, product_q.in_phase}),
      .value_o    (amplitude_rounded),
      .saturated_o(amplitude_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (PRODUCT_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH + 1),
      .SHIFT    (TRIG_WIDTH - 1)
  ) u_round_quadrature (
      .value_i    ({1'b0, product_q.quadrature}),
      .value_o    (quadrature_rounded),
      .saturated_o(quadrature_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      projection_q.take       <= product_q.take;
      projection_q.slot       <= product_q.slot;
      projection_q.amplitude  <= SAMPLE_WIDTH'(amplitude_rounded);
      projection_q.quadrature <= SAMPLE_WIDTH'(quadrature_rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      square_q.take      <= projection_q.take;
      square_q.slot      <= projection_q.slot;
      square_q.amplitude <= projection_q.amplitude;
      square_q.square    <= projection_q.quadrature * projection_q.quadrature;
    end
  end

  bgl_round_sat #(
      .IN_WIDTH (2 * SAMPLE_WIDTH + 1),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (ENERGY_SHIFT)
  ) u_round_energy (
      .value_i    ({1'b0, square_q.square}),
      .value_o    (energy_rounded),
      .saturated_o(energy_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      term_q.take      <= square_q.take;
      term_q.slot      <= square_q.slot;
      term_q.amplitude <= square_q.amplitude;
      term_q.energy    <= ENERGY_WIDTH'(energy_rounded);
    end
  end

  // ---------------------------------------------------------------------------
  // LEAKY SUMS
  // ---------------------------------------------------------------------------
  // The first 64 symbols after a restart are summed without leak, so a filled sum is 64 times
  // the mean from the start. The leak is formed in the cycle before the update from the sums
  // of the previous symbol, which is at least three cycles old.
  logic        [AMPLITUDE_SUM_WIDTH-1:0] amplitude_sum_q;
  logic        [   ENERGY_SUM_WIDTH-1:0] energy_sum_q;
  logic        [         FILL_WIDTH-1:0] fill_q;
  logic                                  filled;
  logic        [       SAMPLE_WIDTH-1:0] amplitude_leak_q;
  logic        [       ENERGY_WIDTH-1:0] energy_leak_q;
  // sign bits of non-negative values
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [         SAMPLE_WIDTH:0] amplitude_leak;
  logic signed [         ENERGY_WIDTH:0] energy_leak;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  amplitude_leak_saturated;
  logic                                  energy_leak_saturated;
  logic                                  update;

  assign filled = fill_q[LEAK_SHIFT];
  assign update = valid_q[4] && term_q.take;

  bgl_round_sat #(
      .IN_WIDTH (AMPLITUDE_SUM_WIDTH + 1),
      .OUT_WIDTH(SAMPLE_WIDTH + 1),
      .SHIFT    (LEAK_SHIFT)
  ) u_round_amplitude_leak (
      .value_i    ({1'b0, amplitude_sum_q}),
      .value_o    (amplitude_leak),
      .saturated_o(amplitude_leak_saturated)
  );

  bgl_round_sat #(
      .IN_WIDTH (ENERGY_SUM_WIDTH + 1),
      .OUT_WIDTH(ENERGY_WIDTH + 1),
      .SHIFT    (LEAK_SHIFT)
  ) u_round_energy_leak (
      .value_i    ({1'b0, energy_sum_q}),
      .value_o    (energy_leak),
      .saturated_o(energy_leak_saturated)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      amplitude_leak_q <= SAMPLE_WIDTH'(amplitude_leak);
      energy_leak_q    <= ENERGY_WIDTH'(energy_leak);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amplitude_sum_q <= '0;
      energy_sum_q    <= '0;
      fill_q          <= '0;
    end else if (restart_i) begin
      amplitude_sum_q <= '0;
      energy_sum_q    <= '0;
      fill_q          <= '0;
    end else if (update) begin
      if (filled) begin
        amplitude_sum_q <= amplitude_sum_q + AMPLITUDE_SUM_WIDTH'(term_q.amplitude) -
            AMPLITUDE_SUM_WIDTH'(amplitude_leak_q);
        energy_sum_q <= energy_sum_q + ENERGY_SUM_WIDTH'(term_q.energy) -
            ENERGY_SUM_WIDTH'(energy_leak_q);
      end else begin
        amplitude_sum_q <= amplitude_sum_q + AMPLITUDE_SUM_WIDTH'(term_q.amplitude);
        energy_sum_q    <= energy_sum_q + ENERGY_SUM_WIDTH'(term_q.energy);
        fill_q          <= fill_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOG2 OF THE SUMS
  // ---------------------------------------------------------------------------
  // A zero sum is read as one LSB.
  tag_t                                  tag_zeros_q;
  tag_t                                  tag_index_q;
  tag_t                                  tag_log_q;
  tag_t                                  tag_fine_q;
  logic        [AMPLITUDE_SUM_WIDTH-1:0] amplitude_copy_q;
  logic        [   ENERGY_SUM_WIDTH-1:0] energy_copy_q;
  logic        [                    4:0] amplitude_zeros_q;
  logic        [                    4:0] energy_zeros_q;
  logic        [                    7:0] amplitude_index;
  logic        [                    7:0] energy_index;
  logic        [                    7:0] amplitude_index_q;
  logic        [                    7:0] energy_index_q;
  logic        [                    4:0] amplitude_exponent_q;
  logic        [                    4:0] energy_exponent_q;
  logic        [       LOG_FRACTION-1:0] amplitude_fraction;
  logic        [       LOG_FRACTION-1:0] energy_fraction;
  logic        [          LOG_WIDTH-1:0] amplitude_log_q;
  logic        [          LOG_WIDTH-1:0] energy_log_q;
  logic signed [       WEIGHT_WIDTH-1:0] weight_fine_q;
  logic signed [         FINE_WIDTH-1:0] quality_fine_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      tag_zeros_q.take  <= term_q.take;
      tag_zeros_q.slot  <= term_q.slot;
      amplitude_copy_q  <= amplitude_sum_q;
      energy_copy_q     <= energy_sum_q;
      amplitude_zeros_q <= leading_zeros(ENERGY_SUM_WIDTH'(amplitude_sum_q));
      energy_zeros_q    <= leading_zeros(energy_sum_q);
    end
  end

  // the eight bits below the leading one
  assign amplitude_index = 8'((ENERGY_SUM_WIDTH'(amplitude_copy_q) << amplitude_zeros_q) >>
                              (ENERGY_SUM_WIDTH - 9));
  assign energy_index = 8'((energy_copy_q << energy_zeros_q) >> (ENERGY_SUM_WIDTH - 9));

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      tag_index_q          <= tag_zeros_q;
      amplitude_index_q    <= amplitude_index;
      energy_index_q       <= energy_index;
      amplitude_exponent_q <= 5'(ENERGY_SUM_WIDTH - 1) - amplitude_zeros_q;
      energy_exponent_q    <= 5'(ENERGY_SUM_WIDTH - 1) - energy_zeros_q;
    end
  end

  bgl_demap_log2_rom u_amplitude_log2_rom (
      .addr_i(amplitude_index_q),
      .log2_o(amplitude_fraction)
  );

  bgl_demap_log2_rom u_energy_log2_rom (
      .addr_i(energy_index_q),
      .log2_o(energy_fraction)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      tag_log_q       <= tag_index_q;
      amplitude_log_q <= {amplitude_exponent_q, amplitude_fraction};
      energy_log_q    <= {energy_exponent_q, energy_fraction};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      tag_fine_q <= tag_log_q;
      weight_fine_q <= WEIGHT_WIDTH'(amplitude_log_q) - WEIGHT_WIDTH'(energy_log_q) + WEIGHT_OFFSET;
      quality_fine_q <= (FINE_WIDTH'(amplitude_log_q) << 1) - FINE_WIDTH'(energy_log_q) +
          QUALITY_OFFSET;
    end
  end

  // A restart clears the filled flag of every result still in flight, so none formed from the
  // sums before it is used after it.
  logic [3:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (restart_i) begin
      filled_q <= '0;
    end else begin
      if (valid_q[5]) begin
        filled_q[0] <= filled;
      end
      for (int unsigned i = 1; i < 4; i++) begin
        if (valid_q[5+i]) begin
          filled_q[i] <= filled_q[i-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUALITY CODE AND SLOTS
  // ---------------------------------------------------------------------------
  // Symbol n writes slot n mod 4 ten cycles after it enters here, and symbol n + 4 reads the
  // same slot one cycle after it enters, so the weight of a symbol is always that after the
  // symbol four before it, whatever the spacing.
  logic signed [QUALITY_WIDTH-1:0] quality_rounded;
  logic                            quality_saturated;
  slot_t       [        SLOTS-1:0] slot_q;

  bgl_round_sat #(
      .IN_WIDTH (FINE_WIDTH),
      .OUT_WIDTH(QUALITY_WIDTH),
      .SHIFT    (QUALITY_SHIFT)
  ) u_round_quality (
      .value_i    (quality_fine_q),
      .value_o    (quality_rounded),
      .saturated_o(quality_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        slot_q[i].weight  <= NEUTRAL_WEIGHT;
        slot_q[i].quality <= '0;
        slot_q[i].valid   <= 1'b0;
      end
    end else if (restart_i) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        slot_q[i].weight  <= NEUTRAL_WEIGHT;
        slot_q[i].quality <= '0;
        slot_q[i].valid   <= 1'b0;
      end
    end else if (valid_q[9]) begin
      if (filled_q[3]) begin
        slot_q[tag_fine_q.slot].weight <= weight_fine_q;
        slot_q[tag_fine_q.slot].quality <= {
          ~quality_rounded[QUALITY_WIDTH-1], quality_rounded[QUALITY_WIDTH-2:0]
        };
        slot_q[tag_fine_q.slot].valid <= 1'b1;
      end else begin
        slot_q[tag_fine_q.slot].weight  <= NEUTRAL_WEIGHT;
        slot_q[tag_fine_q.slot].quality <= '0;
        slot_q[tag_fine_q.slot].valid   <= 1'b0;
      end
    end
  end

  assign weight_o        = slot_q[read_slot_i].weight;
  assign quality_o       = slot_q[read_slot_i].quality;
  assign quality_valid_o = slot_q[read_slot_i].valid;

  // ---------------------------------------------------------------------------
  // SATURATION
  // ---------------------------------------------------------------------------
  // Only the quality code can saturate. The projections, energy and leaks fit their widths and
  // are flagged on the same bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_o <= 1'b0;
    end else begin
      saturate_o <= (valid_q[1] && (amplitude_saturated || quadrature_saturated)) ||
          (valid_q[3] && (energy_saturated || amplitude_leak_saturated || energy_leak_saturated)) ||
          (valid_q[9] && tag_fine_q.take && filled_q[3] && quality_saturated);
    end
  end

endmodule
