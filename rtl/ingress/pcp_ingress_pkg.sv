package pcp_ingress_pkg;

  import pcp_pkg::*;

  // horizon margins
  localparam time_t WATERMARK_MARGIN = time_t'(OFFSET_SPAN);
  localparam time_t DISORDER_MARGIN = time_t'(DISORDER_BOUND) + time_t'(OFFSET_SPAN) + time_t'(1);

  localparam int RANGE_SHIFT = 12;
  localparam int PRODUCT_W = ENERGY_W + GAIN_W;

  // The gain product is formed as two partial products in stage 2 and added
  // in stage 3. The low partial product keeps only its bits above the split,
  // because the bits below it are below the gain's fraction.
  localparam int GAIN_SPLIT = GAIN_W / 2;
  localparam int PARTIAL_W = ENERGY_W + GAIN_W - GAIN_SPLIT;
  localparam int PARTIAL_LOW_W = ENERGY_W;
  localparam energy_t ENERGY_MAX = '1;

  // wide sums are split into two halves over two stages
  localparam int HALF_W = TIME_W / 2;

  typedef logic [HALF_W-1:0] half_t;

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

  // one side of the range check: the low half of a time difference with its
  // borrow, and the high half before that borrow
  typedef struct packed {
    half_t high;
    logic  borrow;
    half_t low;
  } split_diff_t;

  // range limit TS_RANGE * 4096 in halves, with the high half plus one
  typedef struct packed {
    half_t high;
    half_t high_next;
    half_t low;
  } range_limit_t;

  // stage 2: tagged beat with its settings and the low halves of its sums
  typedef struct packed {
    logic                  idle;
    logic [LOCAL_ID_W-1:0] crystal;
    energy_t               energy;
    time_t                 stamp;
    logic                  tag;
    split_diff_t           ahead;
    split_diff_t           behind;
    range_limit_t          limit;
    logic                  cal_enable;
    logic                  bank_select;
    energy_t               energy_low;
    energy_t               energy_high;
  } stage2_t;

  // stage 3: partial products of the scaled energy, and calibrated time and
  // horizon term in halves
  typedef struct packed {
    logic                     idle;
    logic [LOCAL_ID_W-1:0]    crystal;
    energy_t                  energy;
    logic [PARTIAL_W-1:0]     scaled_high;
    logic [PARTIAL_LOW_W-1:0] scaled_low;
    logic                     cal_enable;
    half_t                    stamp_high;
    half_t                    corrected_low;
    logic                     corrected_carry;
    logic                     offset_negative;
    half_t                    term_low;
    logic                     term_borrow;
    logic                     tag;
    energy_t                  energy_low;
    energy_t                  energy_high;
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

  // time order as in pcp_pkg, with the carry of the low bits built as a tree
  // Synthesis maps a compare operator to its smallest form, a ripple chain as
  // long as the word, which takes most of the clock at 48 bits.
  localparam int TREE_W = 2 ** $clog2(TIME_W - 1);

  function automatic logic low_at_least(logic [TIME_W-2:0] x, logic [TIME_W-2:0] y);
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    greater = '0;
    equal   = '1;
    for (int i = 0; i < TIME_W - 1; i++) begin
      greater[i] = x[i] && !y[i];
      equal[i]   = (x[i] == y[i]);
    end
    for (int width = TREE_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        greater[i] = greater[2*i+1] || (equal[2*i+1] && greater[2*i]);
        equal[i]   = equal[2*i+1] && equal[2*i];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // a at or before b: b - a has a clear top bit
  function automatic logic earlier_or_equal(time_t a, time_t b);
    return (a[TIME_W-1] == b[TIME_W-1]) == low_at_least(b[TIME_W-2:0], a[TIME_W-2:0]);
  endfunction

  function automatic logic earlier(time_t a, time_t b);
    return earlier_or_equal(a, b) && (a != b);
  endfunction

  // difference above the limit, from the halves: a borrow lowers the high half
  // by one, which wraps to all ones from zero
  function automatic logic above_limit(split_diff_t diff, range_limit_t limit);
    logic high_above;
    logic high_equal;
    if (diff.borrow) begin
      high_above = (diff.high == '0) || (diff.high > limit.high_next);
      high_equal = (diff.high == limit.high_next);
    end else begin
      high_above = (diff.high > limit.high);
      high_equal = (diff.high == limit.high);
    end
    return high_above || (high_equal && (diff.low > limit.low));
  endfunction

endpackage
