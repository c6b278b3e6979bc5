// RS input stage: syndromes, erasure locator and codeword buffer writes.
module bgl_rs_syndrome
  import bgl_pkg::*;
#(
    parameter int unsigned PARITY_CAPACITY = MAX_PARITY
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // codeword beats
    input  logic                                  cw_valid_i,
    output logic                                  cw_ready_o,
    input  cw_beat_t                              cw_i,
    // data ring writes
    output logic                                  syn_buf_write_o,
    output logic         [RS_DATA_ADDR_WIDTH-1:0] syn_buf_addr_o,
    output logic         [     RS_WORD_WIDTH-1:0] syn_buf_data_o,
    // data ring words given back by the output stage
    input  logic                                  out_syn_release_i,
    input  logic         [ RS_CW_WORDS_WIDTH-1:0] out_syn_release_words_i,
    // result to the Forney syndrome stage
    output logic                                  syn_fney_valid_o,
    output rs_syndrome_t                          syn_fney_result_o,
    input  logic                                  fney_syn_take_i
);

  localparam int unsigned SYNDROMES = PARITY_CAPACITY;  // terms above stay zero in the structs
  localparam int unsigned ERRATA_TERMS = PARITY_CAPACITY + 1;
  localparam int unsigned SYNDROME_FIELD_WIDTH = RS_SYNDROMES * GF_WIDTH;
  localparam int unsigned ERRATA_FIELD_WIDTH = RS_ERRATA_TERMS * GF_WIDTH;
  localparam int unsigned RING_WORDS = 1 << RS_DATA_ADDR_WIDTH;
  localparam int unsigned FREE_WIDTH = RS_DATA_ADDR_WIDTH + 1;
  localparam int unsigned LANE_WIDTH = $clog2(RS_WORD_BYTES);
  localparam gf_t ALPHA_INVERSE = gf256_alpha_power(254);

  // alpha^(n-1) at index n: location of the first byte of an n-byte codeword
  function automatic gf_t [255:0] location_table();
    gf_t [255:0] entries;
    gf_t value;
    value = 8'h01;
    entries[0] = ALPHA_INVERSE;
    for (int n = 1; n < 256; n++) begin
      entries[n] = value;
      value = gf256_mul(value, 8'h02);
    end
    return entries;
  endfunction

  localparam gf_t [255:0] LOCATION_ROM = location_table();
  localparam gf_t [ERRATA_TERMS-1:0] LOCATOR_ONE = (ERRATA_TERMS * GF_WIDTH)'(1);

  // ---------------------------------------------------------------------------
  // INPUT SKID AND LOCATION ROM
  // ---------------------------------------------------------------------------
  logic     accept;
  logic     advance;
  logic     stall;
  logic     beat_free;
  logic     beat_load;
  logic     hold_load;
  logic     hold_valid_next;
  logic     hold_valid_q;
  cw_beat_t hold_q;
  logic     beat_valid_q;
  cw_beat_t beat_q;
  cw_beat_t beat_next;
  gf_t      first_location_q;

  assign accept = cw_valid_i && cw_ready_o;
  assign beat_free = !beat_valid_q || advance;
  assign beat_load = beat_free && (hold_valid_q || accept);
  assign beat_next = hold_valid_q ? hold_q : cw_i;
  assign hold_load = accept && (hold_valid_q || !beat_free);
  assign hold_valid_next = beat_free ? (hold_valid_q && accept) : (hold_valid_q || accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_ready_o   <= 1'b0;
      hold_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      cw_ready_o   <= !hold_valid_next;
      hold_valid_q <= hold_valid_next;
      if (beat_free) begin
        beat_valid_q <= hold_valid_q || accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_q <= cw_i;
    end
    if (beat_load) begin
      beat_q           <= beat_next;
      first_location_q <= LOCATION_ROM[beat_next.n];
    end
  end

  // ---------------------------------------------------------------------------
  // RING ALLOCATION
  // ---------------------------------------------------------------------------
  logic                          first;
  logic [ RS_CW_WORDS_WIDTH-1:0] words_needed;
  logic                          allocate;
  logic [        FREE_WIDTH-1:0] free_words_q;
  logic [RS_DATA_ADDR_WIDTH-1:0] head_q;

  assign first = beat_q.cw_first;
  assign words_needed = RS_CW_WORDS_WIDTH'((9'(beat_q.n) + 9'd7) >> LANE_WIDTH);
  assign allocate = advance && first;

  // a codeword starts only once its words are free, and ends only once the
  // previous result has been taken
  assign stall = (first && (free_words_q < FREE_WIDTH'(words_needed)))
               || (beat_q.cw_last && syn_fney_valid_o && !fney_syn_take_i);
  assign advance = beat_valid_q && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_words_q <= FREE_WIDTH'(RING_WORDS);
      head_q       <= '0;
    end else begin
      if (allocate || out_syn_release_i) begin
        free_words_q <= free_words_q
                      - (allocate ? FREE_WIDTH'(words_needed) : '0)
                      + (out_syn_release_i ? FREE_WIDTH'(out_syn_release_words_i) : '0);
      end
      if (allocate) begin
        head_q <= head_q + RS_DATA_ADDR_WIDTH'(words_needed);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BYTE POSITION
  // ---------------------------------------------------------------------------
  logic [                   7:0] index_q;
  logic [                   7:0] index_next;
  logic [                   7:0] erasures_q;
  logic [                   7:0] erasures_next;
  logic [RS_DATA_ADDR_WIDTH-1:0] base_q;
  logic [RS_DATA_ADDR_WIDTH-1:0] base_next;
  logic [        LANE_WIDTH-1:0] lane;

  assign index_next = first ? '0 : index_q + 8'd1;
  assign erasures_next = (first ? '0 : erasures_q) + 8'(beat_q.erased);
  assign base_next = first ? head_q : base_q;
  assign lane = index_next[LANE_WIDTH-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q    <= '0;
      erasures_q <= '0;
      base_q     <= '0;
    end else if (advance) begin
      index_q    <= index_next;
      erasures_q <= erasures_next;
      base_q     <= base_next;
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFER WRITE
  // ---------------------------------------------------------------------------
  logic [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] word_q;
  logic [RS_WORD_BYTES-1:0][GF_WIDTH-1:0] word_next;
  logic                                   word_write;

  always_comb begin
    word_next = word_q;
    word_next[lane] = beat_q.data;
  end

  assign word_write = advance && ((lane == LANE_WIDTH'(RS_WORD_BYTES - 1)) || beat_q.cw_last);

  always_ff @(posedge clk_i) begin
    if (advance) begin
      word_q <= word_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_buf_write_o <= 1'b0;
    end else begin
      syn_buf_write_o <= word_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_write) begin
      syn_buf_addr_o <= base_next + RS_DATA_ADDR_WIDTH'(index_next[7:LANE_WIDTH]);
      syn_buf_data_o <= word_next;
    end
  end

  // ---------------------------------------------------------------------------
  // SYNDROMES
  // ---------------------------------------------------------------------------
  // Horner over the bytes, byte 0 is the highest power
  gf_t [SYNDROMES-1:0] syndromes_q;
  gf_t [SYNDROMES-1:0] syndromes_scaled;
  gf_t [SYNDROMES-1:0] syndromes_next;

  for (genvar j = 0; j < SYNDROMES; j++) begin : g_syndrome
    localparam gf_t ROOT = gf256_alpha_power(j);

    bgl_gf256_mul u_scale (
        .a_i      (syndromes_q[j]),
        .b_i      (ROOT),
        .product_o(syndromes_scaled[j])
    );

    assign syndromes_next[j] = (first ? '0 : syndromes_scaled[j]) ^ beat_q.data;
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      syndromes_q <= syndromes_next;
    end
  end

  // ---------------------------------------------------------------------------
  // ERASURE LOCATOR
  // ---------------------------------------------------------------------------
  // product of (1 + X x) over the erased bytes, X = alpha^(n-1-index)
  gf_t                    location_q;
  gf_t                    location_step;
  gf_t                    location;
  gf_t [ERRATA_TERMS-1:0] locator_q;
  gf_t [ERRATA_TERMS-1:0] locator_base;
  gf_t [ERRATA_TERMS-1:0] locator_product;
  gf_t [ERRATA_TERMS-1:0] locator_next;

  bgl_gf256_mul u_location_step (
      .a_i      (location_q),
      .b_i      (ALPHA_INVERSE),
      .product_o(location_step)
  );

  assign location = first ? first_location_q : location_step;
  assign locator_base = first ? LOCATOR_ONE : locator_q;

  assign locator_product[0] = '0;
  for (genvar j = 1; j < ERRATA_TERMS; j++) begin : g_locator
    bgl_gf256_mul u_term (
        .a_i      (location),
        .b_i      (locator_base[j-1]),
        .product_o(locator_product[j])
    );
  end

  always_comb begin
    for (int j = 0; j < ERRATA_TERMS; j++) begin
      locator_next[j] = locator_base[j] ^ (beat_q.erased ? locator_product[j] : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      location_q <= location;
      locator_q  <= locator_next;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  logic result_load;

  assign result_load = advance && beat_q.cw_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_fney_valid_o <= 1'b0;
    end else if (result_load || fney_syn_take_i) begin
      syn_fney_valid_o <= result_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_load) begin
      syn_fney_result_o.info.n           <= beat_q.n;
      syn_fney_result_o.info.p           <= beat_q.p;
      syn_fney_result_o.info.erasures    <= erasures_next;
      syn_fney_result_o.info.frame_first <= beat_q.frame_first;
      syn_fney_result_o.info.data_base   <= base_next;
      syn_fney_result_o.syndromes        <= SYNDROME_FIELD_WIDTH'(syndromes_next);
      syn_fney_result_o.erasure_locator  <= ERRATA_FIELD_WIDTH'(locator_next);
    end
  end

endmodule
