// Testbench of pcp_dma_writer. The scenario is chosen with +test=NAME.
// The host model reads the ring up to WR_PTR and checks the words against the
// words taken at the input port, by the ring rules of the interface document.
module tb_pcp_dma_writer;
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  localparam int unsigned MAX_CYCLES = 300000;
  localparam int unsigned RESERVE_SLOP = 32;

  logic clk;
  logic rst_base_n;
  logic rst_tb_n = 1'b1;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_base_n)
  );

  assign rst_n = rst_base_n && rst_tb_n;

  // dut
  logic [1:0][63:0] words;
  logic [1:0] word_valid = '0;
  logic word_ready;
  logic [3:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic enable = 1'b0;
  logic restart = 1'b0;
  logic [63:0] ring_base = '0;
  logic [31:0] ring_size = 32'd4096;
  logic [31:0] rd_ptr = '0;
  logic [31:0] watermark = '0;
  logic [31:0] flush_timeout = 32'd64;
  logic [31:0] wr_ptr;
  logic [31:0] fill;
  logic error;
  logic error_event;
  logic idle;
  logic watermark_hit;
  logic [3:0][31:0] counts;

  pcp_dma_writer dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_words        (words),
      .i_word_valid   (word_valid),
      .o_word_ready   (word_ready),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awlock   (awlock),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awqos    (awqos),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_enable       (enable),
      .i_restart      (restart),
      .i_ring_base    (ring_base),
      .i_ring_size    (ring_size),
      .i_rd_ptr       (rd_ptr),
      .i_watermark    (watermark),
      .i_flush_timeout(flush_timeout),
      .o_wr_ptr       (wr_ptr),
      .o_fill         (fill),
      .o_error        (error),
      .o_error_event  (error_event),
      .o_idle         (idle),
      .o_watermark_hit(watermark_hit),
      .o_counts       (counts)
  );

  pcp_axi_mem #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (awlock),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awqos  (awqos),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  longint unsigned cycle = 0;
  always @(posedge clk) cycle++;

  // word classes as the interface document defines them
  typedef enum int {
    C_PROMPT  = 0,
    C_DELAYED = 1,
    C_OTHER   = 2
  } class_e;

  function automatic class_e class_of(logic [63:0] word);
    case (word[63:60])
      4'd1: return C_PROMPT;
      4'd2: return C_DELAYED;
      default: return C_OTHER;
    endcase
  endfunction

  function automatic bit is_dma_loss(logic [63:0] word, int cause);
    return word[63:60] == 4'd10 && word[59:56] == 4'(cause);
  endfunction

  // stimulus words, unique through a sequence number
  int unsigned seq = 1;
  int unsigned coinc_pct = 60;

  function automatic logic [63:0] make_word();
    logic [ 3:0] word_type;
    logic [27:0] payload;
    payload = 28'($urandom());
    if ($urandom_range(0, 99) < coinc_pct) begin
      word_type = 4'($urandom_range(1, 2));
    end else begin
      word_type = 4'($urandom_range(3, 10));
      // upstream loss words carry causes below the writer's own
      if (word_type == 4'd10) payload[27] = 1'b0;
    end
    seq++;
    return {word_type, payload, seq};
  endfunction

  // source
  logic [63:0] to_send[$];
  logic [63:0] taken[$];
  int unsigned src_pct = 100;
  int unsigned lane1_pct = 90;
  longint unsigned n_taken = 0;
  longint unsigned taken_class[3] = '{0, 0, 0};
  bit pair_taken = 1'b0;

  always @(posedge clk) begin
    pair_taken = 1'b0;
    if (rst_n && word_valid[0] && word_ready) begin
      pair_taken = 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (word_valid[lane]) begin
          taken.push_back(words[lane]);
          taken_class[class_of(words[lane])]++;
          n_taken++;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else if (word_valid[0] == 1'b0 || pair_taken) begin
      word_valid <= '0;
      if (to_send.size() != 0 && $urandom_range(0, 99) < src_pct) begin
        words[0]   <= to_send.pop_front();
        words[1]   <= '0;
        word_valid <= 2'b01;
        if (to_send.size() != 0 && $urandom_range(0, 99) < lane1_pct) begin
          words[1]   <= to_send.pop_front();
          word_valid <= 2'b11;
        end
      end
    end
  end

  task automatic queue_words(int unsigned n);
    repeat (n) to_send.push_back(make_word());
  endtask

  // host: absolute byte positions since the writer started at offset 0
  longint unsigned abs_rd = 0;
  longint unsigned abs_wr = 0;
  longint unsigned abs_issue = 0;
  logic [31:0] wr_seen = '0;
  bit host_on = 1'b1;
  int unsigned host_min = 10;
  int unsigned host_max = 40;
  int unsigned host_chunk = 0;
  int unsigned host_wait = 0;
  longint unsigned n_read = 0;
  longint unsigned n_null = 0;
  logic [31:0] rd_history[4] = '{default: '0};
  // host read position when the burst of each beat was issued
  longint unsigned issue_rd[longint unsigned];

  function automatic longint unsigned ring_delta(logic [31:0] to, logic [31:0] from);
    return (to >= from) ? longint'(to - from) : longint'(to) + ring_size - from;
  endfunction

  task automatic host_reset();
    abs_rd = 0;
    abs_wr = 0;
    abs_issue = 0;
    wr_seen = '0;
    null_run = 1'b0;
    block_pad_seen = 1'b0;
    issue_rd.delete();
    rd_ptr <= '0;
  endtask

  // walk of the ring words against the words taken
  longint unsigned n_matched = 0;
  longint unsigned n_markers = 0;
  longint unsigned skipped_total[3] = '{0, 0, 0};
  logic [31:0] marker_counts[3];
  int marker_stage = 0;
  bit marker_seen = 1'b0;
  longint unsigned marker_pos = 0;
  int unsigned walk_errors = 0;
  // counts of the markers since the last stream word, and of every marker read
  longint unsigned carried[3] = '{0, 0, 0};
  longint unsigned ring_marker_total[3] = '{0, 0, 0};
  // words of markers lost in failed bursts, counted as other words by a later marker
  longint unsigned lost_marker_words = 0;
  // NULL words just read, and where the first of them lies
  bit null_run = 1'b0;
  bit block_pad_seen = 1'b0;
  longint unsigned null_run_start = 0;
  longint unsigned word_origin = 0;

  typedef struct {
    longint unsigned count;
    logic [31:0]     rd;
  } drop_event_t;
  drop_event_t drop_events[$];

  // a ring check; after ten failures only the count goes on
  task automatic walk_check(bit ok, string what);
    if (ok) begin
      n_checks++;
    end else begin
      walk_errors++;
      if (walk_errors <= 10) check(1'b0, what);
      else n_errors++;
    end
  endtask

  task automatic walk_error(string what);
    walk_check(1'b0, what);
  endtask

  task automatic check_drops_near_full(longint unsigned pos, longint unsigned dropped);
    longint unsigned left;
    longint unsigned used;
    left = dropped;
    while (left != 0 && drop_events.size() != 0) begin
      drop_event_t event_now;
      event_now = drop_events.pop_front();
      used = ring_delta(32'(pos % ring_size), event_now.rd);
      walk_check(used + RING_RESERVE_BYTES + 32 + RESERVE_SLOP >= ring_size, $sformatf(
                 "coincidence dropped with %0d of %0d bytes in use", used, ring_size));
      left = (event_now.count > left) ? 0 : left - event_now.count;
    end
  endtask

  task automatic walk_word(logic [63:0] word, longint unsigned pos);
    longint unsigned skipped[3];
    if (marker_stage == 1 || marker_stage == 2) begin
      walk_check(is_dma_loss(word, 8 + marker_stage), $sformatf(
                 "word %h at %0d breaks a DMA loss marker", word, pos));
      marker_counts[marker_stage] = word[31:0];
      marker_stage = (marker_stage + 1) % 3;
      if (marker_stage == 0) begin
        marker_seen = 1'b1;
        n_markers++;
        for (int c = 0; c < 3; c++) begin
          carried[c] += marker_counts[c];
          ring_marker_total[c] += marker_counts[c];
        end
        // drops under a write error are not tied to the fill level
        if (mem.n_errors_given == 0) begin
          check_drops_near_full(marker_pos, marker_counts[0] + marker_counts[1]);
        end
      end
      return;
    end
    if (is_dma_loss(word, 8)) begin
      // a restart marker can follow a marker whose later words were lost
      walk_check(!marker_seen || mem.n_errors_given != 0,
                 "two DMA loss markers without a word between them");
      walk_check(pos % 256 < 240, $sformatf(
                 "DMA loss marker at %0d crosses a 256-byte boundary", pos));
      marker_counts[0] = word[31:0];
      marker_stage = 1;
      marker_pos = word_origin;
      return;
    end
    if (word[63:60] == 4'd10 && word[59:56] >= 4'd9) begin
      walk_error($sformatf("stray DMA loss word %h", word));
      return;
    end
    skipped = '{0, 0, 0};
    while (taken.size() != 0 && taken[0] != word) begin
      skipped[class_of(taken[0])]++;
      void'(taken.pop_front());
    end
    walk_check(taken.size() != 0, $sformatf(
               "ring word %h at %0d was never taken (or is out of order)", word, pos));
    if (taken.size() == 0) return;
    void'(taken.pop_front());
    n_matched++;
    for (int c = 0; c < 3; c++) begin
      skipped_total[c] += skipped[c];
    end
    check_carried(skipped, $sformatf("before word %h", word));
    marker_seen = 1'b0;
    carried = '{0, 0, 0};
  endtask

  // The markers since the last word count the words missing before the next
  // one. Beyond those, they count three other words for each marker lost in a
  // failed burst.
  task automatic check_carried(longint unsigned missing[3], string where);
    longint unsigned lost_words;
    for (int c = 0; c < 2; c++) begin
      walk_check(
          missing[c] == carried[c], $sformatf(
          "%0s: %0d words of class %0d missing, markers say %0d", where, missing[c], c, carried[c]
          ));
    end
    lost_words = carried[2] - missing[2];
    walk_check(
        carried[2] >= missing[2] && lost_words % 3 == 0 &&
               (lost_words == 0 || mem.n_errors_given != 0),
        $sformatf("%0s: %0d other words missing, markers say %0d", where, missing[2], carried[2]));
    if (carried[2] >= missing[2]) lost_marker_words += lost_words;
  endtask

  task automatic host_read();
    longint unsigned limit;
    limit = abs_wr;
    if (host_chunk != 0 && limit > abs_rd + host_chunk) limit = abs_rd + host_chunk;
    while (abs_rd < limit) begin
      logic [63:0] word;
      longint unsigned offset;
      offset = abs_rd % ring_size;
      word   = mem.read_word(ring_base + offset);
      if (word == '0) begin
        // a beat of two NULL words only fills a block ahead of a marker
        n_null++;
        if (offset % 16 == 0) begin
          walk_check(offset % 256 == 240, $sformatf(
                     "NULL word in the lower half of a beat at %0d", offset));
          block_pad_seen = 1'b1;
        end
        if (!null_run) null_run_start = abs_rd;
        null_run = 1'b1;
      end else begin
        if (block_pad_seen) begin
          walk_check(is_dma_loss(word, 8) && offset % 256 == 0, $sformatf(
                     "NULL beat at the block end before %0d not followed by a marker", offset));
        end
        // a marker after fill took the place of the fill
        word_origin = (null_run && offset % 256 == 0) ? null_run_start : abs_rd;
        null_run = 1'b0;
        block_pad_seen = 1'b0;
        // the word was taken no later than its burst was issued, when the host had read less
        if (issue_rd.exists(abs_rd / 16)) begin
          longint unsigned used;
          longint unsigned reserve;
          used = abs_rd - issue_rd[abs_rd/16];
          reserve = (class_of(word) == C_OTHER) ? 0 : RING_RESERVE_BYTES;
          walk_check(used + reserve + 24 <= ring_size, $sformatf(
                     "word %h at %0d taken with %0d bytes in use", word, abs_rd, used));
        end
        walk_word(word, abs_rd);
        n_read++;
      end
      if (abs_rd % 16 == 8) issue_rd.delete(abs_rd / 16);
      abs_rd += 8;
    end
    rd_ptr <= 32'(abs_rd % ring_size);
  endtask

  // pointer tracking, address order and overrun
  longint unsigned last_drop_total = 0;
  logic error_before = 1'b0;
  longint unsigned n_bursts_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned drop_total;
      if (wr_ptr != wr_seen) begin
        abs_wr += ring_delta(wr_ptr, wr_seen);
        wr_seen = wr_ptr;
      end
      // a restart writes again from WR_PTR
      if (error_before && !error) abs_issue = abs_wr;
      if (awvalid && awready) begin
        longint unsigned bytes;
        bytes = (awlen + 1) * 16;
        walk_check(awaddr == ring_base + (abs_issue % ring_size), $sformatf(
                   "burst at %h, expected ring offset %0h", awaddr, abs_issue % ring_size));
        walk_check(abs_issue + bytes <= abs_rd + ring_size - 8, $sformatf(
                   "burst at ring offset %0h overruns unread data (read to %0d)",
                   abs_issue % ring_size,
                   abs_rd
                   ));
        for (longint unsigned beat = 0; beat < bytes / 16; beat++) begin
          issue_rd[abs_issue/16+beat] = abs_rd;
        end
        abs_issue += bytes;
        n_bursts_checked++;
      end
      drop_total = counts[0] + counts[1];
      // counts move a clock after the decision, so error drops are told apart one clock late
      if (drop_total != last_drop_total && !error && !error_before) begin
        drop_events.push_back('{drop_total - last_drop_total, rd_history[2]});
      end
      last_drop_total = drop_total;
      error_before = error;
      rd_history = '{rd_ptr, rd_history[0], rd_history[1], rd_history[2]};
      if (host_on) begin
        if (host_wait == 0) begin
          host_read();
          host_wait = $urandom_range(host_min, host_max);
        end else begin
          host_wait--;
        end
      end
    end else begin
      last_drop_total = 0;
    end
  end

  task automatic set_host(int unsigned min_wait, int unsigned max_wait);
    host_min  = min_wait;
    host_max  = max_wait;
    host_wait = 0;
  endtask

  task automatic set_ready(int unsigned aw, int unsigned w, int unsigned b, bit alternate);
    mem.aw_ready_pct = aw;
    mem.w_ready_pct  = w;
    mem.b_valid_pct  = b;
    mem.aw_alternate = alternate;
    mem.w_alternate  = alternate;
    mem.b_alternate  = alternate;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // the host clears RD_PTR before ENABLE and starts over at offset 0 once WR_PTR is 0
  task automatic start_writer();
    @(negedge clk);
    rd_ptr = '0;
    @(negedge clk);
    enable = 1'b1;
    @(negedge clk);
    host_reset();
  endtask

  task automatic wait_sent();
    while (to_send.size() != 0 || word_valid[0]) @(posedge clk);
  endtask

  // stop intake, flush, and read everything up to WR_PTR
  task automatic stop_writer(int unsigned max_wait);
    int unsigned waited;
    wait_sent();
    @(negedge clk);
    enable = 1'b0;
    waited = 0;
    @(posedge clk);
    while (!idle && waited < max_wait) begin
      @(posedge clk);
      waited++;
    end
    check(idle, "writer idle after ENABLE is cleared");
    wait_cycles(4);
    host_read();
    wait_cycles(2);
  endtask

  // every taken word is written, or dropped under a marker
  task automatic final_stream_checks();
    longint unsigned rest[3];
    rest = '{0, 0, 0};
    foreach (taken[i]) rest[class_of(taken[i])]++;
    check(marker_stage == 0, "ring ends inside a DMA loss marker");
    if (marker_seen) begin
      check_carried(rest, "after the last word");
    end else begin
      check(taken.size() == 0, $sformatf("%0d taken words never written", taken.size()));
    end
    for (int c = 0; c < 3; c++) begin
      check(counts[c] == 32'(skipped_total[c] + rest[c] + (c == 2 ? lost_marker_words : 0)),
            $sformatf(
            "drop counter %0d is %0d, host saw %0d missing, %0d unwritten, %0d lost marker words",
            c,
            counts[c],
            skipped_total[c],
            rest[c],
            lost_marker_words
            ));
    end
    check(counts[3] == 32'(n_read), $sformatf(
          "WORDS acknowledged %0d, host read %0d", counts[3], n_read));
    check(walk_errors == 0, $sformatf("%0d ring errors", walk_errors));
    check(mem.protocol_errors == 0, "AXI rules");
    $display("words taken %0d, read %0d, NULL %0d, markers %0d, bursts %0d, drops %0d/%0d/%0d",
             n_taken, n_read, n_null, n_markers, n_bursts_checked, counts[0], counts[1], counts[2]);
  endtask

  // scenarios
  task automatic test_ring_contents(bit alternate, int unsigned n_words);
    ring_base = 64'h0000_0012_3456_0F00;
    ring_size = 32'h1300;
    flush_timeout = 32'd24;
    if (alternate) set_ready(0, 0, 0, 1'b1);
    else set_ready(60, 70, 50, 1'b0);
    mem.b_delay_min = 0;
    mem.b_delay_max = 30;
    set_host(5, 60);
    start_writer();
    for (int phase = 0; phase < 20; phase++) begin
      src_pct   = $urandom_range(20, 100);
      lane1_pct = $urandom_range(0, 100);
      queue_words(n_words / 20 + phase % 2);
      wait_sent();
      // some idle gaps flush partial bursts
      if (phase % 3 == 0) wait_cycles($urandom_range(20, 80));
      if (!alternate && phase == 10) set_ready(100, 100, 100, 1'b0);
    end
    stop_writer(5000);
    final_stream_checks();
    check(counts[0] + counts[1] == 0, "no drops while the host keeps up");
    check(abs_wr > 5 * ring_size, $sformatf("ring wrapped %0d times", abs_wr / ring_size));
    check(n_null != 0, "flushes with NULL fill happened");
  endtask

  // fill levels that cross 64 KB boundaries exercise the high halves of the ring distances
  task automatic test_ring_large();
    ring_base = 64'h0000_0040_0000_0000;
    ring_size = 32'h30000;
    flush_timeout = 32'd24;
    set_ready(70, 80, 60, 1'b0);
    mem.b_delay_min = 0;
    mem.b_delay_max = 30;
    set_host(40, 400);
    start_writer();
    for (int phase = 0; phase < 20; phase++) begin
      src_pct   = $urandom_range(50, 100);
      lane1_pct = $urandom_range(50, 100);
      queue_words(2600);
      wait_sent();
    end
    stop_writer(20000);
    final_stream_checks();
    check(abs_wr > ring_size, $sformatf("ring wrapped %0d times", abs_wr / ring_size));
  endtask

  task automatic test_flush_realign();
    ring_base = 64'h0000_0001_0000_0F00;
    ring_size = 32'h800;
    flush_timeout = 32'd16;
    set_ready(100, 100, 100, 1'b0);
    set_host(2, 4);
    start_writer();
    lane1_pct = 100;
    src_pct   = 100;
    queue_words(5);
    wait_sent();
    wait_cycles(60);
    check(mem.history.size() == 1, $sformatf("%0d bursts after the first flush", mem.history.size()
          ));
    if (mem.history.size() >= 1) begin
      check(mem.history[0].addr == ring_base && mem.history[0].beats == 3, $sformatf(
            "flush burst at %h, %0d beats", mem.history[0].addr, mem.history[0].beats));
    end
    queue_words(600);
    wait_sent();
    wait_cycles(100);
    for (int i = 1; i < mem.history.size(); i++) begin
      longint unsigned offset;
      offset = mem.history[i].addr - ring_base;
      if (i == 1) begin
        check(offset == 'h30 && mem.history[i].beats == 13, $sformatf(
              "burst after the flush at %0h, %0d beats", offset, mem.history[i].beats));
      end else if (i < mem.history.size() - 1) begin
        check(offset % 256 == 0 && mem.history[i].beats == 16, $sformatf(
              "burst %0d at %0h, %0d beats", i, offset, mem.history[i].beats));
      end
    end
    check(mem.history.size() > 10, "enough bursts after the flush");
    stop_writer(2000);
    final_stream_checks();
  endtask

  task automatic test_ring_full();
    ring_base = 64'h0000_0000_8000_0000;
    ring_size = 32'd1024;
    flush_timeout = 32'd32;
    coinc_pct = 75;
    set_ready(80, 80, 80, 1'b0);
    set_host(300, 500);
    host_chunk = 512;
    start_writer();
    src_pct   = 100;
    lane1_pct = 100;
    queue_words(6000);
    wait_sent();
    set_host(1, 3);
    host_chunk = 0;
    wait_cycles(200);
    coinc_pct = 0;
    queue_words(4);
    stop_writer(2000);
    final_stream_checks();
    check(counts[0] > 100 && counts[1] > 100, "prompts and delayeds dropped");
    check(counts[2] == 0, "no other word dropped");
    check(n_markers > 5, $sformatf("%0d DMA loss markers", n_markers));
  endtask

  task automatic test_error_outstanding();
    int unsigned aw_after_error;
    int unsigned event_pulses;
    int unsigned stalls;
    int unsigned window;
    logic [31:0] wr_at_error;
    ring_base = 64'h0000_0040_0000_0000;
    ring_size = 32'h10000;
    flush_timeout = 32'd64;
    set_ready(100, 100, 100, 1'b0);
    mem.b_hold_bursts = 8;
    mem.error_burst   = 0;
    mem.b_delay_min   = 1;
    mem.b_delay_max   = 3;
    set_host(5, 10);
    start_writer();
    src_pct   = 100;
    lane1_pct = 100;
    queue_words(4000);
    event_pulses   = 0;
    aw_after_error = 0;
    while (!error) begin
      @(posedge clk);
      if (error_event) event_pulses++;
    end
    wr_at_error = wr_ptr;
    // the later responses are held back for a while
    mem.b_valid_pct = 0;
    check(mem.max_outstanding_seen == MAX_OUTSTANDING, $sformatf(
          "%0d bursts outstanding at the error", mem.max_outstanding_seen));
    check(event_pulses == 1, "error event at the failed response");
    // nothing new is issued and the stream keeps flowing
    stalls = 0;
    window = 0;
    wait_cycles(2);
    repeat (500) begin
      @(posedge clk);
      if (error_event) event_pulses++;
      if (awvalid && awready) aw_after_error++;
      if (word_valid[0] && !word_ready) stalls++;
      window++;
      if (window == 200) begin
        @(negedge clk);
        restart = 1'b1;
        @(negedge clk);
        restart = 1'b0;
      end
    end
    check(mem.outstanding != 0, "responses still outstanding");
    check(error, "ERROR stays set while responses are outstanding, even after RESTART");
    check(aw_after_error == 0, $sformatf("%0d bursts issued after the error", aw_after_error));
    check(stalls <= 2, $sformatf("stream stalled %0d of %0d clocks after the error", stalls, window
          ));
    check(event_pulses == 1, $sformatf("%0d error event pulses", event_pulses));
    check(wr_ptr == 0 && wr_at_error == 0, "WR_PTR stays before the failed burst");
    check(counts[0] + counts[1] + counts[2] > 900, "words of the failed bursts and after counted");
    // the held restart takes effect after the last response
    mem.b_valid_pct = 100;
    while (error) begin
      @(posedge clk);
      if (error)
        check(word_ready || !word_valid[0] || mem.outstanding != 0 || !error,
              "no stall while the error lasts");
    end
    check(mem.outstanding == 0, "restart waits for every response");
    abs_issue = abs_wr;
    stop_writer(3000);
    check(mem.n_errors_given == 1, "one error response");
    check(n_markers == 1, $sformatf("%0d DMA loss markers", n_markers));
    check(n_matched > 500, "words written after the restart");
    final_stream_checks();
  endtask

  task automatic test_rate(bit half);
    longint unsigned taken_start;
    longint unsigned beats_start;
    real word_rate;
    real beat_rate;
    int unsigned drops_start;
    ring_base = 64'h0000_0000_0010_0000;
    ring_size = 32'h40000;
    flush_timeout = 32'd64;
    set_ready(100, 100, 100, 1'b0);
    mem.w_alternate = half;
    mem.b_delay_min = 2;
    mem.b_delay_max = 12;
    set_host(1, 4);
    start_writer();
    src_pct   = 100;
    lane1_pct = 100;
    queue_words(20000);
    wait_cycles(500);
    taken_start = n_taken;
    beats_start = mem.n_beats;
    drops_start = counts[0] + counts[1];
    wait_cycles(4000);
    word_rate = real'(n_taken - taken_start) / 4000.0;
    beat_rate = real'(mem.n_beats - beats_start) / 4000.0;
    $display("measured: %0.3f words per clock taken, %0.3f beats per clock written (%0s)",
             word_rate, beat_rate, half ? "WREADY every other clock" : "always ready");
    if (half) begin
      check(word_rate >= 0.99 && beat_rate >= 0.495, "half rate sustained");
    end else begin
      check(word_rate >= 1.98 && beat_rate >= 0.99, "full rate sustained");
    end
    check(counts[0] + counts[1] == drops_start, "no drop while the ring has room");
    to_send.delete();
    stop_writer(3000);
    final_stream_checks();
  endtask

  task automatic test_watermark();
    int unsigned hits;
    int unsigned misses;
    int unsigned exact = 0;
    logic [31:0] fill_model;
    ring_base = 64'h0000_0000_0000_4000;
    ring_size = 32'd4096;
    watermark = 32'd1000;
    flush_timeout = 32'd16;
    set_ready(90, 90, 90, 1'b0);
    set_host(100, 400);
    host_chunk = 1024;
    start_writer();
    src_pct = 50;
    queue_words(6000);
    hits = 0;
    misses = 0;
    fill_model = '0;
    for (int i = 0; i < 8000; i++) begin
      @(posedge clk);
      check(fill == fill_model, $sformatf("FILL %0d, expected %0d", fill, fill_model));
      check(watermark_hit == (watermark != 0 && fill_model >= watermark), $sformatf(
            "watermark hit %0b at fill %0d", watermark_hit, fill_model));
      if (watermark_hit) hits++;
      else misses++;
      fill_model = 32'(ring_delta(wr_ptr, rd_ptr));
      // now and then the next clock is put exactly on the watermark, or just below it
      if (i >= 2000 && i < 5000 && i % 7 == 0) begin
        watermark = fill_model + 32'(i % 2);
        if (watermark == 0) watermark = 32'd1000;
        if (i % 2 == 0) exact++;
      end
      if (i == 5000) watermark = 32'd0;
    end
    $display("watermark: %0d clocks at or above, %0d below, %0d set to the fill level", hits,
             misses, exact);
    check(hits > 100 && misses > 100, "both sides of the watermark seen");
    set_host(1, 3);
    host_chunk = 0;
    stop_writer(5000);
    final_stream_checks();
  endtask

  task automatic test_enable_disable();
    ring_base = 64'h0000_0000_0020_0000;
    ring_size = 32'h1000;
    flush_timeout = 32'd1024;
    set_ready(70, 70, 70, 1'b0);
    set_host(5, 30);
    for (int round = 0; round < 4; round++) begin
      int unsigned taken_while_off;
      int unsigned idle_wait;
      start_writer();
      check(wr_ptr == 0, "WR_PTR is 0 after ENABLE");
      src_pct = 80;
      queue_words($urandom_range(200, 1500));
      wait_cycles($urandom_range(100, 600));
      @(negedge clk);
      enable = 1'b0;
      @(posedge clk);
      taken_while_off = 0;
      idle_wait = 0;
      while (!idle) begin
        @(posedge clk);
        idle_wait++;
        if (word_valid[0] && word_ready) taken_while_off++;
        check(!(awvalid && idle), "no burst while idle");
      end
      check(taken_while_off == 0, "no word taken while ENABLE is clear");
      // the flush on disable does not wait for FLUSH_TIMEOUT
      check(idle_wait < 400, $sformatf("idle %0d clocks after ENABLE is cleared", idle_wait));
      wait_cycles(10);
      check(!awvalid && !wvalid && idle, "quiet while disabled");
      host_read();
      check(taken.size() == 0, $sformatf("%0d taken words not flushed at idle", taken.size()));
      check(mem.history.size() > 0 && mem.history[$].addr >= ring_base, "bursts written");
    end
    start_writer();
    queue_words(300);
    stop_writer(3000);
    final_stream_checks();
  endtask

  task automatic test_reset(int unsigned clocks);
    ring_base = 64'h0000_0000_0030_0000;
    ring_size = 32'h2000;
    flush_timeout = 32'd20;
    set_ready(70, 70, 60, 1'b0);
    set_host(5, 20);
    start_writer();
    queue_words(3000);
    wait_cycles(700);
    // reset in mid-traffic, with the writer enabled and a word offered in the first cycle
    @(negedge clk);
    rst_tb_n = 1'b0;
    to_send.delete();
    repeat (clocks) begin
      @(posedge clk);
      #1;
      check(!awvalid && !wvalid && !bready && !word_ready, "AXI quiet in reset");
    end
    @(negedge clk);
    taken.delete();
    host_reset();
    n_read = 0;
    n_taken = 0;
    skipped_total = '{0, 0, 0};
    carried = '{0, 0, 0};
    marker_seen = 1'b0;
    marker_stage = 0;
    queue_words(1);
    rst_tb_n = 1'b1;
    // edge 0: no transfer
    @(posedge clk);
    check(!word_ready && !awvalid && !bready, "no transfer at edge 0");
    // edge 1: the word offered since the release is taken
    @(posedge clk);
    check(word_valid[0] && word_ready, "word taken at edge 1");
    check(bready, "BREADY high from edge 1");
    queue_words(2000);
    stop_writer(5000);
    final_stream_checks();
  endtask

  task automatic pulse_restart();
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
  endtask

  // the markers read add up to the drop counters once no drop is left unmarked
  task automatic check_marker_totals();
    for (int c = 0; c < 3; c++) begin
      check(ring_marker_total[c] == longint'(counts[c]), $sformatf(
            "markers in the ring count %0d words of class %0d, the drop counter %0d",
            ring_marker_total[c],
            c,
            counts[c]
            ));
    end
  endtask

  // The restart marker is lost in a failed burst, so its counts go into the
  // marker of the second restart.
  task automatic test_marker_lost();
    ring_base = 64'h0000_0000_0060_0000;
    ring_size = 32'd8192;
    flush_timeout = 32'd64;
    set_ready(100, 100, 100, 1'b0);
    mem.b_delay_min = 3;
    mem.b_delay_max = 3;
    set_host(5, 20);
    start_writer();
    src_pct   = 30;
    lane1_pct = 50;
    queue_words(4000);
    wait_cycles(2000);
    mem.error_burst = int'(mem.n_bursts) + 1;
    while (!error) @(posedge clk);
    wait_cycles(300);
    check(mem.outstanding == 0, "responses back before the first restart");
    mem.marker_error_armed = 1'b1;
    mem.marker_error_pct   = 100;
    pulse_restart();
    while (error) @(posedge clk);
    while (!error) @(posedge clk);
    check(!mem.marker_error_armed, "the burst of the restart marker failed");
    check(
        mem.history[$].addr - ring_base == 64'(wr_ptr) ||
          mem.history[$].addr - ring_base == 64'(wr_ptr) + 16,
        $sformatf("restart marker burst at %0h, WR_PTR %0h", mem.history[$].addr - ring_base, wr_ptr
        ));
    wait_cycles(300);
    pulse_restart();
    while (error) @(posedge clk);
    to_send.delete();
    coinc_pct = 0;
    queue_words(600);
    stop_writer(3000);
    final_stream_checks();
    check(mem.n_errors_given == 2, $sformatf("%0d error responses", mem.n_errors_given));
    check(lost_marker_words >= 3, $sformatf("%0d words of lost markers", lost_marker_words));
    check(counts[0] > 0 && counts[1] > 0, "prompts and delayeds dropped under the error");
    check_marker_totals();
  endtask

  // a restart once the responses are back, after every error
  bit auto_restart_on = 1'b0;
  int unsigned n_restarts = 0;

  task automatic auto_restart();
    while (auto_restart_on) begin
      @(posedge clk);
      if (error && mem.outstanding == 0) begin
        wait_cycles($urandom_range(2, 20));
        pulse_restart();
        while (error) @(posedge clk);
        n_restarts++;
        wait_cycles($urandom_range(50, 400));
        mem.marker_error_armed = 1'b1;
      end
    end
  endtask

  // Markers that meet a block end, with write errors on the bursts that
  // hold markers or start inside one.
  task automatic test_marker_split();
    int unsigned block_pads;
    ring_base = 64'h0000_0000_0070_0000;
    ring_size = 32'd1024;
    flush_timeout = 32'd32;
    coinc_pct = 75;
    set_ready(80, 80, 100, 1'b0);
    mem.b_delay_min = 2;
    mem.b_delay_max = 8;
    mem.marker_error_pct = 25;
    mem.marker_error_armed = 1'b1;
    set_host(200, 700);
    start_writer();
    src_pct = 100;
    lane1_pct = 100;
    auto_restart_on = 1'b1;
    fork
      auto_restart();
    join_none
    queue_words(30000);
    block_pads = 0;
    while (to_send.size() != 0) begin
      @(posedge clk);
      if (wvalid && wready && wdata[63:0] == '0 && wdata[127:64] == '0) block_pads++;
    end
    mem.marker_error_armed = 1'b0;
    auto_restart_on = 1'b0;
    while (error) @(posedge clk);
    set_host(1, 3);
    wait_cycles(200);
    coinc_pct = 0;
    queue_words(4);
    stop_writer(3000);
    final_stream_checks();
    $display("restarts %0d, NULL beats %0d, lost marker words %0d", n_restarts, block_pads,
             lost_marker_words);
    check(n_restarts >= 3, $sformatf("%0d restarts", n_restarts));
    check(block_pads >= 3, $sformatf("%0d NULL beats ahead of markers", block_pads));
    check(n_markers > 20, $sformatf("%0d DMA loss markers", n_markers));
    check_marker_totals();
  endtask

  // RD_PTR may pass RING_SIZE for a while as the host rewrites them in a
  // disabled writer, and FILL means nothing until it is below again
  task automatic test_fill_undefined();
    ring_base = 64'h0000_0000_0050_0000;
    ring_size = 32'd4096;
    flush_timeout = 32'd20;
    set_host(5, 20);
    start_writer();
    queue_words(1500);
    stop_writer(3000);
    check(wr_ptr != 0, "WR_PTR away from 0 before the settings change");
    @(negedge clk);
    ring_size = 32'd8192;
    wait_cycles(3);
    @(negedge clk);
    rd_ptr = 32'd4096;
    wait_cycles(3);
    @(negedge clk);
    ring_size = 32'd1024;
    wait_cycles(8);
    @(negedge clk);
    rd_ptr = 32'd512;
    wait_cycles(4);
    check(fill == 32'(ring_delta(wr_ptr, rd_ptr)), $sformatf(
          "FILL %0d once RD_PTR is below RING_SIZE again", fill));
    set_host(2, 6);
    start_writer();
    queue_words(1500);
    stop_writer(3000);
    final_stream_checks();
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ring_contents";
    @(posedge rst_base_n);
    wait_cycles(2);
    case (test_name)
      "ring_contents": test_ring_contents(1'b0, 8000);
      "ring_large": test_ring_large();
      "ring_contents_alternate": test_ring_contents(1'b1, 6000);
      "flush_realign": test_flush_realign();
      "ring_full": test_ring_full();
      "error_outstanding": test_error_outstanding();
      "full_rate": test_rate(1'b0);
      "half_ready_rate": test_rate(1'b1);
      "watermark": test_watermark();
      "enable_disable": test_enable_disable();
      "reset": test_reset(3);
      "reset_short": test_reset(1);
      "fill_undefined": test_fill_undefined();
      "marker_lost": test_marker_lost();
      "marker_split": test_marker_split();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    $display("%0d words checked in the ring", n_matched);
    check(n_matched >= 300, "a non-trivial number of words checked");
    finish(1000);
  end

endmodule
