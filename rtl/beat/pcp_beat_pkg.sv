package pcp_beat_pkg;
  import pcp_pkg::*;

  // shared by the beat units, each of which uses a subset
  /* verilator lint_off UNUSEDPARAM */
  localparam int GATE_FULL_W = 18;
  localparam int PRODUCT_W = COARSE_W + GATE_RECIP_W;
  localparam int RECIP_NUM_W = GATE_COUNT_W + GATE_RECIP_SHIFT;
  localparam int EVENT_QUEUE_DEPTH = 8;
  localparam int RECORD_CW = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int SERIAL_W = 5;
  localparam int HALF_W = TIME_W / 2;
  localparam int TREE_W = 64;
  localparam int HIST_CW = $clog2(RR_HISTORY + 1);
  localparam int WALK_BINS = 4;
  localparam int RR_SETTLE = 512;
  localparam int PERCENT_W = 8;
  localparam int BAND_NUM_W = COARSE_W + PERCENT_W;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // stretch of keys that one beat, or the gap after a miss, covers
  typedef struct packed {
    logic                    has_start;
    logic                    is_beat;
    logic                    closed;
    verdict_e                verdict;
    time_t                   start;
    logic [BEAT_NUM_W-1:0]   beat;
    logic [GATE_RECIP_W-1:0] recip;
    logic [GATE_COUNT_W-1:0] gate_count;
    logic [SERIAL_W-1:0]     serial;
  } region_t;

  // item leaving the order stage, with the region a beat record opens
  typedef struct packed {
    item_t    item;
    logic     update;
    region_t  next;
    verdict_e close_verdict;
  } order_lane_t;

  // item in the gate pipeline; each stage fills the fields of its step
  typedef struct packed {
    item_t                   item;
    logic                    is_coinc;
    logic                    in_beat;
    logic                    closed;
    logic                    accepted;
    half_t                   start_high;
    half_t                   diff_low;
    logic                    diff_borrow;
    logic                    saturated;
    logic [COARSE_W-1:0]     distance;
    logic [GATE_RECIP_W-1:0] recip;
    logic [GATE_COUNT_W-1:0] gate_count;
    product_t                product_sum;
    product_t                product_carry;
    logic [GATE_FULL_W-1:0]  gate_full;
    logic                    flush;
    logic                    flush_accepted;
  } gate_lane_t;

  // counter events of one lane, one clock after its item leaves the gate stage
  typedef struct packed {
    logic [MAX_GATES-1:0] open_hit;
    logic [MAX_GATES-1:0] closed_hit;
    logic                 delayed;
    logic                 accepted;
  } gate_event_t;

  // a beat record that moves the open counts into the totals of a verdict
  typedef struct packed {
    logic [LANES-1:0] lane;
    logic [1:0]       verdict;
  } gate_flush_t;

  function automatic logic kind_is_coinc(item_kind_e kind);
    return (kind == ITEM_PROMPT) || (kind == ITEM_DELAYED);
  endfunction

  function automatic logic kind_is_token(item_kind_e kind);
    return (kind == ITEM_TIME_MARK) || (kind == ITEM_STALE) || (kind == ITEM_RECOVER) ||
        (kind == ITEM_LOSS);
  endfunction

  // x >= y with the carry built as a tree
  // Synthesis maps a compare operator to its smallest form, a ripple chain as
  // long as the word, which takes most of the clock at 48 bits.
  function automatic logic at_least(logic [TREE_W-1:0] x, logic [TREE_W-1:0] y);
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    for (int i = 0; i < TREE_W; i++) begin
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

  // time order as in pcp_pkg: a at or before b when b - a has a clear top bit
  function automatic logic earlier_or_equal(time_t a, time_t b);
    return (a[TIME_W-1] == b[TIME_W-1]) == at_least(TREE_W'(b[TIME_W-2:0]), TREE_W'(a[TIME_W-2:0]));
  endfunction

  function automatic logic earlier(time_t a, time_t b);
    return earlier_or_equal(a, b) && (a != b);
  endfunction

  // product of distance and reciprocal as two rows, sum and carry, reduced
  // from the partial products by levels of full adders
  // The rows are added in the next stage, because the carry across the whole
  // product would not fit in the clock with the reduction in front of it.
  localparam int REDUCE_LEVELS = 8;

  function automatic product_t [1:0] product_rows(logic [COARSE_W-1:0] distance,
                                                  logic [GATE_RECIP_W-1:0] recip);
    product_t rows[COARSE_W];
    product_t next[COARSE_W];
    int count;
    int next_count;
    for (int i = 0; i < COARSE_W; i++) begin
      rows[i] = distance[i] ? (product_t'(recip) << i) : '0;
    end
    count = COARSE_W;
    for (int level = 0; level < REDUCE_LEVELS; level++) begin
      next_count = 0;
      for (int i = 0; i < COARSE_W; i++) begin
        next[i] = '0;
      end
      for (int i = 0; i + 2 < count; i += 3) begin
        next[next_count] = rows[i] ^ rows[i+1] ^ rows[i+2];
        next[next_count+1] = ((rows[i] & rows[i+1]) | (rows[i] & rows[i+2]) |
                              (rows[i+1] & rows[i+2])) << 1;
        next_count += 2;
      end
      for (int i = (count / 3) * 3; i < count; i++) begin
        next[next_count] = rows[i];
        next_count += 1;
      end
      if (count > 2) begin
        rows  = next;
        count = next_count;
      end
    end
    return {rows[1], rows[0]};
  endfunction

endpackage
