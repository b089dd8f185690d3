// Tundra-CE shared types and constants
package tce_pkg;

  // Sizes
  localparam int LANES = 8;
  localparam int NMAX = 512;
  localparam int WORDS_MAX = NMAX / LANES;
  localparam int NRX_MAX = 4;
  localparam int NSS_MAX = 4;
  localparam int NSYM_MAX = 4;
  localparam int LINKS = NRX_MAX * NSS_MAX;
  localparam int SLOTS = 8;
  localparam int INTERP_R = 32;

  // Widths
  localparam int IN_W = 12;
  localparam int RAW_W = 13;
  localparam int MANT_W = 16;
  localparam int EXP_W = 8;
  localparam int TONE_W = 9;
  localparam int WORD_W = 6;
  localparam int LINK_W = 4;
  localparam int SLOT_W = 3;
  localparam int ANT_W = 2;
  localparam int COUNT_W = 10;
  localparam int TAP_W = 8;
  localparam int POWER_W = 32;
  localparam int NOISE_SUM_W = 41;

  // Block exponent ranges: LS, feed, inverse output, forward output, engine output
  localparam int EXP_LS_MIN = -14;
  localparam int EXP_LS_MAX = -2;
  localparam int EXP_FEED_MAX = 37;
  localparam int EXP_TAP_MIN = -33;
  localparam int EXP_TAP_MAX = 39;
  localparam int EXP_EST_MIN = -51;
  localparam int EXP_EST_MAX = 50;
  localparam int EXP_ENGINE_MIN = -61;

  // Fixed latencies between units
  localparam int LS_LATENCY = 4;
  localparam int SLOT_RD_LATENCY = 2;
  localparam int EXC_RD_LATENCY = 2;
  localparam int EST_RD_LATENCY = 2;
  localparam int RAW_RD_LATENCY = 2;

  // Bus widths
  localparam int S_TDATA_W = 192;
  localparam int S_TUSER_W = 18;
  localparam int M_TDATA_W = 128;
  localparam int M_TUSER_W = 16;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Output header
  localparam int HEADER_BEATS = 6;

  // Identification
  localparam logic [31:0] TCE_ID = 32'h5443_4531;
  localparam logic [31:0] TCE_VERSION = 32'h0001_0000;

  // Samples and words
  typedef logic signed [MANT_W-1:0] mant_t;

  typedef struct packed {
    mant_t q;
    mant_t i;
  } cplx_t;

  typedef cplx_t [LANES-1:0] word_t;

  typedef struct packed {
    logic unknown;
    logic signed [RAW_W-1:0] q;
    logic signed [RAW_W-1:0] i;
  } raw_t;

  typedef raw_t [LANES-1:0] raw_word_t;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Least-squares values with 16 fraction bits, from the LS port
  typedef logic signed [31:0] ls_value_t;

  typedef struct packed {
    ls_value_t q;
    ls_value_t i;
  } ls_cplx_t;

  typedef ls_cplx_t [LANES-1:0] ls_word_t;

  typedef logic [0:0] bank_t;

  // Unsigned floating value, mant * 2^exp, mant in [2^15, 2^16) or zero
  typedef struct packed {
    exp_t exp;
    logic [MANT_W-1:0] mant;
  } float_t;

  localparam float_t FLOAT_ZERO = '{exp: 8'sd0, mant: 16'd0};
  localparam float_t FLOAT_MAX = '{exp: 8'sd127, mant: 16'hffff};

  // Banks
  typedef enum logic [2:0] {
    BANK_FREE = 3'd0,
    BANK_INGEST = 3'd1,
    BANK_QUEUED = 3'd2,
    BANK_PROCESS = 3'd3,
    BANK_READY = 3'd4,
    BANK_DRAIN = 3'd5
  } bank_state_e;

  // Abort and drop causes
  typedef enum logic [2:0] {
    CAUSE_NONE = 3'd0,
    CAUSE_STREAMS = 3'd1,
    CAUSE_TONE_GAP = 3'd2,
    CAUSE_TONE_DUP = 3'd3,
    CAUSE_EARLY_LAST = 3'd4,
    CAUSE_MISSING_LAST = 3'd5,
    CAUSE_TRUNCATED = 3'd6,
    CAUSE_NO_BANK = 3'd7
  } cause_e;

  // Link flags
  typedef struct packed {
    logic no_tones;
    logic excess;
    logic long_channel;
    logic noise_only;
  } link_flags_t;

  // Packet configuration, one committed copy per bank
  typedef struct packed {
    logic [1:0] n_log;
    logic cp_eighth;
    logic [1:0] nrx_m1;
    logic [1:0] nss_m1;
    logic [1:0] nsym_m1;
    logic [1:0] niter_m1;
    logic [TAP_W-1:0] precursor;
    logic [TAP_W-1:0] lmin;
    logic signed [5:0] out_scale;
    logic [15:0] beta;
    logic [7:0] gamma;
    logic [7:0] long_ratio;
    float_t sigma2_floor;
    logic [15:0] idle_limit;
    logic [15:0] cover_sign;
  } cfg_t;

  typedef logic [NMAX-1:0] tone_map_t;
  typedef logic [2*NMAX-1:0] training_t;

  // Despreading of one stream: H = scale(sum over n of coef[n] * Y[n])
  typedef enum logic [1:0] {
    SCALE_SHIFT0 = 2'd0,
    SCALE_SHIFT1 = 2'd1,
    SCALE_SHIFT2 = 2'd2,
    SCALE_THIRD = 2'd3
  } despread_scale_e;

  typedef logic signed [2:0] coef_t;

  typedef struct packed {
    despread_scale_e scale;
    coef_t [NSYM_MAX-1:0] coef;
  } despread_t;

  // Per-bank record written by ingest, valid once the bank is QUEUED
  typedef struct packed {
    logic [NRX_MAX-1:0][RAW_W-1:0] max_raw;
    logic [NRX_MAX-1:0][COUNT_W-1:0] known_count;
    logic [NRX_MAX-1:0][TONE_W-1:0] last_known;
    logic [15:0] sat_count;
    logic [15:0] erased_count;
    logic [COUNT_W-1:0] used_count;
    despread_t [NSS_MAX-1:0] despread;
  } ingest_meta_t;

  // Jammed-tone detector result for the PROCESS bank, valid from the done
  // pulse until the next start
  typedef logic [NRX_MAX-1:0][7:0] flag_count_t;

  typedef struct packed {
    logic [NRX_MAX-1:0][COUNT_W-1:0] known_count;
    logic [NRX_MAX-1:0][TONE_W-1:0] last_known;
    flag_count_t flag_count;
  } detect_result_t;

  // Per-link result, held per bank by tce_seq and read by tce_out
  typedef struct packed {
    logic [TAP_W-1:0] taps;
    link_flags_t flags;
    logic [COUNT_W-1:0] excised;
    exp_t exponent;
  } link_result_t;

  // Transform tag, given with the first input word and returned with the output
  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;
    logic inverse;
    logic final_pass;
    logic [COUNT_W-1:0] known_count;
    exp_t exponent;
    logic [3:0] halve;
    logic [WORD_W-1:0] start_word;
  } xform_tag_t;

  // Feed commands from tce_seq to tce_refill
  typedef enum logic [1:0] {
    JOB_EXCISE = 2'd0,
    JOB_IFFT = 2'd1,
    JOB_FFT = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e kind;
    logic [LINK_W-1:0] link;
    logic [ANT_W-1:0] ant;
    logic [1:0] stream;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;
    logic final_pass;
    logic interp;
    logic [COUNT_W-1:0] known_count;
    logic [TONE_W-1:0] last_known;
    logic [RAW_W-1:0] max_raw;
    exp_t slot_exp;
    float_t sigma2;
    logic [TAP_W-1:0] taps;
  } job_t;

  // Result of an excision pass
  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [COUNT_W-1:0] known_count;
    logic [TONE_W-1:0] last_known;
    logic [COUNT_W-1:0] excised_new;
  } excise_result_t;

  // Tap decision and noise of one inverse transform
  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [TAP_W-1:0] taps;
    link_flags_t flags;
  } decision_t;

  typedef struct packed {
    logic [LINK_W-1:0] link;
    float_t sigma2;
    float_t level;
  } noise_t;

  // Helpers
  function automatic int unsigned words_of(input logic [1:0] n_log);
    return 32'd8 << n_log;
  endfunction

endpackage
