package pcp_coinc_pkg;

  import pcp_pkg::*;

  // storage sizes
  localparam int IN_DEPTH = 8;
  localparam int IN_W = 3;
  localparam int RING_DEPTH = 32;
  localparam int RING_W = 5;
  localparam int LINE_DEPTH = 128;
  localparam int LINE_W = 7;
  localparam int ANCHOR_DEPTH = 16;
  localparam int TOKEN_DEPTH = 128;
  localparam int OUT_DEPTH = 8;
  localparam int HOLD_W = 6;

  // field widths
  localparam int SEQ_W = 16;
  localparam int AGE_W = 12;
  localparam int MULT_W = 6;
  localparam int REF_W = 6;
  localparam int SUM_W = ENERGY_W + 1;
  localparam int POS_W = 8;
  localparam int LINE_COUNT_W = LINE_W + 2;
  localparam int OPEN_W = 3;

  // a single tagged with the old epoch can be corrected up to this far past T
  localparam time_t OLD_TAG_SPAN = time_t'(OFFSET_SPAN);

  // a single with the settings of its epoch tag
  typedef struct packed {
    time_t                  stamp;
    crystal_t               crystal;
    sector_t                sector;
    energy_t                energy;
    logic                   tag;
    logic [WINDOW_W-1:0]    window;
    policy_e                policy;
    logic [MAX_SECTORS-1:0] pass;
    time_t                  start;
    logic [SEQ_W-1:0]       seq;
  } opener_t;

  // item between the input stage and the window stage
  typedef struct packed {
    item_t            item;
    logic             single;
    logic [AGE_W-1:0] delta;
    opener_t          info;
    time_t            decide;
  } stage_t;

  // item between the window stage and the delay stage
  typedef struct packed {
    item_t                 item;
    logic                  single;
    opener_t               info;
    time_t                 decide;
    logic [RING_W-1:0]     slot;
    logic [RING_DEPTH-1:0] partners;
    logic [31:0]           window_full;
  } window_out_t;

  typedef struct packed {
    opener_t           info;
    logic [AGE_W-1:0]  age;
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    logic [SEQ_W-1:0]  best_seq;
    logic [SUM_W-1:0]  best_sum;
    logic [REF_W-1:0]  refs;
    logic              own_done;
  } ring_entry_t;

  typedef struct packed {
    opener_t           info;
    logic              closed;
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    logic [SEQ_W-1:0]  best_seq;
    logic [SUM_W-1:0]  best_sum;
    logic [REF_W-1:0]  refs;
  } line_entry_t;

  // a kept single waiting for its pairs to be decided
  typedef struct packed {
    opener_t                    info;
    time_t                      decide;
    logic [RING_W-1:0]          slot;
    logic [RING_DEPTH-1:0]      partners;
    logic [1:0][LINE_DEPTH-1:0] windows;
    logic [MULT_W-1:0]          live_mult;
    logic                       live_best_valid;
    logic [SEQ_W-1:0]           live_best_seq;
  } anchor_t;

  // a token with its place among the anchors
  typedef struct packed {
    item_t            item;
    logic [POS_W-1:0] pos;
    logic [31:0]      window_full;
    logic [31:0]      delay_full;
  } token_t;

  function automatic logic seq_before(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  function automatic logic [MULT_W-1:0] mult_inc(logic [MULT_W-1:0] value);
    return (&value) ? value : value + 1'b1;
  endfunction

  function automatic logic [RING_W:0] ring_count(logic [RING_DEPTH-1:0] mask);
    logic [RING_W:0] count;
    count = '0;
    for (int i = 0; i < RING_DEPTH; i++) count = count + (RING_W + 1)'(mask[i]);
    return count;
  endfunction

  function automatic logic [LINE_W:0] line_count(logic [LINE_DEPTH-1:0] mask);
    logic [LINE_W:0] count;
    count = '0;
    for (int i = 0; i < LINE_DEPTH; i++) count = count + (LINE_W + 1)'(mask[i]);
    return count;
  endfunction

  // first set bit at or after head, circularly: {found, index}
  function automatic logic [RING_W:0] ring_first(logic [RING_DEPTH-1:0] mask,
                                                 logic [RING_W-1:0] head);
    logic [RING_DEPTH-1:0] rotated;
    logic [RING_W:0] result;
    rotated = RING_DEPTH'({mask, mask} >> head);
    result  = '0;
    for (int i = RING_DEPTH - 1; i >= 0; i--) begin
      if (rotated[i]) result = {1'b1, RING_W'(i) + head};
    end
    return result;
  endfunction

  function automatic logic [LINE_W:0] line_first(logic [LINE_DEPTH-1:0] mask,
                                                 logic [LINE_W-1:0] head);
    logic [LINE_DEPTH-1:0] rotated;
    logic [LINE_W:0] result;
    rotated = LINE_DEPTH'({mask, mask} >> head);
    result  = '0;
    for (int i = LINE_DEPTH - 1; i >= 0; i--) begin
      if (rotated[i]) result = {1'b1, LINE_W'(i) + head};
    end
    return result;
  endfunction

endpackage
