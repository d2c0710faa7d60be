task automatic check_identity();
  logic [31:0] data;
  reg_read(REG_ID, data);
  check(data == ID_VALUE, $sformatf("ID %h", data));
  reg_read(REG_BUILD, data);
  check(data[4:0] == 5'(N_SECTORS) && data[15:8] == 8'($clog2(N_CRYSTALS
        )) && data[23:16] == 8'(MAX_GATES), $sformatf("BUILD %h", data));
endtask

// a few pairs placed by hand
task automatic test_smoke();
  longint base;
  int far;
  bring_up(32'h0001_0000);
  check_identity();
  traffic_off();
  traffic.disorder = 0;
  start_links();
  clocks(50);
  base = local_now() + 2_000_000;
  far  = N_SECTORS / 2;
  traffic.push_single(0, 10, 1600, base);
  traffic.push_single(far, 20, 1650, base + 300);
  traffic.push_single(1, 5, 1500, base + 100_000);
  traffic.push_single(1 + far, 5, 1700, base + 100_000 - 250);
  traffic.push_single(0, 1, 1500, base + 200_000);
  traffic.push_single(0, 2, 1500, base + 200_400);
  traffic.push_single(1, 7, 1500, base + 300_000);
  traffic.push_single(far, 9, 1500, base + 325_500);
  traffic.push_single(0, 3, 1500, base + 400_000);
  traffic.push_single(1, 4, 1400, base + 400_200);
  traffic.push_single(far, 6, 1300, base + 400_700);
  traffic.push_single(1 + far, 6, 1300, base + 400_900);
  traffic.push_beat(1 + far, base + 500_000 + traffic.latency, single_beat(
                    N_CRYSTALS + 3, 1500, base + 500_000), 1);
  traffic.push_beat(1, base + 500_000 + traffic.latency, {2'd2, 126'd0}, 0);
  traffic.push_single(far, 11, 1500, base + 600_000);
  // five microseconds late against the sector's own disorder term
  traffic.push_beat(far, base + 600_000 + traffic.latency + 10, single_beat(
                    12, 1500, base + 600_000 - 1_500_000), 1);
  clocks(600);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// random acquisition settings of one time-mark epoch
int policy_start = -1;

// the policy goes round ALL, DISCARD and BEST from a random start
task automatic random_tm_settings(int phase, bit allow_cal);
  int policy;
  int fov_kind;
  logic [11:0] energy_low;
  if (policy_start < 0) policy_start = int'($urandom_range(2));
  policy = (policy_start + phase) % 3;
  reg_write(REG_WINDOW, $urandom_range(WINDOW_MAX, WINDOW_MIN));
  reg_write(REG_DELAY, $urandom_range(40000, DELAY_MIN));
  reg_write(REG_POLICY, policy);
  energy_low = 12'($urandom_range(900));
  reg_write(REG_ENERGY_WINDOW, {4'd0, 12'($urandom_range(4095, 2000)), 4'd0, energy_low});
  fov_kind = int'($urandom_range(2));
  write_fov(fov_kind, N_SECTORS / 2 - 1, N_SECTORS / 2 + 1);
  case ($urandom_range(
      2
  ))
    0: reg_write(REG_TS_RANGE, 32'hFFFF_FFFF);
    1: reg_write(REG_TS_RANGE, 2000);
    default: reg_write(REG_TS_RANGE, 1000);
  endcase
  if (allow_cal) reg_write(REG_CAL_CTRL, {30'd0, 1'($urandom_range(1)), 1'($urandom_range(1))});
  $display("phase %0d at edge %0d: policy %0d, fov %0d", phase, edge_now(), policy, fov_kind);
endtask

int gate_count_arg = 8;

task automatic compressed_cardiac(logic [23:0] gate_delay, logic [23:0] rr_nominal);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_GATE_DELAY, {8'd0, gate_delay});
  reg_write(REG_GATE_COUNT, gate_count_arg);
  reg_write(REG_RR_NOMINAL, {8'd0, rr_nominal});
  reg_write(REG_RR_LOW, {8'd0, 24'(rr_nominal - rr_nominal / 24'd4)});
  reg_write(REG_RR_HIGH, {8'd0, 24'(rr_nominal + rr_nominal / 24'd4)});
  reg_write(REG_MISSED_LIMIT, {8'd0, 24'(rr_nominal * 24'd2)});
  reg_write(REG_DETECT_LATENCY, 100);
  reg_write(REG_REFRACTORY, {8'd0, 24'(rr_nominal / 24'd4)});
endtask

function automatic int traffic_clocks_arg(int fallback);
  int value;
  if ($value$plusargs("traffic_clocks=%d", value)) return value;
  return fallback;
endfunction

bit rwave_running = 0;
longint rwave_gap_min = 4500;
longint rwave_gap_max = 8000;
int rwave_miss_percent = 10;

initial begin : rwave_source
  forever begin
    longint trigger_edge;
    longint gap;
    @(posedge clk);
    if (rwave_running && rst_n) begin
      rwave_pulse(trigger_edge);
      gap = uniform(rwave_gap_min, rwave_gap_max);
      if ($urandom_range(99) < rwave_miss_percent) gap = gap * 3;
      for (longint k = 0; k < gap && rwave_running; k++) @(posedge clk);
    end
  end
end

// beats that the ingress must drop: old singles (RANGE or LATE by the epoch's TS_RANGE),
// crystals out of range and reserved kinds; old singles keep to the crystals in use, whose
// calibration entries are written
bit strays_running = 0;

initial begin : stray_source
  forever begin
    @(posedge clk);
    if (strays_running && rst_n) begin
      int sector;
      longint now;
      sector = int'($urandom_range(N_SECTORS - 1));
      now = local_now();
      case ($urandom_range(
          2
      ))
        0:
        traffic.push_beat(sector, now, single_beat(
                          int'($urandom_range(traffic.crystal_limit - 1)), 1500, now - 5_000_000), 1);
        1:
        traffic.push_beat(sector, now, single_beat(3000 + int'($urandom_range(100)), 1500, now), 1);
        default: traffic.push_beat(sector, now, {2'(2 + $urandom_range(1)), 126'(now)}, 0);
      endcase
      repeat ($urandom_range(3000, 1000)) @(posedge clk);
    end
  end
end

task automatic random_mix(real scale);
  traffic.pair_gap = gap_for(600.0e3 * scale);
  traffic.random_gap = gap_for(1.2e6 * scale);
  traffic.scatter_gap = gap_for(400.0e3 * scale);
  traffic.triple_gap = gap_for(100.0e3 * scale);
  traffic.echo_gap = gap_for(200.0e3 * scale);
  traffic.disorder = DISORDER_BOUND;
endtask

// random traffic through several epochs, every policy, masks and beats
task automatic test_random(int phases, int phase_clocks);
  bring_up(32'h0004_0000);
  memory.mode = int'($urandom_range(AXI_ALTERNATE, AXI_ALWAYS));
  memory.ready_percent = int'($urandom_range(90, 30));
  host_pace = int'($urandom_range(400, 16));
  $display("AXI ready pattern %0d (%0d %%), host polls every %0d clocks", memory.mode,
           memory.ready_percent, host_pace);
  set_time_step(32'hF424_0000);
  random_tm_settings(int'($urandom_range(2)), 0);
  compressed_cardiac(600, 5722);
  commit(2'b11);
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  wait_commit_idle(2'b11, 2000);
  rwave_running  = 1;
  strays_running = 1;
  for (int phase = 0; phase < phases; phase++) begin
    clocks(int'($urandom_range(phase_clocks, phase_clocks / 2)));
    random_tm_settings(phase, 0);
    traffic.echo_delay = 25000;
    commit(2'b01);
    wait_commit_idle(2'b01, 2000);
  end
  clocks(phase_clocks / 2);
  rwave_running  = 0;
  strays_running = 0;
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// settings applied while only idles flow, with a fast local clock
task automatic fast_forward_commit();
  set_time_step(STEP_FAST);
  commit(2'b01);
  wait_commit_idle(2'b01, 4000);
  set_time_step(NOMINAL_STEP[31:0]);
endtask

longint window_singles;
longint window_offered;
longint window_backlog;

function automatic longint accepted_singles();
  longint singles;
  singles = 0;
  for (int s = 0; s < N_SECTORS; s++) singles += links.accepted_singles[s];
  return singles;
endfunction

// singles offered and accepted inside the traffic window, and the backlog left at its end
task automatic measure_window(longint traffic_clocks);
  longint singles_before;
  longint made_before;
  singles_before = accepted_singles();
  made_before = traffic.singles_made;
  clocks(int'(traffic_clocks));
  window_singles = accepted_singles() - singles_before;
  window_offered = traffic.singles_made - made_before;
  // singles whose send time has passed but that the link has not taken yet
  window_backlog = 0;
  for (int s = 0; s < N_SECTORS; s++)
    for (int i = 0; i < traffic.pending[s].size(); i++)
      if ($signed(traffic.pending[s][i].send) < local_now() && traffic.pending[s][i].single)
        window_backlog++;
endtask

task automatic report_rates(longint traffic_clocks);
  real seconds;
  seconds = real'(traffic_clocks) / 64.0e6;
  $display(
      "singles generated %0d, accepted %0d in %0d clocks: %0.1f Mcps offered, %0.1f Mcps sustained",
      window_offered, window_singles, traffic_clocks, real'(window_offered) / seconds / 1.0e6,
      real'(window_singles) / seconds / 1.0e6);
  $display("singles overdue at the end of the window %0d", window_backlog);
  $display("prompts %0d, delayeds %0d: %0.2f Mcps prompt rate, %0.2f Mcps delayed rate",
           model.prompts, model.delayeds, real'(model.prompts) / seconds / 1.0e6,
           real'(model.delayeds) / seconds / 1.0e6);
  $display("link backpressure on %0d of %0d offered clocks", links.backpressure_clocks,
           links.offered_clocks);
endtask

task automatic check_no_loss();
  longint value;
  for (int s = 0; s < N_SECTORS; s++) begin
    for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) begin
      read_counter(REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * s + 4 * c), value);
      check(value == 0, $sformatf("sector %0d loss counter %0d moved to %0d", s, c, value));
    end
    read_counter(REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * s + 4 * SECTOR_COUNT_FORCED),
                 value);
    check(value == 0, $sformatf("sector %0d FORCED %0d", s, value));
  end
  for (int c = COINC_COUNT_WINDOW_FULL; c <= COINC_COUNT_HOLD_CLOSED; c++) begin
    read_counter(REG_COINC_COUNT_BASE + 18'(4 * c), value);
    check(value == 0, $sformatf("coincidence loss counter %0d moved to %0d", c, value));
  end
  for (int c = OUTPUT_COUNT_DROP_PROMPTS; c <= OUTPUT_COUNT_DROP_OTHER; c++) begin
    read_counter(REG_OUTPUT_COUNT_BASE + 18'(4 * c), value);
    check(value == 0, $sformatf("output drop counter %0d moved to %0d", c, value));
  end
endtask

// 96 Mcps over 16 sectors: 20 % in true pairs across opposite sectors, 50 % randoms, 30 %
// scatter below the energy window; the mask passes sector distances 6 to 10 only (40 of 136
// sector pairs); W = 4 ns, policy ALL; the AXI sink is ready on every other clock
task automatic test_throughput(int traffic_clocks);
  real rate_scale;
  bring_up(32'h0010_0000);
  memory.mode = $test$plusargs("axi_always") ? AXI_ALWAYS : AXI_ALTERNATE;
  host_pace   = 16;
  reg_write(REG_WINDOW, 1000);
  reg_write(REG_POLICY, POLICY_ALL);
  reg_write(REG_ENERGY_WINDOW, {4'd0, 12'd4095, 4'd0, 12'd1000});
  write_fov(0, N_SECTORS / 2 - 2, N_SECTORS / 2 + 2);
  links.idle_percent = 40;
  start_links();
  fast_forward_commit();
  if (!$value$plusargs("rate_scale=%f", rate_scale)) rate_scale = 1.0;
  traffic.pair_gap = gap_for(9.6e6 * rate_scale);
  traffic.random_gap = gap_for(48.0e6 * rate_scale);
  traffic.scatter_gap = gap_for(28.8e6 * rate_scale);
  traffic.disorder = DISORDER_BOUND;
  traffic.tof_max = 400;
  traffic.start(local_now());
  measure_window(longint'(traffic_clocks));
  check(window_backlog < 16 * N_SECTORS, $sformatf(
        "the links keep up: %0d singles waiting after the window", window_backlog));
  drain(flush_timeout * 4);
  finish_and_check();
  report_rates(longint'(traffic_clocks));
  check_no_loss();
endtask

// W = 8 ns and every sector pair passing at a rate the output cannot carry
task automatic test_stress(int traffic_clocks);
  longint stamp_from;
  longint made_from;
  real stamp_rate;
  bring_up(32'h0010_0000);
  host_pace = 16;
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_POLICY, POLICY_ALL);
  write_fov(1, 0, 0);
  links.idle_percent = 40;
  start_links();
  fast_forward_commit();
  traffic.pair_gap = gap_for(20.0e6);
  traffic.random_gap = gap_for(60.0e6);
  traffic.scatter_gap = gap_for(20.0e6);
  traffic.disorder = DISORDER_BOUND;
  traffic.queue_limit = 16;

  // At 120 Mcps, uniform gaps alone put 9 singles within 8 ns in about one run of two, and
  // the specification drops the ninth as WINDOW_FULL, so the generator keeps every 8 ns to
  // OPEN_MAX singles.
  traffic.window_limit = OPEN_MAX;
  traffic.window_span = WINDOW_MAX;

  traffic.start(local_now());
  stamp_from = traffic.generated;
  made_from  = traffic.singles_made;
  measure_window(longint'(traffic_clocks));
  stamp_rate = real'(traffic.singles_made - made_from) * 250.0e9 /
      real'(traffic.generated - stamp_from) / 1.0e6;
  check(links.backpressure_clocks > 0, "overload shows as link backpressure");
  drain(flush_timeout * 4);
  finish_and_check();
  report_rates(longint'(traffic_clocks));
  $display(
      "stamp rate %0.1f Mcps, %0d events left out that would put more than %0d singles in %0d LSBs",
      stamp_rate, traffic.events_held, OPEN_MAX, WINDOW_MAX);
  check(stamp_rate > 96.0, $sformatf(
        "the stamps run at %0.1f Mcps, above the 96 Mcps load", stamp_rate));
  check_no_loss();
endtask


// time-mark commits under load: window, delay, mask, policy, energy window and bank swaps
task automatic test_commit_tm(int commits);
  logic bank;
  bring_up(32'h0004_0000);
  memory.mode = AXI_RANDOM;
  host_pace   = int'($urandom_range(200, 20));
  set_time_step(32'hF424_0000);
  traffic.crystal_limit = 64;
  bank = 1;
  write_tables(64);
  random_tm_settings(0, 0);
  reg_write(REG_CAL_CTRL, {30'd0, bank, 1'b1});
  commit(2'b01);
  random_mix(1.5);
  traffic.start(local_now());
  start_links();
  wait_commit_idle(2'b01, 2000);
  for (int k = 0; k < commits; k++) begin
    write_tables(64);
    clocks(int'($urandom_range(3000, 200)));
    random_tm_settings(k + 1, 0);
    bank = !bank;
    reg_write(REG_CAL_CTRL, {30'd0, bank, 1'($urandom_range(3) != 0)});
    commit(2'b01);
    // shadow writes and table accesses are refused while the class is pending
    reg_write_expect(REG_WINDOW, 500, 1);
    reg_write_expect(REG_TABLE_BASE, 0, 1);
    reg_write_expect(REG_COMMIT, 1, 1);
    wait_commit_idle(2'b01, 2000);
  end
  begin
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    check(status[IRQ_COMMIT_REFUSED_BIT] && status[IRQ_TM_APPLIED_BIT], $sformatf(
          "IRQ_STATUS %h after refused and applied commits", status));
  end
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// R-wave class commits: with no beat open, at an R-wave, and at a missed close
task automatic test_rclass_commit();
  longint trigger_edge;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  start_links();

  // no beat open: applies at the first mark after the guard
  compressed_cardiac(600, 5722);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 3; k++) begin
    rwave_pulse(trigger_edge);
    clocks(6000);
  end

  begin
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    check(status[IRQ_R_APPLIED_BIT], $sformatf("IRQ_STATUS %h has R_APPLIED", status));
  end

  // beat open: applies at the next R-wave
  reg_write(REG_GATE_COUNT, 16);
  reg_write(REG_GATE_DELAY, 900);
  reg_write(REG_RR_NOMINAL, 6000);
  commit(2'b10);
  reg_write_expect(REG_GATE_COUNT, 4, 1);
  rwave_pulse(trigger_edge);
  wait_commit_idle(2'b10, 100);
  clocks(6000);
  rwave_pulse(trigger_edge);
  clocks(6000);
  rwave_pulse(trigger_edge);

  // missed close: the commit is requested inside the long gap
  clocks(3000);
  reg_write(REG_GATE_COUNT, 12);
  reg_write(REG_TRIGGER_LATENCY, 20);
  commit(2'b10);
  clocks(24000);
  wait_commit_idle(2'b10, 100);
  for (int k = 0; k < 3; k++) begin
    rwave_pulse(trigger_edge);
    clocks(6000);
  end
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// local time steps of 40000 from an edge that keeps L(n) a multiple of 40000
task automatic aligned_step();
  longint target;
  target = 255;
  while (target < edge_now() + 16) target += 256;
  host_enable = 0;
  while (edge_now() < target - 2 || apb.busy) @(posedge clk);
  set_time_step(32'h9C40_0000);
  host_enable = 1;
  check(apb.last_edge == target, $sformatf(
        "TIME_STEP write completed at edge %0d, not %0d", apb.last_edge, target));
endtask

// commit, time mark and R-wave on one event time
task automatic test_same_time();
  longint trigger_edge;
  longint mark;
  longint edge_target;
  logic [23:0] gate_delay;
  int position;
  logic [63:0] actual[$];
  bring_up(32'h0004_0000);
  aligned_step();
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  gate_delay = 625;
  compressed_cardiac(gate_delay, 9000);
  commit(2'b10);
  wait_commit_idle(2'b10, 4000);
  rwave_pulse(trigger_edge);

  // the first mark that the guard still allows after a few clocks
  mark = ((local_now() + 64'd2_500_000 + 64'd400_000) / MARK_PERIOD + 1) * MARK_PERIOD;
  edge_target = -1;
  for (longint n = edge_now(); n < edge_now() + 40000; n++) begin
    if (model.local_time(n) + longint'(gate_delay) * 65536 == mark) begin
      edge_target = n;
      break;
    end
  end
  check(edge_target > 0, "an edge exists whose R-wave starts its beat on the mark");
  while (model.local_time(edge_now() + 8) + 64'd2_500_000 <= mark - MARK_PERIOD) @(posedge clk);
  random_tm_settings(1, 0);
  reg_write(REG_GATE_COUNT, 10);
  commit(2'b11);
  check(apb.last_edge < edge_target - 4, "commit requested before the R-wave");
  begin
    logic [31:0] low;
    logic [31:0] high;
    reg_read(REG_COMMIT_TIME_LO, low);
    reg_read(REG_COMMIT_TIME_HI, high);
    check({high[15:0], low} == mark[47:0], $sformatf(
          "COMMIT_TIME %0d, expected %0d", {high[15:0], low}, mark));
  end
  while (edge_now() < edge_target - 4) @(posedge clk);
  rwave_pulse(trigger_edge);
  check(trigger_edge + 2 == edge_target, $sformatf(
        "R-trigger sampled at %0d, wanted %0d", trigger_edge, edge_target - 2));
  wait_commit_idle(2'b11, 2000);
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();

  // the order of the words around the flagged mark
  foreach (ring_words[k])
    if (pcp_model::compared_word(ring_words[k])) actual.push_back(ring_words[k]);
  position = -1;
  foreach (actual[k]) if (actual[k] == {WORD_TIME_MARK, 11'd0, 1'b1, mark[47:0]}) position = k;
  check(position >= 0, "flagged time mark written");
  if (position >= 0 && position + 6 < actual.size()) begin
    int next;
    check(
        actual[position+1][63:60] == WORD_EPOCH && actual[position+1][59:58] == EPOCH_CLASS_TIME_MARK,
        "time-mark epoch marker follows the mark");
    check(actual[position+2][63:60] == WORD_EPOCH_COUNTS, "epoch counts follow");
    next = position + 3;
    while (next < actual.size() && is_coincidence_word(actual[next])) next++;
    check(
        next + 3 < actual.size() && actual[next][63:60] == WORD_RWAVE &&
          actual[next][47:0] == 48'(mark - longint'(gate_delay) * 65536),
        "R-wave follows the mark");
    check(actual[next+1][63:60] == WORD_VERDICT, "verdict follows the R-wave");
    check(actual[next+2][63:60] == WORD_EPOCH && actual[next+2][59:58] == EPOCH_CLASS_RWAVE,
          "R-wave epoch marker follows the verdict");
  end
endtask

// R-waves with gaps beyond the missed limit
task automatic test_missed_beats();
  longint trigger_edge;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  compressed_cardiac(600, 4500);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 12; k++) begin
    rwave_pulse(trigger_edge);
    if (k % 3 == 2) clocks(int'($urandom_range(16000, 11000)));
    else clocks(int'($urandom_range(5000, 3500)));
  end
  clocks(12000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// a sector falls silent while windows are open, goes stale and rejoins
task automatic test_stale_window();
  int silent_sector;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  reg_write(REG_STALE_TIMEOUT, 400);
  commit(2'b01);
  start_links();
  wait_commit_idle(2'b01, 4000);
  links.stale_timeout = 400;
  random_mix(2.0);
  traffic.start(local_now());
  clocks(3000);

  // a commit while one sector is stale: the stale sector does not hold it pending
  links.silence_from[N_SECTORS-1]  = edge_now() + 1;
  links.silence_until[N_SECTORS-1] = edge_now() + 1 + 12000;
  clocks(800);
  reg_write(REG_WINDOW, 1800);
  commit(2'b01);
  wait_commit_idle(2'b01, 2000);
  check(edge_now() < links.silence_until[N_SECTORS-1] - 100,
        "the time-mark commit applied while a sector was stale");
  // the singles queued during the silence drain first, and hold the merge meanwhile
  while (edge_now() < links.silence_until[N_SECTORS-1] + 6000) clocks(100);

  for (int k = 0; k < 3; k++) begin
    silent_sector = k % N_SECTORS;
    links.silence_from[silent_sector] = edge_now() + 1;
    links.silence_until[silent_sector] = edge_now() + 1 + longint'($urandom_range(3000, 1200));
    if ($test$plusargs("trace_stale"))
      $display(
          "sector %0d silent from edge %0d to %0d",
          silent_sector,
          links.silence_from[silent_sector],
          links.silence_until[silent_sector]
      );
    clocks(int'($urandom_range(6000, 4000)));
  end

  // a longer timeout applies once its commit is done: a short silence is no longer stale
  reg_write(REG_STALE_TIMEOUT, 3000);
  commit(2'b01);
  wait_commit_idle(2'b01, 2000);
  links.stale_timeout = 3000;
  links.silence_from[1] = edge_now() + 1;
  links.silence_until[1] = edge_now() + 1 + 1500;
  clocks(6000);
  links.silence_from[1]  = edge_now() + 1;
  links.silence_until[1] = edge_now() + 1 + 4500;
  clocks(10000);

  // every sector silent at once: the frontier follows local time
  for (int s = 0; s < N_SECTORS; s++) begin
    links.silence_from[s]  = edge_now() + 1;
    links.silence_until[s] = edge_now() + 1 + 6000 + 100 * s;
  end
  clocks(6000);
  drain(flush_timeout * 4);
  finish_and_check();
  begin
    longint value;
    longint total;
    total = 0;
    for (int s = 0; s < N_SECTORS; s++) begin
      read_counter(
          REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * s + 4 * SECTOR_COUNT_STALE_LATE),
          value);
      total += value;
    end
    $display("STALE_LATE drops %0d", total);
    check(count_words(WORD_RECOVER) >= 5 + N_SECTORS, $sformatf(
          "%0d RECOVER words", count_words(WORD_RECOVER)));
  end
endtask

// the position of the first ring word from a start index whose top byte matches, or -1
task automatic wait_ring_word(logic [7:0] top_byte, int from, int limit_clocks,
                              output int position);
  int next;
  position = -1;
  next = from;
  for (int waited = 0; position < 0; waited += 50) begin
    while (position < 0 && next < ring_words.size()) begin
      if (ring_words[next][63:56] == top_byte) position = next;
      next++;
    end
    if (position >= 0 || waited >= limit_clocks) break;
    clocks(50);
  end
endtask

// the flagged mark at T, and its epoch marker as the next compared word
task automatic expect_epoch_marker(longint mark, int epoch);
  int position;
  int next;
  position = -1;
  for (int waited = 0; position < 0 && waited < 40000; waited += 50) begin
    foreach (ring_words[k])
      if (ring_words[k] == {WORD_TIME_MARK, 11'd0, 1'b1, mark[47:0]}) position = k;
    if (position < 0) clocks(50);
  end
  check(position >= 0, $sformatf("flagged time mark at %0d written", mark));
  if (position < 0) return;
  next = position + 1;
  for (int waited = 0; waited < 40000; waited += 50) begin
    while (next < ring_words.size() && !pcp_model::compared_word(ring_words[next])) next++;
    if (next < ring_words.size()) break;
    clocks(50);
  end
  check(next < ring_words.size() &&
          ring_words[next] == {WORD_EPOCH, EPOCH_CLASS_TIME_MARK, 26'd0, 32'(epoch)}, $sformatf(
        "time-mark epoch marker %0d follows the mark at %0d (found %s)",
        epoch,
        mark,
        next < ring_words.size() ? word_text(ring_words[next]) : "nothing"
        ));
endtask

// a time-mark commit requested and applied while one sector is stale and silent
task automatic stale_commit(int silent_sector, int epoch);
  longint mark;
  logic [31:0] data;
  commit(2'b01);
  mark = model.first_mark_after(apb.last_edge);
  begin
    logic [31:0] low;
    logic [31:0] high;
    reg_read(REG_COMMIT_TIME_LO, low);
    reg_read(REG_COMMIT_TIME_HI, high);
    check({high[15:0], low} == mark[47:0], $sformatf(
          "COMMIT_TIME %0d, expected %0d", {high[15:0], low}, mark));
  end
  reg_read(REG_COMMIT_STATUS, data);
  check(data[COMMIT_TIME_MARK_BIT], "time-mark class pending after COMMIT");
  reg_write_expect(REG_WINDOW, 600, 1);
  reg_write_expect(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * silent_sector), 0, 1);
  wait_commit_idle(2'b01, 2000);
  check(links.stale[silent_sector], $sformatf(
        "commit %0d applied while sector %0d was silent", epoch, silent_sector));
  // the order of the status clear and the counter step is not specified, so the counter
  // gets a few clocks
  begin
    longint cleared_edge;
    cleared_edge = apb.last_edge;
    for (int reads = 0; reads < 50; reads++) begin
      reg_read(REG_EPOCH, data);
      if (data != 32'(epoch - 1)) break;
    end
    check(data == 32'(epoch), $sformatf(
          "EPOCH %0d after commit %0d with a stale sector (read at edge %0d, class idle at %0d)",
          data,
          epoch,
          apb.last_edge,
          cleared_edge
          ));
    if (apb.last_edge > cleared_edge + 2)
      $display("EPOCH reached %0d at edge %0d, the class read idle at edge %0d", epoch,
               apb.last_edge, cleared_edge);
  end
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_TM_APPLIED_BIT], $sformatf("TM_APPLIED after commit %0d", epoch));
  reg_write(REG_IRQ_STATUS, 1 << IRQ_TM_APPLIED_BIT);
  expect_epoch_marker(mark, epoch);
endtask

// one sector silent past STALE_TIMEOUT; two time-mark commits apply with it still silent,
// shadow and table accesses are taken between them, and then the sector rejoins
task automatic test_stale_commit();
  int silent_sector;
  int position;
  logic [17:0] silent_entry;
  logic [17:0] live_entry;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  reg_write(REG_STALE_TIMEOUT, STALE_TIMEOUT_MIN * 5);
  commit(2'b01);
  start_links();
  wait_commit_idle(2'b01, 4000);
  links.stale_timeout = STALE_TIMEOUT_MIN * 5;
  random_mix(1.0);
  traffic.start(local_now());
  clocks(3000);

  silent_sector = N_SECTORS - 1;
  links.silence_from[silent_sector]  = edge_now() + 1;
  links.silence_until[silent_sector] = 64'h7FFF_FFFF_FFFF_FFFF;
  wait_ring_word({WORD_STALE, 4'(silent_sector)}, 0, 20000, position);
  check(position >= 0, $sformatf("sector %0d declared stale", silent_sector));

  reg_write(REG_WINDOW, 1800);
  reg_write(REG_POLICY, POLICY_ALL);
  stale_commit(silent_sector, 2);

  // shadow and table accesses are taken again, for the silent sector and a live one
  apb.table_timing_check = 1;
  silent_entry = REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * silent_sector + 4 * 7);
  live_entry = REG_TABLE_BASE + 18'(4 * 9);
  reg_write_expect(REG_ENERGY_WINDOW, {4'd0, 12'd4000, 4'd0, 12'd600}, 0);
  expect_read(REG_ENERGY_WINDOW, {4'd0, 12'd4000, 4'd0, 12'd600}, "shadow write after the commit");
  reg_write_expect(silent_entry, 32'h0080_0F0A, 0);
  expect_read(silent_entry, 32'h0080_0F0A, "table entry of the silent sector");
  reg_write_expect(live_entry, 32'h0081_0003, 0);
  expect_read(live_entry, 32'h0081_0003, "table entry of a live sector");
  apb.table_timing_check = 0;

  reg_write(REG_TS_RANGE, 1000);
  stale_commit(silent_sector, 3);

  // the singles queued during the silence are sent first, most of them out of range
  links.silence_until[silent_sector] = edge_now() + 1;
  wait_ring_word({WORD_RECOVER, 4'(silent_sector)}, position, 40000, position);
  check(position >= 0, $sformatf("sector %0d rejoined", silent_sector));
  clocks(8000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(links.stale_episodes[silent_sector] == 1, $sformatf(
        "sector %0d went stale %0d times", silent_sector, links.stale_episodes[silent_sector]));
  $display("sector %0d: RANGE %0d, LATE %0d, STALE_LATE %0d, FILTERED %0d, SINGLES %0d",
           silent_sector, model.sector_count[silent_sector][SECTOR_COUNT_RANGE],
           model.sector_count[silent_sector][SECTOR_COUNT_LATE],
           model.sector_count[silent_sector][SECTOR_COUNT_STALE_LATE],
           model.sector_count[silent_sector][SECTOR_COUNT_FILTERED],
           model.sector_count[silent_sector][SECTOR_COUNT_SINGLES]);
endtask

// a slow host: coincidences dropped by type, markers kept, a loss marker
task automatic test_ring_overflow();
  logic [31:0] status;
  ring_watermark = 32'h0000_0800;
  bring_up(32'h0000_1000);
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_WATERMARK_BIT);
  set_time_step(32'hF424_0000);
  drop_mode = DROP_COINCIDENCES;
  host_pace = 3000;
  random_mix(3.0);
  traffic.start(local_now());
  start_links();
  clocks(4000);
  check(irq === 1'b1, "WATERMARK interrupt raised while the ring is full");
  reg_read(REG_IRQ_STATUS, status);
  check(status[IRQ_WATERMARK_BIT], "IRQ_STATUS.WATERMARK set");
  clocks(16000);
  host_pace = 20;
  drain(flush_timeout * 4);
  finish_and_check();
  check(count_words(WORD_LOSS) > 0, "loss markers written");
endtask

// the edge at which the last outstanding write response returned
bit response_watch = 0;
longint responses_done_edge = -1;

task automatic wait_dma_error();
  logic [31:0] status;
  int polls;
  polls = 0;
  do begin
    clocks(4);
    reg_read(REG_DMA_STATUS, status);
    polls++;
  end while (!status[DMA_STATUS_ERROR_BIT] && polls < 10000);
  check(status[DMA_STATUS_ERROR_BIT], "DMA_STATUS.ERROR after the error response");
  reg_read(REG_IRQ_STATUS, status);
  check(status[IRQ_DMA_ERROR_BIT], "IRQ_STATUS.DMA_ERROR set");
  reg_write(REG_IRQ_STATUS, 1 << IRQ_DMA_ERROR_BIT);
  dma_gaps++;
endtask

// ERROR stays set until the last outstanding response has returned, and is clear 8 clocks
// after that or after the RESTART write, whichever is later; a read completing at edge e
// shows the state after edge e - 1
task automatic restart_dma(bit outstanding_at_restart);
  logic [31:0] status;
  longint restart_edge;
  longint reference;
  longint first_clear;
  bit settled;
  responses_done_edge = -1;
  response_watch = outstanding_at_restart;
  if (outstanding_at_restart)
    check(memory.outstanding > 0, $sformatf(
          "%0d bursts outstanding at RESTART", memory.outstanding));
  reg_write(REG_DMA_CTRL, 3);
  restart_edge = apb.last_edge;
  first_clear = -1;
  settled = 0;
  for (int reads = 0; reads < 5000 && !settled; reads++) begin
    reg_read(REG_DMA_STATUS, status);
    reference = restart_edge;
    if (outstanding_at_restart) begin
      if (responses_done_edge < 0 || apb.last_edge <= responses_done_edge) begin
        check(status[DMA_STATUS_ERROR_BIT], $sformatf(
              "ERROR held while a response is outstanding (read at edge %0d)", apb.last_edge));
        continue;
      end
      if (responses_done_edge > reference) reference = responses_done_edge;
    end
    if (!status[DMA_STATUS_ERROR_BIT] && first_clear < 0) first_clear = apb.last_edge;
    if (apb.last_edge > reference + 8) begin
      check(!status[DMA_STATUS_ERROR_BIT], $sformatf(
            "ERROR clear within 8 clocks (DMA_STATUS %h at edge %0d, reference edge %0d)",
            status,
            apb.last_edge,
            reference
            ));
      settled = 1;
    end
  end
  check(settled, "DMA_STATUS read 9 clocks after the last response");
  $display("RESTART at edge %0d, last response at edge %0d, ERROR first read clear at edge %0d",
           restart_edge, responses_done_edge, first_clear);
  response_watch = 0;
endtask

// write errors: RESTART after every response has returned, then RESTART while later
// bursts still await their responses; each resumes with a loss marker
task automatic test_axi_error();
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  memory.mode = AXI_RANDOM;
  drop_mode = DROP_GAP;
  random_mix(2.0);
  traffic.start(local_now());
  start_links();

  memory.error_burst = 30;
  wait_dma_error();
  clocks(3000);
  wait (memory.outstanding == 0);
  clocks(4);
  restart_dma(0);
  clocks(3000);

  // slow responses from a few bursts before the failed one keep later bursts outstanding
  memory.response_delay_min = 200;
  memory.response_delay_max = 400;
  memory.error_burst = memory.bursts + 6;
  wait_dma_error();
  memory.response_delay_min = 0;
  memory.response_delay_max = 4;
  restart_dma(1);
  clocks(6000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// reset in the middle of traffic, then every port used in the first cycle after it
task automatic test_reset_mid();
  logic [31:0] data;
  bit err;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(2.0);
  traffic.start(local_now());
  start_links();
  clocks(5000);

  @(posedge clk);
  host_enable = 0;
  test_rst_n <= 1'b0;
  clocks(5);
  model.clear();
  traffic = new(N_SECTORS);
  traffic.crystal_limit = N_CRYSTALS;
  ring_words.delete();
  ring_edges.delete();
  links.clear_counts();
  for (int s = 0; s < N_SECTORS; s++) traffic.push_beat(s, -1, idle_beat(0), 0);
  links.prime = 1;
  clocks(1);
  test_rst_n <= 1'b1;
  apb.read(REG_ID, data, err);
  check(apb.last_edge == 1, $sformatf("APB access after reset completed at edge %0d", apb.last_edge
        ));
  check(!err && data == ID_VALUE, "ID read in the first cycle after reset");
  clocks(2);
  check(links.first_accept_edge == 1, $sformatf(
        "first beat after reset accepted at edge %0d", links.first_accept_edge));
  links.prime = 0;
  setup_dma(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  clocks(8000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// the 48-bit time wraps inside an open window: the watermarks first carry the
// frontier around the circle in steps below 2^47, which emits every mark on the way
task automatic test_wrap(bit delayed_across = 0);
  longint target;
  longint marks;
  int read_index;
  longint base;
  bring_up(32'h0010_0000);
  traffic.cap = 0;
  traffic.follow_margin = -(64'd1 << 49);

  // the walk carries no singles, so the links offer a few idle beats and the host
  // polls seldom; the ring holds 131,072 words, some 390,000 clocks of marks
  host_pace = 4096;
  links.idle_percent = 1;
  start_links();
  // the watermark stays within 2^45 of the last mark written, so that every time
  // compared in the block stays within half the circle of the others
  target = (64'd1 << 48) - 64'd2_000_000;
  marks = 0;
  read_index = 0;
  while (traffic.cap < target) begin
    longint next_cap;
    while (read_index < ring_words.size()) begin
      if (ring_words[read_index][63:60] == WORD_TIME_MARK) marks++;
      read_index++;
    end
    next_cap = marks * MARK_PERIOD + (64'd1 << 45);
    traffic.cap = next_cap < target ? next_cap : target;
    clocks(20000);
    $display("edge %0d: %0d marks read, watermark %0d", edge_now(), marks, traffic.cap);
  end
  while (marks < target / MARK_PERIOD - 2) begin
    clocks(20000);
    while (read_index < ring_words.size()) begin
      if (ring_words[read_index][63:60] == WORD_TIME_MARK) marks++;
      read_index++;
    end
  end
  host_pace = 16;
  links.idle_percent = 30;

  // singles on both sides of the wrap, sent now: their times are far from local time
  // in the testbench's unwrapped count but near it on the 48-bit circle
  base = (64'd1 << 48) - 64'd400_000;
  traffic.cap = base - 100_000;
  clocks(200);
  for (int s = 0; s < N_SECTORS; s++)
    traffic.push_beat(s, local_now(), single_beat(3 + s, 1500, base + 1000 * s), 1);
  traffic.push_beat(0, local_now(), single_beat(9, 1600, (64'd1 << 48) - 300), 1);
  traffic.push_beat(N_SECTORS / 2, local_now(), single_beat(19, 1600, 200), 1);
  traffic.push_beat(1, local_now(), single_beat(29, 1600, 5000), 1);
  traffic.push_beat(N_SECTORS / 2 + 1, local_now(), single_beat(39, 1600, 30_700), 1);
  // an opener whose delayed window [2^48 - 400, 2^48 + 600] holds the singles at
  // 2^48 - 300 and 200, and a prompt window from 2^48 - 700 across the wrap
  if (delayed_across) begin
    traffic.push_beat(1, local_now(), single_beat(49, 1600, (64'd1 << 48) - 25_400), 1);
    traffic.push_beat(3 % N_SECTORS, local_now(), single_beat(59, 1600, (64'd1 << 48) - 700), 1);
  end
  clocks(50);

  // The horizon waits at 2^48 - 300 for 200 clocks, so that the coincidence unit holds the
  // windows from before the wrap when the first single past it arrives. Released in one burst,
  // those singles were still in its input queue at that clock.
  if (delayed_across) begin
    traffic.cap = (64'd1 << 48) - 300 + 2048 + 1;
    clocks(200);
  end
  traffic.cap = (64'd1 << 48) + 50_000_000;
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.marks_emitted > 1_125_900, $sformatf(
        "%0d marks, the count wrapped", model.marks_emitted));
  // pairs whose windows hold the wrap: the opener at 2^48 - 25,400 with delayed partners at
  // 2^48 - 300 and 200, the opener at 2^48 - 700 with prompt partners on both sides
  if (delayed_across) begin
    int delayed_across_wrap;
    int prompt_across_wrap;
    delayed_across_wrap = 0;
    prompt_across_wrap = 0;
    foreach (ring_words[k]) begin
      logic [14:0] crystal_a;
      logic [14:0] crystal_b;
      crystal_a = ring_words[k][59:45];
      crystal_b = ring_words[k][44:30];
      if (ring_words[k][63:60] == WORD_DELAYED && (crystal_a == 15'(2048 + 49) ||
                                                   crystal_b == 15'(2048 + 49)))
        delayed_across_wrap++;
      if (ring_words[k][63:60] == WORD_PROMPT && (crystal_a == 15'((3 % N_SECTORS) * 2048 + 59) ||
                                                  crystal_b == 15'((3 % N_SECTORS) * 2048 + 59)))
        prompt_across_wrap++;
    end
    $display("pairs across the wrap: %0d delayed, %0d prompt", delayed_across_wrap,
             prompt_across_wrap);
    check(delayed_across_wrap >= 2 && prompt_across_wrap >= 2,
          "delayed and prompt windows across the wrap paired");
  end
endtask

// ties in the merge order, equal crystals, a full window, a full delay line and forced
// releases, placed by hand with W = 8 ns, D = 256 ns and every sector pair passing
task automatic test_directed();
  longint base;
  int far;
  bring_up(32'h0004_0000);
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_DELAY, DELAY_MAX);
  reg_write(REG_POLICY, POLICY_ALL);
  write_fov(1, 0, 0);
  traffic_off();
  traffic.disorder = 0;
  start_links();
  fast_forward_commit();
  set_time_step(32'hF424_0000);
  far  = N_SECTORS / 2;
  base = local_now() + 4_000_000;

  // equal times across sectors and within one sector, and one crystal twice
  traffic.push_single(far, 40, 1500, base);
  traffic.push_single(0, 41, 1500, base);
  traffic.push_single(0, 42, 1400, base);
  traffic.push_single(1, 43, 1300, base + 10);
  traffic.push_single(1, 43, 1300, base + 700);
  traffic.push_single(1, 43, 1300, base + 64_000 + 500);

  // nine singles inside 2000: the ninth has eight earlier partners
  base += 1_000_000;
  for (int k = 0; k < 9; k++) traffic.push_single(k % N_SECTORS, 100 + k, 1500, base + 200 * k);

  // 72 openers 251 apart fill the delay line of 64
  base += 1_000_000;
  for (int k = 0; k < 72; k++) traffic.push_single(k % N_SECTORS, 200 + k, 1500, base + 251 * k);
  traffic.push_single(far, 300, 1500, base + 64_000 + 1000);

  // one sector with 40 singles inside 1 us: the sorter of SORTER_DEPTH forces releases
  base += 2_000_000;
  for (int k = 0; k < 40; k++) traffic.push_single(0, 400 + k, 1500, base + 20 * k);
  traffic.push_beat(0, base + 20 * 40 + traffic.latency + 1, single_beat(480, 1500, base + 60), 1);
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.window_full > 0 && model.delay_full > 0,
        "the model saw a full window and delay line");
  check(model.sector_count[0][SECTOR_COUNT_FORCED] > 0, "the model saw forced releases");
  $display("WINDOW_FULL %0d, DELAY_FULL %0d, FORCED %0d, LATE %0d", model.window_full,
           model.delay_full, model.sector_count[0][SECTOR_COUNT_FORCED],
           model.sector_count[0][SECTOR_COUNT_LATE]);
endtask

// W from 8 ns to 1 ns at a time-mark commit, every sector pair passing. The last old-epoch
// single lies one LSB before the mark T, so that its raw time is before T, and the
// new-epoch singles follow 42 LSBs apart across its window, which fills after 8 of them.
// With delayed set they lie 240 LSBs apart in its delayed window instead, nine of them.
task automatic test_narrow_w(int policy, bit delayed);
  longint mark;
  bring_up(32'h0004_0000);
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_DELAY, 25000);
  reg_write(REG_POLICY, policy);
  write_fov(1, 0, 0);
  traffic_off();
  traffic.disorder = 0;
  start_links();
  fast_forward_commit();
  set_time_step(32'hF424_0000);

  reg_write(REG_WINDOW, WINDOW_MIN);
  commit(2'b01);
  mark = model.first_mark_after(apb.last_edge);
  check(mark - local_now() > 64'd2_000_000, "the mark lies ahead of the singles' send times");
  traffic.push_single(0, 100, 1500, mark - 1);
  if (delayed) begin
    for (int k = 0; 240 * k <= WINDOW_MAX; k++)
      traffic.push_single((k + 1) % N_SECTORS, 101 + k, 1000 + 10 * k, mark - 1 + 25000 + 240 * k);
  end else begin
    for (int k = 1; 42 * k <= WINDOW_MAX; k++)
      traffic.push_single(k % N_SECTORS, 100 + k, 1000 + 10 * k, mark - 1 + 42 * k);
  end
  wait_commit_idle(2'b01, 4000);
  clocks(2000);
  drain(flush_timeout * 4);

  // The 220 new prompts under ALL can fill the hold while the one old delayed window is
  // open, which the specification leaves to clock timing. That window holds no single, so
  // closing it loses no pair and the list-mode is the model's either way.
  if (!delayed && policy == POLICY_ALL) begin
    longint closed;
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_HOLD_CLOSED, closed);
    check(closed <= 1, $sformatf("HOLD_CLOSED %0d with one old delayed window", closed));
    hold_closed_expected = int'(closed);
  end
  finish_and_check();
  $display("mark %0d: WINDOW_FULL %0d, DELAY_FULL %0d, HOLD_CLOSED %0d, prompts %0d, delayeds %0d",
           mark, model.window_full, model.delay_full, hold_closed_expected, model.prompts,
           model.delayeds);
  if (delayed) check(model.delay_full > 0, "the model saw the old delayed window fill");
  else check(model.window_full > 0, "the model saw the old window fill");
endtask

// a single at or after T accepted before the commit request
task automatic test_late_commit();
  longint mark;
  logic [31:0] data;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  reg_write(REG_COMMIT_GUARD, 2_000_000);
  random_mix(0.5);
  traffic.start(local_now());
  start_links();
  clocks(2000);
  while ((local_now() % MARK_PERIOD) < MARK_PERIOD - 64'd6_000_000) clocks(1);
  mark = (local_now() / MARK_PERIOD + 1) * MARK_PERIOD;
  traffic.push_beat(1, local_now(), single_beat(7, 1500, mark + 100), 1);
  clocks(20);
  reg_write(REG_WINDOW, 1500);
  commit(2'b01);
  wait_commit_idle(2'b01, 2000);
  reg_read(REG_LATE_COMMIT, data);
  check(data[1] == 1'b1, $sformatf("LATE_COMMIT %h", data));
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_LATE_COMMIT_BIT], "IRQ_STATUS.LATE_COMMIT set");
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

task automatic expect_read(logic [17:0] addr, logic [31:0] expected, string what);
  logic [31:0] data;
  bit err;
  apb.read(addr, data, err);
  check(!err && data == expected, $sformatf(
        "%s: read %h (PSLVERR %0d), expected %h", what, data, err, expected));
endtask

task automatic expect_refused_read(logic [17:0] addr, string what);
  logic [31:0] data;
  bit err;
  apb.read(addr, data, err);
  check(err && data == 0, $sformatf(
        "%s: read %h with PSLVERR %0d, expected refused with 0", what, data, err));
endtask

// register map rules: refusals, read-back, active copies, counters the build lacks,
// crystal tables, interrupts and local time
task automatic test_registers();
  logic [31:0] data;
  logic [31:0] unused;
  bit err;
  longint read_edge;
  bring_up(32'h0000_1000);
  start_links();

  // identity and reset values
  check_identity();
  expect_read(REG_FLUSH_TIMEOUT, flush_timeout, "FLUSH_TIMEOUT as written");
  expect_read(REG_SPI_DIV, SPI_DIV_RESET, "SPI_DIV reset");
  expect_read(REG_COMMIT_GUARD, COMMIT_GUARD_RESET, "COMMIT_GUARD reset");
  expect_read(REG_WINDOW, WINDOW_RESET, "WINDOW reset");
  expect_read(REG_WINDOW + ACTIVE_OFFSET, WINDOW_RESET, "active WINDOW reset");
  expect_read(REG_STALE_TIMEOUT, STALE_TIMEOUT_RESET, "STALE_TIMEOUT reset");
  expect_read(REG_TS_RANGE, TS_RANGE_RESET, "TS_RANGE reset");
  expect_read(REG_RR_NOMINAL, RR_NOMINAL_RESET, "RR_NOMINAL reset");
  expect_read(REG_BAND_PERCENT, BAND_PERCENT_RESET, "BAND_PERCENT reset");
  for (int row = 0; row < 16; row++)
    expect_read(REG_FOV_MASK_BASE + 18'(4 * row), fov_row_reset(row), $sformatf(
                "FOV_MASK[%0d] reset", row));
  expect_read(REG_COMMIT, 0, "COMMIT reads 0");

  // refusals
  expect_refused_read(18'h0_00FC, "unmapped read");
  reg_write_expect(18'h0_00FC, 1, 1);
  reg_write_expect(REG_ID, 0, 1);
  expect_read(REG_ID, ID_VALUE, "ID after a refused write");
  apb.transfer(1, REG_WINDOW, 600, 4'h3, unused, err);
  check(err, "write with PSTRB 0011 refused");
  expect_read(REG_WINDOW, WINDOW_RESET, "WINDOW after a partial-strobe write");
  reg_write_expect(REG_WINDOW, WINDOW_MIN - 1, 1);
  reg_write_expect(REG_WINDOW, WINDOW_MAX + 1, 1);
  reg_write_expect(REG_WINDOW, WINDOW_MIN, 0);
  expect_read(REG_WINDOW, WINDOW_MIN, "WINDOW read-back");
  reg_write_expect(REG_DELAY, DELAY_MIN - 1, 1);
  reg_write_expect(REG_DELAY, DELAY_MAX + 1, 1);
  reg_write_expect(REG_POLICY, 3, 1);
  reg_write_expect(REG_STALE_TIMEOUT, 0, 1);
  reg_write_expect(REG_GATE_COUNT, 0, 1);
  reg_write_expect(REG_GATE_COUNT, 33, 1);
  reg_write_expect(REG_GATE_COUNT, 32, 0);
  reg_write_expect(REG_RR_NOMINAL, RR_NOMINAL_MIN - 1, 1);
  reg_write_expect(REG_RR_NOMINAL, RR_NOMINAL_MIN, 0);
  reg_write_expect(REG_BAND_PERCENT, 0, 1);
  reg_write_expect(REG_BAND_PERCENT, 101, 1);
  reg_write_expect(REG_BAND_PERCENT, 100, 0);
  reg_write_expect(REG_GATE_DELAY, 32'hAB00_0123, 0);
  expect_read(REG_GATE_DELAY, 32'h0000_0123, "coarse field drops bits 31:24");
  expect_read(REG_GATE_DELAY + ACTIVE_OFFSET, GATE_DELAY_RESET,
              "active GATE_DELAY before a commit");
  reg_write_expect(REG_WINDOW + ACTIVE_OFFSET, 500, 1);

  // host interface rules
  reg_write_expect(REG_RING_SIZE, 32'h0000_2000, 1);
  reg_write_expect(REG_RD_PTR, 4, 1);
  reg_write(REG_DMA_CTRL, 0);
  clocks(flush_timeout + 100);
  expect_read(REG_DMA_STATUS, 32'h2, "DMA_STATUS idle after ENABLE cleared");
  reg_write_expect(REG_RING_SIZE, 32'd1000, 1);
  reg_write_expect(REG_RING_SIZE, 32'd768, 1);
  reg_write_expect(REG_RING_BASE_LO, 32'h0000_0080, 1);
  reg_write_expect(REG_RING_SIZE, 32'h0000_1000, 0);
  host_rd = 0;
  reg_write(REG_RD_PTR, 0);
  reg_write(REG_DMA_CTRL, 1);
  expect_read(REG_WR_PTR, 0, "WR_PTR after ENABLE");

  // counters the build lacks
  if (N_SECTORS < 16)
    for (int c = 0; c < SECTOR_COUNTS; c++)
      expect_read(REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * 15 + 4 * c), 0,
                  "counter of a sector the build lacks");
  expect_read(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * MAX_GATES), 0,
              "gate counter above MAX_GATES");

  // crystal tables: the shadow bank, limits, bits 31:24, and the link hold
  apb.table_timing_check = 1;
  reg_write_expect(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * 5), 32'hFF12_3456, 0);
  expect_read(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * 5), 32'h0012_3456,
              "table read-back");
  if (N_CRYSTALS < 2048) begin
    reg_write_expect(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * N_CRYSTALS), 0, 1);
    expect_refused_read(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * N_CRYSTALS),
                        "crystal beyond the build");
  end
  if (N_SECTORS < 16) reg_write_expect(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 15), 0, 1);

  // commit: active copies, COMMIT_TIME, EPOCH, interrupts
  reg_write(REG_IRQ_ENABLE, 32'h3F);
  reg_write(REG_CAL_CTRL, 32'h2);
  reg_write(REG_WINDOW, 1234);
  commit(2'b01);
  reg_read(REG_COMMIT_STATUS, data);
  check(data[0] == 1'b1, "time-mark class pending after COMMIT");
  reg_write_expect(REG_COMMIT, 32'h3, 1);
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_COMMIT_REFUSED_BIT], "COMMIT_REFUSED after a refused COMMIT");
  check(irq === 1'b1, "o_irq with an enabled status bit");
  reg_write(REG_IRQ_STATUS, 1 << IRQ_COMMIT_REFUSED_BIT);
  reg_read(REG_IRQ_STATUS, data);
  check(!data[IRQ_COMMIT_REFUSED_BIT], "IRQ_STATUS bit cleared by writing 1");
  begin
    logic [31:0] low;
    logic [31:0] high;
    reg_read(REG_COMMIT_TIME_LO, low);
    reg_read(REG_COMMIT_TIME_HI, high);
    check({high[15:0], low} == 48'(MARK_PERIOD), $sformatf("COMMIT_TIME %0d", {high[15:0], low}));
  end
  fast_forward_wait();
  expect_read(REG_WINDOW + ACTIVE_OFFSET, 1234, "active WINDOW after the commit");
  expect_read(REG_EPOCH, 1, "EPOCH after one commit");
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_TM_APPLIED_BIT], "TM_APPLIED after the commit");
  // bank 1 is active now, so the table window reaches bank 0
  reg_read(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * 5), data);
  check(data !== 32'h0012_3456, "table window moved to the other bank after the swap");
  reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * 5), 32'h00AB_CDEF);
  expect_read(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * 5), 32'h00AB_CDEF,
              "bank 0 read-back");
  reg_write(REG_IRQ_STATUS, 32'h3F);
  reg_write(REG_IRQ_ENABLE, 0);

  // local time: a read completing at edge e returns L(e), the high half latched by it
  begin
    logic [31:0] low;
    logic [31:0] high;
    longint value;
    apb.read(REG_LOCAL_TIME_LO, low, err);
    read_edge = apb.last_edge;
    apb.read(REG_LOCAL_TIME_HI, high, err);
    value = model.local_time(read_edge);
    check({high[15:0], low} == value[47:0], $sformatf(
          "LOCAL_TIME %0d at edge %0d, model %0d", {high[15:0], low}, read_edge, value));
  end
  traffic_off();
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// the time-mark class applies after local time passes T; only idles flow meanwhile
task automatic fast_forward_wait();
  set_time_step(STEP_FAST);
  wait_commit_idle(2'b01, 4000);
  set_time_step(NOMINAL_STEP[31:0]);
endtask

// a missed close decided after the drain's watermarks took the frontier past the
// next mark: the mark leaves first and the close follows it
task automatic test_missed_close_mark();
  longint trigger_edge;
  longint mark;
  longint rwave_time;
  longint decision;
  int mark_index;
  int close_index;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(0.5);
  traffic.start(local_now());
  start_links();
  compressed_cardiac(600, 5722);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);

  // one r-wave 3,000 clocks after a mark: its beat closes as missed 371 clocks
  // before the mark 13,000 clocks later, and the miss is decided 524 clocks
  // before the close
  mark = (local_now() / MARK_PERIOD + 1) * MARK_PERIOD;
  while (local_now() < mark + 3000 * 62500) clocks(1);
  rwave_pulse(trigger_edge);
  rwave_time = model.local_time(trigger_edge);
  mark = mark + 4 * MARK_PERIOD;
  decision = rwave_time + (5722 * 2 + 100) * 65536;

  // the drain starts 2,600 clocks before the decision
  clocks(9500);
  drain(flush_timeout * 4);
  check(local_now() < decision, "the first drain ended after the miss decision");
  while (local_now() < decision + 100 * 62500) clocks(100);
  drain(flush_timeout * 4);
  finish_and_check();

  mark_index  = -1;
  close_index = -1;
  foreach (ring_words[k]) begin
    if (ring_words[k][63:60] == WORD_TIME_MARK && ring_words[k][47:0] == 48'(mark)) mark_index = k;
    if (ring_words[k][63:60] == WORD_VERDICT && ring_words[k][59:58] == VERDICT_MISSED)
      close_index = k;
  end
  check(mark_index >= 0 && close_index > mark_index, $sformatf(
        "missed close at word %0d after the mark %0d at word %0d", close_index, mark, mark_index));
endtask

// late singles raw before T that arrive once the horizon is past T + 2048: they take the
// new tag, so the new range and energy window drop them
task automatic test_tag_settings();
  longint mark;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(0.5);
  traffic.scatter_gap = 0;
  traffic.start(local_now());
  start_links();
  reg_write(REG_TS_RANGE, 1000);
  reg_write(REG_ENERGY_WINDOW, {4'd0, 12'd4095, 4'd0, 12'd1000});
  commit(2'b01);
  mark = model.first_mark_after(apb.last_edge);

  // A single well past T in sectors 1 and 2 first, so that their horizons pass T
  // whatever the random traffic did. The commit is waited for only after the late
  // singles, because the old epoch can retire after the first of them must leave.
  while (local_now() < mark + 64'd300_000) clocks(1);
  traffic.push_beat(1, local_now(), single_beat(7, 2000, local_now()), 1);
  traffic.push_beat(2, local_now(), single_beat(8, 2000, local_now()), 1);

  // inside the new range but below the new energy window
  while (local_now() < mark + 64'd2_000_000) clocks(1);
  traffic.push_beat(1, local_now(), single_beat(5, 500, mark - 1000), 1);

  // outside the new range
  while (local_now() < mark + 64'd8_000_000) clocks(1);
  traffic.push_beat(2, local_now(), single_beat(6, 1500, mark - 2000), 1);
  wait_commit_idle(2'b01, 4000);
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(
      model.sector_count[1][SECTOR_COUNT_FILTERED] == 1 && model.sector_count[2][SECTOR_COUNT_RANGE] == 1,
      $sformatf(
      "the model applies the new epoch to both singles (FILTERED %0d in sector 1, RANGE %0d in sector 2)",
      model.sector_count[1][SECTOR_COUNT_FILTERED],
      model.sector_count[2][SECTOR_COUNT_RANGE]
      ));
endtask

// ENABLE cleared under traffic: intake stops, the buffer is flushed, and the writer
// restarts at offset 0 without losing a word
task automatic test_dma_pause();
  logic [31:0] status;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  memory.mode = AXI_RANDOM;
  random_mix(1.5);
  traffic.start(local_now());
  start_links();
  for (int k = 0; k < 3; k++) begin
    clocks(int'($urandom_range(5000, 2000)));
    reg_write(REG_DMA_CTRL, 0);
    clocks(flush_timeout + 200);
    reg_read(REG_DMA_STATUS, status);
    check(status[DMA_STATUS_IDLE_BIT], $sformatf("DMA_STATUS %h after ENABLE cleared", status));
    host_enable = 0;
    while (apb.busy) @(posedge clk);
    host_enable = 1;
    host_poll();
    host_enable = 0;
    clocks(int'($urandom_range(2000, 500)));
    reg_write(REG_RD_PTR, 0);
    host_rd = 0;
    reg_write(REG_DMA_CTRL, 1);
    host_enable = 1;
  end
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

// BEAT_SOURCE = 1 selects the ECG detector, which makes no R-waves in this release
task automatic test_beat_source();
  longint trigger_edge;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  compressed_cardiac(600, 5722);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 2; k++) begin
    rwave_pulse(trigger_edge);
    clocks(5000);
  end
  clocks(14000);
  reg_write(REG_BEAT_SOURCE, 1);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 3; k++) begin
    rwave_pulse(trigger_edge);
    clocks(5000);
  end
  reg_write(REG_BEAT_SOURCE, 0);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 2; k++) begin
    rwave_pulse(trigger_edge);
    clocks(5000);
  end
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.beat_count[BEAT_COUNT_BEATS] == 4, $sformatf(
        "%0d beats in the model", model.beat_count[BEAT_COUNT_BEATS]));
endtask

function automatic int overdue_singles();
  int overdue;
  overdue = 0;
  for (int s = 0; s < N_SECTORS; s++)
    for (int i = 0; i < traffic.pending[s].size(); i++)
      if ($signed(traffic.pending[s][i].send) < local_now() && traffic.pending[s][i].single)
        overdue++;
  return overdue;
endfunction

// crystal-table accesses under traffic, and the shadow bank reads back what was written;
// the first round runs under overload, where full sorters hold the links as well, so the
// link hold and the completion time are measured in the later rounds under light traffic
task automatic test_table_access();
  logic [31:0] written[int];
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(2.0);
  traffic.start(local_now());
  start_links();
  for (int round = 0; round < 3; round++) begin
    if (round == 1) begin
      random_mix(0.3);
      for (int guard = 0; guard < 400 && overdue_singles() > 0; guard++) clocks(100);
      check(overdue_singles() == 0, "the links caught up after the overload");
      clocks(500);
      apb.table_timing_check = 1;
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int c = 0; c < 48; c++) begin
        logic [31:0] value;
        value = {8'd0, 24'($urandom)};
        reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * s + 4 * c), value);
        written[s*4096+c] = value;
      end
    end
    foreach (written[key]) begin
      logic [31:0] data;
      reg_read(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * (key / 4096) + 4 * (key % 4096)), data);
      check(data == written[key], $sformatf(
            "table sector %0d crystal %0d read %h, wrote %h",
            key / 4096,
            key % 4096,
            data,
            written[key]
            ));
    end
  end
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(apb.table_accesses == 2 * 2 * 48 * N_SECTORS, $sformatf(
        "%0d table accesses timed", apb.table_accesses));
endtask

// coincidences that cross the flagged mark: old-epoch pairs anchored after it and
// new-epoch pairs anchored before it (a new tag pulled before T by its offset)
task automatic test_epoch_order();
  longint mark;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  traffic_off();
  traffic.disorder = 0;
  for (int s = 0; s < N_SECTORS; s++) begin
    for (int c = 0; c < 8; c++) begin
      logic [11:0] offset;
      offset = (c == 3) ? 12'hE0C : 12'd0;
      reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * s + 4 * c), {8'd0, 12'd2048, offset});
    end
  end
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_DELAY, 20000);
  write_fov(1, 0, 0);
  reg_write(REG_CAL_CTRL, 32'h3);
  commit(2'b01);
  mark = model.first_mark_after(apb.last_edge);
  start_links();

  // old opener, new anchor after the mark
  traffic.push_single(0, 1, 1500, mark - 200);
  traffic.push_single(1, 2, 1500, mark + 300);
  // new opener corrected to mark - 400, old anchor at mark - 300
  traffic.push_single(2, 3, 1500, mark + 100);
  traffic.push_single(3 % N_SECTORS, 4, 1500, mark - 300);
  // old delayed window [mark + 5000, mark + 6000] holding a new single
  traffic.push_single(1, 5, 1500, mark - 20_000);
  traffic.push_single(3 % N_SECTORS, 6, 1500, mark + 5500);
  // new delayed window holding a later new single
  traffic.push_single(0, 7, 1500, mark + 30_000);
  traffic.push_single(2, 7, 1500, mark + 50_500);
  wait_commit_idle(2'b01, 4000);
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.moved_old > 0 && model.moved_new > 0, $sformatf(
        "the model moved %0d old-epoch and %0d new-epoch pairs across the mark",
        model.moved_old,
        model.moved_new
        ));
endtask


// every EPOCH word numbers the next epoch, a time-mark class marker follows its flagged
// mark and an R-wave class marker follows a verdict, an R-wave or a time mark
task automatic check_epoch_structure(output int tm_applied, output int r_applied);
  logic [63:0] previous;
  int epoch;
  bit has_previous;
  tm_applied = 0;
  r_applied = 0;
  epoch = 0;
  has_previous = 0;
  foreach (ring_words[k]) begin
    logic [63:0] word;
    word = ring_words[k];
    if (!pcp_model::compared_word(word)) continue;
    if (word[63:60] == WORD_EPOCH) begin
      epoch++;
      check(word[31:0] == 32'(epoch), $sformatf("EPOCH word %0d numbers epoch %0d", k, word[31:0]));
      if (word[59:58] == EPOCH_CLASS_TIME_MARK) begin
        tm_applied++;
        check(has_previous && previous[63:60] == WORD_TIME_MARK && previous[48], $sformatf(
              "time-mark epoch %0d follows its flagged mark", epoch));
      end else begin
        r_applied++;
        check(has_previous && (previous[63:60] == WORD_VERDICT || previous[63:60] == WORD_RWAVE ||
                               previous[63:60] == WORD_TIME_MARK ||
                               previous[63:60] == WORD_EPOCH_COUNTS), $sformatf(
              "R-wave epoch %0d follows a beat boundary or a mark (after %s)",
              epoch,
              has_previous ? word_text(previous) : "nothing"
              ));
      end
    end
    previous = word;
    has_previous = 1;
  end
endtask

// time-mark class settings under load, with the crystal table bank swapped now and then
int reconfig_bank = 1;
bit reconfig_stale_timeouts = 0;

task automatic reconfig_tm_settings(bit swap_bank);
  reg_write(REG_WINDOW, $urandom_range(WINDOW_MAX, WINDOW_MIN));
  reg_write(REG_DELAY, $urandom_range(DELAY_MAX, DELAY_MIN));
  reg_write(REG_POLICY, $urandom_range(2));
  reg_write(REG_ENERGY_WINDOW, {4'd0, 12'($urandom_range(4095, 2400)), 4'd0,
                                12'($urandom_range(900))});
  write_fov(int'($urandom_range(2)), int'($urandom_range(N_SECTORS / 2 - 1, 0)),
            int'($urandom_range(N_SECTORS - 1, N_SECTORS / 2)));
  case ($urandom_range(
      2
  ))
    0: reg_write(REG_TS_RANGE, 32'hFFFF_FFFF);
    1: reg_write(REG_TS_RANGE, 2000);
    default: reg_write(REG_TS_RANGE, 1000);
  endcase
  // the links never fall silent for 64 clocks while they run, so no value here makes a
  // sector stale
  if (reconfig_stale_timeouts)
    reg_write(REG_STALE_TIMEOUT, $urandom_range(1) ? $urandom_range(200, 64) :
                                                     $urandom_range(65536, 1000));
  if (swap_bank) begin
    write_tables(traffic.crystal_limit);
    reconfig_bank = 1 - reconfig_bank;
  end
  reg_write(REG_CAL_CTRL, {30'd0, 1'(reconfig_bank),
                          1'($urandom_range(3) != 0 && !$test$plusargs("no_cal"))});
  if ($test$plusargs("show_settings")) show_tm_shadow();
endtask

task automatic show_tm_shadow();
  logic [31:0] window;
  logic [31:0] delay;
  logic [31:0] policy;
  logic [31:0] energy;
  logic [31:0] range;
  logic [31:0] cal;
  reg_read(REG_WINDOW, window);
  reg_read(REG_DELAY, delay);
  reg_read(REG_POLICY, policy);
  reg_read(REG_ENERGY_WINDOW, energy);
  reg_read(REG_TS_RANGE, range);
  reg_read(REG_CAL_CTRL, cal);
  $display("edge %0d: time-mark shadow W %0d, D %0d, policy %0d, energy %h, range %h, cal %h",
           edge_now(), window, delay, policy, energy, range, cal);
endtask

// gate counts are taken in a shuffled round of 1 to MAX_GATES, so that a run with
// MAX_GATES R-wave class commits applies every one of them
int gate_round[$];

function automatic int next_gate_count();
  if (gate_round.size() == 0) begin
    for (int g = 1; g <= MAX_GATES; g++) gate_round.push_back(g);
    gate_round.shuffle();
  end
  return gate_round.pop_front();
endfunction

// R-wave class settings: source, timing, gates, band and the ECG settings
task automatic reconfig_r_settings();
  logic [23:0] nominal;
  logic [23:0] latency;
  nominal = 24'($urandom_range(7000, 4500));
  latency = 24'($urandom_range(250, 50));
  reg_write(REG_BEAT_SOURCE, $urandom_range(3) == 0);
  reg_write(REG_TRIGGER_LATENCY, $urandom_range(40));
  reg_write(REG_DETECT_LATENCY, {8'd0, latency});
  reg_write(REG_GATE_DELAY, {8'd0, 24'(latency + 24'($urandom_range(700, 50)))});
  reg_write(REG_GATE_COUNT, next_gate_count());
  reg_write(REG_BAND_MODE, $urandom_range(1));
  reg_write(REG_RR_NOMINAL, {8'd0, nominal});
  reg_write(REG_RR_LOW, {8'd0, 24'(nominal - 24'($urandom_range(2500, 200)))});
  reg_write(REG_RR_HIGH, {8'd0, 24'(nominal + 24'($urandom_range(2500, 200)))});
  reg_write(REG_MISSED_LIMIT, {8'd0, 24'($urandom_range(15000, 9000))});
  reg_write(REG_BAND_PERCENT, {16'd0, 8'($urandom_range(100)), 8'($urandom_range(100, 1))});
  reg_write(REG_REFRACTORY, $urandom_range(1500, 1));
  reg_write(REG_DETECT_THRESHOLD, $urandom_range(16'hFFFF));
  reg_write(REG_DETECT_ADAPT, $urandom_range(255));
  reg_write(REG_LEARN_THRESHOLD, $urandom_range(255, 1));
  reg_write(REG_LEADOFF_LEVEL, $urandom_range(24'hFF_FFFF));
  reg_write(REG_LEADOFF_TIME, $urandom_range(16'hFFFF, 1));
  reg_write(REG_LEADOFF_RECOVER, $urandom_range(16'hFFFF, 1));
endtask

// the shadow registers of each class, read back at every request; a request that is
// not refused applies exactly once, which check_epoch_structure and the model confirm
logic [17:0] tm_class_regs[$];
logic [17:0] r_class_regs[$];
logic [31:0] committed_value[logic [17:0]];
int setting_changes[logic [17:0]];
bit gate_applied[int];
bit policy_applied[int];
bit range_applied[logic [31:0]];
int requested_tm;
int requested_r;
int bank_swaps;
int source_switches;
int band_switches;

function automatic void list_class_regs();
  tm_class_regs = '{REG_WINDOW, REG_DELAY, REG_POLICY, REG_ENERGY_WINDOW, REG_STALE_TIMEOUT,
                    REG_TS_RANGE, REG_CAL_CTRL};
  for (int row = 0; row < 16; row++) tm_class_regs.push_back(REG_FOV_MASK_BASE + 18'(4 * row));
  r_class_regs.delete();
  for (logic [17:0] addr = REG_BEAT_SOURCE; addr <= REG_LEADOFF_RECOVER; addr += 4)
    r_class_regs.push_back(addr);
endfunction

task automatic record_class(logic [17:0] regs[$], bit first);
  foreach (regs[i]) begin
    logic [31:0] value;
    reg_read(regs[i], value);
    if (!first && committed_value[regs[i]] != value) begin
      setting_changes[regs[i]]++;
      if (regs[i] == REG_CAL_CTRL && committed_value[regs[i]][CAL_BANK_BIT] != value[CAL_BANK_BIT])
        bank_swaps++;
      if (regs[i] == REG_BEAT_SOURCE) source_switches++;
      if (regs[i] == REG_BAND_MODE) band_switches++;
    end
    if (first) setting_changes[regs[i]] = 0;
    committed_value[regs[i]] = value;
    if (regs[i] == REG_GATE_COUNT) gate_applied[int'(value)] = 1;
    if (regs[i] == REG_POLICY) policy_applied[int'(value)] = 1;
    if (regs[i] == REG_TS_RANGE) range_applied[value] = 1;
  end
endtask

// a commit request whose settings are recorded first
task automatic reconfig_commit(logic [1:0] classes, bit first = 0);
  if (classes[COMMIT_TIME_MARK_BIT]) begin
    record_class(tm_class_regs, first);
    requested_tm++;
  end
  if (classes[COMMIT_RWAVE_BIT]) begin
    record_class(r_class_regs, first);
    requested_r++;
  end
  commit(classes);
endtask

// R-wave class commits that switched BAND_MODE with RR_ADAPT_MIN intervals or more held
function automatic int adaptive_band_switches();
  int switches;
  switches = 0;
  foreach (model.r_apply_held[j])
    if (j + 1 < model.r_epoch.size() &&
        model.r_epoch[j+1].band_mode != model.r_epoch[j].band_mode &&
        model.r_apply_held[j] >= RR_ADAPT_MIN)
      switches++;
  return switches;
endfunction

// the settings of the applied commits, and the minimum counts of the run
task automatic report_reconfig(int tm_applied, int r_applied);
  int minimum;
  int unchanged;
  string names;
  $display("commits applied: %0d time-mark class with %0d crystal-table bank swaps, %0d R-wave class with %0d beat-source switches",
           tm_applied, bank_swaps, r_applied, source_switches);
  $display("band mode switches %0d, %0d of them with the adaptive band in force; %0d verdicts of the adaptive band",
           band_switches, adaptive_band_switches(), model.adaptive_verdicts);
  $display("gate counts applied %0d of %0d, policies %0d, timestamp ranges %0d",
           gate_applied.size(), MAX_GATES, policy_applied.size(), range_applied.size());
  unchanged = 0;
  names = "";
  foreach (setting_changes[addr])
    if (setting_changes[addr] == 0) begin
      unchanged++;
      names = {names, $sformatf(" %h", addr)};
    end
  check(unchanged == 0, $sformatf("settings never changed by an applied commit:%s", names));
  if (!$value$plusargs("min_commits=%d", minimum)) minimum = 4;
  check(tm_applied >= minimum && r_applied >= minimum, $sformatf(
        "at least %0d commits of each class applied", minimum));
  check(bank_swaps >= 2 && source_switches >= 2 && adaptive_band_switches() >= 1, $sformatf(
        "bank swaps %0d, source switches %0d, adaptive band switches %0d", bank_swaps,
        source_switches, adaptive_band_switches()));
  check(policy_applied.size() == 3 && range_applied.size() == 3 && model.adaptive_verdicts > 0,
        "every policy, every timestamp range and the adaptive band applied");
  if ($test$plusargs("all_gate_counts"))
    check(gate_applied.size() == MAX_GATES, $sformatf(
          "%0d of %0d gate counts applied", gate_applied.size(), MAX_GATES));
endtask

// commits of both classes at random times under 1.5 singles per clock over 16 sectors,
// the 96 Mcps rate at 64 MHz, with local time compressed 16 times so that a mark comes
// every 4,000 clocks; the AXI sink is ready on every other clock
longint load_accepted;
longint load_made;

task automatic test_reconfig_load(int traffic_clocks);
  int refused;
  int raced;
  int tm_applied;
  int r_applied;
  longint deadline;
  bring_up(32'h0010_0000);
  memory.mode = AXI_ALTERNATE;
  host_pace   = 16;
  set_time_step(32'hF424_0000);
  traffic.crystal_limit = 16;
  write_tables(16);
  if ($test$plusargs("tables_only")) begin
    start_links();
    for (int k = 0; k < 3; k++) begin
      reg_write(REG_CAL_CTRL, {30'd0, 1'(k % 2), 1'b1});
      commit(2'b01);
      wait_commit_idle(2'b01, 4000);
      write_tables(16);
    end
    drain(flush_timeout * 4);
    finish_and_check();
    return;
  end
  list_class_regs();
  reconfig_stale_timeouts = 1;
  requested_tm = 0;
  requested_r = 0;
  bank_swaps = 0;
  source_switches = 0;
  band_switches = 0;
  links.idle_percent = 40;
  start_links();

  // twenty trigger intervals before the load, so that the adaptive band is in force
  // whenever BAND_MODE is 1
  reconfig_tm_settings(0);
  reconfig_r_settings();
  reg_write(REG_BEAT_SOURCE, 0);
  reg_write(REG_BAND_MODE, 0);
  reg_write(REG_REFRACTORY, 1);
  reg_write(REG_MISSED_LIMIT, 9000);
  reconfig_commit(2'b11, 1);
  wait_commit_idle(2'b11, 4000);
  write_tables(16);
  for (int k = 0; k < 21; k++) begin
    longint trigger_edge;
    rwave_pulse(trigger_edge);
    clocks(int'($urandom_range(900, 600)));
  end

  // full load, R-waves every 2,000 to 4,000 clocks with one in ten missed
  traffic.pair_gap = gap_for(9.6e6 / 16.0);
  traffic.random_gap = gap_for(40.0e6 / 16.0);
  traffic.scatter_gap = gap_for(28.8e6 / 16.0);
  traffic.echo_gap = gap_for(4.0e6 / 16.0);
  traffic.disorder = DISORDER_BOUND;
  traffic.start(local_now());
  rwave_gap_min = 2000;
  rwave_gap_max = 4000;
  rwave_running = 1;
  strays_running = 1;
  refused = 0;
  raced = 0;
  load_accepted = accepted_singles();
  load_made = traffic.singles_made;
  deadline = edge_now() + longint'(traffic_clocks);
  while (edge_now() < deadline) begin
    logic [31:0] status;
    logic [1:0] classes;
    clocks(int'($urandom_range(1000, 50)));
    reg_read(REG_COMMIT_STATUS, status);
    classes = (status[1:0] == 0 && $urandom_range(2) == 0) ? 2'b11 :
        2'($urandom_range(3, 1)) & ~status[1:0];
    if (classes == 0) begin
      bit err;
      // a request for a pending class is refused whole. The class can apply between the
      // status read and the write, and the write is then a new request of its own.
      apb.write(REG_COMMIT, {30'd0, status[1:0]}, err);
      if (err) begin
        refused++;
      end else begin
        raced++;
        if (status[COMMIT_TIME_MARK_BIT]) begin
          record_class(tm_class_regs, 0);
          requested_tm++;
        end
        if (status[COMMIT_RWAVE_BIT]) begin
          record_class(r_class_regs, 0);
          requested_r++;
        end
      end
      continue;
    end
    if (classes[COMMIT_TIME_MARK_BIT]) reconfig_tm_settings($urandom_range(2) == 0);
    if (classes[COMMIT_RWAVE_BIT]) reconfig_r_settings();
    reconfig_commit(classes);
  end
  rwave_running  = 0;
  strays_running = 0;
  $display("singles generated %0d, accepted %0d in %0d clocks: %0.3f a clock offered, %0.3f accepted",
           traffic.singles_made - load_made, accepted_singles() - load_accepted, traffic_clocks,
           real'(traffic.singles_made - load_made) / real'(traffic_clocks),
           real'(accepted_singles() - load_accepted) / real'(traffic_clocks));
  wait_commit_idle(2'b11, 4000);
  drain(flush_timeout * 4);
  finish_and_check();
  check_epoch_structure(tm_applied, r_applied);
  $display("commits requested: %0d time-mark class, %0d R-wave class, %0d refused while pending, %0d accepted after the class applied",
           requested_tm, requested_r, refused, raced);
  // a class applies in the few clocks between the read and the write only now and then
  check(raced <= 2 && raced <= refused, "requests for a pending class refused");
  check(tm_applied == requested_tm && r_applied == requested_r &&
        model.r_commits_applied == requested_r, "every requested commit applied once");
  report_reconfig(tm_applied, r_applied);
endtask

// the COMMIT write of both classes completes at the edge where local time reaches a mark
// and the R-trigger is first sampled high
task automatic test_commit_mark_rwave();
  longint target;
  longint mark;
  bit err;
  bring_up(32'h0004_0000);
  aligned_step();
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  compressed_cardiac(600, 9000);
  commit(2'b10);
  wait_commit_idle(2'b10, 4000);
  rwave_running = 0;
  begin
    longint trigger_edge;
    rwave_pulse(trigger_edge);
  end
  clocks(3000);
  random_tm_settings(1, 0);
  reg_write(REG_GATE_COUNT, 12);
  reg_write(REG_GATE_DELAY, 700);

  // the first edge after a few clocks at which L(n) is a mark time
  target = edge_now() + 40;
  while (model.local_time(target) % MARK_PERIOD != 0) target++;
  mark = model.local_time(target);
  host_enable = 0;
  while (edge_now() < target - 2 || apb.busy) @(posedge clk);
  fork
    apb.write(REG_COMMIT, 32'h3, err);
    begin
      @(posedge clk);
      rtrig <= 1'b1;
      model.add_rtrig(edge_now() + 1);
      check(edge_now() + 1 == target, $sformatf(
            "R-trigger first sampled high at edge %0d, wanted %0d", edge_now() + 1, target));
    end
  join
  host_enable = 1;
  check(!err && apb.last_edge == target, $sformatf(
        "COMMIT completed at edge %0d (PSLVERR %0d), wanted %0d with L = %0d", apb.last_edge, err,
        target, mark));
  clocks(8);
  rtrig <= 1'b0;
  wait_commit_idle(2'b11, 4000);
  for (int k = 0; k < 2; k++) begin
    longint trigger_edge;
    clocks(6000);
    rwave_pulse(trigger_edge);
  end
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.r_commits_applied == 2, $sformatf(
        "%0d R-wave class commits applied in the model", model.r_commits_applied));
endtask

// every horizon is held inside the prompt window of an opener, then one sector falls
// silent there, so the window stays open until the sector is stale; the partners merge
// after the declaration, and the sector rejoins with a single of that window
task automatic test_stale_open_window();
  int silent;
  longint base;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  reg_write(REG_STALE_TIMEOUT, 300);
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_DELAY, DELAY_MIN);
  reg_write(REG_POLICY, POLICY_ALL);
  write_fov(1, 0, 0);
  commit(2'b01);
  traffic_off();
  traffic.disorder = 0;
  links.stale_timeout = 300;
  start_links();
  wait_commit_idle(2'b01, 4000);
  clocks(200);
  silent = N_SECTORS - 1;

  for (int round = 0; round < 3; round++) begin
    // watermarks that put every horizon at base + 500
    base = local_now() + 2_000_000;
    traffic.cap = base + 500 + OFFSET_SPAN + 1;
    traffic.push_single(1, 10 + round, 1500, base);
    traffic.push_single(silent, 15 + round, 1500, base + 300);
    traffic.push_single(0, 20 + round, 1500, base + 700);
    traffic.push_single(2, 30 + round, 1500, base + DELAY_MIN + 900);
    while (local_now() < base + 1_000_000) clocks(1);
    clocks(100);

    // the silent sector keeps the merge at base + 500 until it is stale
    links.silence_from[silent]  = edge_now() + 1;
    links.silence_until[silent] = edge_now() + 1 + 1500 + 400 * round;
    clocks(2);
    traffic.cap = NEVER;
    while (edge_now() < links.silence_until[silent] + 2) clocks(10);

    // after the rejoin: a single of the open window, and a fresh pair
    traffic.push_beat(silent, local_now(), single_beat(50 + round, 1500, base + 1500), 1);
    traffic.push_single(silent, 60 + round, 1500, local_now() + 300_000);
    traffic.push_single(0, 70 + round, 1500, local_now() + 300_500);
    clocks(1500);
  end
  clocks(2000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(links.stale_episodes[silent] == 3 && count_words(WORD_RECOVER) == 3, $sformatf(
        "%0d stale episodes, %0d RECOVER words", links.stale_episodes[silent], count_words(
        WORD_RECOVER)));
  check(model.sector_count[silent][SECTOR_COUNT_STALE_LATE] == 3, $sformatf(
        "STALE_LATE %0d in the model", model.sector_count[silent][SECTOR_COUNT_STALE_LATE]));
  // the partners were held behind the silent sector, so their pairs follow its STALE word
  begin
    int after_stale;
    int delayed_after;
    bit in_episode;
    after_stale = 0;
    delayed_after = 0;
    in_episode = 0;
    foreach (ring_words[k]) begin
      if (ring_words[k][63:56] == {WORD_STALE, 4'(silent)}) in_episode = 1;
      if (ring_words[k][63:56] == {WORD_RECOVER, 4'(silent)}) in_episode = 0;
      if (in_episode && ring_words[k][63:60] == WORD_PROMPT) after_stale++;
      if (in_episode && ring_words[k][63:60] == WORD_DELAYED) delayed_after++;
    end
    check(after_stale >= 6 && delayed_after >= 3, $sformatf(
          "%0d prompts and %0d delayeds between a STALE word and its RECOVER", after_stale,
          delayed_after));
  end
  check(model.prompts >= 9 && model.delayeds >= 3, $sformatf(
        "%0d prompts and %0d delayeds around the stale sector in the model", model.prompts,
        model.delayeds));
endtask

// trigger R-waves inside REFRACTORY and inside RR_SETTLE are ignored and counted
task automatic test_refractory_trigger();
  longint trigger_edge;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  start_links();
  compressed_cardiac(600, 5722);
  reg_write(REG_REFRACTORY, 1500);
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  for (int k = 0; k < 10; k++) begin
    rwave_pulse(trigger_edge);
    case (k % 4)
      // inside REFRACTORY (1,500 coarse units, about 1,570 clocks)
      0: begin
        clocks(int'($urandom_range(1200, 600)));
        rwave_pulse(trigger_edge);
      end
      // inside RR_SETTLE with REFRACTORY at its lowest
      1: begin
        clocks(int'($urandom_range(300, 50)));
        rwave_pulse(trigger_edge);
      end
      default: ;
    endcase
    clocks(int'($urandom_range(7000, 5000)));
    if (k == 4) begin
      reg_write(REG_REFRACTORY, 1);
      commit(2'b10);
    end
  end
  drain(flush_timeout * 4);
  finish_and_check();
  check(model.refractory_count >= 4, $sformatf("%0d R-waves refractory in the model",
                                               model.refractory_count));
endtask

// the adaptive band: intervals of about 15,000 units (bin 0, M = 15,259) with a few at
// 10,000 to 11,500 and 32,000 to 36,000 units that the fixed band accepts and the
// adaptive band of 15 % rejects; the step makes one clock about one unit
task automatic test_adaptive_band();
  longint trigger_edge;
  int beats;
  bring_up(32'h0004_0000);
  set_time_step(STEP_FAST);
  traffic_off();
  links.idle_percent = 5;
  start_links();
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_GATE_DELAY, 2000);
  reg_write(REG_DETECT_LATENCY, 500);
  reg_write(REG_GATE_COUNT, 16);
  reg_write(REG_RR_NOMINAL, 15000);
  reg_write(REG_RR_LOW, 9000);
  reg_write(REG_RR_HIGH, 40000);
  reg_write(REG_MISSED_LIMIT, 50000);
  reg_write(REG_REFRACTORY, 5000);
  reg_write(REG_BAND_MODE, 1);
  reg_write(REG_BAND_PERCENT, {16'd0, 8'd0, 8'd15});
  commit(2'b10);
  wait_commit_idle(2'b10, 2000);
  random_mix(0.05);
  traffic.start(local_now());
  if (!$value$plusargs("beats=%d", beats)) beats = 22;
  for (int k = 0; k < beats; k++) begin
    int gap;
    rwave_pulse(trigger_edge);
    gap = int'($urandom_range(16000, 14500));
    if (k % 7 == 5) gap = int'($urandom_range(11500, 10000));
    if (k % 7 == 6) gap = int'($urandom_range(36000, 32000));
    if (k == 18) begin
      reg_write(REG_BAND_PERCENT, {16'd0, 8'd40, 8'd10});
      commit(2'b10);
    end
    clocks(gap);
  end
  rwave_pulse(trigger_edge);
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();
  begin
    int adaptive;
    adaptive = 0;
    foreach (model.band_low_used[i]) if (model.band_low_used[i] != 9000) adaptive++;
    $display("%0d verdicts with the adaptive band, RR history %0d, %0d rejected", adaptive,
             model.rr_history.size(), model.beat_count[BEAT_COUNT_REJECTED]);
    check(adaptive >= 4 && model.beat_count[BEAT_COUNT_REJECTED] >= 2,
          "the adaptive band decided verdicts in the model and rejected beats");
  end
endtask

// one process per test keeps each test a routine of its own in Verilator
bit test_started = 0;
bit test_found = 0;
bit test_done = 0;

initial begin : run_smoke
  wait (test_started);
  if (test_name == "top_smoke") begin
    test_found = 1;
    test_smoke();
    test_done = 1;
  end
end

initial begin : run_random
  wait (test_started);
  if (test_name == "top_random") begin
    test_found = 1;
    test_random(4, 8000);
    test_done = 1;
  end
end

initial begin : run_default_build
  wait (test_started);
  if (test_name == "top_default_build") begin
    test_found = 1;
    test_random(2, 4000);
    test_done = 1;
  end
end

initial begin : run_throughput
  wait (test_started);
  if (test_name == "top_throughput") begin
    test_found = 1;
    test_throughput(20000);
    test_done = 1;
  end
end

initial begin : run_stress_8ns
  wait (test_started);
  if (test_name == "top_stress_8ns") begin
    test_found = 1;
    test_stress(15000);
    test_done = 1;
  end
end

initial begin : run_commit_tm
  wait (test_started);
  if (test_name == "top_commit_tm") begin
    test_found = 1;
    test_commit_tm(6);
    test_done = 1;
  end
end

initial begin : run_rclass_commit
  wait (test_started);
  if (test_name == "top_rclass_commit") begin
    test_found = 1;
    test_rclass_commit();
    test_done = 1;
  end
end

initial begin : run_same_time
  wait (test_started);
  if (test_name == "top_same_time") begin
    test_found = 1;
    test_same_time();
    test_done = 1;
  end
end

initial begin : run_missed_beats
  wait (test_started);
  if (test_name == "top_missed_beats") begin
    test_found = 1;
    test_missed_beats();
    test_done = 1;
  end
end

initial begin : run_stale_window
  wait (test_started);
  if (test_name == "top_stale_window") begin
    test_found = 1;
    test_stale_window();
    test_done = 1;
  end
end

initial begin : run_wrap
  wait (test_started);
  if (test_name == "top_wrap") begin
    test_found = 1;
    test_wrap();
    test_done = 1;
  end
end

initial begin : run_ring_overflow
  wait (test_started);
  if (test_name == "top_ring_overflow") begin
    test_found = 1;
    test_ring_overflow();
    test_done = 1;
  end
end

initial begin : run_axi_error
  wait (test_started);
  if (test_name == "top_axi_error") begin
    test_found = 1;
    test_axi_error();
    test_done = 1;
  end
end

initial begin : run_reset_mid
  wait (test_started);
  if (test_name == "top_reset_mid") begin
    test_found = 1;
    test_reset_mid();
    test_done = 1;
  end
end

initial begin : run_randinit
  wait (test_started);
  if (test_name == "top_randinit") begin
    test_found = 1;
    test_random(1, 4000);
    test_done = 1;
  end
end

initial begin : run_directed
  wait (test_started);
  if (test_name == "top_directed") begin
    test_found = 1;
    test_directed();
    test_done = 1;
  end
end

initial begin : run_late_commit
  wait (test_started);
  if (test_name == "top_late_commit") begin
    test_found = 1;
    test_late_commit();
    test_done = 1;
  end
end

initial begin : run_tag_settings
  wait (test_started);
  if (test_name == "top_tag_settings") begin
    test_found = 1;
    test_tag_settings();
    test_done = 1;
  end
end

initial begin : run_dma_pause
  wait (test_started);
  if (test_name == "top_dma_pause") begin
    test_found = 1;
    test_dma_pause();
    test_done = 1;
  end
end

initial begin : run_beat_source
  wait (test_started);
  if (test_name == "top_beat_source") begin
    test_found = 1;
    test_beat_source();
    test_done = 1;
  end
end

initial begin : run_table_access
  wait (test_started);
  if (test_name == "top_table_access") begin
    test_found = 1;
    test_table_access();
    test_done = 1;
  end
end

initial begin : run_epoch_order
  wait (test_started);
  if (test_name == "top_epoch_order") begin
    test_found = 1;
    test_epoch_order();
    test_done = 1;
  end
end

initial begin : run_registers
  wait (test_started);
  if (test_name == "top_registers") begin
    test_found = 1;
    test_registers();
    test_done = 1;
  end
end

initial begin : run_stale_commit
  wait (test_started);
  if (test_name == "top_stale_commit") begin
    test_found = 1;
    test_stale_commit();
    test_done = 1;
  end
end

initial begin : response_monitor
  forever begin
    @(negedge clk);
    if (response_watch && responses_done_edge < 0 && memory.outstanding == 0)
      responses_done_edge = edge_now() - 1;
  end
end

// later tests after every earlier process, so that those keep their random streams
initial begin : run_reconfig_load
  wait (test_started);
  if (test_name == "top_reconfig_load") begin
    test_found = 1;
    test_reconfig_load(traffic_clocks_arg(60000));
    test_done = 1;
  end
end

initial begin : run_commit_mark_rwave
  wait (test_started);
  if (test_name == "top_commit_mark_rwave") begin
    test_found = 1;
    test_commit_mark_rwave();
    test_done = 1;
  end
end

initial begin : run_stale_open_window
  wait (test_started);
  if (test_name == "top_stale_open_window") begin
    test_found = 1;
    test_stale_open_window();
    test_done = 1;
  end
end

initial begin : run_wrap_window
  wait (test_started);
  if (test_name == "top_wrap_window") begin
    test_found = 1;
    test_wrap(1);
    test_done = 1;
  end
end

initial begin : run_refractory_trigger
  wait (test_started);
  if (test_name == "top_refractory_trigger") begin
    test_found = 1;
    test_refractory_trigger();
    test_done = 1;
  end
end

initial begin : run_adaptive_band
  wait (test_started);
  if (test_name == "top_adaptive_band") begin
    test_found = 1;
    test_adaptive_band();
    test_done = 1;
  end
end

initial begin : run_sweep
  wait (test_started);
  if (test_name == "top_sweep") begin
    test_found = 1;
    test_random(3, 6000);
    test_done = 1;
  end
end

initial begin : run_missed_close_mark
  wait (test_started);
  if (test_name == "top_missed_close_mark") begin
    test_found = 1;
    test_missed_close_mark();
    test_done = 1;
  end
end

// Old-epoch delayed windows are still open when the new epoch's prompts fill the hold.
// The old singles are spaced wider than W and no single falls in their delayed windows,
// so closing them loses no pair and the list-mode still equals the model.
task automatic test_hold_closed();
  longint mark;
  longint cluster;
  int old_singles;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  traffic_off();
  traffic.disorder = 0;
  start_links();

  // old epoch with the longest delay
  reg_write(REG_WINDOW, WINDOW_MAX);
  reg_write(REG_DELAY, DELAY_MAX);
  write_fov(1, 0, 0);
  commit(2'b01);
  wait_commit_idle(2'b01, 4000);

  // the new epoch, applied at the flagged mark
  reg_write(REG_DELAY, DELAY_MIN);
  commit(2'b01);
  mark = model.first_mark_after(apb.last_edge);

  // Local time is slowed to 256 LSBs a clock just before the mark. At the fast step the
  // horizon passes the old windows within a clock of the new singles, before the
  // enumerators have made 64 new-epoch pairs, and the hold never fills.
  while (local_now() < mark - 400_000) clocks(1);
  set_time_step(32'h0100_0000);
  check(local_now() < mark - 20_000 - traffic.latency, "local time slowed before the old singles");

  old_singles = 6;
  for (int k = 0; k < old_singles; k++)
    traffic.push_single(k % N_SECTORS, 10 + k, 1500, mark - 20_000 + 2500 * k);

  // four groups of 8 singles within 1400 LSBs, 28 prompts each, all before the old
  // windows open at mark + 44000
  for (int group = 0; group < 4; group++) begin
    cluster = mark + 1000 + 4000 * group;
    for (int k = 0; k < 8; k++) begin
      traffic.push_single((group + k) % N_SECTORS, 100 + 8 * group + k, 1500, cluster + 200 * k);
    end
  end

  wait_commit_idle(2'b01, 4000);
  clocks(3000);
  set_time_step(32'hF424_0000);
  drain(flush_timeout * 4);
  hold_closed_expected = old_singles;
  finish_and_check();
endtask

initial begin : run_hold_closed
  wait (test_started);
  if (test_name == "top_hold_closed") begin
    test_found = 1;
    test_hold_closed();
    test_done = 1;
  end
end

// declared after every earlier test process, so that their random streams stay as they were
initial begin : run_narrow_w
  wait (test_started);
  if (test_name == "top_narrow_w") begin
    test_found = 1;
    test_narrow_w(POLICY_ALL, 0);
    test_done = 1;
  end
end

initial begin : run_narrow_w_best
  wait (test_started);
  if (test_name == "top_narrow_w_best") begin
    test_found = 1;
    test_narrow_w(POLICY_BEST, 0);
    test_done = 1;
  end
end

initial begin : run_narrow_w_delayed
  wait (test_started);
  if (test_name == "top_narrow_w_delayed") begin
    test_found = 1;
    test_narrow_w(POLICY_ALL, 1);
    test_done = 1;
  end
end

// tests of the list-mode under DMA errors, ring limits and short resets
`include "tb_top_dma_tests.svh"

// tests of stream order: stale markers and beat records placed ahead of coincidences
`include "tb_top_stream_tests.svh"

// tests of beat records and R-wave class markers around flagged marks and rejoins
`include "tb_top_mark_tests.svh"

// tests of beat records held for a flagged time mark
`include "tb_top_hold_tests.svh"
