package pcp_coinc_pkg;

  import pcp_pkg::*;

  // arrays above this size belong in SRAM macros, so every array here stays at or below it
  localparam int ARRAY_BITS_MAX = 4096;

  // queues between the stages
  localparam int IN_DEPTH = 8;
  localparam int HAND_DEPTH = 4;
  localparam int OUT_DEPTH = 8;

  // field widths
  localparam int SEQ_W = 8;
  localparam int MULT_W = 2;
  // later singles that one window has taken, up to OPEN_MAX
  localparam int TAKEN_W = $clog2(OPEN_MAX + 1);
  // WINDOW_FULL counts of one lane, its own drop and the full windows it finds
  localparam int FULL_W = 4;
  localparam int SUM_W = ENERGY_W + 1;
  localparam int LINE_ID_W = 7;
  // distance back from an arrival to a prompt partner, up to the largest ring
  localparam int BACK_W = 6;
  localparam int CREDIT_W = 8;
  // open prompt windows and the other lane
  localparam int PROMPT_N = OPEN_MAX + 1;
  // window slots of each tag's list of open delayed windows
  localparam int LOOK = OPEN_MAX + 2;
  // Low bits of a delayed window's start. A window in a line starts after the
  // last admitted live single and at most DELAY_MAX after it.
  localparam int START_W = 20;
  // distance of a single from the live single before it, saturated
  localparam int GAP_W = 17;
  // a returned credit can be taken this many places after the single that closed its window
  localparam int RETURN_PLACES = 6;
  localparam int PLACE_W = 3;
  localparam int HIGH_PART_W = TIME_W - START_W;
  localparam int BODY_W = 2 * CRYSTAL_W + TOF_W;
  // the widest select of one stage; the delay-line slots are read in banks of this size
  localparam int BANK_SLOTS = 32;

  // a single tagged with the old epoch can be corrected up to this far past T
  localparam time_t OLD_TAG_SPAN = time_t'(OFFSET_SPAN);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [LINE_ID_W-1:0] line_id_t;
  typedef logic [BACK_W-1:0] back_t;

  // pairing settings of one epoch tag
  typedef struct packed {
    logic [WINDOW_W-1:0]                     window;
    logic [DELAY_W-1:0]                      delay;
    policy_e                                 policy;
    logic [MAX_SECTORS-1:0][MAX_SECTORS-1:0] fov_mask;
  } pairing_t;

  // a single or token of the merge stream, with the fields that this unit reads
  typedef struct packed {
    item_kind_e  kind;
    logic        tag;
    time_t       stamp;
    sector_t     sector;
    crystal_t    crystal;
    energy_t     energy;
    logic        flag;
    logic [3:0]  code;
    logic [31:0] value;
  } stream_t;

  // running multiplicity and best partner of a window; best names the partner by
  // its sequence number (prompt) or its delay-line slot (delayed)
  typedef struct packed {
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    sum_t              best_sum;
    seq_t              best;
  } score_t;

  // what the decision reads of a single or an opener
  typedef struct packed {
    logic              final_bit;
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    seq_t              best;
  } narrow_t;

  // an open prompt window; end_low is the low part of stamp + W with the carry
  // into the high part, and later counts the later singles that took it
  typedef struct packed {
    time_t              stamp;
    logic [WINDOW_W:0]  end_low;
    logic               tag;
    sector_t            sector;
    energy_t            energy;
    seq_t               seq;
    logic [TAKEN_W-1:0] later;
    score_t             score;
  } open_t;

  // a lane between the compares and the list update; single marks any single
  // taken, dropped or not, and partners and pass are by list position after the
  // update of the clock in which the compares are registered
  typedef struct packed {
    stream_t             entry;
    logic                taken;
    logic                single;
    logic                kept;
    logic                dropped;
    logic [FULL_W-1:0]   full;
    logic [WINDOW_W:0]   end_low;
    seq_t                seq;
    logic [TAKEN_W-1:0]  later;
    score_t              score;
    logic [PROMPT_N-1:0] partners;
    logic [PROMPT_N-1:0] pass;
  } prompt_lane_t;

  // one lane after the prompt match; seq is the single's own number, or the
  // number of the next single for a token or a dropped single, and full counts
  // its WINDOW_FULL losses, its own drop and the full windows that it closed
  typedef struct packed {
    stream_t             entry;
    logic                single;
    logic                dropped;
    logic [FULL_W-1:0]   full;
    seq_t                seq;
    logic [PROMPT_N-1:0] partners;
    logic [PROMPT_N-1:0] pass;
    seq_t [PROMPT_N-1:0] partner_seq;
  } match_t;

  typedef logic [START_W-1:0] start_t;

  // what a delayed pair needs of its opener
  typedef struct packed {
    line_id_t id;
    seq_t     seq;
    sector_t  sector;
    energy_t  energy;
  } partner_t;

  // an opener in its tag's line, with the low bits of its window's start and end
  typedef struct packed {
    start_t   start;
    start_t   finish;
    partner_t partner;
  } opener_t;


  // a single in the partner buffer: prompt partners by list position, delayed
  // openers in opener order
  typedef struct packed {
    crystal_t                crystal;
    logic [PROMPT_N-1:0]     prompt;
    logic [PROMPT_N-1:0]     prompt_pass;
    seq_t [PROMPT_N-1:0]     prompt_seq;
    logic [OPEN_MAX-1:0]     delayed;
    logic [OPEN_MAX-1:0]     delayed_pass;
    line_id_t [OPEN_MAX-1:0] delayed_id;
    logic [MULT_W-1:0]       live_mult;
    logic                    live_best_valid;
    line_id_t                live_best;
  } arrival_t;

  // a token in the partner buffer; a time mark brings the losses counted before it
  typedef struct packed {
    logic        flag;
    sector_t     sector;
    logic [3:0]  code;
    logic [31:0] value;
    logic [31:0] window_full;
    logic [31:0] delay_full;
  } token_t;

  localparam int ENTRY_BODY_W = $bits(arrival_t);

  // the final state of a delayed window as it closes
  typedef struct packed {
    line_id_t          id;
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    seq_t              best;
  } line_close_t;

  // partner buffer entry; seq as in match_t
  typedef struct packed {
    item_kind_e              kind;
    logic                    tag;
    time_t                   stamp;
    seq_t                    seq;
    logic [ENTRY_BODY_W-1:0] body;
  } entry_t;

  // what the hand-over queue adds to an entry as it is written
  typedef struct packed {
    start_t           start;
    start_t           finish;
    logic [GAP_W-1:0] gap;
    logic             reach;
  } hand_extra_t;

  // a lane of the delayed match; a probe is a live single that waits, compared
  // only for the windows it passes
  typedef enum logic [2:0] {
    LANE_NONE,
    LANE_LIVE,
    LANE_DROPPED,
    LANE_TOKEN,
    LANE_PROBE,
    LANE_HORIZON
  } lane_kind_e;

  typedef struct packed {
    lane_kind_e             kind;
    entry_t                 entry;
    logic [HIGH_PART_W-1:0] up;
    sector_t                sector;
    energy_t                energy;
    logic [PLACE_W-1:0]     place;
    logic [FULL_W-1:0]      full;
    logic                   refused;
    logic [2:0]             swept;
  } delay_lane_t;

  // what passes with the lanes of one clock
  typedef struct packed {
    seq_t  next;
    logic  last;
    time_t stamp;
  } delay_group_t;

  // running state of an open delayed window
  typedef struct packed {
    logic [3:0] count;
    score_t     score;
  } window_state_t;

  // an arrival as the partner buffer keeps it, each prompt partner named by its
  // distance back in sequence numbers
  typedef struct packed {
    crystal_t                crystal;
    logic [PROMPT_N-1:0]     prompt;
    logic [PROMPT_N-1:0]     prompt_pass;
    back_t [PROMPT_N-1:0]    prompt_back;
    logic [OPEN_MAX-1:0]     delayed;
    logic [OPEN_MAX-1:0]     delayed_pass;
    line_id_t [OPEN_MAX-1:0] delayed_id;
    logic [MULT_W-1:0]       live_mult;
    logic                    live_best_valid;
    line_id_t                live_best;
  } partners_t;

  localparam int PARTNERS_W = $bits(partners_t);
  localparam int TOKEN_W = $bits(token_t);
  localparam int BUFFER_BODY_W = (PARTNERS_W > TOKEN_W) ? PARTNERS_W : TOKEN_W;

  // partner buffer word; seq as in match_t
  typedef struct packed {
    item_kind_e               kind;
    logic                     tag;
    time_t                    stamp;
    seq_t                     seq;
    logic [BUFFER_BODY_W-1:0] body;
  } buffered_t;

  // what the enumeration reads of a delay-line slot
  typedef struct packed {
    logic             tag;
    logic [TOF_W-1:0] start;
    crystal_t         crystal;
  } line_data_t;

  // an output item; the body holds the crystals and TOF of a pair, or the
  // flag, sector, code and value of a token
  typedef struct packed {
    item_kind_e        kind;
    logic              tag;
    time_t             stamp;
    logic [BODY_W-1:0] body;
  } out_t;

  // a record of the candidate queue; anchor is the sequence number of the later
  // single, or of the next single for a token
  typedef struct packed {
    out_t              item;
    logic              pass;
    seq_t              anchor;
    seq_t              opener;
    line_id_t          line;
    logic [MULT_W-1:0] live_mult;
    logic              live_best_valid;
    line_id_t          live_best;
  } record_t;

  // Sums and differences with the carries found by a parallel prefix, and a
  // comparison as a tree of (greater, equal) pairs. Synthesis keeps these trees,
  // where from a plain + or > it tends to build a ripple chain.
  function automatic time_t prefix_add(time_t a, time_t b, logic carry_in);
    time_t generate_bits;
    time_t propagate_bits;
    time_t group_generate;
    time_t group_propagate;
    time_t carry;
    for (int i = 0; i < TIME_W; i++) begin
      generate_bits[i]  = a[i] && b[i];
      propagate_bits[i] = a[i] ^ b[i];
    end
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] || (propagate_bits[0] && carry_in);
    for (int step = 1; step < TIME_W; step = step * 2) begin
      for (int i = TIME_W - 1; i >= step; i--) begin
        group_generate[i]  = group_generate[i] || (group_propagate[i] && group_generate[i-step]);
        group_propagate[i] = group_propagate[i] && group_propagate[i-step];
      end
    end
    carry = {group_generate[TIME_W-2:0], carry_in};
    return propagate_bits ^ carry;
  endfunction

  function automatic time_t time_sub(time_t a, time_t b);
    return prefix_add(a, ~b, 1'b1);
  endfunction

  function automatic time_t time_add(time_t a, time_t b);
    return prefix_add(a, b, 1'b0);
  endfunction

  function automatic logic above(logic [15:0] a, logic [15:0] b);
    logic [15:0] greater;
    logic [15:0] equal;
    for (int i = 0; i < 16; i++) begin
      greater[i] = a[i] && !b[i];
      equal[i]   = a[i] == b[i];
    end
    for (int width = 8; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        greater[i] = greater[2*i+1] || (equal[2*i+1] && greater[2*i]);
        equal[i]   = equal[2*i+1] && equal[2*i];
      end
    end
    return greater[0];
  endfunction

  // modular time order: a before b when b - a lies in (0, 2^47)
  function automatic logic stamp_before(time_t a, time_t b);
    time_t diff;
    diff = time_sub(b, a);
    return (diff != '0) && !diff[TIME_W-1];
  endfunction

  function automatic logic stamp_at_or_before(time_t a, time_t b);
    time_t diff;
    diff = time_sub(b, a);
    return !diff[TIME_W-1];
  endfunction

  // unsigned x >= y of up to 63 bits as a tree of (greater, equal) pairs
  function automatic logic at_least(logic [62:0] x, logic [62:0] y);
    logic [63:0] greater;
    logic [63:0] equal;
    greater = '0;
    equal   = '1;
    for (int i = 0; i < 63; i++) begin
      greater[i] = x[i] && !y[i];
      equal[i]   = x[i] == y[i];
    end
    for (int width = 32; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        greater[i] = greater[2*i+1] || (equal[2*i+1] && greater[2*i]);
        equal[i]   = equal[2*i+1] && equal[2*i];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // t is at or before a bound, which excludes its value when strict; the sign of
  // bound - t is that of the top bits and the borrow of the rest
  function automatic logic bound_covers(time_t bound, logic strict, time_t t);
    logic negative;
    negative = (t[TIME_W-1] == bound[TIME_W-1]) ^
        at_least(63'(bound[TIME_W-2:0]), 63'(t[TIME_W-2:0]));
    return !negative && (bound != t || !strict);
  endfunction

  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = SEQ_W'(time_sub(TIME_W'(b), TIME_W'(a)));
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction





  // a at or after b, for two low parts of times that lie less than 2^(START_W - 2)
  // after a base whose top two low bits plus one are up
  function automatic logic near_at_least(start_t a, start_t b, logic [1:0] up);
    if (a[START_W-1:START_W-2] == b[START_W-1:START_W-2])
      return at_least(63'(a[START_W-3:0]), 63'(b[START_W-3:0]));
    return a[START_W-1:START_W-2] == up;
  endfunction

  function automatic start_t start_sub(start_t a, start_t b);
    return START_W'(time_sub(TIME_W'(a), TIME_W'(b)));
  endfunction

  function automatic logic seq_at_or_before(seq_t a, seq_t b);
    return !seq_before(b, a);
  endfunction

  // b lies more than window after a, for a at or before b
  function automatic logic past_window(time_t a, time_t b, logic [WINDOW_W-1:0] window);
    time_t diff;
    diff = time_sub(b, a);
    return !diff[TIME_W-1] && ((diff[TIME_W-2:WINDOW_W] != '0) || above(
        16'(diff[WINDOW_W-1:0]), 16'(window)
    ));
  endfunction

  // carry-select add of a small count, whose bits tend to come late
  function automatic logic [31:0] count_add(logic [31:0] value, logic [3:0] delta);
    logic [4:0] low;
    low = {1'b0, value[3:0]} + {1'b0, delta};
    return {low[4] ? value[31:4] + 1'b1 : value[31:4], low[3:0]};
  endfunction

  function automatic logic [MULT_W-1:0] mult_add(logic [MULT_W-1:0] value, logic [1:0] add);
    logic [MULT_W:0] sum;
    sum = {1'b0, value} + (MULT_W + 1)'(add);
    return sum[MULT_W] ? '1 : sum[MULT_W-1:0];
  endfunction

  // b lies in [a, a + window] for a at or before b
  function automatic logic in_window(time_t a, time_t b, logic [WINDOW_W-1:0] window);
    time_t diff;
    diff = time_sub(b, a);
    return (diff[TIME_W-1:WINDOW_W] == '0) && !above(16'(diff[WINDOW_W-1:0]), 16'(window));
  endfunction

  function automatic sum_t energy_sum(energy_t a, energy_t b);
    return SUM_W'(time_add(TIME_W'(a), TIME_W'(b)));
  endfunction

  // ones of up to 16 bits, added as a tree
  function automatic logic [4:0] ones(logic [15:0] mask);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) pairs[i] = {1'b0, mask[2*i]} + {1'b0, mask[2*i+1]};
    for (int i = 0; i < 4; i++) quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    for (int i = 0; i < 2; i++) octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction


  function automatic logic two_set(logic [31:0] mask);
    logic [31:0] one;
    logic [31:0] two;
    one = mask;
    two = '0;
    for (int width = 16; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        two[i] = two[2*i] || two[2*i+1] || (one[2*i] && one[2*i+1]);
        one[i] = one[2*i] || one[2*i+1];
      end
    end
    return two[0];
  endfunction



  // field-of-view bit of a sector pair under one tag's mask
  function automatic logic pass_bit(logic [MAX_SECTORS-1:0][MAX_SECTORS-1:0] mask, sector_t a,
                                    sector_t b);
    return (a < b) ? mask[a][b] : mask[b][a];
  endfunction



  function automatic out_t out_pair(logic delayed, logic tag, logic [TOF_W-1:0] opener_time,
                                    crystal_t opener_crystal, time_t later_time,
                                    crystal_t later_crystal);
    out_t             item;
    logic             opener_is_a;
    logic [TOF_W-1:0] tof;
    opener_is_a = opener_crystal <= later_crystal;
    tof = opener_is_a ? later_time[TOF_W-1:0] - opener_time : opener_time - later_time[TOF_W-1:0];
    item.kind = delayed ? ITEM_DELAYED : ITEM_PROMPT;
    item.tag = tag;
    item.stamp = later_time;
    item.body = opener_is_a ? {opener_crystal, later_crystal, tof}
        : {later_crystal, opener_crystal, tof};
    return item;
  endfunction

  function automatic out_t out_token(item_kind_e kind, logic tag, time_t stamp, logic flag,
                                     sector_t sector, logic [3:0] code, logic [31:0] value);
    out_t item;
    item.kind  = kind;
    item.tag   = tag;
    item.stamp = stamp;
    item.body  = BODY_W'({flag, sector, code, value});
    return item;
  endfunction

  function automatic logic is_pair(item_kind_e kind);
    return (kind == ITEM_PROMPT) || (kind == ITEM_DELAYED);
  endfunction

  // the full item, with every field that the kind does not use at zero
  function automatic item_t out_item(out_t value);
    item_t item;
    item = '0;
    item.kind = value.kind;
    item.tag = value.tag;
    item.stamp = value.stamp;
    if (is_pair(value.kind)) begin
      {item.crystal_a, item.crystal_b, item.tof} = value.body;
    end else begin
      {item.flag, item.sector, item.code, item.value} = value.body[40:0];
    end
    return item;
  endfunction

endpackage
