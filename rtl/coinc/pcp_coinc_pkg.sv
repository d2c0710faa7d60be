package pcp_coinc_pkg;

  import pcp_pkg::*;

  // arrays above this size belong in SRAM macros, so every queue here stays at or below it
  localparam int ARRAY_BITS_MAX = 4096;

  // storage sizes and their bounds
  // input queue: two lanes a clock behind a ready that reads the registered count
  localparam int IN_DEPTH = 8;
  localparam int IN_W = 3;
  // hand-over to the delayed match: two batches, so that its ready reads a register
  localparam int HAND_DEPTH = 4;
  localparam int HAND_W = 2;
  // entries from the oldest one that a pair still names to the newest single
  localparam int BUF_DEPTH = 32;
  localparam int BUF_W = 5;
  // DELAY_LINE_DEPTH open windows and the closed ones of the last two window spans,
  // in banks of LOOK entries so that LOOK consecutive entries come from different banks
  localparam int LINE_DEPTH = DELAY_LINE_DEPTH + 2 * OPEN_MAX;
  localparam int LOOK = OPEN_MAX + 2;
  localparam int LINE_BANKS = LOOK;
  localparam int LINE_ROWS = 8;
  localparam int ROW_W = 3;
  localparam int BANK_W = 4;
  localparam int LINE_W = ROW_W + BANK_W;
  // a time mark, 64 loss reports and a stale and a recovery marker per sector, with
  // the four batches in flight, wait behind one anchor at most
  localparam int TOKEN_DEPTH = 128;
  // time marks are 1 ms apart, so this covers the batches in flight
  localparam int MARK_DEPTH = 16;
  // anchors looked at by the emitter in a clock
  localparam int EMIT_N = 4;
  // output queue: two items a clock behind a ready that reads the registered count
  localparam int OUT_DEPTH = 8;
  // the hold takes HOLD_DEPTH items, as the interface fixes
  localparam int HOLD_W = $clog2(HOLD_DEPTH);
  // batches between the match stage and the token queue
  localparam int FLIGHT = 4 * LANES;

  // field widths
  localparam int SEQ_W = 8;
  localparam int MULT_W = 2;
  localparam int SUM_W = ENERGY_W + 1;
  localparam int PART_N = OPEN_MAX + 1;
  localparam int WID_W = LINE_W + 1;
  localparam int LINE_COUNT_W = LINE_W + 2;
  localparam int PICK_N = PART_N + OPEN_MAX;
  localparam int PICK_W = 5;
  localparam int BEST_N = LOOK;
  localparam int BODY_W = 2 * CRYSTAL_W + TOF_W;

  // Start times are kept modulo 2^START_W. Every entry past the end pointer starts
  // at most DELAY_MAX after the last single taken and at most WINDOW_MAX before it,
  // and a single 2^FAR_SHIFT or more after that one has passed them all.
  localparam int FAR_SHIFT = 17;
  localparam int START_W = FAR_SHIFT + 2;

  // a single tagged with the old epoch can be corrected up to this far past T
  localparam time_t OLD_TAG_SPAN = time_t'(OFFSET_SPAN);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WID_W-1:0] wid_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [START_W-1:0] start_t;

  // place in a delay line: row and a bank below LINE_BANKS
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [BANK_W-1:0] bank;
  } line_pos_t;

  typedef struct packed {
    logic      lap;
    line_pos_t pos;
  } line_ptr_t;

  // pairing settings of one epoch tag; widest is the larger window of the two tags
  typedef struct packed {
    logic [WINDOW_W-1:0]                     window;
    logic [WINDOW_W-1:0]                     widest;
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

  // one lane after the prompt match
  typedef struct packed {
    stream_t                      entry;
    logic                         single;
    seq_t                         seq;
    logic [PART_N-1:0]            partners;
    logic [PART_N-1:0][SEQ_W-1:0] partner_seq;
    logic [31:0]                  window_full;
  } match_t;

  // the fields of a hand-over lane that the delayed match compares first, kept in
  // registers beside the queue
  typedef struct packed {
    time_t stamp;
    logic  tag;
    logic  single;
  } lane_head_t;

  // one lane after the delayed match; full counts the DELAY_FULL losses at its single
  typedef struct packed {
    match_t               match;
    logic [1:0][LOOK-1:0] windows;
    logic [3:0]           full;
  } lane_t;

  // opener fields that the scores read at the positions of a batch
  typedef struct packed {
    energy_t energy;
    sector_t sector;
    seq_t    seq;
  } look_t;

  // static part of a delay line entry, beside its start time
  typedef struct packed {
    crystal_t crystal;
    energy_t  energy;
    sector_t  sector;
    seq_t     seq;
  } opener_t;

  // a single in the window buffer
  typedef struct packed {
    time_t    stamp;
    crystal_t crystal;
    sector_t  sector;
    energy_t  energy;
    logic     tag;
  } info_t;

  // running state of a prompt or delayed window
  typedef struct packed {
    logic [MULT_W-1:0] mult;
    logic              best_valid;
    sum_t              best_sum;
    seq_t              best_seq;
  } score_t;

  // delayed side of an anchor, windows in opener order
  typedef struct packed {
    logic [OPEN_MAX-1:0]            valid;
    logic [OPEN_MAX-1:0][WID_W-1:0] wid;
    logic [OPEN_MAX-1:0]            pass;
    logic [MULT_W-1:0]              mult;
    logic                           best_valid;
    wid_t                           best;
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

  // an output item; the body holds the crystals and TOF of a pair, or the
  // flag, sector, code and value of a token
  typedef struct packed {
    item_kind_e        kind;
    logic              tag;
    time_t             stamp;
    logic [BODY_W-1:0] body;
  } out_t;

  // candidate of a best-partner tree
  typedef struct packed {
    logic       valid;
    sum_t       sum;
    logic [3:0] index;
  } best_t;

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

  // steps of up to LINE_BANKS places
  function automatic line_ptr_t line_ptr_add(line_ptr_t ptr, logic [BANK_W-1:0] step);
    logic [BANK_W:0] bank;
    line_ptr_t result;
    bank = {1'b0, ptr.pos.bank} + {1'b0, step};
    result = ptr;
    result.pos.bank = BANK_W'(bank);
    if (bank >= (BANK_W + 1)'(LINE_BANKS)) begin
      result.pos.bank = BANK_W'(bank - (BANK_W + 1)'(LINE_BANKS));
      result.pos.row  = ptr.pos.row + 1'b1;
      if (ptr.pos.row == '1) result.lap = !ptr.lap;
    end
    return result;
  endfunction

  function automatic line_pos_t line_pos_add(line_pos_t pos, logic [BANK_W-1:0] step);
    logic [BANK_W:0] bank;
    line_pos_t result;
    bank = {1'b0, pos.bank} + {1'b0, step};
    result.bank = BANK_W'(bank);
    result.row = pos.row;
    if (bank >= (BANK_W + 1)'(LINE_BANKS)) begin
      result.bank = BANK_W'(bank - (BANK_W + 1)'(LINE_BANKS));
      result.row  = pos.row + 1'b1;
    end
    return result;
  endfunction

  function automatic logic [LINE_COUNT_W-1:0] line_place(line_pos_t pos);
    return LINE_COUNT_W'({pos.row, 3'b000}) + LINE_COUNT_W'({pos.row, 1'b0})
        + LINE_COUNT_W'(pos.bank);
  endfunction

  // entries from earlier up to later, 0 to LINE_DEPTH
  function automatic logic [LINE_COUNT_W-1:0] line_ptr_diff(line_ptr_t later, line_ptr_t earlier);
    logic [LINE_COUNT_W-1:0] span;
    span = line_place(later.pos) - line_place(earlier.pos);
    if (later.lap != earlier.lap) span = span + LINE_COUNT_W'(LINE_DEPTH);
    return span;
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

  // one, two and three or more bits set, as a tree of saturating counts
  function automatic logic [2:0] set_at_least(logic [31:0] mask);
    logic [31:0] one;
    logic [31:0] two;
    logic [31:0] three;
    one   = mask;
    two   = '0;
    three = '0;
    for (int width = 16; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        three[i] = three[2*i] || three[2*i+1] || (two[2*i] && one[2*i+1])
            || (one[2*i] && two[2*i+1]);
        two[i] = two[2*i] || two[2*i+1] || (one[2*i] && one[2*i+1]);
        one[i] = one[2*i] || one[2*i+1];
      end
    end
    return {three[0], two[0], one[0]};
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

  function automatic logic [3:0] count8(logic [OPEN_MAX-1:0] mask);
    return 4'(ones(16'(mask)));
  endfunction

  function automatic logic [3:0] count_look(logic [LOOK-1:0] mask);
    return 4'(ones(16'(mask)));
  endfunction

  // field-of-view bit of a sector pair under one tag's mask
  function automatic logic pass_bit(logic [MAX_SECTORS-1:0][MAX_SECTORS-1:0] mask, sector_t a,
                                    sector_t b);
    return (a < b) ? mask[a][b] : mask[b][a];
  endfunction

  // mask row of a sector: bit j passes the pair (sector, j)
  function automatic logic [MAX_SECTORS-1:0] pass_row(logic [MAX_SECTORS-1:0][MAX_SECTORS-1:0] mask,
                                                      sector_t sector);
    logic [MAX_SECTORS-1:0] row;
    for (int j = 0; j < MAX_SECTORS; j++) begin
      row[j] = (sector_t'(j) < sector) ? mask[j][sector] : mask[sector][j];
    end
    return row;
  endfunction

  // largest valid sum, the lower index winning a tie; every pair of candidates is
  // compared at once, so the depth is that of one comparison
  function automatic best_t best_of(logic [BEST_N-1:0] valid, logic [BEST_N-1:0][SUM_W-1:0] sum);
    logic [BEST_N-1:0] wins;
    best_t best;
    for (int i = 0; i < BEST_N; i++) begin
      wins[i] = valid[i];
      for (int j = 0; j < BEST_N; j++) begin
        if (j < i && valid[j] && !above(16'(sum[i]), 16'(sum[j]))) wins[i] = 1'b0;
        if (j > i && valid[j] && above(16'(sum[j]), 16'(sum[i]))) wins[i] = 1'b0;
      end
    end
    best = '0;
    best.valid = |valid;
    for (int i = 0; i < BEST_N; i++) begin
      best.sum   = best.sum | (sum[i] & {SUM_W{wins[i]}});
      best.index = best.index | (4'(i) & {4{wins[i]}});
    end
    return best;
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
