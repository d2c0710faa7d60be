package tb_top_pkg;

  import pcp_pkg::*;
  import pcp_model_pkg::*;

  localparam int BEAT_BITS = 128;

  // ready patterns of the AXI memory
  localparam int AXI_ALWAYS = 0;
  localparam int AXI_RANDOM = 1;
  localparam int AXI_ALTERNATE = 2;
  localparam int AXI_STOP = 3;

  typedef struct packed {
    logic [63:0]          send;
    logic [63:0]          stamp;
    logic [BEAT_BITS-1:0] data;
    logic                 single;
  } tb_pending_t;

  function automatic logic [BEAT_BITS-1:0] single_beat(int crystal, int energy, longint stamp);
    beat_t beat;
    beat = '0;
    beat.kind = BEAT_SINGLE;
    beat.crystal = 16'(crystal);
    beat.energy = energy_t'(energy);
    beat.stamp = stamp[TIME_W-1:0];
    return beat;
  endfunction

  function automatic logic [BEAT_BITS-1:0] idle_beat(longint watermark);
    beat_t beat;
    beat = '0;
    beat.kind = BEAT_IDLE;
    beat.stamp = watermark[TIME_W-1:0];
    return beat;
  endfunction

  // uniform in [low, high]
  function automatic longint uniform(longint low, longint high);
    longint span;
    longint draw;
    span = high - low + 1;
    if (span <= 1) return low;
    draw = longint'({$urandom, $urandom}) & 64'h7FFF_FFFF_FFFF_FFFF;
    return low + draw % span;
  endfunction

  // singles of annihilation pairs, randoms and scatter, spread over the sector links
  class tb_traffic;
    int n_sectors;
    int crystal_limit;
    longint pair_gap;
    longint random_gap;
    longint scatter_gap;
    longint triple_gap;
    longint echo_gap;
    longint echo_delay;
    int queue_limit;
    longint tof_max;
    longint disorder;
    longint latency;
    int opposite_spread;
    int photo_low;
    int photo_high;
    int random_low;
    int random_high;
    int scatter_low;
    int scatter_high;
    longint generated;
    longint next_pair;
    longint next_random;
    longint next_scatter;
    longint next_triple;
    longint next_echo;
    longint stop_time;
    tb_pending_t pending[MAX_SECTORS][$];
    longint follow_margin;
    longint cap;
    longint singles_made;
    longint pairs_made;
    int window_limit;
    longint window_span;
    longint recent[$];
    longint events_held;

    function new(int sectors);
      n_sectors = sectors;
      crystal_limit = 512;
      pair_gap = 0;
      random_gap = 0;
      scatter_gap = 0;
      triple_gap = 0;
      echo_gap = 0;
      echo_delay = 25000;
      queue_limit = 1 << 30;
      tof_max = 400;
      disorder = 0;
      latency = 2000;
      opposite_spread = 2;
      photo_low = 1500;
      photo_high = 1800;
      random_low = 1000;
      random_high = 2200;
      scatter_low = 200;
      scatter_high = 700;
      generated = 0;
      stop_time = NEVER;
      singles_made = 0;
      pairs_made = 0;
      window_limit = 0;
      window_span = 0;
      events_held = 0;
      follow_margin = 2 * DISORDER_BOUND;
      cap = NEVER;
    endfunction

    function void start(longint from);
      generated = from;
      next_pair = from + next_gap(pair_gap);
      next_random = from + next_gap(random_gap);
      next_scatter = from + next_gap(scatter_gap);
      next_triple = from + next_gap(triple_gap);
      next_echo = from + next_gap(echo_gap);
    endfunction

    function longint next_gap(longint mean);
      if (mean <= 0) return NEVER;
      return uniform(1, 2 * mean - 1);
    endfunction

    function int opposite(int sector);
      int offset;
      offset = n_sectors / 2 + int'(uniform(-opposite_spread, opposite_spread));
      return (sector + offset) % n_sectors;
    endfunction

    // queued in send order; the send time adds up to `disorder` of shuffling
    function void push_single(int sector, int crystal, int energy, longint stamp);
      tb_pending_t entry;
      int position;
      entry.stamp = stamp;
      entry.send = stamp + latency + uniform(0, disorder);
      entry.data = single_beat(crystal, energy, stamp);
      entry.single = 1;
      position = pending[sector].size();
      while (position > 0 && $signed(
          pending[sector][position-1].send
      ) > $signed(
          entry.send
      ))
      position--;
      pending[sector].insert(position, entry);
      singles_made++;
    endfunction

    function void push_beat(int sector, longint send, logic [BEAT_BITS-1:0] data, bit single);
      tb_pending_t entry;
      int position;
      entry.stamp = sext48(data[47:0]);
      entry.send = send;
      entry.data = data;
      entry.single = single;
      position = pending[sector].size();
      while (position > 0 && $signed(pending[sector][position-1].send) > $signed(send)) position--;
      pending[sector].insert(position, entry);
    endfunction

    function void generate_until(longint limit);
      longint next;
      if (limit > stop_time) limit = stop_time;
      while (1) begin
        next = next_pair;
        if (next_random < next) next = next_random;
        if (next_scatter < next) next = next_scatter;
        if (next_triple < next) next = next_triple;
        if (next_echo < next) next = next_echo;
        if (next > limit || queues_full()) break;
        forget_before(next - tof_max - window_span - 1);
        if (next == next_pair) begin
          int a;
          int b;
          longint tof;
          a   = int'(uniform(0, n_sectors - 1));
          b   = opposite(a);
          tof = uniform(-tof_max, tof_max);
          if (room_for('{next, next + tof})) begin
            push_single(a, int'(uniform(0, crystal_limit - 1)), int'(uniform(photo_low, photo_high
                        )), next);
            push_single(b, int'(uniform(0, crystal_limit - 1)), int'(uniform(photo_low, photo_high
                        )), next + tof);
            pairs_made++;
          end
          next_pair += next_gap(pair_gap);
        end else if (next == next_random) begin
          if (room_for('{next}))
            push_single(int'(uniform(0, n_sectors - 1)), int'(uniform(0, crystal_limit - 1)),
                        int'(uniform(random_low, random_high)), next);
          next_random += next_gap(random_gap);
        end else if (next == next_scatter) begin
          if (room_for('{next}))
            push_single(int'(uniform(0, n_sectors - 1)), int'(uniform(0, crystal_limit - 1)),
                        int'(uniform(scatter_low, scatter_high)), next);
          next_scatter += next_gap(scatter_gap);
        end else if (next == next_triple) begin
          int first;
          first = int'(uniform(0, n_sectors - 1));
          for (int k = 0; k < 3; k++) begin
            push_single((first + k * (n_sectors / 3 + 1)) % n_sectors, int'(uniform(
                        0, crystal_limit - 1)), int'(uniform(random_low, random_high)),
                        next + uniform(0, 1500));
          end
          next_triple += next_gap(triple_gap);
        end else begin
          int a;
          a = int'(uniform(0, n_sectors - 1));
          push_single(a, int'(uniform(0, crystal_limit - 1)), int'(uniform(random_low, random_high
                      )), next);
          push_single(opposite(a), int'(uniform(0, crystal_limit - 1)), int'(uniform(
                      random_low, random_high)), next + echo_delay + uniform(-300, 2300));
          next_echo += next_gap(echo_gap);
        end
      end
      if (next < limit) limit = next;
      if (limit > generated) generated = limit;
    endfunction

    // With window_limit set, a pair, random or scatter event is left out when it would put
    // more than window_limit generated singles in one closed span of window_span. Triples and
    // echoes are not limited, and the stamps are those before calibration.
    function bit room_for(longint stamps[]);
      longint span[$];
      if (window_limit <= 0) return 1;
      span = recent;
      foreach (stamps[k]) span.push_back(stamps[k]);
      span.sort();
      for (int i = window_limit; i < span.size(); i++)
      if (span[i] - span[i-window_limit] <= window_span) begin
        events_held++;
        return 0;
      end
      foreach (stamps[k]) recent.push_back(stamps[k]);
      recent.sort();
      return 1;
    endfunction

    function void forget_before(longint oldest);
      while (recent.size() > 0 && recent[0] < oldest) void'(recent.pop_front());
    endfunction

    // a watermark below every single the link may still send
    function longint watermark(int sector, longint now);
      longint low;
      low = now - follow_margin;
      if (cap < low) low = cap;
      if (generating() && generated - tof_max < low) low = generated - tof_max;
      for (int i = 0; i < pending[sector].size(); i++)
      if (pending[sector][i].single && $signed(pending[sector][i].stamp) < low)
        low = pending[sector][i].stamp;
      return low - 1;
    endfunction

    function bit generating();
      return (pair_gap > 0 || random_gap > 0 || scatter_gap > 0 || triple_gap > 0 || echo_gap > 0) &&
          generated < stop_time;
    endfunction

    function bit queues_full();
      for (int s = 0; s < n_sectors; s++) if (pending[s].size() >= queue_limit) return 1;
      return 0;
    endfunction

  endclass

  pcp_model model;
  tb_traffic traffic;

endpackage
