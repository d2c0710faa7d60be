package pcp_rwave_pkg;

  // filter
  localparam int VALUE_W = pcp_pkg::ECG_SAMPLE_W;
  localparam int MEDIAN_TAPS = 9;
  localparam int PRODUCT_W = 43;
  localparam int MAC_W = 48;
  localparam int DECIMATE = 4;
  localparam int HUM_50_TAPS = 40;
  localparam int HUM_60_TAPS = 33;
  localparam int HUM_SUM_W = VALUE_W + 6;
  localparam int HUM_PAIR_W = pcp_pkg::ECG_FULL_W;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [HUM_PAIR_W-1:0] full_t;

  // correlation
  localparam int NCC_TAPS = 64;
  localparam int PEAK_TAP = 40;
  localparam int SEARCH_HOLD = 8;
  localparam int LINE_LEN = NCC_TAPS + SEARCH_HOLD;
  localparam int PEAK_LEAD = NCC_TAPS - 1 - PEAK_TAP;
  localparam int TEMPLATE_W = 16;
  localparam int TEMPLATE_SUM_W = VALUE_W + 3;
  localparam int CROSS_W = VALUE_W + TEMPLATE_W + 6;
  localparam int WINDOW_ENERGY_W = 2 * VALUE_W + 6;
  localparam int TEMPLATE_ENERGY_W = 2 * TEMPLATE_W + 6;
  localparam int LEARN_BEATS = 8;
  localparam int LEARN_SPAN = 150;
  localparam int AMPLITUDE_START = 3000;
  localparam int SETTLE = 640;
  localparam int ENERGY_GATE_SHIFT = 6;
  localparam int LEAD_FLOOR_SHIFT = 3;
  localparam int TALL_QUARTERS = 3;
  localparam int TALL_FAR_SHIFT = 1;
  localparam int STRONG_METRIC = 57344;
  localparam int DECAY_SPAN = 500;

  // mantissa and exponent form of the metric terms
  localparam int MANT_W = 24;
  localparam int EXP_W = 9;
  typedef struct packed {
    logic [MANT_W-1:0]       mant;
    logic signed [EXP_W-1:0] expo;
  } mag_t;

  // timing, in input samples: the candidate's R behind the record that carries its metric
  localparam int CAND_LAG = 228;
  // band records judged from the first rail sample on, so that a candidate whose R lies
  // before it can be declared
  localparam int DRAIN = CAND_LAG + DECIMATE * SEARCH_HOLD;

  // refinement window in the hum-free full-rate signal
  localparam int HISTORY_DEPTH = 512;
  localparam int HISTORY_W = 64;
  localparam int WINDOW_LEN = 11;
  localparam int WINDOW_READ_LAG = 200;
  localparam int DELTA_FRAC = 10;
  // baseline points SLOPE_SPAN samples either side of the window centre
  localparam int SLOPE_SPAN = 192;
  localparam int SLOPE_NEW_LAG = WINDOW_READ_LAG + (WINDOW_LEN - 1) / 2 - SLOPE_SPAN;
  localparam int SLOPE_OLD_LAG = WINDOW_READ_LAG + (WINDOW_LEN - 1) / 2 + SLOPE_SPAN;
  localparam int LEVEL_SHIFT = 12;
  // input-sample lag of window entry 0 in units of 2^-DELTA_FRAC (255.5 samples)
  localparam int LAG_BASE = 261632;
  localparam int LAG_W = 19;

endpackage
