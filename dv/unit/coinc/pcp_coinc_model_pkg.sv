// Reference of the coincidence rules of the interface specification
// ("Coincidence processing"), computed on the whole merge stream at once.
package pcp_coinc_model_pkg;

  import pcp_pkg::*;

  localparam longint unsigned TIME_MOD = 64'h1_0000_0000_0000;

  function automatic longint unsigned tdiff(time_t later, time_t earlier);
    time_t d;
    d = later - earlier;
    return longint'(d);
  endfunction

  // b - a lies in [0, 2^47)
  function automatic bit at_or_after(time_t b, time_t a);
    time_t d;
    d = b - a;
    return !d[TIME_W-1];
  endfunction

  class coinc_model;
    // a returned delay-line entry is taken again this many singles after the one that gave it back
    localparam int RETURN_PLACES = 6;

    tm_settings_t settings[2];
    bit has_commit;
    bit old_tag;

    // stream and singles
    item_t stream[$];
    int single_pos[$];
    int pos_single[int];
    bit kept[$];
    int earlier[$][$];
    int later_count[$];
    int mult[$];
    int best[$];

    // delayed
    bit opened[$];
    bit closed[$];
    int windows[$][$];
    int live_mult[$];
    int open_mult[$];
    int open_best[$];
    int live_best[$];

    int window_full_at[$];
    bit full_counted[$];
    int delay_full_at[$];
    // refused with fewer than 64 windows open, and opened on an entry given back six places before
    bit credit_held_at[$];
    bit credit_reuse_at[$];
    int window_full_total;
    int delay_full_total;

    item_t expected[$];
    int moved_old;
    int moved_new;
    int n_prompts[2];
    int n_delayeds[2];

    function automatic bit pass(int a, int b);
      int sa, sb, lo, hi;
      sa = stream[single_pos[a]].sector;
      sb = stream[single_pos[b]].sector;
      lo = sa < sb ? sa : sb;
      hi = sa < sb ? sb : sa;
      return settings[stream[single_pos[a]].tag].fov_mask[lo][hi];
    endfunction

    function automatic time_t t(int s);
      return stream[single_pos[s]].stamp;
    endfunction

    function automatic int energy(int s);
      return int'(stream[single_pos[s]].energy);
    endfunction

    function automatic tm_settings_t set_of(int s);
      return settings[stream[single_pos[s]].tag];
    endfunction

    function automatic time_t start_of(int a);
      return t(a) + time_t'(set_of(a).delay);
    endfunction

    function automatic item_t pair_item(bit delayed, int a, int c);
      item_t it;
      time_t ta, tc, tof;
      bit a_first;
      it = '0;
      it.kind = delayed ? ITEM_DELAYED : ITEM_PROMPT;
      it.tag = stream[single_pos[a]].tag;
      ta = delayed ? start_of(a) : t(a);
      tc = t(c);
      it.stamp = tc;
      a_first = stream[single_pos[a]].crystal_a <= stream[single_pos[c]].crystal_a;
      it.crystal_a = a_first ? stream[single_pos[a]].crystal_a : stream[single_pos[c]].crystal_a;
      it.crystal_b = a_first ? stream[single_pos[c]].crystal_a : stream[single_pos[a]].crystal_a;
      tof = a_first ? tc - ta : ta - tc;
      it.tof = tof[TOF_W-1:0];
      return it;
    endfunction

    function automatic bit policy_ok(policy_e policy, int ma, int mb, int pa, int pb, int a, int b);
      case (policy)
        POLICY_ALL: return 1;
        POLICY_DISCARD: return ma == 1 && mb == 1;
        POLICY_BEST: return pa == b && pb == a;
        default: return 0;
      endcase
    endfunction

    function void run();
      int n;
      int wf_delta, df_delta;
      item_t normal[$];
      int flag_index;

      single_pos.delete();
      foreach (stream[k]) begin
        if (stream[k].kind == ITEM_SINGLE) begin
          pos_single[k] = single_pos.size();
          single_pos.push_back(k);
        end
      end
      n = single_pos.size();
      kept.delete();
      earlier.delete();
      later_count.delete();
      mult.delete();
      best.delete();
      opened.delete();
      closed.delete();
      windows.delete();
      live_mult.delete();
      open_mult.delete();
      open_best.delete();
      live_best.delete();
      window_full_at.delete();
      full_counted.delete();
      delay_full_at.delete();
      credit_held_at.delete();
      credit_reuse_at.delete();
      for (int i = 0; i < n; i++) begin
        int empty[$];
        kept.push_back(0);
        earlier.push_back(empty);
        later_count.push_back(0);
        mult.push_back(0);
        best.push_back(-1);
        opened.push_back(0);
        closed.push_back(0);
        windows.push_back(empty);
        live_mult.push_back(0);
        open_mult.push_back(0);
        open_best.push_back(-1);
        live_best.push_back(-1);
        window_full_at.push_back(0);
        full_counted.push_back(0);
        delay_full_at.push_back(0);
        credit_held_at.push_back(0);
        credit_reuse_at.push_back(0);
      end
      window_full_total = 0;
      delay_full_total  = 0;

      // prompt windows, at most OPEN_MAX earlier partners
      for (int b = 0; b < n; b++) begin
        int partners[$];
        for (int a = b - 1; a >= 0; a--) begin
          longint unsigned d;
          d = tdiff(t(b), t(a));
          if (d > WINDOW_MAX) break;
          if (!kept[a] || d > longint'(set_of(a).window)) continue;
          // a full window is no partner, and its first later single counts it once
          if (later_count[a] < OPEN_MAX) begin
            partners.push_front(a);
          end else if (!full_counted[a]) begin
            full_counted[a] = 1;
            window_full_at[b]++;
            window_full_total++;
          end
        end
        if (partners.size() >= OPEN_MAX) begin
          window_full_at[b]++;
          window_full_total++;
        end else begin
          kept[b] = 1;
          earlier[b] = partners;
          foreach (partners[i]) later_count[partners[i]]++;
        end
      end
      for (int s = 0; s < n; s++) mult[s] = earlier[s].size() + later_count[s];

      // best prompt partner, earliest in the stream on a tie
      for (int s = 0; s < n; s++) begin
        int cands[$];
        int best_sum;
        if (!kept[s]) continue;
        for (int i = 0; i < earlier[s].size(); i++)
        if (pass(earlier[s][i], s)) cands.push_back(earlier[s][i]);
        for (int x = s + 1; x < n; x++) begin
          if (tdiff(t(x), t(s)) > WINDOW_MAX) break;
          if (kept[x])
            for (int i = 0; i < earlier[x].size(); i++)
            if (earlier[x][i] == s && pass(s, x)) cands.push_back(x);
        end
        best_sum = -1;
        foreach (cands[i]) begin
          int sum;
          sum = energy(s) + energy(cands[i]);
          if (sum > best_sum || (sum == best_sum && cands[i] < best[s])) begin
            best_sum = sum;
            best[s]  = cands[i];
          end
        end
      end

      // delayed windows
      begin
        int line[$];
        int returned[$];
        for (int c = 0; c < n; c++) begin
          int inwin[$];
          int still_open[$];
          int freed;
          if (!kept[c]) continue;
          foreach (line[i]) begin
            int a;
            longint unsigned d;
            a = line[i];
            if (closed[a]) continue;
            d = tdiff(t(c), start_of(a));
            if (d < 64'h8000_0000_0000 && d <= longint'(set_of(a).window)) inwin.push_back(a);
          end
          // a window holding OPEN_MAX live singles is closed by the next one inside it
          begin
            int not_full[$];
            foreach (inwin[i]) begin
              if (open_mult[inwin[i]] < OPEN_MAX) begin
                not_full.push_back(inwin[i]);
              end else begin
                closed[inwin[i]] = 1;
                delay_full_at[c]++;
                delay_full_total++;
              end
            end
            inwin = not_full;
          end
          if (inwin.size() > OPEN_MAX) begin
            // keep the OPEN_MAX windows that start earliest
            inwin.sort() with (tdiff(start_of(item), t(c) - 48'd100000) * 65536 + item);
            while (inwin.size() > OPEN_MAX) begin
              closed[inwin[$]] = 1;
              delay_full_at[c]++;
              delay_full_total++;
              void'(inwin.pop_back());
            end
            inwin.sort();
          end
          windows[c]   = inwin;
          live_mult[c] = inwin.size();
          foreach (inwin[i]) open_mult[inwin[i]]++;
          // windows this single has passed are closed
          foreach (line[i]) begin
            int a;
            longint unsigned d;
            a = line[i];
            d = tdiff(t(c), start_of(a));
            if (d < 64'h8000_0000_0000 && d > longint'(set_of(a).window)) closed[a] = 1;
          end

          // An entry given back by single c stays taken for c and the five singles after it,
          // dropped or not, so returned[] keeps the place of the single that closed each window.
          foreach (line[i]) begin
            if (closed[line[i]]) returned.push_back(c);
            else still_open.push_back(line[i]);
          end
          line  = still_open;
          freed = 0;
          while (returned.size() > 0 && returned[0] + RETURN_PLACES <= c) begin
            if (returned[0] + RETURN_PLACES == c) freed++;
            void'(returned.pop_front());
          end
          if (line.size() + returned.size() >= DELAY_LINE_DEPTH) begin
            delay_full_at[c]++;
            delay_full_total++;
            credit_held_at[c] = line.size() < DELAY_LINE_DEPTH;
          end else begin
            opened[c] = 1;
            credit_reuse_at[c] = line.size() + returned.size() + freed >= DELAY_LINE_DEPTH;
            line.push_back(c);
          end
        end
      end

      // best delayed partners
      for (int c = 0; c < n; c++) begin
        int best_sum;
        best_sum = -1;
        for (int i = 0; i < windows[c].size(); i++) begin
          int a, sum;
          a = windows[c][i];
          if (!pass(a, c)) continue;
          sum = energy(a) + energy(c);
          if (sum > best_sum) begin
            best_sum = sum;
            live_best[c] = a;
          end
        end
      end
      for (int a = 0; a < n; a++) begin
        int best_sum;
        best_sum = -1;
        for (int c = a + 1; c < n; c++) begin
          bit found;
          found = 0;
          if (tdiff(t(c), t(a)) > 64'd70000) break;
          for (int i = 0; i < windows[c].size(); i++) if (windows[c][i] == a) found = 1;
          if (found && pass(a, c)) begin
            int sum;
            sum = energy(a) + energy(c);
            if (sum > best_sum) begin
              best_sum = sum;
              open_best[a] = c;
            end
          end
        end
      end

      // stream order
      normal.delete();
      wf_delta   = 0;
      df_delta   = 0;
      n_prompts  = '{0, 0};
      n_delayeds = '{0, 0};
      foreach (stream[k]) begin
        if (stream[k].kind == ITEM_SINGLE) begin
          int b;
          b = pos_single[k];
          wf_delta += window_full_at[b];
          df_delta += delay_full_at[b];
          if (!kept[b]) continue;
          for (int i = 0; i < earlier[b].size(); i++) begin
            int a;
            a = earlier[b][i];
            if (pass(
                    a, b
                ) && policy_ok(
                    set_of(a).policy, mult[a], mult[b], best[a], best[b], a, b
                )) begin
              normal.push_back(pair_item(0, a, b));
              n_prompts[stream[single_pos[a]].tag]++;
            end
          end
          for (int i = 0; i < windows[b].size(); i++) begin
            int a;
            a = windows[b][i];
            if (pass(
                    a, b
                ) && policy_ok(
                    set_of(a).policy, open_mult[a], live_mult[b], open_best[a], live_best[b], a, b
                )) begin
              normal.push_back(pair_item(1, a, b));
              n_delayeds[stream[single_pos[a]].tag]++;
            end
          end
        end else begin
          normal.push_back(stream[k]);
          if (stream[k].kind == ITEM_TIME_MARK) begin
            item_t loss;
            loss = '0;
            loss.kind = ITEM_LOSS;
            loss.stamp = stream[k].stamp;
            if (wf_delta != 0) begin
              loss.code  = LOSS_WINDOW_FULL;
              loss.value = wf_delta;
              normal.push_back(loss);
            end
            if (df_delta != 0) begin
              loss.code  = LOSS_DELAY_FULL;
              loss.value = df_delta;
              normal.push_back(loss);
            end
            wf_delta = 0;
            df_delta = 0;
          end
        end
      end

      // order around the flagged mark
      expected.delete();
      moved_old  = 0;
      moved_new  = 0;
      flag_index = -1;
      foreach (normal[i]) begin
        if (normal[i].kind == ITEM_TIME_MARK && normal[i].flag && flag_index < 0) flag_index = i;
      end
      if (flag_index < 0) begin
        expected = normal;
      end else begin
        foreach (normal[i]) begin
          bit coinc;
          coinc = normal[i].kind inside {ITEM_PROMPT, ITEM_DELAYED};
          if (i < flag_index && !(coinc && normal[i].tag != old_tag)) expected.push_back(normal[i]);
          if (i > flag_index && coinc && normal[i].tag == old_tag) begin
            expected.push_back(normal[i]);
            moved_old++;
          end
        end
        expected.push_back(normal[flag_index]);
        foreach (normal[i]) begin
          bit coinc;
          coinc = normal[i].kind inside {ITEM_PROMPT, ITEM_DELAYED};
          if (i < flag_index && coinc && normal[i].tag != old_tag) begin
            expected.push_back(normal[i]);
            moved_new++;
          end
        end
        foreach (normal[i]) begin
          bit coinc;
          coinc = normal[i].kind inside {ITEM_PROMPT, ITEM_DELAYED};
          if (i > flag_index && !(coinc && normal[i].tag == old_tag)) expected.push_back(normal[i]);
        end
      end
    endfunction

  endclass

endpackage
