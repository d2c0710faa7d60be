package pcp_merge_pkg;

  import pcp_pkg::*;

  // tree shape, heap numbered: node 1 is the root, leaf k sits at LEAF_BASE + k
  localparam int TREE_LEVELS = 4;
  localparam int LEAF_BASE = 1 << TREE_LEVELS;
  localparam int TREE_SLOTS = 2 * LEAF_BASE;

  localparam int NODE_DEPTH = 4;
  localparam int LEAF_DEPTH = 2;
  localparam int COUNT_W = 3;

  localparam int PROGRESS_BOUND = 16;

  // clocks for a rejoined leaf's horizon to reach the root, plus margin
  localparam int REJOIN_GUARD = TREE_LEVELS + 5;
  localparam int GUARD_W = 4;

  localparam int LOSS_SLOTS = MAX_SECTORS * INGRESS_LOSS_CAUSES;
  localparam int LOSS_INDEX_W = $clog2(LOSS_SLOTS);

  // a single inside the tree
  typedef struct packed {
    single_t single;
    sector_t sector;
  } entry_t;

  // what a subtree still promises: nothing (valid low, every leaf excluded),
  // later than (stamp, sector), or at or after it when incl is set
  typedef struct packed {
    logic    valid;
    logic    incl;
    logic    stale;
    time_t   stamp;
    sector_t sector;
  } bound_t;

  // unsigned x >= y as a tree of (greater, equal) pairs, so the depth grows
  // with the log of the width instead of a carry chain
  localparam int TREE_W = 64;

  function automatic logic low_at_least(logic [TIME_W-2:0] x, logic [TIME_W-2:0] y);
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    greater = '0;
    equal   = '1;
    for (int i = 0; i < TIME_W - 1; i++) begin
      greater[i] = x[i] && !y[i];
      equal[i]   = x[i] == y[i];
    end
    for (int width = TREE_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        greater[i] = greater[2*i+1] || (equal[2*i+1] && greater[2*i]);
        equal[i]   = equal[2*i+1] && equal[2*i];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // sign of b - a: the top bits' difference and the borrow from the rest
  function automatic logic diff_negative(time_t a, time_t b);
    return (a[TIME_W-1] == b[TIME_W-1]) ^ low_at_least(b[TIME_W-2:0], a[TIME_W-2:0]);
  endfunction

  // key order: modular time, then sector
  function automatic logic key_before(time_t a_stamp, sector_t a_sector, time_t b_stamp,
                                      sector_t b_sector);
    if (a_stamp == b_stamp) begin
      return a_sector < b_sector;
    end
    return !diff_negative(a_stamp, b_stamp);
  endfunction

  function automatic logic key_at_or_before(time_t a_stamp, sector_t a_sector, time_t b_stamp,
                                            sector_t b_sector);
    if (a_stamp == b_stamp) begin
      return a_sector <= b_sector;
    end
    return !diff_negative(a_stamp, b_stamp);
  endfunction

  function automatic logic stamp_before(time_t a, time_t b);
    return (a != b) && !diff_negative(a, b);
  endfunction

  function automatic logic stamp_at_or_before(time_t a, time_t b);
    return (a == b) || !diff_negative(a, b);
  endfunction

  // the earlier of two bounds; on equal keys the one that includes the key
  function automatic logic first_in_bound(time_t a_stamp, sector_t a_sector, logic a_incl,
                                          time_t b_stamp, sector_t b_sector);
    logic same;
    same = (a_stamp == b_stamp) && (a_sector == b_sector);
    return key_before(a_stamp, a_sector, b_stamp, b_sector) || (same && a_incl);
  endfunction

  // a single may leave ahead of a side that offers only this bound; the
  // incl bit does not matter here because the two sides never share a sector.
  // A side with a stale leaf also holds back anything after the rejoin floor.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clears_bound(entry_t e, bound_t b, time_t floor);
    logic ok;
    ok = !b.valid || key_at_or_before(e.single.stamp, e.sector, b.stamp, b.sector);
    return ok && (!b.stale || stamp_at_or_before(e.single.stamp, floor));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stream items
  function automatic item_t single_item(entry_t e);
    item_t item;
    item           = '0;
    item.kind      = ITEM_SINGLE;
    item.tag       = e.single.tag;
    item.stamp     = e.single.stamp;
    item.crystal_a = {e.sector, e.single.crystal[LOCAL_ID_W-1:0]};
    item.energy    = e.single.energy;
    item.sector    = e.sector;
    return item;
  endfunction

  function automatic item_t token_item(item_kind_e kind, time_t stamp, sector_t sector,
                                       logic [3:0] code, logic [31:0] value, logic flag);
    item_t item;
    item        = '0;
    item.kind   = kind;
    item.stamp  = stamp;
    item.sector = sector;
    item.code   = code;
    item.value  = value;
    item.flag   = flag;
    return item;
  endfunction

endpackage
