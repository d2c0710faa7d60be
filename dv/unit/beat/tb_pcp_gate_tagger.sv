module tb_pcp_gate_tagger #(
    // 0 random beats with backpressure and reset, 1 flagged mark before a beat
    // start, 2 order at one event time, 3 late records, 4 queue overflow and
    // the entry kept for a commit record, 5 commit at a mark before a missed
    // close queued ahead of it, 6 records held at a flagged mark while
    // old-epoch coincidences keyed after their starts pass, 7 records held
    // behind recovery markers, 8 markers and loss reports that move no record,
    // 9 records at flagged and plain marks, 10 commit at a mark after a
    // recovery marker keyed past it, 11 ten crowded starts held at a flagged
    // mark, 12 per-gate totals of held beats, 13 late records at a flagged
    // mark, 14 pending after its mark and pending over queued records, 15 a
    // second commit while the first flagged mark waits behind a stalled output
    parameter int unsigned SCENARIO = 0,
    parameter int unsigned N_BEATS  = 30
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;
  import pcp_reg_pkg::*;

  localparam longint unsigned MARK = 250_000_000;
  localparam longint unsigned COARSE = 65536;
  localparam time_t FLAGGED_SPAN = 2048;

  logic clk, clk_rst_n, rst_n, tb_rst_n;
  item_t in_items[LANES];
  logic [LANES-1:0] in_valid;
  logic in_ready;
  beat_event_t ev;
  logic ev_valid;
  logic [3:0] record_count;
  logic tm_pending;
  time_t tm_commit_time;
  item_t out_items[LANES];
  logic [LANES-1:0] out_valid;
  logic out_ready;
  logic [BEAT_COUNTS-1:0][31:0] counts;
  logic [MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] gate_counts;

  pcp_tb_clk #(
      .MAX_CYCLES(400_000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && tb_rst_n;

  pcp_gate_tagger #(
      .MAX_GATES(MAX_GATES)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_items         (in_items),
      .i_valid         (in_valid),
      .o_ready         (in_ready),
      .i_event         (ev),
      .i_event_valid   (ev_valid),
      .o_record_count  (record_count),
      .i_tm_pending    (tm_pending),
      .i_tm_commit_time(tm_commit_time),
      .o_items         (out_items),
      .o_valid         (out_valid),
      .i_ready         (out_ready),
      .o_counts        (counts),
      .o_gate_counts   (gate_counts)
  );

  function automatic logic [33:0] reciprocal(int unsigned gates, int unsigned nominal);
    logic [63:0] q;
    q = (64'(gates) << 40) / 64'(nominal);
    return q[33:0];
  endfunction

  // gate of a key in a beat, with the overtime code
  function automatic logic [GATE_W-1:0] gate_code(time_t key, time_t start, logic [33:0] recip,
                                                  int unsigned gates);
    time_t diff;
    longint unsigned d;
    logic [127:0] product;
    longint unsigned g;
    diff = key - start;
    d = diff >> 16;
    product = 128'(d) * 128'(recip);
    g = longint'(product >> 40);
    if (d > 24'hFF_FFFF || g >= gates) return GATE_OVERTIME;
    return GATE_W'(g);
  endfunction

  // stream model; events are pushed and pending is raised only while the
  // tagger is drained, so the place where a record arrives is defined
  // A commit applied at a mark follows that mark whatever beat records are
  // queued, so it waits in a list of its own.
  typedef struct {
    bit is_beat;
    bit placed;
    bit closed;
    bit accepted;
    bit verdict_out;
    time_t start;
    int unsigned beat;
    logic [33:0] recip;
    int unsigned gates;
  } region_t;

  typedef struct {
    beat_event_t record;
    bit late;
    int unsigned region;
  } queued_t;

  item_t expected[$];
  int unsigned gate_nominal[int unsigned];
  queued_t queue[$];
  beat_event_t mark_commits[$];
  time_t hist_coinc[$];
  time_t epoch_coinc[$];
  time_t hist_mark[$];
  time_t hist_bound[$];
  // every region opened by a queued record since reset, oldest first, and
  // its prompts and delayeds per gate
  region_t regions[$];
  longint unsigned tally[$];
  longint unsigned m_counts[BEAT_COUNTS];
  longint unsigned drops_pending;
  bit hold_active;
  time_t hold_time;
  int unsigned n_out, n_coinc, n_records;

  task automatic model_reset();
    expected.delete();
    queue.delete();
    mark_commits.delete();
    hist_coinc.delete();
    epoch_coinc.delete();
    hist_mark.delete();
    hist_bound.delete();
    regions.delete();
    tally.delete();
    drops_pending = 0;
    hold_active = 0;
    foreach (m_counts[c]) m_counts[c] = 0;
  endtask

  function automatic bit is_coinc(item_t it);
    return it.kind == ITEM_PROMPT || it.kind == ITEM_DELAYED;
  endfunction

  // a flagged mark bounds records 2048 before its time
  function automatic time_t mark_bound(item_t it);
    return it.flag ? it.stamp - FLAGGED_SPAN : it.stamp;
  endfunction

  function automatic int unsigned tally_index(int unsigned region, int unsigned gate, bit delayed);
    return (region * MAX_GATES + gate) * 2 + delayed;
  endfunction

  // the record should have come before an item already passed; a commit at a
  // mark only before a mark at or after its time
  function automatic bit is_late(beat_event_t e);
    if (e.kind == BEAT_EVENT_COMMIT) begin
      foreach (hist_mark[i]) if (time_at_or_before(e.start, hist_mark[i])) return 1;
      return 0;
    end
    foreach (hist_bound[i]) if (time_before(e.start, hist_bound[i])) return 1;
    foreach (hist_coinc[i]) if (time_at_or_before(e.start, hist_coinc[i])) return 1;
    return 0;
  endfunction

  // late by an item of the epoch the tagger is in; old-epoch keys stop
  // counting once a flagged mark has passed
  function automatic bit at_once(beat_event_t e);
    if (e.kind == BEAT_EVENT_COMMIT) return is_late(e);
    foreach (hist_bound[i]) if (time_before(e.start, hist_bound[i])) return 1;
    foreach (epoch_coinc[i]) if (time_at_or_before(e.start, epoch_coinc[i])) return 1;
    return 0;
  endfunction

  // held until the flagged mark at the pending time has passed, and so is
  // every record behind it
  function automatic bit is_waiting(queued_t q);
    return hold_active && time_before(hold_time - FLAGGED_SPAN, q.record.start);
  endfunction

  function automatic bit is_due(beat_event_t e, item_t it);
    if (is_coinc(it)) return time_at_or_before(e.start, it.stamp);
    if (it.kind == ITEM_TIME_MARK) return time_before(e.start, mark_bound(it));
    return 0;
  endfunction

  function automatic item_t epoch_item(int unsigned epoch_class);
    item_t it;
    it = '0;
    it.kind = ITEM_EPOCH;
    it.code = 4'(epoch_class);
    return it;
  endfunction

  task automatic emit_record(queued_t q);
    item_t it;
    beat_event_t e;
    e = q.record;
    n_records++;
    regions[q.region].placed = 1;
    if (q.region != 0) regions[q.region-1].verdict_out = 1;
    if (e.kind == BEAT_EVENT_RWAVE) begin
      it = '0;
      it.kind = ITEM_RWAVE;
      it.stamp = e.r_time;
      it.beat = e.beat;
      it.flag = q.late;
      expected.push_back(it);
      m_counts[BEAT_COUNT_BEATS]++;
      if (q.late) m_counts[BEAT_COUNT_LATE_RWAVE]++;
      if (e.close_valid) begin
        it = '0;
        it.kind = ITEM_VERDICT;
        it.beat = e.closed_beat;
        it.code = 4'(e.verdict);
        it.value = 32'(e.rr);
        expected.push_back(it);
        if (e.verdict == VERDICT_ACCEPTED) m_counts[BEAT_COUNT_ACCEPTED]++;
        else m_counts[BEAT_COUNT_REJECTED]++;
      end
    end else if (e.kind == BEAT_EVENT_MISSED) begin
      it = '0;
      it.kind = ITEM_VERDICT;
      it.beat = e.closed_beat;
      it.code = 4'(e.verdict);
      expected.push_back(it);
      if (e.verdict == VERDICT_LEAD_OFF) m_counts[BEAT_COUNT_LEADOFF]++;
      else m_counts[BEAT_COUNT_MISSED]++;
    end
    if (e.commit) expected.push_back(epoch_item(2));
  endtask

  // a queued record opens its region at once; the region before it is then
  // closed with its verdict (missed and lead-off count as rejected)
  task automatic open_region(beat_event_t e);
    region_t r;
    r = '{default: 0};
    r.is_beat = (e.kind == BEAT_EVENT_RWAVE);
    r.start = e.start;
    if (r.is_beat) begin
      r.beat  = e.beat;
      r.recip = reciprocal(e.gate_count, gate_nominal[e.beat]);
      r.gates = e.gate_count;
    end
    if (regions.size() != 0) begin
      regions[$].closed   = 1;
      regions[$].accepted = r.is_beat && e.close_valid && e.verdict == VERDICT_ACCEPTED;
    end
    regions.push_back(r);
    repeat (MAX_GATES * 2) tally.push_back(0);
  endtask

  function automatic int unsigned records_queued();
    return queue.size() + mark_commits.size();
  endfunction

  task automatic emit_late_commits();
    while (mark_commits.size() != 0 && is_late(mark_commits[0])) begin
      emit_record('{record: mark_commits.pop_front(), late: 1, region: 0});
    end
  endtask

  // the last queue entry is kept for a record with a commit
  task automatic model_event(beat_event_t e);
    if (records_queued() >= (e.commit ? 8 : 7)) begin
      m_counts[BEAT_COUNT_RWAVE_DROPPED]++;
      drops_pending++;
    end else if (e.kind == BEAT_EVENT_COMMIT) begin
      mark_commits.push_back(e);
    end else begin
      open_region(e);
      queue.push_back('{record: e, late: is_late(e), region: regions.size() - 1});
    end
    while (queue.size() != 0 && !is_waiting(queue[0]) && at_once(queue[0].record)) begin
      emit_record(queue.pop_front());
    end
    emit_late_commits();
  endtask

  task automatic model_item(item_t it);
    item_t out;
    while (queue.size() != 0 && !is_waiting(
        queue[0]
    ) && (at_once(
        queue[0].record
    ) || is_due(
        queue[0].record, it
    ))) begin
      emit_record(queue.pop_front());
    end
    emit_late_commits();
    out = it;
    if (is_coinc(it)) begin
      int found;
      bit delayed;
      delayed = (it.kind == ITEM_DELAYED);
      // the newest region that starts at or before the key holds it, a
      // waiting one included
      found = -1;
      for (int i = regions.size() - 1; i >= 0; i--) begin
        if (time_at_or_before(regions[i].start, it.stamp)) begin
          found = i;
          break;
        end
      end
      n_coinc++;
      if (found >= 0) begin
        check(regions[found].placed || (hold_active && time_before(
              hold_time - FLAGGED_SPAN, regions[found].start)), $sformatf(
              "bench: key %h in the region of a record neither placed nor held", it.stamp));
      end
      if (found >= 0 && regions[found].is_beat) begin
        region_t r;
        r = regions[found];
        out.beat = r.beat;
        out.gate = gate_code(it.stamp, r.start, r.recip, r.gates);
        if (out.gate == GATE_OVERTIME) begin
          m_counts[delayed?BEAT_COUNT_OVERTIME_DELAYEDS : BEAT_COUNT_OVERTIME_PROMPTS]++;
        end else begin
          tally[tally_index(found, out.gate, delayed)]++;
        end
      end else begin
        out.beat = 0;
        out.gate = GATE_NONE;
        m_counts[delayed?BEAT_COUNT_NOBEAT_DELAYEDS : BEAT_COUNT_NOBEAT_PROMPTS]++;
      end
      hist_coinc.push_back(it.stamp);
      epoch_coinc.push_back(it.stamp);
    end
    expected.push_back(out);
    if (it.kind == ITEM_TIME_MARK) begin
      hist_mark.push_back(it.stamp);
      hist_bound.push_back(mark_bound(it));
      if (it.flag) expected.push_back(epoch_item(1));
      if (mark_commits.size() != 0 && mark_commits[0].start == it.stamp) begin
        void'(mark_commits.pop_front());
        expected.push_back(epoch_item(2));
      end
      if (drops_pending != 0) begin
        item_t loss;
        loss = '0;
        loss.kind = ITEM_LOSS;
        loss.stamp = it.stamp;
        loss.code = LOSS_RWAVE_QUEUE;
        loss.value = 32'(drops_pending);
        expected.push_back(loss);
        drops_pending = 0;
      end
      // held records are placed among the items after the mark and what the
      // tagger adds behind it
      if (it.flag) begin
        epoch_coinc.delete();
        if (hold_active && it.stamp == hold_time) hold_active = 0;
      end
    end
  endtask

  // output check
  int unsigned ready_percent;
  logic checking;
  // every item taken from the tagger, for the checks of single scenarios
  item_t observed[$];

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && checking && out_ready) begin
      check(!(out_valid[1] && !out_valid[0]), "lane 1 without lane 0");
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_valid[lane]) begin
          observed.push_back(out_items[lane]);
          if (expected.size() == 0) begin
            check(0, $sformatf(
                  "unexpected item kind %0d stamp %h", out_items[lane].kind, out_items[lane].stamp
                  ));
          end else begin
            item_t e;
            e = expected.pop_front();
            check(out_items[lane] === e, $sformatf(
                  "item %0d: kind %0d stamp %h beat %0d gate %0d flag %0d code %0d value %0d, expected kind %0d stamp %h beat %0d gate %0d flag %0d code %0d value %0d",
                  n_out,
                  out_items[lane].kind,
                  out_items[lane].stamp,
                  out_items[lane].beat,
                  out_items[lane].gate,
                  out_items[lane].flag,
                  out_items[lane].code,
                  out_items[lane].value,
                  e.kind,
                  e.stamp,
                  e.beat,
                  e.gate,
                  e.flag,
                  e.code,
                  e.value
                  ));
            n_out++;
          end
        end
      end
    end
  end

  // output order from base on, against a list written in the scenario; gates
  // and payloads are left to the model
  function automatic bit same_place(item_t got, item_t want);
    return got.kind == want.kind && got.stamp == want.stamp && got.beat == want.beat &&
        got.flag == want.flag && got.code == want.code;
  endfunction

  task automatic check_sequence(int unsigned base, item_t want[$], string what);
    check(observed.size() == base + want.size(), $sformatf(
          "%s: %0d items out, %0d expected", what, observed.size() - base, want.size()));
    foreach (want[i]) begin
      if (base + i < observed.size()) begin
        check(same_place(observed[base+i], want[i]), $sformatf(
              "%s: item %0d is kind %0d stamp %h beat %0d flag %0d code %0d, expected kind %0d stamp %h beat %0d flag %0d code %0d",
              what,
              i,
              observed[base+i].kind,
              observed[base+i].stamp,
              observed[base+i].beat,
              observed[base+i].flag,
              observed[base+i].code,
              want[i].kind,
              want[i].stamp,
              want[i].beat,
              want[i].flag,
              want[i].code
              ));
      end
    end
  endtask

  // place of a coincidence in the output from base on, -1 when it never came
  function automatic int find_coinc(int unsigned base, item_t it);
    for (int i = base; i < observed.size(); i++) begin
      if (observed[i].kind == it.kind && observed[i].stamp == it.stamp &&
          observed[i].crystal_a == it.crystal_a && observed[i].crystal_b == it.crystal_b) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic item_t with_beat(item_t it, int unsigned beat);
    item_t out;
    out = it;
    out.beat = beat;
    return out;
  endfunction

  function automatic item_t rwave_item(beat_event_t e, bit late = 0);
    item_t it;
    it = '0;
    it.kind = ITEM_RWAVE;
    it.stamp = e.r_time;
    it.beat = e.beat;
    it.flag = late;
    return it;
  endfunction

  function automatic item_t verdict_item(beat_event_t e);
    item_t it;
    it = '0;
    it.kind = ITEM_VERDICT;
    it.beat = e.closed_beat;
    it.code = 4'(e.verdict);
    return it;
  endfunction

  // beat and gate of a coincidence by the Gates rule, from the record of its beat
  task automatic check_tagged(int unsigned base, item_t it, beat_event_t e, string what);
    int place;
    logic [GATE_W-1:0] gate;
    gate  = gate_code(it.stamp, e.start, reciprocal(e.gate_count, gate_nominal[e.beat]),
                      e.gate_count);
    place = find_coinc(base, it);
    check(place >= 0 && observed[place].beat == e.beat && observed[place].gate == gate,
          $sformatf(
          "%s: key %h in beat %0d gate %0d, expected beat %0d gate %0d",
          what,
          it.stamp,
          place >= 0 ? observed[place].beat : 0,
          place >= 0 ? observed[place].gate : 0,
          e.beat,
          gate
          ));
  endtask

  // per-gate totals written out in a scenario
  longint unsigned want_totals[MAX_GATES][GATE_COUNTS];

  task automatic take_totals();
    foreach (want_totals[g, c]) want_totals[g][c] = gate_counts[g][c];
  endtask

  task automatic expect_in_beat(item_t it, beat_event_t e, bit accepted);
    logic [GATE_W-1:0] gate;
    gate = gate_code(it.stamp, e.start, reciprocal(e.gate_count, gate_nominal[e.beat]),
                     e.gate_count);
    check(gate != GATE_OVERTIME, $sformatf("bench: key %h overtime in beat %0d", it.stamp, e.beat));
    if (gate != GATE_OVERTIME) want_totals[gate][(accepted?0 : 2)+(it.kind == ITEM_DELAYED)]++;
  endtask

  task automatic check_totals(string what);
    foreach (want_totals[g, c]) begin
      check(gate_counts[g][c] == want_totals[g][c][31:0], $sformatf(
            "%s: gate %0d counter %0d is %0d, expected %0d",
            what,
            g,
            c,
            gate_counts[g][c],
            want_totals[g][c]
            ));
    end
  endtask

  // every run of record items from base on ends at a coincidence or a time mark
  task automatic check_records_placed(int unsigned base, string what);
    int unsigned i;
    i = base;
    while (i < observed.size()) begin
      if (observed[i].kind == ITEM_RWAVE || observed[i].kind == ITEM_VERDICT) begin
        while (i < observed.size() && (observed[i].kind == ITEM_RWAVE ||
                                       observed[i].kind == ITEM_VERDICT ||
                                       observed[i].kind == ITEM_EPOCH)) begin
          i++;
        end
        check(i < observed.size() && (is_coinc(observed[i]) || observed[i].kind == ITEM_TIME_MARK),
              $sformatf(
              "%s: record placed before item %0d of kind %0d",
              what,
              i - base,
              i < observed.size() ? observed[i].kind : 0
              ));
      end
      i++;
    end
  endtask

  // Per-gate totals are exact for beats whose closing record has passed. A
  // beat whose closing record is still queued may already be in them, and so
  // may LATE_RWAVE for a late record that is held.
  task automatic check_counters();
    longint unsigned sure[MAX_GATES][GATE_COUNTS];
    longint unsigned maybe[MAX_GATES][GATE_COUNTS];
    longint unsigned late_held;
    late_held = 0;
    foreach (queue[i]) if (queue[i].late && queue[i].record.kind == BEAT_EVENT_RWAVE) late_held++;
    for (int c = 0; c < BEAT_COUNTS; c++) begin
      if (c == BEAT_COUNT_LATE_RWAVE) begin
        check(counts[c] >= m_counts[c][31:0] && counts[c] <= m_counts[c][31:0] + 32'(late_held),
              $sformatf("counter %0d: %0d expected %0d (+%0d held)", c, counts[c], m_counts[c],
                        late_held));
      end else begin
        check(counts[c] == m_counts[c][31:0], $sformatf(
              "counter %0d: %0d expected %0d", c, counts[c], m_counts[c]));
      end
    end
    foreach (sure[g, c]) begin
      sure[g][c]  = 0;
      maybe[g][c] = 0;
    end
    foreach (regions[i]) begin
      if (regions[i].is_beat && regions[i].closed) begin
        for (int g = 0; g < MAX_GATES; g++) begin
          for (int t = 0; t < 2; t++) begin
            int unsigned c;
            c = (regions[i].accepted ? 0 : 2) + t;
            if (regions[i].verdict_out) sure[g][c] += tally[tally_index(i, g, t)];
            else maybe[g][c] += tally[tally_index(i, g, t)];
          end
        end
      end
    end
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int c = 0; c < GATE_COUNTS; c++) begin
        check(gate_counts[g][c] >= sure[g][c][31:0] &&
                  gate_counts[g][c] <= sure[g][c][31:0] + maybe[g][c][31:0], $sformatf(
              "gate %0d counter %0d: %0d expected %0d (+%0d known, not passed)",
              g,
              c,
              gate_counts[g][c],
              sure[g][c],
              maybe[g][c]
              ));
      end
    end
  endtask

  // stimulus
  item_t pending_items[$];
  time_t cursor;
  int unsigned beat_num;
  bit beat_open;
  time_t beat_r;
  int unsigned gap_percent;

  // pending of a time-mark commit, as the block drives it: raised while the
  // tagger is drained, and lowered a few items before its flagged mark or a
  // few clocks after it, unless the scenario lowers it itself
  bit release_manual;
  bit release_early;
  int unsigned release_items;
  int unsigned release_clocks;
  int unsigned release_countdown;

  task automatic lower_pending();
    tm_pending <= 1'b0;
    tm_commit_time <= time_t'({$urandom, $urandom});
  endtask

  always @(posedge clk) begin
    if (release_countdown != 0) begin
      release_countdown--;
      if (release_countdown == 0) lower_pending();
    end
  end

  function automatic bit is_held_mark(item_t it);
    return hold_active && it.kind == ITEM_TIME_MARK && it.flag && it.stamp == hold_time;
  endfunction

  // flag and pending lead of each mark that random traffic passes; a
  // directed scenario claims its own marks
  typedef struct {
    bit flagged;
    bit raised;
    time_t lead;
  } mark_plan_t;

  mark_plan_t plans[time_t];

  function automatic time_t next_mark(time_t after);
    return time_t'(((longint'(after) / MARK) + 1) * MARK);
  endfunction

  function automatic void plan_mark(time_t mark);
    if (!plans.exists(mark)) begin
      plans[mark] = '{
          flagged: $urandom_range(99) < 15,
          raised: 0,
          lead: time_t'($urandom_range(20, 3000) * COARSE)
      };
    end
  endfunction

  function automatic void claim_mark(time_t mark);
    plans[mark] = '{flagged: 0, raised: 1, lead: 0};
  endfunction

  function automatic item_t coinc(time_t key, bit delayed, bit tag = 0);
    item_t it;
    it = '0;
    it.kind = delayed ? ITEM_DELAYED : ITEM_PROMPT;
    it.stamp = key;
    it.crystal_a = 15'($urandom);
    it.crystal_b = 15'($urandom);
    it.tof = 13'($urandom);
    it.tag = tag;
    return it;
  endfunction

  function automatic item_t token(item_kind_e kind, time_t key, bit flag = 0);
    item_t it;
    it = '0;
    it.kind = kind;
    it.stamp = key;
    it.flag = flag;
    if (kind != ITEM_TIME_MARK) it.sector = 4'($urandom);
    if (kind == ITEM_LOSS) begin
      it.code  = 4'($urandom_range(6));
      it.value = $urandom_range(1, 100);
    end
    return it;
  endfunction

  // send the queued items as lane pairs
  task automatic send();
    while (pending_items.size() != 0) begin
      item_t a, b;
      bit two;
      bit with_mark;
      if (tm_pending && hold_active && !release_manual && release_early) begin
        for (int i = 0; i < pending_items.size() && i <= release_items; i++) begin
          if (is_held_mark(pending_items[i])) begin
            lower_pending();
            break;
          end
        end
      end
      a   = pending_items.pop_front();
      two = (pending_items.size() != 0) && ($urandom_range(99) < 75);
      b   = two ? pending_items.pop_front() : coinc(time_t'($urandom), 0);
      in_items[0] <= a;
      in_items[1] <= b;
      in_valid <= {two, 1'b1};
      with_mark = is_held_mark(a) || (two && is_held_mark(b));
      if (with_mark && tm_pending && !release_manual && release_early) lower_pending();
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      model_item(a);
      if (two) model_item(b);
      in_valid <= '0;
      if (with_mark && tm_pending && !release_manual && !release_early) begin
        release_countdown = release_clocks + 1;
      end
      while ($urandom_range(99) < gap_percent) @(posedge clk);
    end
  endtask

  // one pair, driven only in a clock in which o_ready is already high
  task automatic offer(item_t a, item_t b, bit two);
    do @(negedge clk); while (!in_ready);
    in_items[0] <= a;
    in_items[1] <= two ? b : coinc(time_t'($urandom), 0);
    in_valid <= {two, 1'b1};
    @(posedge clk);
    check(in_ready, "bench: pair offered without o_ready");
    model_item(a);
    if (two) model_item(b);
    in_valid <= '0;
  endtask

  task automatic drain();
    int unsigned wait_cycles = 0;
    int unsigned saved = ready_percent;
    send();
    ready_percent = 100;
    while (expected.size() != 0 && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (12) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d items never came", expected.size()));
    ready_percent = saved;
  endtask

  task automatic push_event(beat_event_t e);
    drain();
    ev <= e;
    ev_valid <= 1'b1;
    @(posedge clk);
    ev_valid <= 1'b0;
    model_event(e);
    repeat (4) @(posedge clk);
    check(record_count == 4'(records_queued()), $sformatf(
          "record count %0d, model %0d", record_count, records_queued()));
  endtask

  // The previous commit retires before a new one can find its T.
  task automatic raise_pending(time_t t);
    drain();
    while (tm_pending || release_countdown != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    tm_pending <= 1'b1;
    tm_commit_time <= t;
    hold_active = 1;
    hold_time = t;
    if (!plans.exists(t)) claim_mark(t);
    plans[t].raised = 1;
    release_manual = 0;
    release_early = $urandom_range(1);
    release_items = $urandom_range(4);
    release_clocks = $urandom_range(6);
    repeat (4) @(posedge clk);
  endtask

  // random traffic raises pending for a flagged mark it will pass, from its
  // lead on, and at the latest just ahead of the mark
  function automatic bit raise_due(time_t mark, time_t from);
    return plans[mark].flagged && !plans[mark].raised &&
        time_at_or_before(mark - plans[mark].lead, from);
  endfunction

  // gate count and expected rr are random unless given
  function automatic beat_event_t rwave_event(time_t x, bit close, verdict_e verdict,
                                              bit commit_flag = 0, int unsigned gates = 0,
                                              int unsigned nominal = 0);
    beat_event_t e;
    e = '0;
    if (gates == 0) gates = $urandom_range(1, 32);
    if (nominal == 0) nominal = $urandom_range(4096, 9000);
    check(nominal >= 4096, "bench: RR_NOMINAL below 4096");
    beat_num++;
    gate_nominal[beat_num] = nominal;
    e.kind = BEAT_EVENT_RWAVE;
    e.r_time = x - time_t'(300 * COARSE);
    e.start = x;
    e.beat = beat_num;
    e.close_valid = close;
    e.verdict = verdict;
    e.closed_beat = close ? beat_num - 1 : 0;
    e.rr = close ? coarse_t'($urandom_range(500, 9000)) : '0;
    e.commit = commit_flag;
    e.gate_count = 6'(gates);
    e.gate_recip = reciprocal(gates, nominal);
    return e;
  endfunction

  function automatic beat_event_t missed_event(time_t m, bit commit_flag = 0, bit leadoff = 0);
    beat_event_t e;
    e = '0;
    e.kind = BEAT_EVENT_MISSED;
    e.start = m;
    e.close_valid = 1;
    e.verdict = leadoff ? VERDICT_LEAD_OFF : VERDICT_MISSED;
    e.closed_beat = beat_num;
    e.commit = commit_flag;
    return e;
  endfunction

  function automatic beat_event_t commit_event(time_t t);
    beat_event_t e;
    e = '0;
    e.kind = BEAT_EVENT_COMMIT;
    e.r_time = t;
    e.start = t;
    e.commit = 1;
    return e;
  endfunction

  // coincidences and tokens from the cursor up to a key, in key order
  task automatic traffic_to(time_t limit, int unsigned spacing = 60);
    while (time_before(
        cursor, limit
    )) begin
      time_t next;
      time_t mark;
      mark = next_mark(cursor);
      plan_mark(mark);
      if (time_at_or_before(mark, limit) && raise_due(mark, cursor)) raise_pending(mark);
      next = cursor + time_t'($urandom_range(1, spacing * COARSE));
      if (time_at_or_before(mark, next)) begin
        if (raise_due(mark, mark)) raise_pending(mark);
        // old-epoch keys run past a flagged mark by up to D + W + 2047
        if (plans[mark].flagged) begin
          time_t tail;
          tail = mark;
          repeat ($urandom_range(3)) begin
            tail = tail + time_t'($urandom_range(22_000));
            pending_items.push_back(coinc(tail, $urandom_range(99) < 40));
          end
        end
        pending_items.push_back(token(ITEM_TIME_MARK, mark, plans[mark].flagged));
        if ($urandom_range(99) < 20) pending_items.push_back(token(ITEM_LOSS, mark));
      end
      cursor = next;
      if ($urandom_range(99) < 3) begin
        pending_items.push_back(token($urandom_range(1) ? ITEM_STALE : ITEM_RECOVER, cursor));
      end else begin
        pending_items.push_back(coinc(cursor, $urandom_range(99) < 40));
      end
      if (pending_items.size() > 40) send();
    end
    send();
  endtask

  task automatic random_beats(int unsigned n);
    for (int i = 0; i < n; i++) begin
      int unsigned pick;
      time_t x;
      time_t mark;
      pick = $urandom_range(99);
      x = cursor + time_t'($urandom_range(200, 4000) * COARSE);
      // a hold may span the records that follow
      mark = next_mark(cursor);
      plan_mark(mark);
      if (raise_due(mark, x)) raise_pending(mark);
      if (hold_active && hold_time == mark && time_before(
              cursor + time_t'(COARSE), mark - FLAGGED_SPAN
          ) && $urandom_range(1)) begin
        x = mark - FLAGGED_SPAN + 1 + time_t'($urandom_range(40_000));
      end
      if (beat_open && pick < 12) begin
        push_event(missed_event(x, $urandom_range(99) < 30, $urandom_range(99) < 40));
        beat_open = 0;
        traffic_to(x + time_t'(500 * COARSE));
      end else if (!beat_open && pick < 20) begin
        time_t t;
        t = next_mark(cursor);
        push_event(commit_event(t));
        traffic_to(t + time_t'(100 * COARSE));
      end else begin
        push_event(rwave_event(
                   x,
                   beat_open,
                   $urandom_range(
                       1
                   ) ? VERDICT_ACCEPTED : VERDICT_REJECTED,
                   $urandom_range(
                       99) < 15
                   ));
        beat_open = 1;
        traffic_to(x + time_t'($urandom_range(100, 6000) * COARSE));
      end
    end
  endtask

  task automatic restart_model();
    model_reset();
    plans.delete();
    gate_nominal.delete();
    beat_num  = 0;
    beat_open = 0;
  endtask

  initial begin
    time_t t, x;
    int unsigned base;
    int place;
    item_t want[$];
    tb_rst_n = 1'b1;
    in_valid = '0;
    in_items[0] = '0;
    in_items[1] = '0;
    ev = '0;
    ev_valid = 1'b0;
    tm_pending = 1'b0;
    tm_commit_time = '0;
    release_manual = 0;
    release_early = 0;
    release_items = 0;
    release_clocks = 0;
    release_countdown = 0;
    checking = 1'b0;
    ready_percent = 100;
    gap_percent = 0;
    n_out = 0;
    n_coinc = 0;
    n_records = 0;
    cursor = time_t'(10 * COARSE);
    restart_model();
    @(posedge clk_rst_n);
    @(posedge clk);
    checking = 1'b1;

    // items before any beat get no beat
    traffic_to(time_t'(400 * COARSE));

    case (SCENARIO)
      1: begin
        // beat n open and accepted at the next record
        t = time_t'(MARK);
        claim_mark(t);
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(time_t'(MARK - 300 * COARSE));
        raise_pending(t);
        x = t + time_t'(5 * COARSE);
        push_event(rwave_event(x, 1, VERDICT_REJECTED));
        // old epoch, keys on both sides of X, then the flagged mark; keys from
        // X on take beat n+1 while its record waits for the mark
        pending_items.push_back(coinc(t - time_t'(3 * COARSE), 0));
        pending_items.push_back(coinc(t + time_t'(2 * COARSE), 1));
        pending_items.push_back(coinc(x, 0));
        pending_items.push_back(coinc(t + time_t'(9 * COARSE), 1));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        // new epoch, keys before X keep beat n
        pending_items.push_back(coinc(t + time_t'(1 * COARSE), 0, 1));
        pending_items.push_back(coinc(t + time_t'(3 * COARSE), 1, 1));
        pending_items.push_back(coinc(x - 1, 0, 1));
        pending_items.push_back(coinc(t + time_t'(6 * COARSE), 0, 1));
        pending_items.push_back(coinc(t + time_t'(10 * COARSE), 1, 1));
        cursor = t + time_t'(10 * COARSE);
        send();
        traffic_to(cursor + time_t'(2000 * COARSE));
        push_event(rwave_event(cursor + time_t'(50 * COARSE), 1, VERDICT_ACCEPTED));
        traffic_to(cursor + time_t'(500 * COARSE));
        random_beats(N_BEATS / 3);
      end
      2: begin
        // mark T flagged, r-wave at T with its commit, the record of a dropped beat
        claim_mark(time_t'(MARK));
        claim_mark(time_t'(2 * MARK));
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(time_t'(MARK - 200 * COARSE));
        t = time_t'(MARK);
        raise_pending(t);
        push_event(rwave_event(t, 1, VERDICT_ACCEPTED, 1));
        pending_items.push_back(coinc(t - 1, 0));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(token(ITEM_LOSS, t));
        pending_items.push_back(coinc(t, 1));
        cursor = t;
        send();
        // a miss, then a commit with no beat open at the next mark, also flagged
        push_event(missed_event(cursor + time_t'(100 * COARSE)));
        beat_open = 0;
        traffic_to(time_t'(2 * MARK - 100 * COARSE));
        t = time_t'(2 * MARK);
        raise_pending(t);
        push_event(commit_event(t));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(coinc(t, 0));
        cursor = t;
        send();
        random_beats(N_BEATS / 3);
      end
      3: begin
        // r-wave records that come after items they should precede
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(cursor + time_t'(3000 * COARSE));
        push_event(rwave_event(cursor - time_t'(40 * COARSE), 1, VERDICT_REJECTED));
        traffic_to(cursor + time_t'(3000 * COARSE));
        push_event(rwave_event(cursor, 1, VERDICT_ACCEPTED, 1));
        traffic_to(cursor + time_t'(3000 * COARSE));
        push_event(missed_event(cursor - time_t'(10 * COARSE)));
        beat_open = 0;
        traffic_to(cursor + time_t'(1000 * COARSE));
        random_beats(N_BEATS / 3);
      end
      4: begin
        // eleven records with no items: the eighth finds seven queued and is
        // dropped, the ninth carries a commit and takes the kept entry, the
        // tenth and eleventh are dropped; the drops are reported after the next mark
        x = cursor;
        for (int i = 0; i < 11; i++) begin
          x = x + time_t'(700 * COARSE);
          push_event(rwave_event(x, i != 0, VERDICT_ACCEPTED, i == 8));
        end
        beat_open = 1;
        traffic_to(x + time_t'(5000 * COARSE));
        check(m_counts[BEAT_COUNT_RWAVE_DROPPED] == 3, "model did not drop three records");
        random_beats(N_BEATS / 3);
      end
      5: begin
        // beat n misses with a close keyed after mark T, and a commit is then
        // requested with no beat open, so it applies at T
        t = time_t'(MARK);
        claim_mark(t);
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(time_t'(MARK - 300 * COARSE));
        raise_pending(t);
        x = t + time_t'(40 * COARSE);
        push_event(missed_event(x, 1));
        beat_open = 0;
        push_event(commit_event(t));
        check(record_count == 4'd2, "missed close and commit not both queued");
        // keys before X after the mark keep beat n
        pending_items.push_back(coinc(t - time_t'(2 * COARSE), 0));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(token(ITEM_LOSS, t));
        pending_items.push_back(coinc(t, 1, 1));
        pending_items.push_back(coinc(t + time_t'(20 * COARSE), 0, 1));
        pending_items.push_back(coinc(x - 1, 1, 1));
        pending_items.push_back(token(ITEM_STALE, x));
        pending_items.push_back(coinc(x, 0, 1));
        pending_items.push_back(coinc(x + time_t'(5 * COARSE), 1, 1));
        cursor = x + time_t'(5 * COARSE);
        send();
        drain();
        // the same with the missed close still queued when the next mark
        // passes, and a commit at that mark
        t = time_t'(2 * MARK);
        push_event(rwave_event(t - time_t'(900 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(t - time_t'(200 * COARSE));
        push_event(missed_event(t + time_t'(300 * COARSE)));
        beat_open = 0;
        push_event(commit_event(t));
        traffic_to(t + time_t'(1000 * COARSE));
        random_beats(N_BEATS / 3);
      end
      6: begin
        time_t starts[8];
        item_t probe;
        // beats 1 and 2 start at one time, just after a flagged mark; a
        // recovery marker keyed after them moves neither, an old-epoch
        // coincidence at their start takes beat 2 while both wait for the
        // mark, and the new-epoch pair behind the mark is keyed before every
        // start
        t = time_t'(MARK);
        x = t + time_t'(500);
        claim_mark(t);
        claim_mark(time_t'(2 * MARK));
        claim_mark(time_t'(3 * MARK));
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        push_event(rwave_event(x, 0, VERDICT_ACCEPTED));
        push_event(rwave_event(x, 1, VERDICT_REJECTED, 1));
        base = observed.size();
        pending_items.push_back(token(ITEM_RECOVER, x + time_t'(5_000_000)));
        pending_items.push_back(coinc(x - time_t'(1000), 1));
        pending_items.push_back(coinc(x + time_t'(10), 0));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(coinc(x - time_t'(1000), 0, 1));
        pending_items.push_back(coinc(x - time_t'(900), 1, 1));
        pending_items.push_back(coinc(x + time_t'(10), 0, 1));
        cursor = x + time_t'(10);
        send();
        drain();
        check(observed[base].kind == ITEM_RECOVER, "records went ahead of a recovery marker");
        beat_open = 1;

        // a full queue of records, a miss among them, waits behind a recovery
        // marker keyed after every start and for the next flagged mark, which
        // an old-epoch coincidence keyed after the last start does not change;
        // behind the mark a coincidence keyed before every start finds beat 2,
        // and each region gets one more
        t = time_t'(2 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        for (int i = 0; i < 8; i++) begin
          starts[i] = t + time_t'((i + 1) * 25 * COARSE);
        end
        push_event(rwave_event(starts[0], 1, VERDICT_ACCEPTED));
        push_event(missed_event(starts[1]));
        push_event(rwave_event(starts[2], 0, VERDICT_ACCEPTED));
        for (int i = 3; i < 8; i++) begin
          push_event(rwave_event(starts[i], 1, (i % 2 == 0) ? VERDICT_ACCEPTED : VERDICT_REJECTED,
                                 i == 7));
        end
        check(record_count == 4'd8, "eight records not queued");
        base  = observed.size();
        probe = coinc(t + time_t'(5 * COARSE), 0, 1);
        pending_items.push_back(token(ITEM_RECOVER, starts[7] + time_t'(20 * COARSE)));
        pending_items.push_back(coinc(t - time_t'(3 * COARSE), 1));
        pending_items.push_back(coinc(starts[7] + time_t'(10 * COARSE), 0));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(probe);
        for (int i = 0; i < 8; i++) begin
          pending_items.push_back(coinc(starts[i] + time_t'(5 * COARSE), i % 2 == 1, 1));
        end
        cursor = starts[7] + time_t'(10 * COARSE);
        send();
        drain();
        check(observed[base].kind == ITEM_RECOVER && observed[base+1].kind == ITEM_DELAYED,
              "records went ahead of a recovery marker");
        place = find_coinc(base, probe);
        check(place >= 0 && observed[place].beat == 2 && observed[place].gate < GATE_OVERTIME,
              "coincidence behind a full queue lost beat 2");

        // two records wait for a flagged mark while an old-epoch key after
        // both starts passes, and are placed among the new-epoch keys
        t = time_t'(3 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        push_event(rwave_event(t + time_t'(2 * COARSE), 1, VERDICT_ACCEPTED));
        push_event(rwave_event(t + time_t'(4 * COARSE), 1, VERDICT_REJECTED));
        pending_items.push_back(coinc(t - time_t'(3 * COARSE), 1));
        pending_items.push_back(coinc(t + time_t'(5 * COARSE), 0));
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        pending_items.push_back(coinc(t + time_t'(1 * COARSE), 0, 1));
        pending_items.push_back(coinc(t + time_t'(3 * COARSE), 1, 1));
        pending_items.push_back(coinc(t + time_t'(4 * COARSE), 0, 1));
        pending_items.push_back(coinc(t + time_t'(6 * COARSE), 1, 1));
        cursor = t + time_t'(6 * COARSE);
        send();
        drain();
        check_counters();
        random_beats(N_BEATS / 3);
      end
      7: begin
        time_t starts[12];
        beat_event_t records[12];
        item_t rejoin[2];
        item_t prompt;
        item_t next;
        int unsigned first_gates;
        int unsigned gate;
        logic [31:0] nobeat;
        logic [31:0] dropped;
        logic [31:0] accepted[MAX_GATES];
        // twelve beats 4,200 coarse units apart reach the tagger while the
        // merge waits on a live sector, and only recovery markers keyed after
        // the newest start pass, one after the seventh record and one after the
        // twelfth; seven records fit the queue and the other five are dropped
        first_gates = 32;
        x = cursor + time_t'(100 * COARSE);
        for (int i = 0; i < 12; i++) begin
          starts[i] = x + time_t'(i * 4200 * COARSE);
        end
        drain();
        nobeat = counts[BEAT_COUNT_NOBEAT_PROMPTS];
        dropped = counts[BEAT_COUNT_RWAVE_DROPPED];
        base = observed.size();
        for (int i = 0; i < 12; i++) begin
          if (i == 0) begin
            records[i] = rwave_event(starts[i], 0, VERDICT_ACCEPTED, 0, first_gates, 4096);
          end else begin
            records[i] = rwave_event(starts[i], 1, VERDICT_ACCEPTED);
          end
          push_event(records[i]);
          if (i == 6 || i == 11) begin
            rejoin[i/11] = token(ITEM_RECOVER, starts[i] + time_t'(30 * COARSE));
            pending_items.push_back(rejoin[i/11]);
            send();
          end
        end
        drain();
        check(record_count == 4'd7, $sformatf("%0d records held, expected 7", record_count));
        check(counts[BEAT_COUNT_RWAVE_DROPPED] == dropped + 5, $sformatf(
              "%0d records dropped, expected 5", counts[BEAT_COUNT_RWAVE_DROPPED] - dropped));

        // a prompt in beat 1, then a coincidence at X_2 that passes beat 1's verdict
        foreach (accepted[g]) accepted[g] = gate_counts[g][GATE_COUNT_ACC_PROMPTS];
        gate   = (334 * first_gates) / 4096;
        prompt = coinc(starts[0] + time_t'(334 * COARSE), 0);
        next   = coinc(starts[1], 1);
        pending_items.push_back(prompt);
        pending_items.push_back(next);
        cursor = next.stamp;
        send();
        drain();
        want = {
          rejoin[0],
          rejoin[1],
          rwave_item(records[0]),
          with_beat(prompt, 1),
          rwave_item(records[1]),
          verdict_item(records[1]),
          with_beat(next, 2)
        };
        check_sequence(base, want, "records behind recovery markers");
        place = find_coinc(base, prompt);
        check(place >= 0 && observed[place].beat == 1 && observed[place].gate == 6'(gate),
              $sformatf(
              "prompt in beat %0d gate %0d, expected beat 1 gate %0d",
              place >= 0 ? observed[place].beat : 0,
              place >= 0 ? observed[place].gate : 0,
              gate
              ));
        check(counts[BEAT_COUNT_NOBEAT_PROMPTS] == nobeat, "prompt counted without a beat");
        foreach (accepted[g]) begin
          check(gate_counts[g][GATE_COUNT_ACC_PROMPTS] == accepted[g] + (g == gate), $sformatf(
                "gate %0d: %0d accepted prompts, expected %0d",
                g,
                gate_counts[g][GATE_COUNT_ACC_PROMPTS],
                accepted[g] + (g == gate)
                ));
        end

        // the held records come out at their own coincidences, and the drops
        // are reported after the next mark
        traffic_to(starts[6] + time_t'(1000 * COARSE));
        drain();
        check_records_placed(base, "records behind recovery markers");
        check_counters();
        random_beats(N_BEATS / 3);
      end
      8: begin
        beat_event_t record;
        item_t stale;
        item_t loss;
        item_t rejoin;
        item_t early;
        item_t onset;
        logic [31:0] late;
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(cursor + time_t'(1000 * COARSE));
        late = counts[BEAT_COUNT_LATE_RWAVE];

        // a stale marker and a loss report keyed after X move no record
        x = cursor + time_t'(200 * COARSE);
        record = rwave_event(x, 1, VERDICT_ACCEPTED);
        push_event(record);
        base = observed.size();
        stale = token(ITEM_STALE, x + time_t'(50 * COARSE));
        loss = token(ITEM_LOSS, x + time_t'(60 * COARSE));
        early = coinc(x - time_t'(5 * COARSE), 0);
        onset = coinc(x + time_t'(5 * COARSE), 1);
        pending_items = {stale, loss, early, onset};
        cursor = onset.stamp;
        send();
        drain();
        want = {
          stale,
          loss,
          with_beat(early, 1),
          rwave_item(record),
          verdict_item(record),
          with_beat(onset, 2)
        };
        check_sequence(base, want, "stale marker and loss report");

        // an r-wave that arrives after a recovery marker keyed after its start
        // is not late, and waits for a coincidence keyed at its start
        traffic_to(cursor + time_t'(500 * COARSE));
        x = cursor + time_t'(100 * COARSE);
        rejoin = token(ITEM_RECOVER, x + time_t'(300 * COARSE));
        pending_items.push_back(rejoin);
        send();
        drain();
        base   = observed.size();
        record = rwave_event(x, 1, VERDICT_REJECTED);
        push_event(record);
        check(record_count == 4'd1, "r-wave after a recovery marker not held");
        early = coinc(x - time_t'(2 * COARSE), 1);
        onset = coinc(x, 0);
        pending_items = {early, onset};
        cursor = x;
        send();
        drain();
        want = {with_beat(early, 2), rwave_item(record), verdict_item(record), with_beat(onset, 3)};
        check_sequence(base, want, "r-wave after a recovery marker");
        check(counts[BEAT_COUNT_LATE_RWAVE] == late, "r-wave after a recovery marker counted late");

        // the same for a missed close after a stale marker and a loss report
        traffic_to(cursor + time_t'(500 * COARSE));
        x = cursor + time_t'(100 * COARSE);
        stale = token(ITEM_STALE, x + time_t'(200 * COARSE));
        loss = token(ITEM_LOSS, x + time_t'(250 * COARSE));
        pending_items = {stale, loss};
        send();
        drain();
        base   = observed.size();
        record = missed_event(x);
        push_event(record);
        beat_open = 0;
        early = coinc(x - time_t'(1 * COARSE), 0);
        onset = coinc(x, 1);
        pending_items = {early, onset};
        cursor = x;
        send();
        drain();
        want = {with_beat(early, 3), verdict_item(record), with_beat(onset, 0)};
        check_sequence(base, want, "missed close after a stale marker");
        check(counts[BEAT_COUNT_LATE_RWAVE] == late, "LATE_RWAVE changed");
        random_beats(N_BEATS / 3);
      end
      9: begin
        beat_event_t record;
        item_t mark;
        item_t old_key;
        item_t bound_key;
        item_t start_key;
        item_t last_key;
        for (int i = 1; i <= 4; i++) claim_mark(time_t'(i * MARK));
        push_event(rwave_event(cursor + time_t'(100 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;

        // X just after the bound of a flagged mark: the record follows the mark,
        // and a new-epoch coincidence keyed at the bound keeps beat 1
        t = time_t'(MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        x = t - FLAGGED_SPAN + 1;
        record = rwave_event(x, 1, VERDICT_ACCEPTED);
        push_event(record);
        base = observed.size();
        old_key = coinc(t - time_t'(3000), 0);
        mark = token(ITEM_TIME_MARK, t, 1);
        bound_key = coinc(t - FLAGGED_SPAN, 1, 1);
        start_key = coinc(x, 0, 1);
        last_key = coinc(t + time_t'(3 * COARSE), 1, 1);
        pending_items = {old_key, mark, bound_key, start_key, last_key};
        cursor = last_key.stamp;
        send();
        drain();
        want = {
          with_beat(old_key, 1),
          mark,
          epoch_item(1),
          with_beat(bound_key, 1),
          rwave_item(record),
          verdict_item(record),
          with_beat(start_key, 2),
          with_beat(last_key, 2)
        };
        check_sequence(base, want, "start after the bound of a flagged mark");

        // X before the bound: the flagged mark itself places the record
        t = time_t'(2 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        x = t - FLAGGED_SPAN - 1;
        record = rwave_event(x, 1, VERDICT_REJECTED);
        push_event(record);
        base = observed.size();
        old_key = coinc(t - time_t'(3000), 1);
        mark = token(ITEM_TIME_MARK, t, 1);
        bound_key = coinc(t - FLAGGED_SPAN, 0, 1);
        last_key = coinc(t + time_t'(3 * COARSE), 1, 1);
        pending_items = {old_key, mark, bound_key, last_key};
        cursor = last_key.stamp;
        send();
        drain();
        want = {
          with_beat(old_key, 2),
          rwave_item(record),
          verdict_item(record),
          mark,
          epoch_item(1),
          with_beat(bound_key, 3),
          with_beat(last_key, 3)
        };
        check_sequence(base, want, "start before the bound of a flagged mark");

        // X at the bound: the bound is not after X, so the record follows the
        // mark and goes ahead of the coincidence keyed at the bound
        t = time_t'(3 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        x = t - FLAGGED_SPAN;
        record = rwave_event(x, 1, VERDICT_ACCEPTED);
        push_event(record);
        base = observed.size();
        old_key = coinc(t - time_t'(3000), 0);
        mark = token(ITEM_TIME_MARK, t, 1);
        bound_key = coinc(t - FLAGGED_SPAN, 1, 1);
        last_key = coinc(t + time_t'(3 * COARSE), 0, 1);
        pending_items = {old_key, mark, bound_key, last_key};
        cursor = last_key.stamp;
        send();
        drain();
        want = {
          with_beat(old_key, 3),
          mark,
          epoch_item(1),
          rwave_item(record),
          verdict_item(record),
          with_beat(bound_key, 4),
          with_beat(last_key, 4)
        };
        check_sequence(base, want, "start at the bound of a flagged mark");

        // a plain mark is its own bound
        t = time_t'(4 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        x = t - 1;
        record = rwave_event(x, 1, VERDICT_ACCEPTED);
        push_event(record);
        base = observed.size();
        old_key = coinc(t - time_t'(3000), 1);
        mark = token(ITEM_TIME_MARK, t, 0);
        last_key = coinc(t, 0);
        pending_items = {old_key, mark, last_key};
        cursor = last_key.stamp;
        send();
        drain();
        want = {
          with_beat(old_key, 4),
          rwave_item(record),
          verdict_item(record),
          mark,
          with_beat(last_key, 5)
        };
        check_sequence(base, want, "start before a plain mark");
        random_beats(N_BEATS / 3);
      end
      10: begin
        item_t mark;
        item_t rejoin;
        item_t stale;
        item_t loss;
        item_t first;
        item_t second;
        item_t last;
        // no beat open: a commit applies at a flagged mark T, and a recovery
        // marker keyed after T reaches the tagger first
        t = time_t'(MARK);
        claim_mark(t);
        claim_mark(time_t'(2 * MARK));
        traffic_to(t - time_t'(200 * COARSE));
        raise_pending(t);
        push_event(commit_event(t));
        base = observed.size();
        first = coinc(t - time_t'(100 * COARSE), 0);
        rejoin = token(ITEM_RECOVER, t + time_t'(50 * COARSE));
        second = coinc(t - time_t'(10 * COARSE), 1);
        mark = token(ITEM_TIME_MARK, t, 1);
        loss = token(ITEM_LOSS, t);
        last = coinc(t + time_t'(1 * COARSE), 0, 1);
        pending_items = {first, rejoin, second, mark, loss, last};
        cursor = last.stamp;
        send();
        drain();
        want = {first, rejoin, second, mark, epoch_item(1), epoch_item(2), loss, last};
        check_sequence(base, want, "commit at a flagged mark after a recovery marker");

        // the same at a plain mark, after a stale and a recovery marker
        t = time_t'(2 * MARK);
        traffic_to(t - time_t'(200 * COARSE));
        push_event(commit_event(t));
        base = observed.size();
        first = coinc(t - time_t'(100 * COARSE), 1);
        stale = token(ITEM_STALE, t + time_t'(70 * COARSE));
        rejoin = token(ITEM_RECOVER, t + time_t'(80 * COARSE));
        mark = token(ITEM_TIME_MARK, t, 0);
        last = coinc(t + time_t'(2 * COARSE), 0);
        pending_items = {first, stale, rejoin, mark, last};
        cursor = last.stamp;
        send();
        drain();
        want = {first, stale, rejoin, mark, epoch_item(2), last};
        check_sequence(base, want, "commit at a plain mark after markers");
        random_beats(N_BEATS / 3);
      end
      11: begin
        beat_event_t first;
        beat_event_t records[10];
        time_t starts[10];
        item_t old_keys[8];
        item_t new_keys[14];
        beat_event_t old_beats[8];
        beat_event_t new_beats[14];
        item_t mark;
        item_t loss;
        beat_event_t closing;
        logic [31:0] dropped;
        // beat 1 runs up to ten starts after the bound of the flagged mark at
        // T, two of them at T; the first seven queue, the eighth carries a
        // commit and takes the kept entry, and the last two are dropped
        t = time_t'(MARK);
        claim_mark(t);
        first = rwave_event(t - time_t'(1500 * COARSE), 0, VERDICT_ACCEPTED, 0, 32, 4096);
        push_event(first);
        beat_open = 1;
        traffic_to(t - time_t'(100 * COARSE));
        dropped = counts[BEAT_COUNT_RWAVE_DROPPED];
        raise_pending(t);
        base = observed.size();
        starts = '{
            t - FLAGGED_SPAN + 1,
            t - time_t'(600),
            t,
            t,
            t + time_t'(2 * COARSE),
            t + time_t'(2 * COARSE + 700),
            t + time_t'(4 * COARSE),
            t + time_t'(6 * COARSE),
            t + time_t'(6 * COARSE + 1),
            t + time_t'(9 * COARSE)
        };
        for (int i = 0; i < 10; i++) begin
          records[i] = rwave_event(starts[i], 1, (i % 3 == 1) ? VERDICT_REJECTED : VERDICT_ACCEPTED,
                                   i == 2 || i == 5 || i == 7, 4 + i, 4096 + 512 * i);
          push_event(records[i]);
        end
        check(record_count == 4'd8, $sformatf("%0d records queued, expected 8", record_count));
        check(counts[BEAT_COUNT_RWAVE_DROPPED] == dropped + 2, $sformatf(
              "%0d records dropped, expected 2", counts[BEAT_COUNT_RWAVE_DROPPED] - dropped));

        // old epoch, in several held beats and behind the dropped starts
        old_keys = '{
            coinc(t - time_t'(3 * COARSE), 1),
            coinc(starts[0] + time_t'(100), 0),
            coinc(t - time_t'(300), 1),
            coinc(t, 0),
            coinc(t + time_t'(3 * COARSE), 1),
            coinc(t + time_t'(4 * COARSE), 0),
            coinc(t + time_t'(6 * COARSE + 500), 1),
            coinc(t + time_t'(10 * COARSE), 0)
        };
        old_beats = '{first, records[0], records[1], records[3], records[5], records[6], records[7],
                      records[7]};
        mark = token(ITEM_TIME_MARK, t, 1);
        // new epoch, from the bound through every start
        new_keys = '{
            coinc(t - FLAGGED_SPAN, 0, 1),
            coinc(starts[0], 1, 1),
            coinc(t - time_t'(1000), 0, 1),
            coinc(starts[1], 1, 1),
            coinc(t - 1, 0, 1),
            coinc(t, 1, 1),
            coinc(starts[4], 0, 1),
            coinc(starts[5], 1, 1),
            coinc(starts[6], 0, 1),
            coinc(t + time_t'(5 * COARSE), 1, 1),
            coinc(starts[7], 0, 1),
            coinc(starts[8], 1, 1),
            coinc(starts[9], 0, 1),
            coinc(t + time_t'(12 * COARSE), 1, 1)
        };
        new_beats = '{first, records[0], records[0], records[1], records[1], records[3], records[4],
                      records[5], records[6], records[6], records[7], records[7], records[7],
                      records[7]};
        foreach (old_keys[i]) pending_items.push_back(old_keys[i]);
        pending_items.push_back(mark);
        foreach (new_keys[i]) pending_items.push_back(new_keys[i]);
        cursor = new_keys[13].stamp;
        send();
        drain();

        loss = '0;
        loss.kind = ITEM_LOSS;
        loss.stamp = t;
        loss.code = LOSS_RWAVE_QUEUE;
        want.delete();
        foreach (old_keys[i]) want.push_back(with_beat(old_keys[i], old_beats[i].beat));
        want.push_back(mark);
        want.push_back(epoch_item(1));
        want.push_back(loss);
        want.push_back(with_beat(new_keys[0], first.beat));
        for (int i = 1; i < 14; i++) begin
          // every kept record goes just ahead of the first key at or after its start
          for (int r = 0; r < 8; r++) begin
            if (time_before(new_keys[i-1].stamp, starts[r]) &&
                time_at_or_before(starts[r], new_keys[i].stamp)) begin
              want.push_back(rwave_item(records[r]));
              want.push_back(verdict_item(records[r]));
              if (records[r].commit) want.push_back(epoch_item(2));
            end
          end
          want.push_back(with_beat(new_keys[i], new_beats[i].beat));
        end
        check_sequence(base, want, "crowded starts at a flagged mark");
        place = -1;
        for (int i = base; i < observed.size(); i++) begin
          if (observed[i].kind == ITEM_LOSS && observed[i].code == LOSS_RWAVE_QUEUE) place = i;
        end
        check(place >= 0 && observed[place].value == 2, $sformatf(
              "loss report of %0d records, expected 2", place >= 0 ? observed[place].value : 0));
        foreach (old_keys[i]) check_tagged(base, old_keys[i], old_beats[i], "old epoch");
        foreach (new_keys[i]) check_tagged(base, new_keys[i], new_beats[i], "new epoch");
        check_counters();

        // the beat of the last kept record closes
        closing = rwave_event(t + time_t'(20 * COARSE), 1, VERDICT_ACCEPTED);
        push_event(closing);
        traffic_to(closing.start + time_t'(300 * COARSE));
        drain();
        check_counters();
        random_beats(N_BEATS / 3);
      end
      12: begin
        beat_event_t r0, r1, r2, m3, r4, r5, r6;
        item_t old_keys[$];
        item_t new_keys[$];
        item_t last;
        // beats 2 to 5 wait for the flagged mark at T: beat 2 closes accepted,
        // beat 3 missed, beat 4 rejected, and beat 5 stays open until beat 6
        t = time_t'(MARK);
        claim_mark(t);
        drain();
        take_totals();
        r0 = rwave_event(t - time_t'(1200 * COARSE), 0, VERDICT_ACCEPTED, 0, 16, 4096);
        push_event(r0);
        beat_open = 1;
        pending_items = {
          coinc(t - time_t'(1100 * COARSE), 0),
          coinc(t - time_t'(700 * COARSE), 1),
          coinc(t - time_t'(300 * COARSE), 0)
        };
        foreach (pending_items[i]) expect_in_beat(pending_items[i], r0, 1);
        cursor = t - time_t'(300 * COARSE);
        send();
        raise_pending(t);
        r1 = rwave_event(t - time_t'(1000), 1, VERDICT_ACCEPTED, 0, 32, 4096);
        push_event(r1);
        r2 = rwave_event(t + time_t'(500 * COARSE), 1, VERDICT_ACCEPTED, 0, 24, 4096);
        push_event(r2);
        m3 = missed_event(t + time_t'(1200 * COARSE));
        push_event(m3);
        r4 = rwave_event(t + time_t'(1400 * COARSE), 0, VERDICT_ACCEPTED, 0, 32, 8192);
        push_event(r4);
        r5 = rwave_event(t + time_t'(2200 * COARSE), 1, VERDICT_REJECTED, 0, 20, 5000);
        push_event(r5);
        check(record_count == 4'd5, $sformatf("%0d records held, expected 5", record_count));

        // old epoch, in every held region
        old_keys = {
          coinc(t - time_t'(5000), 0),
          coinc(t - time_t'(3000), 1),
          coinc(t - time_t'(1000), 0),
          coinc(t + time_t'(150 * COARSE), 1),
          coinc(t + time_t'(300 * COARSE), 0),
          coinc(t + time_t'(499 * COARSE), 1),
          coinc(t + time_t'(500 * COARSE), 0),
          coinc(t + time_t'(700 * COARSE), 1),
          coinc(t + time_t'(1100 * COARSE), 0),
          coinc(t + time_t'(1200 * COARSE), 0),
          coinc(t + time_t'(1300 * COARSE), 1),
          coinc(t + time_t'(1400 * COARSE), 1),
          coinc(t + time_t'(1700 * COARSE), 0),
          coinc(t + time_t'(2100 * COARSE), 1),
          coinc(t + time_t'(2200 * COARSE), 0),
          coinc(t + time_t'(2500 * COARSE), 1),
          coinc(t + time_t'(3000 * COARSE), 0)
        };
        pending_items = old_keys;
        send();
        drain();
        check_counters();

        // new epoch behind the mark places the records one by one
        new_keys = {
          coinc(t - FLAGGED_SPAN, 1, 1),
          coinc(t - time_t'(1000), 0, 1),
          coinc(t + time_t'(200 * COARSE), 1, 1),
          coinc(t + time_t'(500 * COARSE), 0, 1),
          coinc(t + time_t'(900 * COARSE), 1, 1),
          coinc(t + time_t'(1200 * COARSE), 1, 1),
          coinc(t + time_t'(1250 * COARSE), 0, 1),
          coinc(t + time_t'(1400 * COARSE), 0, 1),
          coinc(t + time_t'(1900 * COARSE), 1, 1),
          coinc(t + time_t'(2200 * COARSE), 0, 1),
          coinc(t + time_t'(2800 * COARSE), 1, 1)
        };
        pending_items.push_back(token(ITEM_TIME_MARK, t, 1));
        foreach (new_keys[i]) pending_items.push_back(new_keys[i]);
        cursor = new_keys[$].stamp;
        send();
        drain();

        // beats 1 to 4 are in the totals once their closing records passed,
        // beat 5 is not
        expect_in_beat(old_keys[0], r0, 1);
        expect_in_beat(old_keys[1], r0, 1);
        expect_in_beat(new_keys[0], r0, 1);
        for (int i = 2; i < 6; i++) expect_in_beat(old_keys[i], r1, 1);
        for (int i = 1; i < 3; i++) expect_in_beat(new_keys[i], r1, 1);
        for (int i = 6; i < 9; i++) expect_in_beat(old_keys[i], r2, 0);
        for (int i = 3; i < 5; i++) expect_in_beat(new_keys[i], r2, 0);
        for (int i = 11; i < 14; i++) expect_in_beat(old_keys[i], r4, 0);
        for (int i = 7; i < 9; i++) expect_in_beat(new_keys[i], r4, 0);
        check_totals("after the held records passed");
        check_counters();

        // beat 5 closes accepted
        r6 = rwave_event(t + time_t'(4000 * COARSE), 1, VERDICT_ACCEPTED);
        push_event(r6);
        last = coinc(t + time_t'(4001 * COARSE), 0, 1);
        pending_items = {last};
        cursor = last.stamp;
        send();
        drain();
        for (int i = 14; i < 17; i++) expect_in_beat(old_keys[i], r5, 1);
        for (int i = 9; i < 11; i++) expect_in_beat(new_keys[i], r5, 1);
        check_totals("after beat 5 closed");
        check_counters();
        random_beats(N_BEATS / 3);
      end
      13: begin
        beat_event_t early;
        beat_event_t held;
        beat_event_t after;
        item_t keys[$];
        item_t mark;
        item_t stale;
        logic [31:0] late;
        t = time_t'(MARK);
        claim_mark(t);
        claim_mark(time_t'(2 * MARK));
        push_event(rwave_event(t - time_t'(1500 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(t - time_t'(200 * COARSE));
        late = counts[BEAT_COUNT_LATE_RWAVE];
        raise_pending(t);

        // a late record that starts before the bound is inserted at once
        base = observed.size();
        keys = {coinc(t - time_t'(90 * COARSE), 0), coinc(t - time_t'(50 * COARSE), 1)};
        pending_items = keys;
        cursor = keys[1].stamp;
        send();
        drain();
        early = rwave_event(t - time_t'(60 * COARSE), 1, VERDICT_ACCEPTED);
        push_event(early);
        drain();
        want = {with_beat(keys[0], 1), with_beat(keys[1], 1), rwave_item(early, 1), verdict_item(early)};
        check_sequence(base, want, "late record before the bound");

        // one that starts after the bound waits for the mark, late or not
        base = observed.size();
        keys = {
          coinc(t - time_t'(1000), 0),
          coinc(t + time_t'(1 * COARSE), 1),
          coinc(t + time_t'(3 * COARSE), 0)
        };
        pending_items = keys;
        send();
        drain();
        held = rwave_event(t + time_t'(2 * COARSE), 1, VERDICT_REJECTED);
        push_event(held);
        check(record_count == 4'd1, "late record after the bound not held");
        keys = {keys, coinc(t + time_t'(4 * COARSE), 1), coinc(t + time_t'(5 * COARSE), 0)};
        mark = token(ITEM_TIME_MARK, t, 1);
        keys = {
          keys,
          mark,
          coinc(t - FLAGGED_SPAN, 1, 1),
          coinc(t + time_t'(1 * COARSE), 0, 1),
          coinc(t + time_t'(2 * COARSE), 1, 1),
          coinc(t + time_t'(6 * COARSE), 0, 1)
        };
        pending_items = keys[3:$];
        cursor = keys[$].stamp;
        send();
        drain();
        want = {
          with_beat(keys[0], 2),
          with_beat(keys[1], 2),
          with_beat(keys[2], 2),
          with_beat(keys[3], 3),
          with_beat(keys[4], 3),
          mark,
          epoch_item(1),
          with_beat(keys[6], 2),
          with_beat(keys[7], 2),
          rwave_item(held, 1),
          verdict_item(held),
          with_beat(keys[8], 3),
          with_beat(keys[9], 3)
        };
        check_sequence(base, want, "late record after the bound");
        check(counts[BEAT_COUNT_LATE_RWAVE] == late + 2, $sformatf(
              "%0d late records, expected 2", counts[BEAT_COUNT_LATE_RWAVE] - late));
        check_counters();

        // a record that arrives after the mark, with a start between the
        // bound and the old-epoch keys, is late but placed by the rule
        t = time_t'(2 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        base = observed.size();
        mark = token(ITEM_TIME_MARK, t, 1);
        keys = {
          coinc(t - time_t'(10 * COARSE), 1),
          coinc(t + time_t'(1 * COARSE), 0),
          coinc(t + time_t'(3 * COARSE), 1),
          coinc(t + time_t'(5 * COARSE), 0),
          mark,
          coinc(t - time_t'(1500), 0, 1)
        };
        pending_items = keys;
        cursor = keys[3].stamp;
        send();
        drain();
        after = rwave_event(t + time_t'(2 * COARSE), 1, VERDICT_ACCEPTED);
        push_event(after);
        check(record_count == 4'd1, "record after the mark inserted at once");
        stale = token(ITEM_STALE, t + time_t'(30 * COARSE));
        keys = {
          keys,
          stale,
          coinc(t + time_t'(1 * COARSE), 1, 1),
          coinc(t + time_t'(2 * COARSE), 0, 1),
          coinc(t + time_t'(4 * COARSE), 1, 1)
        };
        pending_items = keys[6:$];
        send();
        drain();
        want = {
          with_beat(keys[0], 3),
          with_beat(keys[1], 3),
          with_beat(keys[2], 3),
          with_beat(keys[3], 3),
          mark,
          epoch_item(1),
          with_beat(keys[5], 3),
          stale,
          with_beat(keys[7], 3),
          rwave_item(after, 1),
          verdict_item(after),
          with_beat(keys[8], 4),
          with_beat(keys[9], 4)
        };
        check_sequence(base, want, "late record after the mark");
        check(counts[BEAT_COUNT_LATE_RWAVE] == late + 3, $sformatf(
              "%0d late records, expected 3", counts[BEAT_COUNT_LATE_RWAVE] - late));
        check_counters();
        random_beats(N_BEATS / 3);
      end
      14: begin
        beat_event_t records[5];
        item_t keys[$];
        item_t mark;
        t = time_t'(MARK);
        for (int i = 1; i <= 3; i++) claim_mark(time_t'(i * MARK));
        push_event(rwave_event(t - time_t'(1500 * COARSE), 0, VERDICT_ACCEPTED));
        beat_open = 1;
        traffic_to(t - time_t'(100 * COARSE));

        // pending stays high with T after the flagged mark at T has passed,
        // and a record that starts after the bound is placed by the rule
        raise_pending(t);
        release_manual = 1;
        base = observed.size();
        mark = token(ITEM_TIME_MARK, t, 1);
        keys = {coinc(t - time_t'(20 * COARSE), 0), mark, coinc(t - time_t'(1000), 1, 1)};
        pending_items = keys;
        cursor = t;
        send();
        drain();
        records[0] = rwave_event(t + time_t'(3 * COARSE), 1, VERDICT_ACCEPTED);
        push_event(records[0]);
        keys = {
          keys,
          coinc(t + time_t'(1 * COARSE), 0, 1),
          coinc(t + time_t'(3 * COARSE), 1, 1),
          coinc(t + time_t'(5 * COARSE), 0, 1)
        };
        pending_items = keys[3:$];
        cursor = keys[$].stamp;
        send();
        drain();
        check(tm_pending, "bench: pending fell");
        want = {
          with_beat(keys[0], 1),
          mark,
          epoch_item(1),
          with_beat(keys[2], 1),
          with_beat(keys[3], 1),
          rwave_item(records[0]),
          verdict_item(records[0]),
          with_beat(keys[4], 2),
          with_beat(keys[5], 2)
        };
        check_sequence(base, want, "pending after its mark");
        lower_pending();
        release_manual = 0;

        // a second commit with a later T holds again
        t = time_t'(2 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        raise_pending(t);
        base = observed.size();
        records[1] = rwave_event(t + time_t'(1 * COARSE), 1, VERDICT_REJECTED);
        push_event(records[1]);
        mark = token(ITEM_TIME_MARK, t, 1);
        keys = {
          coinc(t - time_t'(5 * COARSE), 1),
          coinc(t + time_t'(1 * COARSE), 0),
          coinc(t + time_t'(2 * COARSE), 1),
          mark,
          coinc(t - time_t'(2000), 0, 1),
          coinc(t + time_t'(1 * COARSE), 1, 1)
        };
        pending_items = keys;
        cursor = keys[5].stamp;
        send();
        drain();
        want = {
          with_beat(keys[0], 2),
          with_beat(keys[1], 3),
          with_beat(keys[2], 3),
          mark,
          epoch_item(1),
          with_beat(keys[4], 2),
          rwave_item(records[1]),
          verdict_item(records[1]),
          with_beat(keys[5], 3)
        };
        check_sequence(base, want, "second commit");

        // pending appears while two records that start after its bound are
        // queued
        t = time_t'(3 * MARK);
        traffic_to(t - time_t'(100 * COARSE));
        drain();
        base = observed.size();
        records[2] = rwave_event(t - time_t'(1000), 1, VERDICT_ACCEPTED);
        push_event(records[2]);
        records[3] = rwave_event(t + time_t'(2 * COARSE), 1, VERDICT_REJECTED);
        push_event(records[3]);
        raise_pending(t);
        mark = token(ITEM_TIME_MARK, t, 1);
        keys = {
          coinc(t - time_t'(500), 0),
          coinc(t + time_t'(3 * COARSE), 1),
          mark,
          coinc(t - FLAGGED_SPAN, 1, 1),
          coinc(t - time_t'(1000), 0, 1),
          coinc(t + time_t'(2 * COARSE), 1, 1)
        };
        pending_items = keys;
        cursor = keys[1].stamp;
        send();
        drain();
        want = {
          with_beat(keys[0], 4),
          with_beat(keys[1], 5),
          mark,
          epoch_item(1),
          with_beat(keys[3], 3),
          rwave_item(records[2]),
          verdict_item(records[2]),
          with_beat(keys[4], 4),
          rwave_item(records[3]),
          verdict_item(records[3]),
          with_beat(keys[5], 5)
        };
        check_sequence(base, want, "pending over queued records");
        check_counters();
        random_beats(N_BEATS / 3);
      end
      15: begin
        beat_event_t first;
        beat_event_t record;
        item_t fill[$];
        item_t mark[2];
        item_t keys[$];
        item_t probe;
        logic [31:0] late;
        bit offered;
        bit moved;
        int unsigned held_clocks;
        t = time_t'(2 * MARK);
        for (int i = 1; i <= 3; i++) claim_mark(time_t'(i * MARK));
        mark[0] = token(ITEM_TIME_MARK, time_t'(MARK), 1);
        mark[1] = token(ITEM_TIME_MARK, t, 1);
        traffic_to(mark[0].stamp - time_t'(300 * COARSE));
        first =
            rwave_event(mark[0].stamp - time_t'(200 * COARSE), 0, VERDICT_ACCEPTED, 0, 16, 8192);
        push_event(first);
        beat_open = 1;
        traffic_to(mark[0].stamp - time_t'(100 * COARSE));
        raise_pending(mark[0].stamp);
        release_manual = 1;
        drain();
        late = counts[BEAT_COUNT_LATE_RWAVE];
        base = observed.size();

        // stall the output so that the first mark stays in the input queue
        // Six pairs ahead of the mark fill the stages behind the input queue
        // and leave room in it for three more pairs. The present tagger needed
        // five and was full at ten. With fewer, the order stage can take the
        // mark during the stall and o_ready rises again by the rule.
        ready_percent = 0;
        repeat (3) @(posedge clk);
        for (int i = 0; i < 12; i++) begin
          fill.push_back(coinc(mark[0].stamp - time_t'((90 - 5 * i) * COARSE), i % 3 == 1));
        end
        for (int i = 0; i < 12; i += 2) offer(fill[i], fill[i+1], 1);
        probe = coinc(mark[0].stamp - time_t'(1000), 1, 1);

        // the order stage cannot take the mark before the output moves again
        moved = 0;
        held_clocks = 0;
        fork
          offer(mark[0], probe, 1);
          begin
            @(posedge clk iff (in_valid[0] && in_ready && in_items[0] === mark[0]));
            while (!moved) begin
              @(posedge clk);
              check(!in_ready, $sformatf(
                    "o_ready high %0d clocks after the first flagged mark entered", held_clocks));
              held_clocks++;
              moved = out_ready && out_valid[0];
            end
          end
        join_none

        // the first commit ends when its mark leaves the coincidence unit, and
        // the second is requested while that mark still waits
        repeat (4) @(posedge clk);
        lower_pending();
        repeat (6) @(posedge clk);
        tm_pending <= 1'b1;
        tm_commit_time <= t;
        hold_active = 1;
        hold_time   = t;
        repeat (30) @(posedge clk);
        record = rwave_event(t + time_t'(500), 1, VERDICT_ACCEPTED);
        ev <= record;
        ev_valid <= 1'b1;
        @(posedge clk);
        ev_valid <= 1'b0;
        model_event(record);
        repeat (4) @(posedge clk);
        check(record_count == 4'd1, $sformatf("record count %0d, expected 1", record_count));

        // the old-epoch key after the start, the second mark and the new epoch
        keys = {
          coinc(t + time_t'(3000), 0, 1),
          mark[1],
          coinc(t - time_t'(1000), 1, 0),
          coinc(t + time_t'(1000), 0, 0)
        };
        offered = 0;
        fork
          begin
            offer(keys[0], keys[1], 1);
            lower_pending();
            offer(keys[2], keys[3], 1);
            offered = 1;
          end
        join_none
        repeat (60) @(posedge clk);
        check(observed.size() == base, "bench: output moved during the stall");
        ready_percent = 100;
        wait (offered);
        cursor = keys[3].stamp;
        drain();
        disable fork;
        check(moved && held_clocks >= 100, $sformatf(
              "o_ready watched for %0d clocks after the first flagged mark entered", held_clocks));
        want.delete();
        foreach (fill[i]) want.push_back(with_beat(fill[i], first.beat));
        want = {
          want,
          mark[0],
          epoch_item(1),
          with_beat(probe, first.beat),
          with_beat(keys[0], record.beat),
          mark[1],
          epoch_item(1),
          with_beat(keys[2], first.beat),
          rwave_item(record),
          verdict_item(record),
          with_beat(keys[3], record.beat)
        };
        check_sequence(base, want, "second commit behind a waiting mark");
        check_tagged(base, keys[0], record, "old epoch after the start");
        check_tagged(base, keys[2], first, "new epoch before the start");
        check_tagged(base, keys[3], record, "new epoch after the start");
        check(counts[BEAT_COUNT_LATE_RWAVE] == late, "held record counted late");
        check_counters();
        release_manual = 0;
        random_beats(N_BEATS / 3);
      end
      default: begin
        random_beats(N_BEATS / 2);
        ready_percent = 50;
        gap_percent   = 20;
        random_beats(N_BEATS / 2);
        drain();
        check_counters();
        // reset in mid-traffic
        ready_percent = 70;
        fork
          traffic_to(cursor + time_t'(50000 * COARSE), 20);
          begin
            repeat (300) @(posedge clk);
            tb_rst_n <= 1'b0;
          end
        join_any
        disable fork;
        pending_items.delete();
        in_valid <= '0;
        release_countdown = 0;
        lower_pending();
        checking = 1'b0;
        repeat (3) @(posedge clk);
        tb_rst_n <= 1'b1;
        restart_model();
        @(posedge clk);
        check(out_valid == '0 && counts[BEAT_COUNT_BEATS] == 0, "state not cleared by reset");
        checking = 1'b1;
        gap_percent = 5;
        random_beats(N_BEATS / 2);
      end
    endcase

    drain();
    check_counters();
    $display("%0d items checked, %0d coincidences, %0d beat records", n_out, n_coinc, n_records);
    check(n_coinc >= 200, "too few coincidences");
    finish(500);
  end

endmodule
