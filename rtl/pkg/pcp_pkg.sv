package pcp_pkg;

  // scanner time
  localparam int TIME_W = 48;
  localparam int TIME_STEP_W = 32;
  localparam int TIME_FRAC_W = 16;
  localparam int COARSE_SHIFT = 16;
  localparam int COARSE_W = 24;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [COARSE_W-1:0] coarse_t;

  localparam time_t TIME_MARK_PERIOD = 48'd250_000_000;
  localparam time_t TIME_HALF = 48'h8000_0000_0000;

  // detector and crystals
  localparam int MAX_SECTORS = 16;
  localparam int SECTOR_W = 4;
  localparam int LOCAL_ID_W = 11;
  localparam int CRYSTAL_W = SECTOR_W + LOCAL_ID_W;
  localparam int ENERGY_W = 12;
  localparam int GAIN_W = 12;
  localparam int GAIN_FRAC_W = 11;
  localparam int OFFSET_W = 12;
  localparam int OFFSET_SPAN = 2048;
  localparam int CAL_W = GAIN_W + OFFSET_W;
  localparam int DISORDER_BOUND = 250_000;

  typedef logic [SECTOR_W-1:0] sector_t;
  typedef logic [CRYSTAL_W-1:0] crystal_t;
  typedef logic [ENERGY_W-1:0] energy_t;

  // crystal table word
  typedef struct packed {
    logic [GAIN_W-1:0]          gain;
    logic signed [OFFSET_W-1:0] offset;
  } cal_t;

  // sector link beat
  localparam int BEAT_W = 128;

  typedef enum logic [1:0] {
    BEAT_SINGLE = 2'd0,
    BEAT_IDLE   = 2'd1,
    BEAT_RSVD2  = 2'd2,
    BEAT_RSVD3  = 2'd3
  } beat_kind_e;

  typedef struct packed {
    beat_kind_e  kind;
    logic [45:0] reserved_high;
    logic [15:0] crystal;
    logic [3:0]  reserved_low;
    energy_t     energy;
    time_t       stamp;
  } beat_t;

  // coincidence settings
  localparam int WINDOW_W = 11;
  localparam int WINDOW_MIN = 250;
  localparam int WINDOW_MAX = 2000;
  localparam int DELAY_W = 16;
  localparam int DELAY_MIN = 8000;
  localparam int DELAY_MAX = 64000;
  localparam int OPEN_MAX = 8;
  localparam int DELAY_LINE_DEPTH = 64;
  localparam int HOLD_DEPTH = 64;
  localparam int TOF_W = 13;

  typedef enum logic [1:0] {
    POLICY_DISCARD = 2'd0,
    POLICY_ALL     = 2'd1,
    POLICY_BEST    = 2'd2,
    POLICY_RSVD    = 2'd3
  } policy_e;

  // gating
  localparam int MAX_GATES = 32;
  localparam int GATE_W = 6;
  localparam int GATE_COUNT_W = 6;
  localparam int BEAT_NUM_W = 32;
  localparam int GATE_RECIP_W = 34;
  localparam int GATE_RECIP_SHIFT = 40;
  localparam int RR_NOMINAL_MIN = 4096;
  localparam logic [GATE_W-1:0] GATE_OVERTIME = 6'd62;
  localparam logic [GATE_W-1:0] GATE_NONE = 6'd63;

  // ecg samples and the adaptive band
  localparam int ECG_SAMPLE_W = 24;
  localparam int ECG_FULL_W = 35;
  localparam int ECG_INDEX_W = 32;
  localparam int ECG_PERIOD_W = 48;
  localparam int ECG_PERIOD_FRAC_W = 16;
  localparam int RR_BINS = 256;
  localparam int RR_BIN_COARSE = 30518;
  localparam int RR_HISTORY = 128;
  localparam int RR_ADAPT_MIN = 16;
  localparam int BAND_PERCENT_MAX = 100;
  localparam int REFRACTORY_MIN = 1;

  typedef enum logic [1:0] {
    VERDICT_ACCEPTED = 2'd0,
    VERDICT_REJECTED = 2'd1,
    VERDICT_MISSED   = 2'd2,
    VERDICT_LEAD_OFF = 2'd3
  } verdict_e;

  typedef enum logic [1:0] {
    EPOCH_CLASS_NONE = 2'd0,
    EPOCH_CLASS_TIME_MARK = 2'd1,
    EPOCH_CLASS_RWAVE = 2'd2,
    EPOCH_CLASS_RSVD = 2'd3
  } epoch_class_e;

  // loss causes
  typedef enum logic [3:0] {
    LOSS_INVALID_ID  = 4'd0,
    LOSS_RANGE       = 4'd1,
    LOSS_LATE        = 4'd2,
    LOSS_STALE_LATE  = 4'd3,
    LOSS_WINDOW_FULL = 4'd4,
    LOSS_DELAY_FULL  = 4'd5,
    LOSS_HOLD_CLOSED = 4'd6,
    LOSS_RWAVE_QUEUE = 4'd7,
    LOSS_DMA_PROMPT  = 4'd8,
    LOSS_DMA_DELAYED = 4'd9,
    LOSS_DMA_OTHER   = 4'd10
  } loss_cause_e;

  localparam int INGRESS_LOSS_CAUSES = 4;
  localparam int LOSS_COUNT_W = 32;

  // stream items between units
  typedef enum logic [3:0] {
    ITEM_SINGLE    = 4'd0,
    ITEM_PROMPT    = 4'd1,
    ITEM_DELAYED   = 4'd2,
    ITEM_TIME_MARK = 4'd3,
    ITEM_STALE     = 4'd4,
    ITEM_RECOVER   = 4'd5,
    ITEM_LOSS      = 4'd6,
    ITEM_RWAVE     = 4'd7,
    ITEM_VERDICT   = 4'd8,
    ITEM_EPOCH     = 4'd9
  } item_kind_e;

  localparam int LANES = 2;

  // field use by kind is listed in the interface document
  typedef struct packed {
    item_kind_e              kind;
    logic                    tag;
    time_t                   stamp;
    crystal_t                crystal_a;
    crystal_t                crystal_b;
    energy_t                 energy;
    logic signed [TOF_W-1:0] tof;
    logic [GATE_W-1:0]       gate;
    logic [BEAT_NUM_W-1:0]   beat;
    logic                    flag;
    sector_t                 sector;
    logic [3:0]              code;
    logic [31:0]             value;
  } item_t;

  // singles from a sector ingress to the merge
  typedef struct packed {
    time_t    stamp;
    energy_t  energy;
    crystal_t crystal;
    logic     tag;
  } single_t;

  // settings of the time-mark commit class
  typedef struct packed {
    logic [WINDOW_W-1:0]                     window;
    logic [DELAY_W-1:0]                      delay;
    policy_e                                 policy;
    energy_t                                 energy_low;
    energy_t                                 energy_high;
    logic [31:0]                             stale_timeout;
    logic [31:0]                             ts_range;
    logic                                    cal_enable;
    logic                                    bank_select;
    logic [MAX_SECTORS-1:0][MAX_SECTORS-1:0] fov_mask;
  } tm_settings_t;

  // settings of the r-wave commit class
  typedef struct packed {
    logic                    beat_source;
    coarse_t                 trigger_latency;
    coarse_t                 gate_delay;
    logic [GATE_COUNT_W-1:0] gate_count;
    logic                    band_mode;
    coarse_t                 rr_low;
    coarse_t                 rr_high;
    coarse_t                 rr_nominal;
    coarse_t                 missed_limit;
    coarse_t                 detect_latency;
    logic [6:0]              band_below;
    logic [6:0]              band_above;
    coarse_t                 refractory;
    logic [15:0]             detect_threshold;
    logic [7:0]              detect_adapt;
    logic [7:0]              learn_threshold;
    logic [ECG_SAMPLE_W-1:0] leadoff_level;
    logic [15:0]             leadoff_time;
    logic [15:0]             leadoff_recover;
  } r_settings_t;

  // ecg sample from the front end to the clock fit
  typedef struct packed {
    logic signed [ECG_SAMPLE_W-1:0] value;
    logic [ECG_INDEX_W-1:0]         index;
    time_t                          arrival;
    logic                           missing;
    logic                           leadoff;
  } ecg_raw_t;

  // ecg sample on scanner time, from the clock fit to the r-wave detector
  typedef struct packed {
    logic signed [ECG_SAMPLE_W-1:0] value;
    logic [ECG_INDEX_W-1:0]         index;
    time_t                          stamp;
    logic [ECG_PERIOD_W-1:0]        period;
    logic                           missing;
    logic                           leadoff;
  } ecg_sample_t;

  // filtered ecg from the band-pass to the r-wave detector, one per sample
  typedef struct packed {
    logic signed [ECG_FULL_W-1:0]   full;
    logic signed [ECG_SAMPLE_W-1:0] band;
    logic                           band_valid;
    ecg_sample_t sample;
  } ecg_filtered_t;

  // beat events from the classifier to the gate tagger
  typedef enum logic [1:0] {
    BEAT_EVENT_RWAVE  = 2'd0,
    BEAT_EVENT_MISSED = 2'd1,
    BEAT_EVENT_COMMIT = 2'd2,
    BEAT_EVENT_RSVD   = 2'd3
  } beat_event_kind_e;

  typedef struct packed {
    beat_event_kind_e        kind;
    time_t                   r_time;
    time_t                   start;
    logic [BEAT_NUM_W-1:0]   beat;
    logic                    close_valid;
    verdict_e                verdict;
    logic [BEAT_NUM_W-1:0]   closed_beat;
    coarse_t                 rr;
    logic                    commit;
    logic [GATE_COUNT_W-1:0] gate_count;
    logic [GATE_RECIP_W-1:0] gate_recip;
  } beat_event_t;

  // list-mode words
  localparam int WORD_W = 64;

  typedef enum logic [3:0] {
    WORD_NULL         = 4'd0,
    WORD_PROMPT       = 4'd1,
    WORD_DELAYED      = 4'd2,
    WORD_TIME_MARK    = 4'd3,
    WORD_RWAVE        = 4'd4,
    WORD_VERDICT      = 4'd5,
    WORD_EPOCH        = 4'd6,
    WORD_EPOCH_COUNTS = 4'd7,
    WORD_STALE        = 4'd8,
    WORD_RECOVER      = 4'd9,
    WORD_LOSS         = 4'd10
  } word_type_e;

  typedef struct packed {
    word_type_e              word_type;
    crystal_t                crystal_a;
    crystal_t                crystal_b;
    logic signed [TOF_W-1:0] tof;
    logic [GATE_W-1:0]       gate;
    logic [10:0]             beat_low;
  } coinc_word_t;

  typedef struct packed {
    word_type_e  word_type;
    logic [10:0] reserved;
    logic        commit;
    time_t       stamp;
  } time_mark_word_t;

  typedef struct packed {
    word_type_e  word_type;
    logic        late;
    logic [10:0] beat_low;
    time_t       r_time;
  } rwave_word_t;

  typedef struct packed {
    word_type_e            word_type;
    verdict_e              verdict;
    coarse_t               rr;
    logic [1:0]            reserved;
    logic [BEAT_NUM_W-1:0] beat;
  } verdict_word_t;

  typedef struct packed {
    word_type_e   word_type;
    epoch_class_e epoch_class;
    logic [25:0]  reserved;
    logic [31:0]  epoch;
  } epoch_word_t;

  typedef struct packed {
    word_type_e  word_type;
    logic [29:0] prompts;
    logic [29:0] delayeds;
  } epoch_counts_word_t;

  typedef struct packed {
    word_type_e word_type;
    sector_t    sector;
    logic [7:0] reserved;
    time_t      stamp;
  } sector_word_t;

  typedef struct packed {
    word_type_e  word_type;
    loss_cause_e cause;
    sector_t     sector;
    logic [19:0] reserved;
    logic [31:0] count;
  } loss_word_t;

  // host memory port
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int BURST_BEATS = 16;
  localparam int BURST_BYTES = 256;
  localparam int MAX_OUTSTANDING = 8;
  localparam int RING_RESERVE_BYTES = 512;

  // modular time order: a before b when b - a lies in (0, 2^47)
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = b - a;
    return (diff != '0) && !diff[TIME_W-1];
  endfunction

  function automatic logic time_at_or_before(time_t a, time_t b);
    time_t diff;
    diff = b - a;
    return !diff[TIME_W-1];
  endfunction

  function automatic time_t time_max(time_t a, time_t b);
    return time_before(a, b) ? b : a;
  endfunction

endpackage
