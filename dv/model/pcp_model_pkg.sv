package pcp_model_pkg;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;

  localparam longint MARK_PERIOD = 64'd250_000_000;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  // beat counters of the specification, LEADOFF included
  localparam int MODEL_BEAT_COUNTS = 11;
  localparam int MODEL_BEAT_COUNT_LEADOFF = 10;
  localparam int RR_SETTLE = 512;
  // trigger arrivals this close to RR_SETTLE apart are decided by the design's RWAVE words
  localparam int SETTLE_SLACK = 16;

  // the tag rule counts the beats accepted at least this many clocks earlier
  localparam int TAG_HORIZON_CLOCKS = 5;
  // a close that reaches the tagger this few clocks before a mark is taken is
  // too close to call
  localparam int CLOSE_SLACK = 4;

  // sources of beat events
  localparam int EVENT_TRIGGER = 0;
  localparam int EVENT_ECG = 1;
  localparam int EVENT_LEADOFF = 2;

  // stream item kinds of the model
  localparam int ITEM_P = 0;
  localparam int ITEM_D = 1;
  localparam int ITEM_MARK = 2;
  localparam int ITEM_EPOCH_TM = 3;
  localparam int ITEM_EPOCH_R = 4;
  localparam int ITEM_RECORD = 5;
  localparam int ITEM_MARKER = 6;

  typedef struct packed {
    logic [63:0]  edge_n;
    logic [127:0] data;
  } model_beat_t;

  typedef struct packed {
    logic [63:0] edge_n;
    logic [17:0] addr;
    logic [31:0] data;
    logic        err;
  } model_apb_t;

  // acquisition settings of one time-mark epoch
  typedef struct packed {
    logic [31:0]       window;
    logic [31:0]       delay;
    logic [1:0]        policy;
    logic [11:0]       energy_low;
    logic [11:0]       energy_high;
    logic [31:0]       ts_range;
    logic              cal_enable;
    logic              bank;
    logic [15:0][15:0] fov;
  } model_tm_t;

  typedef struct packed {
    logic        beat_source;
    logic [23:0] trigger_latency;
    logic [23:0] gate_delay;
    logic [5:0]  gate_count;
    logic [23:0] rr_low;
    logic [23:0] rr_high;
    logic [23:0] rr_nominal;
    logic [23:0] missed_limit;
    logic [23:0] detect_latency;
    logic        band_mode;
    logic [7:0]  band_below;
    logic [7:0]  band_above;
    logic [23:0] refractory;
  } model_r_t;

  typedef struct packed {
    logic [63:0] edge_n;
    logic [63:0] stamp;
    logic [1:0]  source;
  } model_beat_event_t;

  // a single as it leaves the sorter, times unwrapped to 64 bits
  typedef struct packed {
    logic [63:0] stamp;
    logic [11:0] energy;
    logic [14:0] crystal;
    logic [3:0]  sector;
    logic [31:0] arrival;
    logic [31:0] epoch;
  } model_single_t;

  typedef struct packed {
    logic [3:0]  kind;
    logic [63:0] key;
    logic [31:0] anchor;
    logic [31:0] opener;
    logic [31:0] epoch;
    logic [14:0] crystal_a;
    logic [14:0] crystal_b;
    logic [12:0] tof;
    logic [63:0] word;
    logic [31:0] record;
  } model_item_t;

  typedef struct packed {
    logic [63:0] start;
    logic [63:0] stop;
    logic [31:0] number;
    logic [5:0]  gates;
    logic [63:0] recip;
    logic [23:0] gate_delay;
    logic [1:0]  verdict;
    logic        closed;
    logic        dropped;
  } model_beat_span_t;

  typedef struct packed {
    logic [63:0] edge_n;
    logic [11:0] gain;
    logic [11:0] offset;
  } model_cal_t;

  typedef struct packed {
    logic [63:0] key;
    logic [63:0] word0;
    logic [63:0] word1;
    logic        has_word1;
    logic        commit;
  } model_record_t;

  function automatic longint sext48(logic [47:0] value);
    return longint'({{16{value[47]}}, value});
  endfunction

  // nearest unwrapped time to a reference
  function automatic longint unwrap(logic [47:0] stamp, longint reference);
    logic [47:0] diff;
    diff = stamp - reference[47:0];
    return reference + sext48(diff);
  endfunction

  function automatic logic [47:0] wrap48(longint value);
    return value[47:0];
  endfunction

  function automatic model_tm_t tm_reset();
    model_tm_t settings;
    settings.window = WINDOW_RESET;
    settings.delay = DELAY_RESET;
    settings.policy = POLICY_RESET[1:0];
    settings.energy_low = ENERGY_WINDOW_RESET[11:0];
    settings.energy_high = ENERGY_WINDOW_RESET[27:16];
    settings.ts_range = TS_RANGE_RESET;
    settings.cal_enable = CAL_CTRL_RESET[0];
    settings.bank = CAL_CTRL_RESET[1];
    for (int row = 0; row < 16; row++) begin
      logic [31:0] mask;
      mask = fov_row_reset(row);
      settings.fov[row] = mask[15:0];
    end
    return settings;
  endfunction

  function automatic model_r_t r_reset();
    model_r_t settings;
    settings.beat_source = BEAT_SOURCE_RESET[0];
    settings.trigger_latency = TRIGGER_LATENCY_RESET[23:0];
    settings.gate_delay = GATE_DELAY_RESET[23:0];
    settings.gate_count = GATE_COUNT_RESET[5:0];
    settings.rr_low = RR_LOW_RESET[23:0];
    settings.rr_high = RR_HIGH_RESET[23:0];
    settings.rr_nominal = RR_NOMINAL_RESET[23:0];
    settings.missed_limit = MISSED_LIMIT_RESET[23:0];
    settings.detect_latency = DETECT_LATENCY_RESET[23:0];
    settings.band_mode = BAND_MODE_RESET[0];
    settings.band_below = BAND_PERCENT_RESET[7:0];
    settings.band_above = BAND_PERCENT_RESET[15:8];
    settings.refractory = REFRACTORY_RESET[23:0];
    return settings;
  endfunction

  class pcp_model;

    // build
    int n_sectors;
    int n_crystals;
    int sorter_depth;
    bit trace;

    // inputs
    model_beat_t beats[MAX_SECTORS][$];
    model_apb_t apb[$];
    longint rtrig[$];
    model_beat_event_t ecg_events[$];
    bit design_rwave[logic [47:0]];
    int rejoin_beat[MAX_SECTORS][$];
    logic [47:0] rejoin_time[MAX_SECTORS][$];
    bit stale_at_end[MAX_SECTORS];
    longint end_edge;
    // beats whose R-wave records find the tagger's queue full
    bit dropped_rwave[longint];
    // stale and recovery markers with the number of merge items the design wrote before each
    logic [63:0] marker_word[$];
    int marker_place[$];

    // local time: TIME_STEP writes
    longint step_edge[$];
    longint step_value[$];

    // settings timeline
    model_tm_t tm_epoch[$];
    longint tm_request[$];
    longint tm_time[$];
    model_r_t r_epoch[$];
    longint r_request[$];
    longint r_mark[$];
    model_cal_t table_log[int][$];
    longint commit_guard;

    // results
    model_single_t merged[$];
    model_item_t stream[$];
    logic [63:0] expected[$];
    longint expected_key[$];
    longint sector_count[MAX_SECTORS][SECTOR_COUNTS];
    longint drop_edges[MAX_SECTORS][INGRESS_LOSS_CAUSES][$];
    longint horizon_end[MAX_SECTORS];
    // clocks at which the tagger took each time mark and queued each close
    longint mark_taken[longint];
    longint close_queued[longint];
    longint frontier_end;
    longint window_full;
    longint delay_full;
    longint prompts;
    longint delayeds;
    longint beat_count[MODEL_BEAT_COUNTS];
    longint refractory_count;
    longint leadoff_entries;
    int settle_decided;
    int late_closes;
    int rr_history[$];
    longint band_low_used[$];
    longint band_high_used[$];
    longint gate_total[MAX_GATES][GATE_COUNTS];
    logic [15:0] late_commit;
    longint epoch_final;
    int marks_emitted;
    int moved_old;
    int moved_new;
    int errors;
    string notes[$];

    function new(int sectors, int crystals);
      n_sectors = sectors;
      n_crystals = crystals;
      sorter_depth = 32;
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < MAX_SECTORS; s++) begin
        beats[s].delete();
        rejoin_beat[s].delete();
        rejoin_time[s].delete();
        stale_at_end[s] = 0;
      end
      apb.delete();
      rtrig.delete();
      ecg_events.delete();
      design_rwave.delete();
      dropped_rwave.delete();
      step_edge.delete();
      step_value.delete();
      marker_word.delete();
      marker_place.delete();
      end_edge = 0;
      errors   = 0;
      notes.delete();
    endfunction

    // inputs from the testbench
    function void add_beat(int sector, longint edge_n, logic [127:0] data);
      model_beat_t beat;
      beat.edge_n = edge_n;
      beat.data   = data;
      beats[sector].push_back(beat);
    endfunction

    function void add_apb_write(longint edge_n, logic [17:0] addr, logic [31:0] data, bit err);
      model_apb_t access;
      access.edge_n = edge_n;
      access.addr = addr;
      access.data = data;
      access.err = err;
      apb.push_back(access);
      if (!err && {addr[17:2], 2'b00} == REG_TIME_STEP) begin
        step_edge.push_back(edge_n);
        step_value.push_back(longint'(data));
      end
    endfunction

    function void add_rtrig(longint edge_n);
      rtrig.push_back(edge_n);
    endfunction

    // R-waves of the ECG detector and lead-offs, with the edge they reach the classifier
    function void add_ecg_rwave(longint edge_n, longint stamp);
      model_beat_event_t event_in;
      event_in.edge_n = edge_n;
      event_in.stamp  = stamp;
      event_in.source = EVENT_ECG;
      ecg_events.push_back(event_in);
    endfunction

    function void add_leadoff(longint edge_n, longint stamp);
      model_beat_event_t event_in;
      event_in.edge_n = edge_n;
      event_in.stamp  = stamp;
      event_in.source = EVENT_LEADOFF;
      ecg_events.push_back(event_in);
    endfunction

    // R-wave times the design wrote, for trigger arrivals next to RR_SETTLE
    function void add_design_rwave(logic [47:0] stamp);
      design_rwave[stamp] = 1;
    endfunction

    // The queue fills only while the merge output waits, which depends on clock timing, so
    // the test names the beats whose records find it full.
    function void add_dropped_rwave(longint beat_number);
      dropped_rwave[beat_number] = 1;
    endfunction

    function void add_rejoin_beat(int sector, int beat_index);
      rejoin_beat[sector].push_back(beat_index);
    endfunction

    function void add_rejoin_time(int sector, logic [47:0] stamp);
      rejoin_time[sector].push_back(stamp);
    endfunction

    // The place of a STALE or RECOVER word depends on clock timing, so it is taken from
    // the design as the number of coincidences, time marks and time-mark epoch words
    // written before it.
    function void add_marker_place(logic [63:0] word, int items_before);
      marker_word.push_back(word);
      marker_place.push_back(items_before);
    endfunction

    function void note(string text);
      errors++;
      notes.push_back(text);
      $display("MODEL: %s", text);
    endfunction

    // local time
    function longint step_accumulator(longint edge_n);
      longint acc;
      longint from_edge;
      longint step;
      acc = 0;
      from_edge = 0;
      step = longint'(TIME_STEP_RESET);
      foreach (step_edge[i]) begin
        // a write completing at edge m first adds in the step from edge m+1 to m+2
        longint switch_edge;
        switch_edge = step_edge[i] + 1;
        if (edge_n <= switch_edge) break;
        acc += (switch_edge - from_edge) * step;
        from_edge = switch_edge;
        step = step_value[i];
      end
      acc += (edge_n - from_edge) * step;
      return acc;
    endfunction

    function longint local_time(longint edge_n);
      return step_accumulator(edge_n) >>> TIME_FRAC_W;
    endfunction

    function longint first_mark_after(longint edge_n);
      longint target;
      longint k;
      target = local_time(edge_n) + commit_guard;
      k = (target + MARK_PERIOD - 1) / MARK_PERIOD;
      if (k < 1) k = 1;
      return k * MARK_PERIOD;
    endfunction

    // settings timeline from the completed APB writes
    function void build_settings();
      model_tm_t tm_shadow;
      model_r_t r_shadow;
      logic active_bank;
      tm_shadow = tm_reset();
      r_shadow = r_reset();
      commit_guard = longint'(COMMIT_GUARD_RESET);
      tm_epoch.delete();
      tm_request.delete();
      tm_time.delete();
      r_epoch.delete();
      r_request.delete();
      r_mark.delete();
      tm_epoch.push_back(tm_reset());
      r_epoch.push_back(r_reset());
      active_bank = 0;
      table_log.delete();
      foreach (apb[i]) begin
        logic [17:0] addr;
        logic [31:0] data;
        addr = {apb[i].addr[17:2], 2'b00};
        data = apb[i].data;
        if (apb[i].err) continue;
        if (addr >= REG_TABLE_BASE) begin
          int sector;
          int crystal;
          model_cal_t entry;
          sector = int'((addr - REG_TABLE_BASE) >> 13);
          crystal = int'(addr[12:2]);
          entry.edge_n = apb[i].edge_n;
          entry.gain = data[23:12];
          entry.offset = data[11:0];
          table_log[table_key(sector, !active_bank, crystal)].push_back(entry);
          continue;
        end
        case (addr)
          REG_COMMIT_GUARD: commit_guard = longint'(data);
          REG_WINDOW: tm_shadow.window = data;
          REG_DELAY: tm_shadow.delay = data;
          REG_POLICY: tm_shadow.policy = data[1:0];
          REG_ENERGY_WINDOW: begin
            tm_shadow.energy_low  = data[11:0];
            tm_shadow.energy_high = data[27:16];
          end
          REG_TS_RANGE: tm_shadow.ts_range = data;
          REG_CAL_CTRL: begin
            tm_shadow.cal_enable = data[CAL_ENABLE_BIT];
            tm_shadow.bank = data[CAL_BANK_BIT];
          end
          REG_BEAT_SOURCE: r_shadow.beat_source = data[0];
          REG_TRIGGER_LATENCY: r_shadow.trigger_latency = data[23:0];
          REG_GATE_DELAY: r_shadow.gate_delay = data[23:0];
          REG_GATE_COUNT: r_shadow.gate_count = data[5:0];
          REG_RR_LOW: r_shadow.rr_low = data[23:0];
          REG_RR_HIGH: r_shadow.rr_high = data[23:0];
          REG_RR_NOMINAL: r_shadow.rr_nominal = data[23:0];
          REG_MISSED_LIMIT: r_shadow.missed_limit = data[23:0];
          REG_DETECT_LATENCY: r_shadow.detect_latency = data[23:0];
          REG_BAND_MODE: r_shadow.band_mode = data[0];
          REG_BAND_PERCENT: begin
            r_shadow.band_below = data[7:0];
            r_shadow.band_above = data[15:8];
          end
          REG_REFRACTORY: r_shadow.refractory = data[23:0];
          REG_COMMIT: begin
            if (data[COMMIT_TIME_MARK_BIT]) begin
              tm_epoch.push_back(tm_shadow);
              tm_request.push_back(longint'(apb[i].edge_n));
              tm_time.push_back(first_mark_after(longint'(apb[i].edge_n)));
              active_bank = tm_shadow.bank;
            end
            if (data[COMMIT_RWAVE_BIT]) begin
              r_epoch.push_back(r_shadow);
              r_request.push_back(longint'(apb[i].edge_n));
              r_mark.push_back(first_mark_after(longint'(apb[i].edge_n)));
            end
          end
          default: begin
            if (addr >= REG_FOV_MASK_BASE && addr < REG_FOV_MASK_BASE + 64)
              tm_shadow.fov[(addr-REG_FOV_MASK_BASE)>>2] = data[15:0];
          end
        endcase
      end
    endfunction

    function longint tm_epoch_of(longint edge_n, longint stamp);
      longint epoch;
      epoch = 0;
      foreach (tm_request[j]) begin
        if (tm_request[j] < edge_n && stamp >= tm_time[j]) epoch = j + 1;
      end
      return epoch;
    endfunction

    function int table_key(int sector, logic bank, int crystal);
      return sector * 4096 + int'(bank) * 2048 + crystal;
    endfunction

    // the table as written by the writes completed before this edge
    function void table_lookup(int sector, logic bank, int crystal, longint edge_n,
                               output logic [11:0] gain, output logic [11:0] offset);
      int key;
      bit found;
      key = table_key(sector, bank, crystal);
      found = 0;
      gain = 0;
      offset = 0;
      if (table_log.exists(key)) begin
        for (int i = 0; i < table_log[key].size(); i++) begin
          if (longint'(table_log[key][i].edge_n) < edge_n) begin
            gain   = table_log[key][i].gain;
            offset = table_log[key][i].offset;
            found  = 1;
          end
        end
      end
      if (!found)
        note($sformatf(
             "calibration of sector %0d crystal %0d bank %0d was never written",
             sector,
             bank,
             crystal
             ));
    endfunction

    // ingress of one sector
    function void run_ingress(int sector, ref model_single_t accepted[$]);
      longint horizon;
      longint latest;
      bit has_latest;
      longint rejoin;
      bit has_rejoin;
      longint sorter[$];
      int rejoin_index;
      int arrival;
      longint tag_floor;
      longint tag_horizon;
      longint counted_horizon;
      longint recent_edge[$];
      longint recent_horizon[$];
      longint previous_edge;
      horizon = -1;
      tag_horizon = -1;
      counted_horizon = -1;
      previous_edge = -1;
      has_latest = 0;
      has_rejoin = 0;
      rejoin_index = 0;
      arrival = 0;
      tag_floor = 0;
      for (int c = 0; c < SECTOR_COUNTS; c++) sector_count[sector][c] = 0;
      for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) drop_edges[sector][c].delete();
      for (int i = 0; i < beats[sector].size(); i++) begin
        longint edge_n;
        longint now;
        longint reference;
        logic [127:0] data;
        logic [1:0] kind;
        longint stamp;
        longint epoch;
        model_tm_t settings;
        longint corrected;
        longint energy;
        longint distance;
        int crystal;
        edge_n = longint'(beats[sector][i].edge_n);
        data = beats[sector][i].data;
        now = local_time(edge_n);

        // horizon of the tag rule, without forced releases
        if (previous_edge >= 0) begin
          recent_edge.push_back(previous_edge);
          recent_horizon.push_back(tag_horizon);
        end
        previous_edge = edge_n;
        while (recent_edge.size() > 0 && recent_edge[0] <= edge_n - TAG_HORIZON_CLOCKS) begin
          counted_horizon = recent_horizon.pop_front();
          void'(recent_edge.pop_front());
        end

        // rejoin after a stale period
        if (rejoin_index < rejoin_beat[sector].size() && rejoin_beat[sector][rejoin_index] == i) begin
          if (rejoin_index < rejoin_time[sector].size()) begin
            horizon = unwrap(rejoin_time[sector][rejoin_index], (horizon > now) ? horizon : now);
          end else begin
            note($sformatf("sector %0d rejoined at beat %0d without a RECOVER word", sector, i));
          end
          rejoin = horizon;
          tag_horizon = horizon;
          counted_horizon = horizon;
          recent_edge.delete();
          recent_horizon.delete();
          has_rejoin = 1;
          has_latest = 0;
          sorter.delete();
          rejoin_index++;
        end

        // once the horizon is past T + 2048 every later single takes the new tag
        foreach (tm_request[j]) begin
          if (tm_request[j] < edge_n && counted_horizon > tm_time[j] + OFFSET_SPAN &&
              j + 1 > tag_floor)
            tag_floor = j + 1;
        end

        // times are unwrapped next to the horizon once it runs ahead of local time
        reference = (horizon > now) ? horizon : now;
        kind = data[127:126];
        if (kind > 1) begin
          count_drop(sector, SECTOR_COUNT_INVALID, edge_n);
          continue;
        end
        if (kind == 1) begin
          longint watermark;
          watermark = unwrap(data[47:0], reference);
          if (watermark - OFFSET_SPAN > horizon) horizon = watermark - OFFSET_SPAN;
          if (watermark - OFFSET_SPAN > tag_horizon) tag_horizon = watermark - OFFSET_SPAN;
          release_sorter(sorter, horizon);
          continue;
        end
        crystal = int'(data[79:64]);
        if (data[79:64] >= n_crystals) begin
          count_drop(sector, SECTOR_COUNT_INVALID, edge_n);
          continue;
        end
        stamp = unwrap(data[47:0], reference);
        epoch = tm_epoch_of(edge_n, stamp);
        if (tag_floor > epoch) epoch = tag_floor;
        settings = tm_epoch[epoch];

        // range, by modular distance
        distance = sext48(data[47:0] - now[47:0]);
        if (distance < 0) distance = -distance;
        if (trace && distance > 2_000_000)
          $display(
              "MODEL trace: sector %0d edge %0d stamp %0d local %0d epoch %0d range %0d",
              sector,
              edge_n,
              stamp,
              now,
              epoch,
              settings.ts_range
          );
        if (distance > longint'(settings.ts_range) * 4096) begin
          count_drop(sector, SECTOR_COUNT_RANGE, edge_n);
          continue;
        end

        // the disorder term follows every single that passed the range check
        if (!has_latest || stamp > latest) latest = stamp;
        has_latest = 1;
        if (latest - DISORDER_BOUND - 2049 > tag_horizon)
          tag_horizon = latest - DISORDER_BOUND - 2049;

        // calibration
        energy = longint'(data[59:48]);
        corrected = stamp;
        if (settings.cal_enable) begin
          logic [11:0] gain;
          logic [11:0] offset;
          table_lookup(sector, settings.bank, crystal, edge_n, gain, offset);
          energy = (energy * longint'(gain)) >>> GAIN_FRAC_W;
          if (energy > 4095) energy = 4095;
          corrected = stamp + longint'($signed(offset));
        end

        if (energy < longint'(settings.energy_low) || energy > longint'(settings.energy_high)) begin
          sector_count[sector][SECTOR_COUNT_FILTERED]++;
          update_disorder(horizon, latest, sorter);
          continue;
        end
        if (corrected <= horizon) begin
          if (has_rejoin && corrected <= rejoin)
            count_drop(sector, SECTOR_COUNT_STALE_LATE, edge_n);
          else count_drop(sector, SECTOR_COUNT_LATE, edge_n);
          update_disorder(horizon, latest, sorter);
          continue;
        end
        sector_count[sector][SECTOR_COUNT_SINGLES]++;
        update_disorder(horizon, latest, sorter);

        // forced release of the oldest entry
        if (sorter.size() >= sorter_depth) begin
          horizon = sorter[0];
          sector_count[sector][SECTOR_COUNT_FORCED]++;
          release_sorter(sorter, horizon);
        end
        insert_sorted(sorter, corrected);
        release_sorter(sorter, horizon);
        begin
          model_single_t single;
          single.stamp   = corrected;
          single.energy  = energy[11:0];
          single.crystal = crystal_t'(sector * 2048 + crystal);
          single.sector  = sector[3:0];
          single.arrival = arrival;
          single.epoch   = epoch[31:0];
          accepted.push_back(single);
          arrival++;
        end
      end
      if (rejoin_index != rejoin_time[sector].size())
        note($sformatf(
             "sector %0d: %0d rejoins seen by the testbench, %0d RECOVER words",
             sector,
             rejoin_index,
             rejoin_time[sector].size()
             ));
      horizon_end[sector] = horizon;
    endfunction

    function void add_mark_taken(longint key, longint edge_n);
      if (!mark_taken.exists(key)) mark_taken[key] = edge_n;
    endfunction

    function void add_close_queued(longint key, longint edge_n);
      if (!close_queued.exists(key)) close_queued[key] = edge_n;
    endfunction

    // A close is inserted after a mark that the tagger took before the close
    // reached its queue, because the close then arrives late.
    function bit close_after_mark(model_record_t record, longint mark);
      longint queued;
      longint taken;
      if (record.has_word1 || record.word0[63:60] != WORD_VERDICT) return 0;
      if (!close_queued.exists(
              longint'(record.key[47:0])
          ) || !mark_taken.exists(
              longint'(wrap48(mark))
          ))
        return 0;
      queued = close_queued[longint'(record.key[47:0])];
      taken  = mark_taken[longint'(wrap48(mark))];
      if (taken <= queued) return 1;
      if (taken > queued + CLOSE_SLACK) return 0;
      note($sformatf(
           "close at %0d queued at edge %0d, mark %0d taken at edge %0d: too close to call",
           record.key,
           queued,
           mark,
           taken
           ));
      return 0;
    endfunction


    function void count_drop(int sector, int cause, longint edge_n);
      sector_count[sector][cause]++;
      drop_edges[sector][cause].push_back(edge_n);
    endfunction

    // drops of one cause at beats accepted before an edge
    function longint drops_before(int sector, int cause, longint edge_n);
      longint count;
      count = 0;
      for (int i = 0; i < drop_edges[sector][cause].size(); i++)
      if (drop_edges[sector][cause][i] < edge_n) count++;
      return count;
    endfunction

    function void update_disorder(ref longint horizon, input longint latest, ref longint sorter[$]);
      longint term;
      term = latest - DISORDER_BOUND - 2049;
      if (term > horizon) horizon = term;
      release_sorter(sorter, horizon);
    endfunction

    function void release_sorter(ref longint sorter[$], input longint horizon);
      while (sorter.size() > 0 && sorter[0] <= horizon) void'(sorter.pop_front());
    endfunction

    function void insert_sorted(ref longint sorter[$], input longint value);
      int position;
      position = sorter.size();
      while (position > 0 && sorter[position-1] > value) position--;
      sorter.insert(position, value);
    endfunction

    // merge order: time, sector, arrival
    function bit single_before(model_single_t a, model_single_t b);
      if (a.stamp != b.stamp) return $signed(a.stamp) < $signed(b.stamp);
      if (a.sector != b.sector) return a.sector < b.sector;
      return a.arrival < b.arrival;
    endfunction

    function void sort_singles(ref model_single_t list[$]);
      model_single_t scratch[$];
      int width;
      int count;
      count   = list.size();
      scratch = list;
      width   = 1;
      while (width < count) begin
        for (int low = 0; low < count; low += 2 * width) begin
          int mid;
          int high;
          int left;
          int right;
          int out;
          mid   = (low + width < count) ? low + width : count;
          high  = (low + 2 * width < count) ? low + 2 * width : count;
          left  = low;
          right = mid;
          out   = low;
          while (left < mid || right < high) begin
            if (right >= high || (left < mid && !single_before(list[right], list[left]))) begin
              scratch[out] = list[left];
              left++;
            end else begin
              scratch[out] = list[right];
              right++;
            end
            out++;
          end
        end
        list = scratch;
        width *= 2;
      end
    endfunction

    // coincidence unit
    typedef struct packed {
      logic [31:0] opener;
      logic [31:0] live;
    } pair_t;

    function bit fov_pass(longint epoch, int sector_a, int sector_b);
      int row;
      int column;
      row = sector_a < sector_b ? sector_a : sector_b;
      column = sector_a < sector_b ? sector_b : sector_a;
      return tm_epoch[epoch].fov[row][column];
    endfunction

    function void choose_best(ref int best[], input int node, input int partner, ref int energy[]);
      if (best[node] < 0 || energy[partner] > energy[best[node]] ||
          (energy[partner] == energy[best[node]] && partner < best[node]))
        best[node] = partner;
    endfunction

    // a returned delay-line entry is taken again this many singles after the one that gave it back
    localparam int RETURN_PLACES = 6;

    function void run_coincidences(ref model_item_t coincidences[$]);
      int count;
      bit dropped[];
      int mult[];
      int energy[];
      int best[];
      pair_t prompt_pairs[$];
      pair_t delayed_pairs[$];
      int open_mult[];
      int live_mult[];
      int best_open[];
      int best_live[];
      longint window_start[];
      longint window_stop[];
      bit window_open[];
      int delay_line[$];
      int returned[$];
      int taken[];
      bit full_counted[];
      count = merged.size();
      taken = new[count];
      full_counted = new[count];
      dropped = new[count];
      mult = new[count];
      energy = new[count];
      best = new[count];
      open_mult = new[count];
      live_mult = new[count];
      best_open = new[count];
      best_live = new[count];
      window_start = new[count];
      window_stop = new[count];
      window_open = new[count];
      window_full = 0;
      delay_full = 0;
      for (int i = 0; i < count; i++) begin
        energy[i] = int'(merged[i].energy);
        best[i] = -1;
        best_open[i] = -1;
        best_live[i] = -1;
      end

      // prompt windows
      for (int i = 0; i < count; i++) begin
        int partners[$];
        for (int j = i - 1; j >= 0; j--) begin
          longint gap;
          gap = $signed(merged[i].stamp) - $signed(merged[j].stamp);
          if (gap > WINDOW_MAX) break;
          if (dropped[j] || gap > longint'(tm_epoch[merged[j].epoch].window)) continue;
          // a full window is no partner, and its first later single counts it once
          if (taken[j] < OPEN_MAX) begin
            partners.push_front(j);
          end else if (!full_counted[j]) begin
            full_counted[j] = 1;
            window_full++;
          end
        end
        if (partners.size() >= OPEN_MAX) begin
          dropped[i] = 1;
          window_full++;
          continue;
        end
        foreach (partners[k]) begin
          pair_t pair;
          pair.opener = partners[k];
          pair.live   = i;
          prompt_pairs.push_back(pair);
          mult[partners[k]]++;
          mult[i]++;
          taken[partners[k]]++;
        end
      end
      foreach (prompt_pairs[k]) begin
        int a;
        int b;
        a = int'(prompt_pairs[k].opener);
        b = int'(prompt_pairs[k].live);
        if (fov_pass(merged[a].epoch, merged[a].sector, merged[b].sector)) begin
          choose_best(best, a, b, energy);
          choose_best(best, b, a, energy);
        end
      end

      // delayed windows, walked in merge order; a dropped single closes nothing
      for (int i = 0; i < count; i++) begin
        longint now;
        int containing[$];
        now = $signed(merged[i].stamp);
        if (dropped[i]) continue;
        for (int k = delay_line.size() - 1; k >= 0; k--) begin
          if (window_stop[delay_line[k]] < now) begin
            window_open[delay_line[k]] = 0;
            delay_line.delete(k);
            returned.push_back(i);
          end
        end
        foreach (delay_line[k]) begin
          int a;
          a = delay_line[k];
          if (window_start[a] <= now && now <= window_stop[a]) containing.push_back(a);
        end
        // a window holding OPEN_MAX live singles is closed by the next one inside it
        for (int k = containing.size() - 1; k >= 0; k--) begin
          int a;
          a = containing[k];
          if (open_mult[a] < OPEN_MAX) continue;
          delay_full++;
          window_open[a] = 0;
          containing.delete(k);
          for (int m = 0; m < delay_line.size(); m++)
          if (delay_line[m] == a) begin
            delay_line.delete(m);
            returned.push_back(i);
            break;
          end
        end
        sort_by_start(containing, window_start);
        foreach (containing[k]) begin
          if (k < OPEN_MAX) begin
            pair_t pair;
            pair.opener = containing[k];
            pair.live   = i;
            delayed_pairs.push_back(pair);
            open_mult[containing[k]]++;
            live_mult[i]++;
          end else begin
            delay_full++;
            window_open[containing[k]] = 0;
            for (int m = 0; m < delay_line.size(); m++)
            if (delay_line[m] == containing[k]) begin
              delay_line.delete(m);
              returned.push_back(i);
              break;
            end
          end
        end

        // An entry given back by single i stays taken for i and the five singles after it,
        // dropped or not, so returned[] keeps the place of the single that closed each window.
        while (returned.size() > 0 && returned[0] + RETURN_PLACES <= i) void'(returned.pop_front());
        if (delay_line.size() + returned.size() >= DELAY_LINE_DEPTH) begin
          delay_full++;
        end else begin
          model_tm_t settings;
          settings = tm_epoch[merged[i].epoch];
          window_start[i] = now + longint'(settings.delay);
          window_stop[i] = now + longint'(settings.delay) + longint'(settings.window);
          window_open[i] = 1;
          delay_line.push_back(i);
        end
      end
      foreach (delayed_pairs[k]) begin
        int a;
        int c;
        a = int'(delayed_pairs[k].opener);
        c = int'(delayed_pairs[k].live);
        if (fov_pass(merged[a].epoch, merged[a].sector, merged[c].sector)) begin
          choose_best(best_open, a, c, energy);
          choose_best(best_live, c, a, energy);
        end
      end

      // emitted pairs, in anchor order: prompts then delayeds, each by opener
      prompts  = 0;
      delayeds = 0;
      begin
        int prompt_index;
        int delayed_index;
        prompt_index  = 0;
        delayed_index = 0;
        for (int i = 0; i < count; i++) begin
          while (prompt_index < prompt_pairs.size() && prompt_pairs[prompt_index].live == i) begin
            int a;
            bit emit;
            a = int'(prompt_pairs[prompt_index].opener);
            emit = 0;
            if (fov_pass(merged[a].epoch, merged[a].sector, merged[i].sector)) begin
              case (tm_epoch[merged[a].epoch].policy)
                POLICY_ALL: emit = 1;
                POLICY_DISCARD: emit = (mult[a] == 1 && mult[i] == 1);
                POLICY_BEST: emit = (best[a] == i && best[i] == a);
                default: emit = 0;
              endcase
            end
            if (emit) begin
              coincidences.push_back(make_coincidence(ITEM_P, a, i, $signed(merged[a].stamp)));
              prompts++;
            end
            prompt_index++;
          end
          begin
            int openers[$];
            while (delayed_index < delayed_pairs.size() && delayed_pairs[delayed_index].live == i) begin
              openers.push_back(int'(delayed_pairs[delayed_index].opener));
              delayed_index++;
            end
            openers.sort();
            foreach (openers[k]) begin
              int a;
              bit emit;
              a = openers[k];
              emit = 0;
              if (fov_pass(merged[a].epoch, merged[a].sector, merged[i].sector)) begin
                case (tm_epoch[merged[a].epoch].policy)
                  POLICY_ALL: emit = 1;
                  POLICY_DISCARD: emit = (open_mult[a] == 1 && live_mult[i] == 1);
                  POLICY_BEST: emit = (best_open[a] == i && best_live[i] == a);
                  default: emit = 0;
                endcase
              end
              if (emit) begin
                coincidences.push_back(make_coincidence(ITEM_D, a, i, window_start[a]));
                delayeds++;
              end
            end
          end
        end
      end
    endfunction

    // insertion sort of window indices by start, then opener order
    function void sort_by_start(ref int list[$], ref longint start[]);
      for (int i = 1; i < list.size(); i++) begin
        int value;
        int j;
        value = list[i];
        j = i - 1;
        while (j >= 0 && (start[list[j]] > start[value] ||
                          (start[list[j]] == start[value] && list[j] > value))) begin
          list[j+1] = list[j];
          j--;
        end
        list[j+1] = value;
      end
    endfunction

    function model_item_t make_coincidence(int kind, int opener, int live, longint opener_time);
      model_item_t item;
      longint time_a;
      longint time_b;
      longint tof;
      item = '0;
      item.kind = kind[3:0];
      item.key = merged[live].stamp;
      item.anchor = live;
      item.opener = opener;
      item.epoch = merged[opener].epoch;
      if (merged[live].crystal < merged[opener].crystal) begin
        item.crystal_a = merged[live].crystal;
        item.crystal_b = merged[opener].crystal;
        time_a = $signed(merged[live].stamp);
        time_b = opener_time;
      end else begin
        item.crystal_a = merged[opener].crystal;
        item.crystal_b = merged[live].crystal;
        time_a = opener_time;
        time_b = $signed(merged[live].stamp);
      end
      tof = time_b - time_a;
      item.tof = tof[12:0];
      return item;
    endfunction

    function model_item_t make_token(int kind, longint key, logic [63:0] word);
      model_item_t item;
      item = '0;
      item.kind = kind[3:0];
      item.key = key;
      item.word = word;
      item.anchor = '1;
      return item;
    endfunction

    // merge stream with marks, then the epoch order of the coincidence unit
    function void build_stream(ref model_item_t coincidences[$]);
      model_item_t base[$];
      int segment_of[$];
      int segments;
      longint mark_limit;
      longint next_mark;
      int coincidence_index;
      int flagged[$];

      // marks up to the final frontier or the last single
      frontier_end = NEVER;
      for (int s = 0; s < n_sectors; s++) begin
        if (!stale_at_end[s] && horizon_end[s] < frontier_end) frontier_end = horizon_end[s];
      end
      if (frontier_end == NEVER) frontier_end = local_time(end_edge) - DISORDER_BOUND;
      mark_limit = frontier_end + 1;
      if (merged.size() > 0 && $signed(merged[merged.size()-1].stamp) > mark_limit)
        mark_limit = $signed(merged[merged.size()-1].stamp);

      next_mark = MARK_PERIOD;
      coincidence_index = 0;
      marks_emitted = 0;
      for (int i = 0; i <= merged.size(); i++) begin
        longint limit;
        limit = (i < merged.size()) ? $signed(merged[i].stamp) : mark_limit;
        while (next_mark <= limit) begin
          bit flag;
          flag = 0;
          foreach (tm_time[j]) if (tm_time[j] == next_mark) flag = 1;
          base.push_back(make_token(
                         ITEM_MARK, next_mark, {WORD_TIME_MARK, 11'd0, flag, wrap48(next_mark)}));
          marks_emitted++;
          next_mark += MARK_PERIOD;
        end
        while (coincidence_index < coincidences.size() && coincidences[coincidence_index].anchor == i)
        begin
          base.push_back(coincidences[coincidence_index]);
          coincidence_index++;
        end
      end

      // segments split at the flagged marks
      segments = 0;
      foreach (base[i]) begin
        if (base[i].kind == ITEM_MARK && base[i].word[48]) begin
          segments++;
          flagged.push_back(i);
        end
        segment_of.push_back(segments);
      end
      foreach (tm_time[j]) begin
        if (j >= segments)
          note($sformatf("time-mark commit %0d at %0d was never applied", j + 1, tm_time[j]));
      end

      stream.delete();
      moved_old = 0;
      moved_new = 0;
      for (int s = 0; s <= segments; s++) begin
        if (s > 0) begin
          stream.push_back(base[flagged[s-1]]);
          stream.push_back(
              make_token(
              ITEM_EPOCH_TM, base[flagged[s-1]].key, {WORD_EPOCH, EPOCH_CLASS_TIME_MARK, 58'd0}));
          foreach (base[i])
          if (segment_of[i] < s && is_coincidence(base[i]) && base[i].epoch == s) begin
            stream.push_back(base[i]);
            moved_new++;
          end
        end
        foreach (base[i]) begin
          if (segment_of[i] != s) continue;
          if (s > 0 && i == flagged[s-1]) continue;
          if (is_coincidence(base[i]) && base[i].epoch != s) continue;
          stream.push_back(base[i]);
        end
        foreach (base[i])
        if (segment_of[i] > s && is_coincidence(base[i]) && base[i].epoch == s) begin
          stream.push_back(base[i]);
          moved_old++;
        end
      end
    endfunction

    function bit is_coincidence(model_item_t item);
      return item.kind == ITEM_P || item.kind == ITEM_D;
    endfunction

    // Stale and recovery markers are tokens keyed by their time. A marker is placed after
    // the epoch word of a flagged mark, never between the two.
    function void place_markers();
      model_item_t placed[$];
      int next;
      int items;
      longint last_key;
      next = 0;
      items = 0;
      last_key = 0;
      foreach (stream[i]) begin
        while (next < marker_word.size() && marker_place[next] <= items &&
               stream[i].kind != ITEM_EPOCH_TM) begin
          placed.push_back(make_token(ITEM_MARKER, unwrap(marker_word[next][47:0], last_key),
                                      marker_word[next]));
          next++;
        end
        placed.push_back(stream[i]);
        last_key = stream[i].key;
        items++;
      end
      for (; next < marker_word.size(); next++)
        placed.push_back(make_token(ITEM_MARKER, unwrap(marker_word[next][47:0], last_key),
                                    marker_word[next]));
      stream = placed;
    endfunction

    // beats, gates and the records of the gate tagger
    model_beat_span_t spans[$];
    model_record_t records[$];

    function longint rwave_time(longint trigger_edge, int active);
      return local_time(trigger_edge + 2) - longint'(r_epoch[active].trigger_latency) * 65536;
    endfunction

    function void run_beats();
      model_beat_event_t events[$];
      int active;
      int commit_index;
      bit open;
      longint open_r;
      longint open_x;
      longint floor_x;
      bit has_floor;
      bit has_taken;
      longint last_t;
      longint last_edge;
      int last_source;
      longint beat_number;
      spans.delete();
      records.delete();
      r_mark_applied.delete();
      rr_history.delete();
      r_apply_held.delete();
      adaptive_verdicts = 0;
      band_low_used.delete();
      band_high_used.delete();
      for (int c = 0; c < MODEL_BEAT_COUNTS; c++) beat_count[c] = 0;
      refractory_count = 0;
      leadoff_entries  = 0;
      settle_decided   = 0;
      late_closes      = 0;

      // events in arrival order; a trigger first sampled high at edge k arrives at k + 2,
      // where its time L(k + 2) is taken
      foreach (rtrig[i]) begin
        model_beat_event_t trigger;
        trigger.edge_n = rtrig[i] + 2;
        trigger.stamp  = 0;
        trigger.source = EVENT_TRIGGER;
        events.push_back(trigger);
      end
      foreach (ecg_events[i]) begin
        int position;
        position = events.size();
        while (position > 0 && $signed(
            events[position-1].edge_n
        ) > $signed(
            ecg_events[i].edge_n
        ))
        position--;
        events.insert(position, ecg_events[i]);
      end

      active = 0;
      commit_index = 0;
      open = 0;
      has_floor = 0;
      has_taken = 0;
      last_source = -1;
      beat_number = 0;
      foreach (events[i]) begin
        longint edge_n;
        longint t_r;
        int source;
        model_record_t record;
        bit applied;
        longint median;
        int held;
        edge_n = longint'(events[i].edge_n);
        source = int'(events[i].source);

        // a miss that local time has already decided
        if (open && local_time(edge_n) >= miss_decision(open_r, active)) begin
          close_missed(open_x, open_r, beat_number, active, commit_index, floor_x);
          has_floor = 1;
          open = 0;
        end

        // lead-off: closes the open beat of the ECG source
        if (source == EVENT_LEADOFF) begin
          leadoff_entries++;
          while (!open && commit_index < r_request.size() && r_request[commit_index] < edge_n &&
                 r_mark[commit_index] <= longint'(events[i].stamp))
          apply_r_at_mark(commit_index, active);
          if (open && r_epoch[active].beat_source) begin
            close_leadoff(longint'(events[i].stamp), edge_n, beat_number, active, commit_index,
                          floor_x);
            has_floor = 1;
            open = 0;
          end
          continue;
        end

        t_r = event_time(events[i], active);

        // an r-wave of the active source later than the limit closes the open beat as missed
        if (open && int'(r_epoch[active].beat_source) == source &&
            t_r - open_r > longint'(r_epoch[active].missed_limit) * 65536) begin
          close_missed(open_x, open_r, beat_number, active, commit_index, floor_x);
          has_floor = 1;
          open = 0;
          t_r = event_time(events[i], active);
        end

        // commits with no beat open apply at their marks unless this r-wave comes first; more
        // than one can apply between two r-waves, each requested after the previous applied
        while (!open && commit_index < r_request.size() && r_request[commit_index] < edge_n &&
               r_mark[commit_index] <= t_r) begin
          apply_r_at_mark(commit_index, active);
          t_r = event_time(events[i], active);
        end

        // the other source is ignored without a count
        if (int'(r_epoch[active].beat_source) != source) continue;

        // refractory in event time and RR_SETTLE in clocks
        if (has_taken) begin
          bit refractory;
          longint gap;
          gap = edge_n - last_edge;
          refractory = t_r - last_t < longint'(r_epoch[active].refractory) * 65536;
          if (!refractory && gap < RR_SETTLE + SETTLE_SLACK) begin
            if (gap < RR_SETTLE - SETTLE_SLACK) begin
              refractory = 1;
            end else begin
              refractory = !design_rwave.exists(wrap48(t_r));
              settle_decided++;
            end
          end
          if (refractory) begin
            refractory_count++;
            continue;
          end
        end

        // the band of the history before this interval enters
        held   = rr_history.size();
        median = rr_median();
        beat_number++;
        record = '0;
        record.word0 = {WORD_RWAVE, 1'b0, beat_number[10:0], wrap48(t_r)};
        if (open) begin
          longint rr;
          longint band_low;
          longint band_high;
          logic [1:0] verdict;
          logic [31:0] closed_beat;
          rr = (t_r - open_r) >>> 16;
          if (rr > 64'hFF_FFFF) rr = 64'hFF_FFFF;
          band_low  = longint'(r_epoch[active].rr_low);
          band_high = longint'(r_epoch[active].rr_high);
          if (r_epoch[active].band_mode && held >= RR_ADAPT_MIN) begin
            longint below;
            longint above;
            below = longint'(r_epoch[active].band_below);
            above = r_epoch[active].band_above == 0 ? below : longint'(r_epoch[active].band_above);
            band_low = median * (100 - below) / 100;
            adaptive_verdicts++;
            band_high = median * (100 + above) / 100;
          end
          band_low_used.push_back(band_low);
          band_high_used.push_back(band_high);
          verdict = (rr >= band_low && rr <= band_high) ? VERDICT_ACCEPTED : VERDICT_REJECTED;
          closed_beat = beat_number[31:0] - 32'd1;
          record.word1 = {WORD_VERDICT, verdict, rr[23:0], 2'b00, closed_beat};
          record.has_word1 = 1;
          spans[spans.size()-1].verdict = verdict;
          spans[spans.size()-1].closed = 1;
          if (verdict == VERDICT_ACCEPTED) beat_count[BEAT_COUNT_ACCEPTED]++;
          else beat_count[BEAT_COUNT_REJECTED]++;
          if (last_source == source) begin
            rr_history.push_back(int'(rr));
            if (rr_history.size() > RR_HISTORY) void'(rr_history.pop_front());
          end
        end

        // a pending commit applies at this r-wave, after its timing and verdict
        applied = 0;
        if (commit_index < r_request.size() && r_request[commit_index] < edge_n) begin
          r_apply_held.push_back(rr_history.size());
          active = commit_index + 1;
          commit_index++;
          applied = 1;
        end
        record.commit = applied;

        begin
          longint x;
          longint expected_rr;
          model_beat_span_t span;
          x = t_r + longint'(r_epoch[active].gate_delay) * 65536;
          if (has_floor && floor_x > x) x = floor_x;
          if (open) spans[spans.size()-1].stop = x;
          expected_rr = longint'(r_epoch[active].rr_nominal);
          if (r_epoch[active].band_mode && held >= RR_ADAPT_MIN) expected_rr = median;
          span = '0;
          span.start = x;
          span.stop = NEVER;
          span.number = beat_number[31:0];
          span.gates = r_epoch[active].gate_count;
          span.recip = (longint'(r_epoch[active].gate_count) << GATE_RECIP_SHIFT) / expected_rr;
          span.gate_delay = r_epoch[active].gate_delay;
          spans.push_back(span);
          record.key = x;
          floor_x = x;
          has_floor = 1;
          open_x = x;
        end
        records.push_back(record);
        beat_count[BEAT_COUNT_BEATS]++;
        open = 1;
        open_r = t_r;
        has_taken = 1;
        last_t = t_r;
        last_edge = edge_n;
        last_source = source;
      end

      // a miss decided before the end, then a commit left for its mark
      if (open && local_time(end_edge) >= miss_decision(open_r, active)) begin
        close_missed(open_x, open_r, beat_number, active, commit_index, floor_x);
        open = 0;
      end
      while (!open && commit_index < r_request.size()) apply_r_at_mark(commit_index, active);
      r_commits_applied = commit_index;
    endfunction

    function longint event_time(model_beat_event_t beat_event, int active);
      if (beat_event.source == EVENT_TRIGGER)
        return rwave_time(longint'(beat_event.edge_n) - 2, active);
      return longint'(beat_event.stamp);
    endfunction

    function longint miss_decision(longint open_r, int active);
      return open_r + (longint'(r_epoch[active].missed_limit) +
                       longint'(r_epoch[active].detect_latency)) * 65536;
    endfunction

    // median of the RR history by the walk over the bins
    function longint rr_median();
      int bin_count[RR_BINS];
      int needed;
      int sum;
      foreach (bin_count[b]) bin_count[b] = 0;
      foreach (rr_history[i]) begin
        int bin;
        bin = rr_history[i] / RR_BIN_COARSE;
        if (bin > RR_BINS - 1) bin = RR_BINS - 1;
        bin_count[bin]++;
      end
      needed = (rr_history.size() + 1) / 2;
      sum = 0;
      for (int b = 0; b < RR_BINS; b++) begin
        sum += bin_count[b];
        if (sum >= needed && needed > 0) return longint'(b) * RR_BIN_COARSE + RR_BIN_COARSE / 2;
      end
      return 0;
    endfunction

    longint r_mark_applied[$];
    int r_commits_applied;
    // RR intervals held when each r-wave class commit applied, and verdicts of the adaptive band
    int r_apply_held[$];
    int adaptive_verdicts;

    function void apply_r_at_mark(ref int commit_index, ref int active);
      r_mark_applied.push_back(r_mark[commit_index]);
      r_apply_held.push_back(rr_history.size());
      active = commit_index + 1;
      commit_index++;
    endfunction

    function void close_missed(longint open_x, longint open_r, longint beat_number, ref int active,
                               ref int commit_index, ref longint floor_x);
      model_record_t record;
      longint close_time;
      longint decision;
      close_time = open_x + longint'(r_epoch[active].missed_limit) * 65536;
      decision = miss_decision(open_r, active);
      record = '0;
      record.key = close_time;
      record.word0 = {WORD_VERDICT, VERDICT_MISSED, 24'd0, 2'b00, beat_number[31:0]};
      spans[spans.size()-1].stop = close_time;
      spans[spans.size()-1].verdict = VERDICT_MISSED;
      spans[spans.size()-1].closed = 1;
      beat_count[BEAT_COUNT_MISSED]++;
      if (commit_index < r_request.size() && local_time(r_request[commit_index]) < decision) begin
        r_apply_held.push_back(rr_history.size());
        active = commit_index + 1;
        commit_index++;
        record.commit = 1;
      end
      records.push_back(record);
      if (close_time > floor_x) floor_x = close_time;
    endfunction

    // lead-off close at max(t_L + GATE_DELAY, X_n) with the gate delay of the open beat
    function void close_leadoff(longint t_l, longint edge_n, longint beat_number, ref int active,
                                ref int commit_index, ref longint floor_x);
      model_record_t record;
      longint close_time;
      close_time = t_l + longint'(spans[spans.size()-1].gate_delay) * 65536;
      if (close_time < longint'(spans[spans.size()-1].start))
        close_time = longint'(spans[spans.size()-1].start);
      record = '0;
      record.key = close_time;
      record.word0 = {WORD_VERDICT, VERDICT_LEAD_OFF, 24'd0, 2'b00, beat_number[31:0]};
      spans[spans.size()-1].stop = close_time;
      spans[spans.size()-1].verdict = VERDICT_LEAD_OFF;
      spans[spans.size()-1].closed = 1;
      beat_count[MODEL_BEAT_COUNT_LEADOFF]++;
      if (commit_index < r_request.size() && r_request[commit_index] < edge_n) begin
        r_apply_held.push_back(rr_history.size());
        active = commit_index + 1;
        commit_index++;
        record.commit = 1;
      end
      records.push_back(record);
      if (close_time > floor_x) floor_x = close_time;
    endfunction

    function void gate_of(longint key, output logic [5:0] gate, output logic [10:0] beat,
                          output int span_index);
      gate = GATE_NONE;
      beat = 0;
      span_index = -1;
      for (int i = spans.size() - 1; i >= 0; i--) begin
        if (spans[i].dropped) continue;
        if (key >= spans[i].start) begin
          if (key < spans[i].stop) begin
            longint d;
            longint g;
            bit saturated;
            d = (key - spans[i].start) >>> 16;
            saturated = d > 64'hFF_FFFF;
            if (saturated) d = 64'hFF_FFFF;
            g = (d * spans[i].recip) >>> GATE_RECIP_SHIFT;
            gate = (saturated || g >= longint'(spans[i].gates)) ? GATE_OVERTIME : g[5:0];
            beat = spans[i].number[10:0];
            span_index = i;
          end
          return;
        end
      end
    endfunction

    // The new-epoch coincidences behind a flagged mark can be keyed up to 2048 LSBs before
    // it, so the bound of a flagged mark, and of the epoch word that follows it, is M - 2048.
    function longint mark_bound(model_item_t item);
      if (item.kind == ITEM_EPOCH_TM || item.word[48]) return longint'(item.key) - 2048;
      return longint'(item.key);
    endfunction

    // Only a coincidence at or after the start, or a time mark bound after it, places a
    // record. Stale and recovery markers never do, because their times can lie after
    // coincidences that follow them.
    function bit places_record(model_item_t item, longint start);
      if (is_coincidence(item)) return longint'(item.key) >= start;
      if (item.kind == ITEM_MARK || item.kind == ITEM_EPOCH_TM) return mark_bound(item) > start;
      return 0;
    endfunction

    // A record that starts after T - 2048 waits from the clock at which a time-mark commit
    // finds T until the flagged mark at T has passed. The model cannot tell which items
    // passed the tagger before the request, so it holds such a record at every item from
    // the previous flagged mark up to the one at T. Tests must therefore keep records that
    // start after T - 2048 from being placed before the request.
    function bit record_held(longint start, int flagged_passed);
      if (flagged_passed >= tm_time.size()) return 0;
      return start > tm_time[flagged_passed] - 2048;
    endfunction

    function bit is_flagged_mark(model_item_t item);
      return item.kind == ITEM_MARK && item.word[48];
    endfunction

    // a record enters the stream before a later item, so one keyed after every item is
    // still waiting at the end: its beat is not closed and it counts nowhere yet
    function void hold_waiting_records();
      int next;
      int flagged_passed;
      next = 0;
      flagged_passed = 0;
      foreach (stream[i]) begin
        while (next < records.size() && places_record(stream[i], longint'(records[next].key)) &&
               !record_held(longint'(records[next].key), flagged_passed))
          next++;
        if (is_flagged_mark(stream[i])) flagged_passed++;
      end
      for (int r = next; r < records.size(); r++) begin
        logic [63:0] verdict_word;
        bit has_verdict;
        if (records[r].word0[63:60] == WORD_RWAVE) beat_count[BEAT_COUNT_BEATS]--;
        has_verdict  = records[r].has_word1 || records[r].word0[63:60] == WORD_VERDICT;
        verdict_word = records[r].has_word1 ? records[r].word1 : records[r].word0;
        if (has_verdict) begin
          int closed_beat;
          closed_beat = int'(verdict_word[31:0]);
          case (verdict_word[59:58])
            VERDICT_ACCEPTED: beat_count[BEAT_COUNT_ACCEPTED]--;
            VERDICT_REJECTED: beat_count[BEAT_COUNT_REJECTED]--;
            VERDICT_MISSED: beat_count[BEAT_COUNT_MISSED]--;
            default: beat_count[MODEL_BEAT_COUNT_LEADOFF]--;
          endcase
          if (closed_beat >= 1 && closed_beat <= spans.size()) spans[closed_beat-1].closed = 0;
        end
      end
      records_waiting = records.size() - next;
    endfunction

    int records_waiting;
    int records_dropped;
    // records that an item ahead of a flagged mark would have placed
    int records_held;
    // span whose verdict takes the gate counts of each span, -1 for none
    int span_tally[];

    // A dropped R-wave record opens no region and its own verdict never reaches the totals.
    // The region before it runs on to the next record placed, and its counts go to the
    // totals with the verdict that record carries, which closes a later beat.
    function void drop_records();
      model_record_t kept[$];
      bit in_run;
      int region;
      records_dropped = 0;
      span_tally = new[spans.size()];
      foreach (span_tally[i]) span_tally[i] = i;
      in_run = 0;
      region = -1;
      foreach (records[r]) begin
        longint beat;
        beat = longint'(records[r].word0[58:48]);

        // the next record placed ends the run
        if (records[r].word0[63:60] != WORD_RWAVE || !dropped_rwave.exists(beat)) begin
          if (in_run && region >= 0) begin
            logic [63:0] verdict_word;
            spans[region].stop = records[r].key;
            verdict_word = records[r].has_word1 ? records[r].word1 : records[r].word0;
            if (records[r].has_word1 || records[r].word0[63:60] == WORD_VERDICT)
              span_tally[region] = int'(verdict_word[31:0]) - 1;
            else begin
              span_tally[region] = -1;
              note($sformatf("record keyed %0d after dropped records carries no verdict",
                             records[r].key));
            end
          end
          in_run = 0;
          kept.push_back(records[r]);
          continue;
        end

        // a dropped record and its counts
        // Such a record goes without its commit, which stays pending. The
        // model applies a commit at its record, so it follows only a commit
        // that no later record would apply.
        if (records[r].commit) begin
          for (int later = r + 1; later < records.size(); later++) begin
            if (records[later].word0[63:60] == WORD_RWAVE) begin
              note($sformatf("record of beat %0d carries a commit that a later R-wave applies",
                             beat));
              break;
            end
          end
        end
        records_dropped++;
        beat_count[BEAT_COUNT_BEATS]--;
        if (records[r].has_word1) begin
          if (records[r].word1[59:58] == VERDICT_ACCEPTED) beat_count[BEAT_COUNT_ACCEPTED]--;
          else beat_count[BEAT_COUNT_REJECTED]--;
        end
        if (!in_run) begin
          in_run = 1;
          region = records[r].has_word1 ? int'(records[r].word1[31:0]) - 1 : -1;
        end
        if (beat >= 1 && beat <= spans.size()) spans[beat-1].dropped = 1;
      end

      // no record placed after the last run
      if (in_run && region >= 0) begin
        spans[region].stop = NEVER;
        span_tally[region] = -1;
      end
      if (records_dropped != dropped_rwave.size())
        note($sformatf(
             "%0d R-wave records dropped, %0d named", records_dropped, dropped_rwave.size()));
      records = kept;
    endfunction

    // the tagger places records and r-wave class markers into the stream
    function void push_record(ref model_item_t placed[$], input model_record_t record);
      placed.push_back(make_token(ITEM_RECORD, record.key, record.word0));
      if (record.has_word1) placed.push_back(make_token(ITEM_RECORD, record.key, record.word1));
      if (record.commit)
        placed.push_back(make_token(ITEM_EPOCH_R, record.key, {WORD_EPOCH, EPOCH_CLASS_RWAVE, 58'd0}
                         ));
    endfunction

    function void place_records();
      model_item_t placed[$];
      int next;
      bit late;
      int flagged_passed;
      bit held[];
      next = 0;
      late = 0;
      flagged_passed = 0;
      held = new[records.size()];
      records_held = 0;
      for (int i = 0; i < MAX_GATES; i++)
      for (int c = 0; c < GATE_COUNTS; c++) gate_total[i][c] = 0;
      foreach (stream[i]) begin
        model_item_t item;
        item = stream[i];
        while (next < records.size() && places_record(
            item, longint'(records[next].key)
        )) begin
          if (record_held(longint'(records[next].key), flagged_passed)) begin
            for (int r = next; r < records.size() && places_record(
                     item, longint'(records[r].key)
                 ); r++) begin
              if (!held[r]) records_held++;
              held[r] = 1;
            end
            break;
          end
          if ((item.kind == ITEM_MARK || item.kind == ITEM_EPOCH_TM) && close_after_mark(
                  records[next], item.key
              )) begin
            late = 1;
            break;
          end
          push_record(placed, records[next]);
          next++;
        end
        if (is_coincidence(item)) begin
          logic [5:0] gate;
          logic [10:0] beat;
          int span_index;
          gate_of(longint'(item.key), gate, beat, span_index);
          item.word = {
            (item.kind == ITEM_P) ? WORD_PROMPT : WORD_DELAYED,
            item.crystal_a,
            item.crystal_b,
            item.tof,
            gate,
            beat
          };
          count_gate(item, gate, span_index);
        end
        placed.push_back(item);
        if (is_flagged_mark(item)) flagged_passed++;

        // an r-wave class commit with no beat open follows its mark
        if (item.kind == ITEM_MARK || item.kind == ITEM_EPOCH_TM) begin
          bit last_of_mark;
          last_of_mark = (i + 1 >= stream.size()) || stream[i+1].kind != ITEM_EPOCH_TM;
          if (last_of_mark) begin
            foreach (r_mark_applied[j]) begin
              if (r_mark_applied[j] == item.key)
                placed.push_back(make_token(
                                 ITEM_EPOCH_R, item.key, {WORD_EPOCH, EPOCH_CLASS_RWAVE, 58'd0}));
            end
          end

          // a close that arrived after the mark follows it and its epoch markers
          if (late && last_of_mark) begin
            push_record(placed, records[next]);
            next++;
            late = 0;
            late_closes++;
          end
        end
      end
      stream = placed;
    endfunction

    function void count_gate(model_item_t item, logic [5:0] gate, int span_index);
      bit prompt;
      prompt = item.kind == ITEM_P;
      if (gate == GATE_NONE) begin
        if (prompt) beat_count[BEAT_COUNT_NOBEAT_PROMPTS]++;
        else beat_count[BEAT_COUNT_NOBEAT_DELAYEDS]++;
      end else if (gate == GATE_OVERTIME) begin
        if (prompt) beat_count[BEAT_COUNT_OVERTIME_PROMPTS]++;
        else beat_count[BEAT_COUNT_OVERTIME_DELAYEDS]++;
      end else if (span_tally[span_index] >= 0 && spans[span_tally[span_index]].closed) begin
        bit accepted;
        accepted = spans[span_tally[span_index]].verdict == VERDICT_ACCEPTED;
        if (accepted && prompt) gate_total[gate][GATE_COUNT_ACC_PROMPTS]++;
        if (accepted && !prompt) gate_total[gate][GATE_COUNT_ACC_DELAYEDS]++;
        if (!accepted && prompt) gate_total[gate][GATE_COUNT_REJ_PROMPTS]++;
        if (!accepted && !prompt) gate_total[gate][GATE_COUNT_REJ_DELAYEDS]++;
      end
    endfunction

    // epoch numbers and counts, then the words
    function void finish_words();
      longint epoch;
      longint count_p;
      longint count_d;
      expected.delete();
      expected_key.delete();
      epoch   = 0;
      count_p = 0;
      count_d = 0;
      foreach (stream[i]) begin
        logic [63:0] word;
        word = stream[i].word;
        if (stream[i].kind == ITEM_MARKER) continue;
        if (stream[i].kind == ITEM_EPOCH_TM || stream[i].kind == ITEM_EPOCH_R) begin
          epoch++;
          word[31:0] = epoch[31:0];
          expected.push_back(word);
          expected.push_back({WORD_EPOCH_COUNTS, count_p[29:0], count_d[29:0]});
          expected_key.push_back(stream[i].key);
          expected_key.push_back(stream[i].key);
          count_p = 0;
          count_d = 0;
          continue;
        end
        if (stream[i].kind == ITEM_P) count_p++;
        if (stream[i].kind == ITEM_D) count_d++;
        expected.push_back(word);
        expected_key.push_back(stream[i].key);
      end
      epoch_final = epoch;
    endfunction

    function void late_commits();
      late_commit = '0;
      foreach (tm_request[j]) begin
        for (int s = 0; s < n_sectors; s++) begin
          for (int i = 0; i < beats[s].size(); i++) begin
            longint stamp;
            if (longint'(beats[s][i].edge_n) >= tm_request[j]) break;
            if (beats[s][i].data[127:126] != 0) continue;
            stamp = unwrap(beats[s][i].data[47:0], local_time(longint'(beats[s][i].edge_n)));
            if (stamp >= tm_time[j]) late_commit[s] = 1;
          end
        end
      end
    endfunction

    function void run();
      model_single_t all[$];
      model_item_t coincidences[$];
      build_settings();
      for (int s = 0; s < n_sectors; s++) run_ingress(s, all);
      sort_singles(all);
      merged = all;
      run_coincidences(coincidences);
      build_stream(coincidences);
      place_markers();
      run_beats();
      drop_records();
      hold_waiting_records();
      place_records();
      finish_words();
      late_commits();
    endfunction

    // list-mode words the scoreboard compares
    static function bit compared_word(logic [63:0] word);
      logic [3:0] word_type;
      word_type = word[63:60];
      return !(word_type == WORD_NULL || word_type == WORD_STALE || word_type == WORD_RECOVER ||
               word_type == WORD_LOSS);
    endfunction

  endclass

  function automatic string word_text(logic [63:0] word);
    case (word[63:60])
      WORD_NULL: return "NULL";
      WORD_PROMPT, WORD_DELAYED:
      return $sformatf(
          "%s a=%0d b=%0d tof=%0d gate=%0d beat=%0d",
          word[63:60] == WORD_PROMPT ? "PROMPT " : "DELAYED",
          word[59:45],
          word[44:30],
          $signed(
              word[29:17]
          ),
          word[16:11],
          word[10:0]
      );
      WORD_TIME_MARK: return $sformatf("TIME_MARK flag=%0d t=%0d", word[48], word[47:0]);
      WORD_RWAVE:
      return $sformatf("RWAVE late=%0d beat=%0d t=%0d", word[59], word[58:48], word[47:0]);
      WORD_VERDICT:
      return $sformatf("VERDICT %0d rr=%0d beat=%0d", word[59:58], word[57:34], word[31:0]);
      WORD_EPOCH: return $sformatf("EPOCH class=%0d epoch=%0d", word[59:58], word[31:0]);
      WORD_EPOCH_COUNTS: return $sformatf("EPOCH_COUNTS p=%0d d=%0d", word[59:30], word[29:0]);
      WORD_STALE: return $sformatf("STALE sector=%0d f=%0d", word[59:56], word[47:0]);
      WORD_RECOVER: return $sformatf("RECOVER sector=%0d t=%0d", word[59:56], word[47:0]);
      WORD_LOSS:
      return $sformatf("LOSS cause=%0d sector=%0d n=%0d", word[59:56], word[55:52], word[31:0]);
      default: return $sformatf("RESERVED %016h", word);
    endcase
  endfunction

endpackage
