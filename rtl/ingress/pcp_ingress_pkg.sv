package pcp_ingress_pkg;

  import pcp_pkg::*;

  // horizon margins
  localparam time_t WATERMARK_MARGIN = time_t'(OFFSET_SPAN);
  localparam time_t DISORDER_MARGIN = time_t'(DISORDER_BOUND) + time_t'(OFFSET_SPAN) + time_t'(1);

  localparam int RANGE_SHIFT = 12;
  localparam int PRODUCT_W = ENERGY_W + GAIN_W;
  localparam energy_t ENERGY_MAX = '1;

  // counter increments of one clock, register order
  typedef struct packed {
    logic       forced;
    logic       singles;
    logic       filtered;
    logic       stale_late;
    logic [1:0] late;
    logic       range;
    logic       invalid;
  } ingress_events_t;

  // stage 2: tagged beat with its settings and calibration word
  typedef struct packed {
    logic                  idle;
    logic [LOCAL_ID_W-1:0] crystal;
    energy_t               energy;
    time_t                 stamp;
    logic                  tag;
    time_t                 distance;
    cal_t                  cal;
    logic                  cal_enable;
    logic [31:0]           ts_range;
    energy_t               energy_low;
    energy_t               energy_high;
  } stage2_t;

  // stage 3: calibrated time and scaled energy
  typedef struct packed {
    logic                  idle;
    logic [LOCAL_ID_W-1:0] crystal;
    energy_t               energy;
    logic [PRODUCT_W-1:0]  scaled;
    logic                  cal_enable;
    time_t                 stamp;
    time_t                 corrected;
    logic                  tag;
    energy_t               energy_low;
    energy_t               energy_high;
  } stage3_t;

  // stage 4: late check and horizon term
  typedef struct packed {
    logic                  idle;
    logic                  filtered;
    logic [LOCAL_ID_W-1:0] crystal;
    energy_t               energy;
    time_t                 corrected;
    logic                  tag;
    time_t                 term;
  } stage4_t;

endpackage
