package pcp_beat_pkg;
  import pcp_pkg::*;

  // shared by the beat units, each of which uses a subset
  /* verilator lint_off UNUSEDPARAM */
  localparam int GATE_FULL_W = 18;
  localparam int PRODUCT_W = COARSE_W + GATE_RECIP_W;
  localparam int RECIP_LOW_W = GATE_RECIP_W / 2;
  localparam int RECIP_NUM_W = GATE_COUNT_W + GATE_RECIP_SHIFT;
  localparam int EVENT_QUEUE_DEPTH = 8;
  /* verilator lint_on UNUSEDPARAM */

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
  } region_t;

  // item leaving the order stage, with the region a beat record opens
  typedef struct packed {
    item_t    item;
    logic     update;
    region_t  next;
    verdict_e close_verdict;
  } order_lane_t;

  // item in the gate pipeline
  typedef struct packed {
    item_t                   item;
    logic                    is_coinc;
    logic                    in_beat;
    logic                    closed;
    logic                    accepted;
    logic                    saturated;
    logic [COARSE_W-1:0]     distance;
    logic [GATE_RECIP_W-1:0] recip;
    logic [GATE_COUNT_W-1:0] gate_count;
    logic [PRODUCT_W-1:0]    product_low;
    logic [PRODUCT_W-1:0]    product_high;
    logic [GATE_FULL_W-1:0]  gate_full;
    logic                    flush;
    logic                    flush_accepted;
  } gate_lane_t;

  function automatic logic kind_is_coinc(item_kind_e kind);
    return (kind == ITEM_PROMPT) || (kind == ITEM_DELAYED);
  endfunction

  function automatic logic kind_is_token(item_kind_e kind);
    return (kind == ITEM_TIME_MARK) || (kind == ITEM_STALE) || (kind == ITEM_RECOVER) ||
        (kind == ITEM_LOSS);
  endfunction

endpackage
