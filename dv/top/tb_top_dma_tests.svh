// ring offset of a word read by the host, for a ring written from offset 0 without a pause
function automatic logic [31:0] ring_offset(int k);
  return 32'((64'(k) * 8) % 64'(ring_size));
endfunction

// loss markers and NULL fill in the ring, and the marker sums against the DROP counters
task automatic check_dma_markers(output int markers);
  longint sum[3];
  longint counter[3];
  int padded;
  int pads;
  int bad_structure;
  int crossing;
  int bad_null;
  markers = 0;
  padded = 0;
  pads = 0;
  bad_structure = 0;
  crossing = 0;
  bad_null = 0;
  foreach (sum[c]) sum[c] = 0;

  foreach (ring_words[k]) begin
    logic [63:0] word;
    logic [31:0] offset;
    word   = ring_words[k];
    offset = ring_offset(k);

    // three words of causes 8, 9 and 10, none across a 256-byte boundary
    if (word[63:56] == {WORD_LOSS, LOSS_DMA_PROMPT}) begin
      markers++;
      if (k + 2 >= ring_words.size() ||
          ring_words[k+1][63:56] != {WORD_LOSS, LOSS_DMA_DELAYED} ||
          ring_words[k+2][63:56] != {WORD_LOSS, LOSS_DMA_OTHER}) begin
        bad_structure++;
        if (bad_structure <= 3) begin
          $display("loss marker at ring word %0d (offset %h) is not whole", k, offset);
          show_context("ring", ring_words, k);
        end
      end else begin
        sum[0] += longint'(ring_words[k][31:0]);
        sum[1] += longint'(ring_words[k+1][31:0]);
        sum[2] += longint'(ring_words[k+2][31:0]);
      end
      if (offset[7:0] > 8'd232) begin
        crossing++;
        if (crossing <= 3) $display("loss marker at offset %h crosses a 256-byte boundary", offset);
      end
      if (offset[7:0] == 0 && k > 0 && ring_words[k-1][63:60] == WORD_NULL) padded++;
    end else if (word[63:56] == {WORD_LOSS, LOSS_DMA_DELAYED}) begin
      if (k < 1 || ring_words[k-1][63:56] != {WORD_LOSS, LOSS_DMA_PROMPT}) bad_structure++;
    end else if (word[63:56] == {WORD_LOSS, LOSS_DMA_OTHER}) begin
      if (k < 2 || ring_words[k-2][63:56] != {WORD_LOSS, LOSS_DMA_PROMPT}) bad_structure++;
    end

    // NULL only completes a flushed beat or leads a marker up to a 256-byte boundary
    if (word == 64'd0) begin
      bit fill;
      bit lead;
      fill = offset[3:0] == 4'd8 && k > 0 && ring_words[k-1] != 64'd0;
      lead = 0;
      if (offset[7:0] >= 8'd240) begin
        int next;
        next = k + 1;
        while (next < ring_words.size() && ring_words[next] == 64'd0) next++;
        if (next < ring_words.size()) begin
          logic [31:0] next_offset;
          next_offset = ring_offset(next);
          lead = next_offset[7:0] == 0 && ring_words[next][63:56] == {WORD_LOSS, LOSS_DMA_PROMPT};
        end
      end
      if (fill) pads++;
      if (!fill && !lead) begin
        bad_null++;
        if (bad_null <= 3) begin
          $display("NULL word at ring word %0d (offset %h) neither fills a beat nor leads a marker",
                   k, offset);
          show_context("ring", ring_words, k);
        end
      end
    end else if (word[63:60] == WORD_NULL) begin
      bad_null++;
    end
  end

  read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_PROMPTS, counter[0]);
  read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_DELAYEDS, counter[1]);
  read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_OTHER, counter[2]);
  $display("loss markers %0d (%0d led by NULL to a boundary), fill NULL words %0d", markers, padded,
           pads);
  $display("marker sums %0d prompts, %0d delayeds, %0d other; DROP counters %0d, %0d, %0d",
           sum[0], sum[1], sum[2], counter[0], counter[1], counter[2]);
  check(bad_structure == 0, $sformatf("%0d loss markers not three words of causes 8, 9, 10",
                                      bad_structure));
  check(crossing == 0, $sformatf("%0d loss markers across a 256-byte boundary", crossing));
  check(bad_null == 0, $sformatf("%0d NULL words out of place", bad_null));
  check(sum[0] == counter[0] && sum[1] == counter[1] && sum[2] == counter[2], $sformatf(
        "marker sums %0d/%0d/%0d equal DROP_PROMPTS/DROP_DELAYEDS/DROP_OTHER %0d/%0d/%0d",
        sum[0], sum[1], sum[2], counter[0], counter[1], counter[2]));
  check(markers > 0, "loss markers in the ring");
endtask

// first word of a logged burst that is not NULL
function automatic logic [63:0] burst_lead_word(int burst);
  int last;
  last = burst + 1 < memory.log_first.size() ? memory.log_first[burst+1] : memory.log_word.size();
  for (int i = memory.log_first[burst]; i < last; i++)
    if (memory.log_word[i] != 64'd0) return memory.log_word[i];
  return 64'd0;
endfunction

// the first SLVERR stops the writer, and the first burst after the RESTART, which opens
// with the loss marker, fails as well; the next marker must carry both stretches
task automatic test_dma_marker_lost();
  longint marker_burst;
  int found;
  int markers;
  bring_up(32'h0000_2000);
  set_time_step(32'h7A12_0000);
  memory.response_delay_min = 3;
  memory.response_delay_max = 3;
  memory.log_bursts = 1;
  drop_mode = DROP_GAP;
  traffic_off();
  traffic.pair_gap = gap_for(600.0e3);
  traffic.random_gap = gap_for(1.2e6);
  traffic.disorder = DISORDER_BOUND;
  traffic.start(local_now());
  start_links();
  clocks(2000);

  memory.error_burst = memory.bursts;
  wait_dma_error();
  $display("first error on burst %0d at edge %0d", memory.error_burst, edge_now());
  clocks(300);
  check(memory.outstanding == 0, "every response back before the RESTART");
  marker_burst = memory.bursts;
  memory.error_burst = marker_burst;
  reg_write(REG_DMA_CTRL, 3);
  wait (memory.errors_sent >= 2);
  wait_dma_error();
  $display("second error on burst %0d at edge %0d", marker_burst, edge_now());

  // the failed burst must have opened with the marker
  found = -1;
  foreach (memory.log_index[b]) if (memory.log_index[b] == marker_burst) found = b;
  check(found >= 0, $sformatf("burst %0d logged", marker_burst));
  if (found >= 0) begin
    logic [63:0] lead;
    lead = burst_lead_word(found);
    check(memory.log_resp[found] != 2'd0 && lead[63:56] == {WORD_LOSS, LOSS_DMA_PROMPT},
          $sformatf("the failed burst after the RESTART opens with the loss marker (%s)",
                    word_text(lead)));
  end

  clocks(300);
  restart_dma(0);
  clocks(1000);
  drain(flush_timeout * 4);

  // no marker reached memory between the two stretches, so they form one gap
  dma_gaps = 1;
  finish_and_check();
  check_dma_markers(markers);
endtask

// restarts after the errors aimed at loss markers
bit marker_restarts = 0;
bit marker_arm = 0;
bit marker_restarting = 0;
int marker_errors_handled = 0;

initial begin : marker_restarter
  forever begin
    @(posedge clk);
    if (marker_restarts && memory.errors_sent > marker_errors_handled) begin
      marker_restarting = 1;
      wait_dma_error();
      wait (memory.outstanding == 0);
      clocks(4);
      marker_errors_handled = int'(memory.errors_sent);
      restart_dma(0);
      memory.marker_error_armed = marker_arm;
      marker_restarting = 0;
    end
  end
end

// logged bursts: errors on bursts with marker words, bursts that open inside a marker,
// and markers that reach a 256-byte boundary
int marker_hits;
int split_starts;
int boundary_cases;

function automatic void scan_burst_log();
  marker_hits = 0;
  split_starts = 0;
  boundary_cases = 0;
  foreach (memory.log_first[b]) begin
    int last;
    bit holds;
    logic [63:0] first;
    last = b + 1 < memory.log_first.size() ? memory.log_first[b+1] : memory.log_word.size();
    first = memory.log_word[memory.log_first[b]];
    if (first[63:56] == {WORD_LOSS, LOSS_DMA_DELAYED} || first[63:56] == {WORD_LOSS, LOSS_DMA_OTHER})
      split_starts++;
    holds = 0;
    for (int i = memory.log_first[b]; i < last; i++) begin
      logic [63:0] word;
      logic [63:0] offset;
      word = memory.log_word[i];
      offset = memory.log_addr[i] - RING_BASE;
      if (word[63:60] == WORD_LOSS && word[59:56] >= LOSS_DMA_PROMPT) holds = 1;
      if (word[63:56] == {WORD_LOSS, LOSS_DMA_PROMPT}) begin
        if (offset[7:0] > 8'd232) boundary_cases++;
        else if (offset[7:0] == 0 && i > 0 && memory.log_word[i-1] == 64'd0 &&
                 memory.log_addr[i-1] == memory.log_addr[i] - 8)
          boundary_cases++;
      end
    end
    if (holds && memory.log_resp[b] != 2'd0) marker_hits++;
  end
endfunction

// a full ring makes markers, and SLVERR falls on bursts that open inside a marker or
// hold one; markers must stay whole, stay inside 256 bytes and add up to the counters
task automatic test_dma_marker_split();
  int rounds;
  int markers;
  logic [31:0] status;
  bring_up(32'h0000_0400);
  set_time_step(32'hF424_0000);
  memory.response_delay_min = 2;
  memory.response_delay_max = 8;
  memory.log_bursts = 1;
  memory.marker_error_percent = 35;
  drop_mode = DROP_GAP;
  ring_full_gaps = 1;
  host_pace = 16;
  random_mix(2.0);
  traffic.start(local_now());
  start_links();
  clocks(1000);

  marker_errors_handled = 0;
  marker_restarts = 1;
  marker_arm = 1;
  memory.marker_error_armed = 1;
  for (rounds = 0; rounds < 60; rounds++) begin
    host_enable = 0;
    clocks(int'($urandom_range(700, 200)));
    host_enable = 1;
    clocks(int'($urandom_range(400, 150)));
    scan_burst_log();
    if (rounds >= 10 && boundary_cases >= 3 && marker_hits >= 6) break;
  end

  // settle the last error before the flush
  marker_arm = 0;
  memory.marker_error_armed = 0;
  clocks(200);
  while (memory.errors_sent > marker_errors_handled || marker_restarting) clocks(50);
  marker_restarts = 0;
  reg_read(REG_DMA_STATUS, status);
  check(!status[DMA_STATUS_ERROR_BIT], $sformatf("DMA_STATUS %h before the flush", status));
  clocks(1000);
  drain(flush_timeout * 4);
  finish_and_check();
  check_dma_markers(markers);

  scan_burst_log();
  $display("host pauses %0d, bursts %0d, error responses %0d (%0d on marker words)", rounds + 1,
           memory.log_first.size(), marker_errors_handled, marker_hits);
  $display("markers at a 256-byte boundary %0d, bursts opening inside a marker %0d",
           boundary_cases, split_starts);
  check(marker_hits >= 4, $sformatf("%0d error responses on bursts with marker words", marker_hits));
  check(boundary_cases >= 1, "a marker reached a 256-byte boundary");
  check(split_starts == 0, $sformatf("%0d bursts open inside a loss marker", split_starts));
endtask

// RING_SIZE, RD_PTR and RING_SIZE again while the writer is disabled, with RD_PTR at or
// above the last size, then the writer from offset 0
task automatic test_ring_pointer_writes();
  logic [31:0] status;
  logic [31:0] value;
  wait (rst_n === 1'b1);
  clocks(4);
  reg_read(REG_DMA_STATUS, status);
  check(status[DMA_STATUS_IDLE_BIT] && !status[DMA_STATUS_ERROR_BIT], $sformatf(
        "DMA_STATUS %h after reset", status));
  reg_write(REG_RING_SIZE, 32'h0000_2000);
  reg_write(REG_RD_PTR, 32'h0000_1000);
  reg_write(REG_RING_SIZE, 32'h0000_0400);
  $display("RING_SIZE 8192, RD_PTR 4096, RING_SIZE 1024 written by edge %0d", apb.last_edge);
  clocks(20);
  reg_read(REG_RING_SIZE, value);
  check(value == 32'h0000_0400, $sformatf("RING_SIZE %h", value));
  reg_read(REG_RD_PTR, value);
  check(value == 32'h0000_1000, $sformatf("RD_PTR %h", value));
  reg_read(REG_DMA_STATUS, status);
  check(status[DMA_STATUS_IDLE_BIT], $sformatf("DMA_STATUS %h while disabled", status));

  setup_dma(32'h0000_0400);
  set_time_step(32'hF424_0000);
  host_pace = 16;
  random_mix(0.5);
  traffic.start(local_now());
  start_links();
  clocks(4000);
  drain(flush_timeout * 4);
  finish_and_check();
  check(words_compared > 0, "list-mode written after the pointer writes");
endtask

// reset low for exactly one clock in mid-traffic, then every port in the first cycle after it
task automatic test_reset_one_clock();
  logic [31:0] data;
  bit err;
  longint reset_edge;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(2.0);
  traffic.start(local_now());
  start_links();
  clocks(5000);

  // an APB transfer cut by the reset would end unanswered, so the bus is idle first
  host_enable = 0;
  while (apb.busy) @(posedge clk);
  @(posedge clk);
  reset_edge = edge_now();
  test_rst_n <= 1'b0;
  @(posedge clk);
  check(rst_n === 1'b0, "reset sampled low");
  model.clear();
  traffic = new(N_SECTORS);
  traffic.crystal_limit = N_CRYSTALS;
  ring_words.delete();
  ring_edges.delete();
  links.clear_counts();
  for (int s = 0; s < N_SECTORS; s++) traffic.push_beat(s, -1, idle_beat(0), 0);
  links.prime = 1;
  test_rst_n <= 1'b1;
  $display("reset low for one clock after edge %0d", reset_edge);
  apb.read(REG_ID, data, err);
  check(apb.last_edge == 1, $sformatf("APB access after reset completed at edge %0d", apb.last_edge
        ));
  check(!err && data == ID_VALUE, "ID read in the first cycle after reset");
  clocks(2);
  check(links.first_accept_edge == 1, $sformatf(
        "first beat after reset accepted at edge %0d", links.first_accept_edge));
  links.prime = 0;
  reg_read(REG_DMA_STATUS, data);
  check(data == 32'h2, $sformatf("DMA_STATUS %h after reset", data));
  setup_dma(32'h0004_0000);
  set_time_step(32'hF424_0000);
  random_mix(1.0);
  traffic.start(local_now());
  clocks(6000);
  drain(flush_timeout * 4);
  finish_and_check();
endtask

initial begin : run_dma_marker_lost
  wait (test_started);
  if (test_name == "top_dma_marker_lost") begin
    test_found = 1;
    test_dma_marker_lost();
    test_done = 1;
  end
end

initial begin : run_dma_marker_split
  wait (test_started);
  if (test_name == "top_dma_marker_split") begin
    test_found = 1;
    test_dma_marker_split();
    test_done = 1;
  end
end

initial begin : run_ring_pointer_writes
  wait (test_started);
  if (test_name == "top_ring_pointer_writes") begin
    test_found = 1;
    test_ring_pointer_writes();
    test_done = 1;
  end
end

initial begin : run_reset_one_clock
  wait (test_started);
  if (test_name == "top_reset_one_clock" || test_name == "top_reset_one_clock_full") begin
    test_found = 1;
    test_reset_one_clock();
    test_done = 1;
  end
end
