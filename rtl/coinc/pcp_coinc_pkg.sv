package pcp_coinc_pkg;

  import pcp_pkg::*;

  // storage sizes
  localparam int IN_DEPTH = 8;
  localparam int IN_W = 3;
  localparam int BUF_DEPTH = 32;
  localparam int BUF_W = 5;
  localparam int LINE_DEPTH = 80;
  localparam int LINE_W = 7;
  localparam int LINE_PTR_W = 8;
  localparam int LOOK = 10;
  localparam int TOKEN_DEPTH = 128;
  localparam int MARK_DEPTH = 8;
  localparam int EMIT_N = 4;
  localparam int OUT_DEPTH = 8;
  localparam int HOLD_W = 6;

  // field widths
  localparam int SEQ_W = 8;
  localparam int MULT_W = 2;
  localparam int SUM_W = ENERGY_W + 1;
  localparam int PART_N = OPEN_MAX + 1;
  localparam int WID_W = LINE_W + 1;
  localparam int LINE_COUNT_W = LINE_W + 2;
  localparam int PICK_N = PART_N + OPEN_MAX;
  localparam int PICK_W = 5;

  // a single tagged with the old epoch can be corrected up to this far past T
  localparam time_t OLD_TAG_SPAN = time_t'(OFFSET_SPAN);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WID_W-1:0] wid_t;
  typedef logic [LINE_W-1:0] line_index_t;
  typedef logic [LINE_PTR_W-1:0] line_ptr_t;

  // a single with the settings of its epoch tag
  typedef struct packed {
    time_t                  stamp;
    crystal_t               crystal;
    sector_t                sector;
    energy_t                energy;
    logic                   tag;
    logic [WINDOW_W-1:0]    window;
    logic [WINDOW_W-1:0]    widest;
    logic [DELAY_W-1:0]     delay;
    policy_e                policy;
    logic [MAX_SECTORS-1:0] pass;
  } info_t;

  // one lane after the prompt match
  typedef struct packed {
    item_t                        item;
    logic                         single;
    seq_t                         seq;
    info_t                        info;
    logic [PART_N-1:0]            partners;
    logic [PART_N-1:0][SEQ_W-1:0] partner_seq;
    logic [31:0]                  window_full;
  } match_t;

  // one lane after the delayed match
  typedef struct packed {
    match_t                 match;
    logic [1:0][LINE_W-1:0] base;
    logic [1:0][LOOK-1:0]   windows;
    logic [31:0]            delay_full;
  } lane_t;

  // a static entry of the delay line
  typedef struct packed {
    time_t                  start;
    logic [WINDOW_W-1:0]    window;
    crystal_t               crystal;
    energy_t                energy;
    policy_e                policy;
    logic [MAX_SECTORS-1:0] pass;
    seq_t                   seq;
  } opener_t;

  // running state of a prompt or delayed window
  typedef struct packed {
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    logic [SUM_W-1:0]  best_sum;
    seq_t              best_seq;
  } score_t;

  // delayed side of an anchor
  typedef struct packed {
    logic [OPEN_MAX-1:0]            valid;
    logic [OPEN_MAX-1:0][WID_W-1:0] wid;
    logic [MULT_W-1:0]              mult;
    logic                           best_valid;
    wid_t                           best;
    logic                           mixed;
  } delayed_t;

  // a token with its place among the anchors; tokens use no pair or gate field
  typedef struct packed {
    item_kind_e  kind;
    logic        tag;
    time_t       stamp;
    logic        flag;
    sector_t     sector;
    logic [3:0]  code;
    logic [31:0] value;
    seq_t        pos;
  } token_t;

  // losses counted up to a time mark
  typedef struct packed {
    logic [31:0] window_full;
    logic [31:0] delay_full;
  } mark_count_t;

  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  // delay line pointers run over twice the depth, indices over the depth
  function automatic line_ptr_t line_ptr_add(line_ptr_t ptr, line_ptr_t step);
    logic [LINE_PTR_W:0] sum;
    sum = {1'b0, ptr} + {1'b0, step};
    return (sum >= (LINE_PTR_W + 1)'(2 * LINE_DEPTH)) ? LINE_PTR_W'(sum - (LINE_PTR_W + 1)'(2 * LINE_DEPTH))
        : LINE_PTR_W'(sum);
  endfunction

  function automatic line_ptr_t line_ptr_diff(line_ptr_t later, line_ptr_t earlier);
    return (later >= earlier) ? later - earlier : later + LINE_PTR_W'(2 * LINE_DEPTH) - earlier;
  endfunction

  function automatic line_index_t line_index(line_ptr_t ptr);
    return (ptr >= LINE_PTR_W'(LINE_DEPTH)) ? LINE_W'(ptr - LINE_PTR_W'(LINE_DEPTH)) : LINE_W'(ptr);
  endfunction

  function automatic line_index_t line_index_add(line_index_t index, line_index_t step);
    logic [LINE_W:0] sum;
    sum = {1'b0, index} + {1'b0, step};
    return (sum >= (LINE_W + 1)'(LINE_DEPTH)) ? LINE_W'(sum - (LINE_W + 1)'(LINE_DEPTH)) : LINE_W'(sum);
  endfunction

  function automatic line_index_t line_offset(line_index_t index, line_index_t base);
    return (index >= base) ? index - base : index + LINE_W'(LINE_DEPTH) - base;
  endfunction

  function automatic logic [MULT_W-1:0] mult_add(logic [MULT_W-1:0] value, logic [1:0] add);
    logic [MULT_W:0] sum;
    sum = {1'b0, value} + (MULT_W + 1)'(add);
    return sum[MULT_W] ? '1 : sum[MULT_W-1:0];
  endfunction

  // b lies in [a, a + window] for a at or before b
  function automatic logic in_window(time_t a, time_t b, logic [WINDOW_W-1:0] window);
    time_t diff;
    diff = b - a;
    return (diff[TIME_W-1:WINDOW_W] == '0) && (diff[WINDOW_W-1:0] <= window);
  endfunction

  function automatic logic [3:0] count8(logic [OPEN_MAX-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < OPEN_MAX; i++) count = count + 4'(mask[i]);
    return count;
  endfunction

  function automatic logic [3:0] count_look(logic [LOOK-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < LOOK; i++) count = count + 4'(mask[i]);
    return count;
  endfunction

  function automatic item_t pair_item(logic delayed, logic tag, logic [TOF_W-1:0] opener_time,
                                      crystal_t opener_crystal, time_t later_time,
                                      crystal_t later_crystal);
    item_t item;
    logic  opener_is_a;
    item = '0;
    opener_is_a = opener_crystal <= later_crystal;
    item.kind = delayed ? ITEM_DELAYED : ITEM_PROMPT;
    item.tag = tag;
    item.stamp = later_time;
    item.crystal_a = opener_is_a ? opener_crystal : later_crystal;
    item.crystal_b = opener_is_a ? later_crystal : opener_crystal;
    item.tof = opener_is_a ? later_time[TOF_W-1:0] - opener_time
        : opener_time - later_time[TOF_W-1:0];
    return item;
  endfunction

endpackage
