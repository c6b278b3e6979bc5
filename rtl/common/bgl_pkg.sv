// Shared widths, interface structs and framing constants of the demodulator.
package bgl_pkg;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned ADC_WIDTH = 12;  // input sample rail
  localparam int unsigned SAMPLE_WIDTH = 16;  // sample rail after ingest
  localparam int unsigned PHASE_WIDTH = 16;  // 2*pi = 2**16
  localparam int unsigned FCW_WIDTH = 32;  // cycles per sample * 2**32
  localparam int unsigned CHECK_ANGLE_WIDTH = 20;  // line check angle
  localparam int unsigned SEQ_WIDTH = 16;  // symbol sequence number
  localparam int unsigned REL_WIDTH = 8;  // symbol and byte reliability
  localparam int unsigned QUALITY_WIDTH = 8;  // short-window Es/N0, log2 in Q4.4
  localparam int unsigned ESN0_WIDTH = 16;  // signed dB * 256
  localparam int unsigned COUNT_WIDTH = 32;  // statistics counters
  localparam int unsigned SAT_MASK_WIDTH = 40;  // four saturation flags per path unit
  localparam int unsigned MAX_PATHS = 2;

  // AXI4-Stream sample beat: I in [11:0], Q in [27:16], other bits ignored
  localparam int unsigned SAMPLE_TDATA_WIDTH = 32;
  localparam int unsigned DATA_TUSER_WIDTH = 24;
  localparam int unsigned REPORT_TDATA_WIDTH = 32;
  localparam int unsigned REPORT_BEATS = 4;
  localparam int unsigned AXIL_ADDR_WIDTH = 12;
  localparam int unsigned AXIL_DATA_WIDTH = 32;

  // ---------------------------------------------------------------------------
  // SAMPLES AND SYMBOLS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [ADC_WIDTH-1:0] im;
    logic signed [ADC_WIDTH-1:0] re;
  } adc_sample_t;

  typedef struct packed {
    logic signed [SAMPLE_WIDTH-1:0] im;
    logic signed [SAMPLE_WIDTH-1:0] re;
  } cplx_t;

  // one sample beat between ingest, derotator, matched filter and the
  // sample-rate consumers; qualified by a separate valid
  typedef struct packed {
    logic  blocked;
    cplx_t iq;
  } sample_t;

  typedef logic [SEQ_WIDTH-1:0] seq_t;

  typedef logic [PHASE_WIDTH-1:0] phase_t;  // 2*pi = 2**16
  typedef logic [CHECK_ANGLE_WIDTH-1:0] check_angle_t;  // 2*pi = 2**20

  // symbol instant within the four-sample symbol grid, unsigned Q2.16 in [0, 4)
  typedef logic [17:0] timing_phase_t;

  // interpolator output, one per symbol, valids at least three cycles apart
  typedef struct packed {
    seq_t  seq;
    logic  blocked;
    cplx_t iq;
  } symbol_t;

  // modulation; the value is also log2(M) - 1
  typedef enum logic [1:0] {
    MOD_BPSK = 2'd0,
    MOD_QPSK = 2'd1,
    MOD_8PSK = 2'd2,
    MOD_RSVD = 2'd3
  } mod_e;

  // section kind carried by descriptors and by symbols behind carrier recovery
  typedef enum logic [1:0] {
    SEC_HUNT    = 2'd0,  // frame sync hunting, M from the acquisition controller
    SEC_UW      = 2'd1,  // unique word, previous section's M
    SEC_HEADER  = 2'd2,  // header, M = 2
    SEC_PAYLOAD = 2'd3   // payload, M from the header
  } section_e;

  // section descriptor from frame sync back to carrier recovery and demapper;
  // applied when the unit's own symbol reaches start_seq (half-range compare)
  typedef struct packed {
    seq_t       start_seq;
    section_e   section;
    mod_e       modulation;
    logic [2:0] rotation;    // subtract rotation * pi/4 from here on
    logic       confirm;     // UW accepted and rotation resolved
  } section_desc_t;

  // carrier recovery output
  typedef struct packed {
    seq_t                    seq;
    logic                    blocked;
    logic                    unconfirmed;
    section_e                section;
    mod_e                    modulation;
    logic [PHASE_WIDTH-1:0]  phase;        // corrected, 2*pi = 2**16
    logic [SAMPLE_WIDTH-1:0] magnitude;
  } carrier_symbol_t;

  // demapper output
  typedef struct packed {
    seq_t                     seq;
    logic                     blocked;
    logic                     erased;
    section_e                 section;
    mod_e                     modulation;
    logic [2:0]               bits;           // Gray bits, MSB first, left-aligned
    logic [REL_WIDTH-1:0]     reliability;
    logic [QUALITY_WIDTH-1:0] quality;        // running Es/N0 over about 64 symbols
    logic                     quality_valid;  // estimate filled since the last restart
    logic [PHASE_WIDTH-1:0]   phase;
    logic [SAMPLE_WIDTH-1:0]  magnitude;
  } demap_symbol_t;

  // ---------------------------------------------------------------------------
  // FRAMING
  // ---------------------------------------------------------------------------
  localparam int unsigned UW_LENGTH = 64;
  localparam int unsigned HEADER_SYMBOLS = 96;
  localparam int unsigned HEADER_BITS = 48;
  localparam int unsigned MAX_PAYLOAD_BYTES = 2040;
  localparam int unsigned MAX_PARITY = 32;
  localparam int unsigned MIN_PARITY = 2;

  // UW bit k is sent as symbol k from the MSB down; bit 0 -> +1, bit 1 -> -1
  localparam logic [UW_LENGTH-1:0] UW_PATTERN = 64'h49C5_E518_41FA_B377;

  // extended Golay(24,12): info in [23:12], remainder of info*x^11 mod G in
  // [11:1], even parity over [23:1] in [0]; sent MSB first
  localparam logic [11:0] GOLAY_POLY = 12'hC75;

  // CRC-8 over header bits [47:8], MSB first, init 0
  localparam logic [7:0] HEADER_CRC_POLY = 8'h07;

  // header fields in sending order, bit 47 first
  typedef struct packed {
    mod_e        modulation;
    logic [7:0]  n;
    logic [5:0]  p;
    logic [2:0]  m_minus1;
    logic [3:0]  d_minus1;
    logic [3:0]  b;
    logic [11:0] frame_count;
    logic        reserved;
    logic [7:0]  crc;
  } header_t;

  // payload scrambler: x^15 + x^14 + 1, output s[14]^s[13], restarted per payload
  localparam logic [14:0] SCRAMBLER_SEED = 15'h7FFF;

  // ---------------------------------------------------------------------------
  // BYTE TOKEN STREAM (frame sync / selector -> deinterleaver)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TOK_START      = 3'd0,  // burst start, desc valid
    TOK_BYTE       = 3'd1,  // payload byte, data valid
    TOK_END        = 3'd2,  // all payload bytes of the burst sent
    TOK_CLEAN      = 3'd3,  // verdict: next UW showed no slip
    TOK_SLIPPED    = 3'd4,  // verdict: slip or no check, erase the burst
    TOK_MISSING    = 3'd5,  // burst lost (UW missed or header failed)
    TOK_ABORT      = 3'd6,  // burst cut short by a restart
    TOK_UNVERIFIED = 3'd7   // verdict: next UW blocked, burst passed as received
  } token_e;

  typedef struct packed {
    logic [11:0] frame_count;
    logic [3:0]  b;
    logic [7:0]  n;
    logic [5:0]  p;
    logic [2:0]  m_minus1;
    logic [3:0]  d_minus1;
    mod_e        modulation;
  } burst_desc_t;

  typedef struct packed {
    token_e               kind;
    burst_desc_t          desc;         // START, END, verdicts, MISSING, ABORT
    logic [7:0]           data;         // BYTE
    logic                 erased;       // BYTE, or SLIPPED with no UW that showed the slip
    logic [REL_WIDTH-1:0] reliability;  // BYTE
  } token_t;

  // ---------------------------------------------------------------------------
  // CODEWORD STREAM (deinterleaver -> RS decoder -> output)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] data;
    logic       erased;
    logic       cw_first;     // first byte of a codeword
    logic       cw_last;      // last (parity) byte of a codeword
    logic       frame_first;  // byte belongs to the first codeword of a frame
    logic [7:0] n;
    logic [5:0] p;
  } cw_beat_t;

  // TUSER of m_axis_data, valid on every data byte of a codeword
  typedef struct packed {
    logic [5:0] reserved;
    logic       frame_first;
    logic       failed;
    logic [7:0] erasures;     // erasure flags in the codeword
    logic [7:0] corrected;    // bytes changed by the decoder
  } data_tuser_t;

  // ---------------------------------------------------------------------------
  // REPORTS AND EVENTS
  // ---------------------------------------------------------------------------
  // burst verdict as reported
  typedef enum logic [1:0] {
    VERDICT_VERIFIED   = 2'd0,
    VERDICT_UNVERIFIED = 2'd1,
    VERDICT_SLIPPED    = 2'd2
  } verdict_e;

  typedef struct packed {
    burst_desc_t                  desc;
    verdict_e                     verdict;
    logic signed [ESN0_WIDTH-1:0] esn0;       // dB * 256
    logic signed [FCW_WIDTH-1:0]  frequency;  // FCW plus loop integrator
  } burst_report_t;

  // one-cycle event pulses of a path, counted in the register file
  typedef struct packed {
    logic burst;
    logic uw_miss;
    logic header_fail;
    logic slip;
    logic blockage;
    logic cold_acq;
    logic warm_acq;
    logic warm_fail;
    logic unverified;
  } path_events_t;

  typedef struct packed {
    logic cw_ok;
    logic cw_corrected;
    logic cw_failed;
    logic [7:0] erasures;  // added when a codeword completes
    logic frame_overflow;
    logic burst_dropped;
  } decode_events_t;

  // counters of the register file
  localparam int unsigned PATH_COUNTERS = 9;  // one per path_events_t bit, burst first

  typedef enum int unsigned {
    DECODE_CW_OK          = 0,
    DECODE_CW_CORRECTED   = 1,
    DECODE_CW_FAILED      = 2,
    DECODE_ERASURES       = 3,
    DECODE_FRAME_OVERFLOW = 4,
    DECODE_BURST_DROPPED  = 5,
    DECODE_REPORT_DROPPED = 6
  } decode_counter_e;

  localparam int unsigned DECODE_COUNTERS = 7;

  // report packet: beat 3 codeword counts saturate at this width
  localparam int unsigned REPORT_COUNT_WIDTH = 10;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ROLLOFF_005 = 2'd0,
    ROLLOFF_010 = 2'd1,
    ROLLOFF_020 = 2'd2,
    ROLLOFF_035 = 2'd3
  } rolloff_e;

  typedef struct packed {
    logic [3:0] mantissa;
    logic [4:0] shift;
  } loop_gain_t;

  typedef struct packed {
    logic [15:0] enter_threshold;  // energy/reference below this enters blocked, Q0.16
    logic [15:0] exit_threshold;   // energy/reference above this leaves blocked, Q0.16
    logic [15:0] agc_target;       // RMS target of the 16-bit output
    logic [3:0]  agc_shift;        // AGC loop step
    logic [3:0]  dc_shift;         // DC loop step
    logic [3:0]  ref_shift;        // reference tracking step
  } ingest_cfg_t;

  typedef struct packed {
    logic [1:0]  m_acq_log2;     // 1, 2 or 3 for M_acq of 2, 4 or 8
    logic [5:0]  search_frames;  // 64-symbol frames accumulated per search
    logic [15:0] peak_threshold; // peak over mean, Q8.8
    logic [31:0] warm_window;    // +- window in FCW units
  } search_cfg_t;

  localparam int unsigned TIMING_RATE_WIDTH = 20;
  typedef logic signed [TIMING_RATE_WIDTH-1:0] timing_rate_t;  // Q6.26 samples per symbol slot

  typedef struct packed {
    logic [1:0] block_log2;        // L = 64 << block_log2
    logic       squared_envelope;  // squared envelope at every roll-off
    logic [7:0] rate_clamp_ppm;    // cold-start rate clamp in ppm of the symbol rate
    logic [1:0] rate_span_log2;    // cold-start slope over 512 << value symbols
    loop_gain_t acq_kp;
    loop_gain_t acq_ki;
    loop_gain_t track_kp;
    loop_gain_t track_ki;
  } timing_cfg_t;

  typedef struct packed {
    loop_gain_t  acq_kp;
    loop_gain_t  acq_ki;
    loop_gain_t  track_kp;
    loop_gain_t  track_ki;
    logic [4:0]  seed_log2;       // seed block of 1 << seed_log2 symbols, at most 32
    logic [15:0] lock_threshold;  // lock detector threshold
    logic [3:0]  lock_enter;      // windows above threshold to enter lock, 0 acts as 1
    logic [3:0]  lock_leave;      // windows below threshold to leave lock, 0 acts as 1
  } carrier_cfg_t;

  typedef struct packed {logic [REL_WIDTH-1:0] erase_threshold;} demap_cfg_t;

  typedef struct packed {
    logic [15:0] uw_threshold;  // correlation magnitude threshold
    logic [3:0] miss_limit;  // UW misses in lock before hunting
    logic [QUALITY_WIDTH-1:0] verdict_bpsk;  // lowest quality of an unverified burst
    logic [QUALITY_WIDTH-1:0] verdict_qpsk;
    logic [QUALITY_WIDTH-1:0] verdict_8psk;
    logic [7:0] verdict_walk;  // largest loop walk of an unverified burst, 256ths of 2*pi/M
  } frame_cfg_t;

  typedef struct packed {
    logic        enable;
    logic        restart;             // one-cycle pulse
    logic [3:0]  carrier_select;
    rolloff_e    rolloff;
    logic [31:0] base_fcw;
    logic [15:0] short_gap_ticks;     // gaps up to this resume in the tracking gear
    logic [23:0] phase_gap_ticks;     // gaps up to this keep the held timing phase
    // acquisition controller timers, all in ticks, 0 disables
    logic [15:0] retry_ticks;         // no frame lock this long after carrier lock: retry
    logic [23:0] trial_delay_ticks;   // blocked this long: start acquisition trials
    logic [15:0] trial_period_ticks;  // one trial at most this long, then the next
    // offset store tracker
    logic [3:0]  store_update_log2;   // update every 2**value ticks
    logic [3:0]  store_alpha_shift;   // frequency gain 2**-value
    logic [3:0]  store_beta_shift;    // drift gain 2**-value per update interval
    // offset store error bound
    logic [31:0] warm_window;         // SEARCH_WINDOW, the stale limit takes half of it
    logic [15:0] store_freq_error;    // FCW
    logic [15:0] store_drift_error;   // FCW per tick * 2**16
  } acq_cfg_t;

  // all configuration of one path
  typedef struct packed {
    ingest_cfg_t  ingest;
    search_cfg_t  search;
    timing_cfg_t  timing;
    carrier_cfg_t carrier;
    demap_cfg_t   demap;
    frame_cfg_t   frame;
    acq_cfg_t     acq;
  } path_cfg_t;

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACQ_IDLE    = 3'd0,
    ACQ_COLD    = 3'd1,
    ACQ_WARM    = 3'd2,
    ACQ_SETTLE  = 3'd3,
    ACQ_TRACK   = 3'd4,
    ACQ_BLOCKED = 3'd5
  } acq_state_e;

  typedef struct packed {
    acq_state_e                  state;
    logic                        timing_lock;
    logic                        carrier_lock;
    logic                        frame_lock;
    logic                        blocked;
    logic [2:0]                  rotation;
    logic signed [FCW_WIDTH-1:0] fcw;
    logic signed [FCW_WIDTH-1:0] integrator;       // carrier loop integrator, FCW units
    timing_rate_t                timing_rate;      // tracked timing rate
    logic [COUNT_WIDTH-1:0]      saturations;
    logic [SAT_MASK_WIDTH-1:0]   saturation_mask;  // sticky, four bits per unit
  } path_status_t;

  // ---------------------------------------------------------------------------
  // OFFSET STORE
  // ---------------------------------------------------------------------------
  localparam int unsigned STORE_ENTRIES = 16;
  localparam int unsigned STORE_INDEX_WIDTH = 4;
  localparam int unsigned TICK_WIDTH = 32;  // tick counter and stamps
  localparam int unsigned DRIFT_FRAC_BITS = 16;  // drift is FCW per tick * 2**16

  // modulation orders that an entry's trusted headers carried
  typedef struct packed {
    logic psk8;
    logic qpsk;
    logic bpsk;
  } mod_set_t;

  typedef struct packed {
    logic                        valid;
    timing_rate_t                rate;    // timing rate of the carrier's transmitter
    mod_set_t                    orders;  // orders of the carrier's trusted headers
    logic [TICK_WIDTH-1:0]       stamp;   // tick count at the last write
    logic signed [FCW_WIDTH-1:0] drift;   // FCW per tick * 2**DRIFT_FRAC_BITS
    logic signed [FCW_WIDTH-1:0] fcw;     // total frequency
  } store_entry_t;

  // software access: entry in [5:2], word in [1:0]
  typedef enum logic [1:0] {
    STORE_WORD_FCW   = 2'd0,
    STORE_WORD_DRIFT = 2'd1,
    STORE_WORD_STAMP = 2'd2,
    STORE_WORD_INFO  = 2'd3
  } store_word_e;

  // ---------------------------------------------------------------------------
  // DIVERSITY SELECTOR
  // ---------------------------------------------------------------------------
  localparam int unsigned SEL_FIFO_BITS = 4096;  // limit per skew FIFO

  typedef struct packed {logic [8:0] timeout_bytes;} div_cfg_t;

  typedef enum logic [1:0] {
    SEL_COPY_NONE  = 2'd0,  // missing on both paths
    SEL_COPY_PATH0 = 2'd1,
    SEL_COPY_PATH1 = 2'd2,
    SEL_COPY_MIXED = 2'd3
  } sel_copy_e;

  // one per burst leaving the selector
  typedef struct packed {
    burst_desc_t desc;
    sel_copy_e   copy;
    logic [10:0] path0_bytes;  // bytes taken from path 0
    logic [10:0] path1_bytes;  // bytes taken from path 1
    logic [10:0] late_bytes;   // late bytes of this burst dropped
  } sel_report_t;

  // one-cycle event pulses of the selector
  typedef struct packed {
    logic late_byte;        // a late byte was dropped
    logic header_mismatch;  // the paths' descriptors of one burst disagreed
    logic overflow;         // a skew FIFO was full and a path's burst was cut
    logic absent;           // a path was absent for a burst the other supplied
  } sel_events_t;

  // ---------------------------------------------------------------------------
  // DEINTERLEAVER
  // ---------------------------------------------------------------------------
  localparam int unsigned DIL_BANKS = 2;
  localparam int unsigned DIL_MACROS = 4;  // per bank
  localparam int unsigned DIL_MACRO_WORDS = 2048;
  localparam int unsigned DIL_WORD_WIDTH = 39;
  localparam int unsigned DIL_ADDR_WIDTH = 15;  // byte address in a bank
  localparam int unsigned DIL_WORD_ADDR_WIDTH = 13;  // word address in a bank

  // RAM word: four bytes, byte k in data[8k+7:8k] at byte address 4w + k
  typedef struct packed {
    logic [2:0]  spare;
    logic [3:0]  erased;
    logic [31:0] data;
  } dil_word_t;

  // frame parameters kept per bank
  typedef struct packed {
    logic [7:0]  n;
    logic [5:0]  p;
    logic [7:0]  codewords;      // C = m * D
    logic [10:0] payload_bytes;  // P = m * n
    logic [15:0] present;        // burst-present mask
  } dil_frame_t;

  typedef enum logic [1:0] {
    DIL_BANK_FREE  = 2'd0,
    DIL_BANK_FILL  = 2'd1,  // holds the open frame
    DIL_BANK_READY = 2'd2,  // closed, waiting for the read side
    DIL_BANK_READ  = 2'd3   // being drained
  } dil_bank_e;

  typedef enum logic [2:0] {
    DIL_FRAME_NONE    = 3'd0,  // nothing seen since reset
    DIL_FRAME_OPEN    = 3'd1,  // open, in a bank
    DIL_FRAME_PENDING = 3'd2,  // opened by a missing-burst token, no bank yet
    DIL_FRAME_DROPPED = 3'd3,  // open, dropped for lack of a bank
    DIL_FRAME_CLOSED  = 3'd4   // last frame closed
  } dil_frame_e;

  // ---------------------------------------------------------------------------
  // RS DECODER
  // ---------------------------------------------------------------------------
  localparam int unsigned GF_WIDTH = 8;
  localparam logic [GF_WIDTH:0] GF_POLY = 9'h11D;
  localparam int unsigned RS_SYNDROMES = MAX_PARITY;  // S_0 .. S_31
  localparam int unsigned RS_ERRATA_TERMS = MAX_PARITY + 1;  // errata locator, degree <= p
  localparam int unsigned RS_ERROR_TERMS = MAX_PARITY / 2 + 1;  // error locator, degree <= p/2
  localparam int unsigned RS_WORD_BYTES = 8;  // codeword buffer word
  localparam int unsigned RS_WORD_WIDTH = RS_WORD_BYTES * GF_WIDTH;
  localparam int unsigned RS_DATA_ADDR_WIDTH = 8;  // 256-word data ring
  localparam int unsigned RS_ERROR_ADDR_WIDTH = 7;  // 128-word error ring
  localparam int unsigned RS_CW_WORDS_WIDTH = 6;  // up to 32 words per codeword

  typedef logic [GF_WIDTH-1:0] gf_t;

  // bookkeeping that travels with a codeword through the stages
  typedef struct packed {
    logic [7:0]                    n;
    logic [5:0]                    p;
    logic [7:0]                    erasures;
    logic                          frame_first;
    logic [RS_DATA_ADDR_WIDTH-1:0] data_base;    // first data ring word
  } rs_cw_info_t;

  typedef struct packed {
    rs_cw_info_t               info;
    gf_t [RS_SYNDROMES-1:0]    syndromes;
    gf_t [RS_ERRATA_TERMS-1:0] erasure_locator;
  } rs_syndrome_t;

  typedef struct packed {
    rs_cw_info_t               info;
    gf_t [RS_SYNDROMES-1:0]    forney_syndromes;  // S * erasure locator mod x^p
    gf_t [RS_ERRATA_TERMS-1:0] erasure_locator;
  } rs_forney_t;

  typedef struct packed {
    rs_cw_info_t               info;
    logic [5:0]                length;            // Berlekamp-Massey register length L
    gf_t [RS_ERROR_TERMS-1:0]  error_locator;
    gf_t [RS_SYNDROMES-1:0]    forney_syndromes;
    gf_t [RS_ERRATA_TERMS-1:0] erasure_locator;
  } rs_locator_t;

  typedef struct packed {
    rs_cw_info_t               info;
    logic                      over_capacity;     // 2L + f > p
    logic [8:0]                degree;            // L + f, roots expected
    gf_t [RS_ERRATA_TERMS-1:0] errata_locator;
    gf_t [RS_SYNDROMES-1:0]    errata_evaluator;
  } rs_errata_t;

  // final status, Chien search to output stage
  typedef struct packed {
    rs_cw_info_t                    info;
    logic [RS_ERROR_ADDR_WIDTH-1:0] error_base;  // first error ring word
    logic                           failed;
    logic [7:0]                     corrected;
  } rs_status_t;

  // GF(256) product for constants and tables only; datapaths use bgl_gf256_mul
  function automatic gf_t gf256_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < GF_WIDTH; i++) begin
      if (b[i]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[GF_WIDTH-2:0], 1'b0} ^ (shifted[GF_WIDTH-1] ? GF_POLY[GF_WIDTH-1:0] : '0);
    end
    return product;
  endfunction

  // alpha^k for k in 0..254, alpha = 2
  function automatic gf_t gf256_alpha_power(int unsigned exponent);
    gf_t value;
    value = 8'h01;
    for (int unsigned i = 0; i < exponent; i++) begin
      value = gf256_mul(value, 8'h02);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // sequence a has reached b (modular compare over half the range)
  function automatic logic seq_reached(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return ~diff[SEQ_WIDTH-1];
  endfunction

endpackage
