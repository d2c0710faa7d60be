module tb_top #(
    parameter int N_SECTORS    = 4,
    parameter int N_CRYSTALS   = 512,
    parameter int MAX_GATES    = 32,
    parameter int SORTER_DEPTH = 32
);

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_model_pkg::*;
  import pcp_tb_pkg::*;
  import tb_top_pkg::*;

  localparam logic [63:0] RING_BASE = 64'h0000_0040_0001_0000;
  localparam longint NOMINAL_STEP = 64'h0F42_4000;
  localparam int STEP_FAST = 32'hFFFF_0000;

  // clock, reset and edge numbers
  logic clk;
  logic clock_rst_n;
  logic test_rst_n = 1'b1;
  logic rst_n;
  logic [63:0] edge_next = 0;

  pcp_tb_clk #(
      .MAX_CYCLES(3_000_000)
  ) clock (
      .o_clk  (clk),
      .o_rst_n(clock_rst_n)
  );

  assign rst_n = clock_rst_n & test_rst_n;

  always @(posedge clk) edge_next <= rst_n ? edge_next + 64'd1 : 64'd0;

  // design ports
  logic                                 irq;
  logic [ N_SECTORS-1:0]                sector_tvalid;
  logic [ N_SECTORS-1:0]                sector_tready;
  logic [ N_SECTORS-1:0][BEAT_BITS-1:0] sector_tdata;
  logic [  AXI_ID_W-1:0]                awid;
  logic [AXI_ADDR_W-1:0]                awaddr;
  logic [           7:0]                awlen;
  logic [           2:0]                awsize;
  logic [           1:0]                awburst;
  logic                                 awlock;
  logic [           3:0]                awcache;
  logic [           2:0]                awprot;
  logic [           3:0]                awqos;
  logic                                 awvalid;
  logic                                 awready;
  logic [AXI_DATA_W-1:0]                wdata;
  logic [AXI_STRB_W-1:0]                wstrb;
  logic                                 wlast;
  logic                                 wvalid;
  logic                                 wready;
  logic [  AXI_ID_W-1:0]                bid;
  logic [           1:0]                bresp;
  logic                                 bvalid;
  logic                                 bready;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic [APB_ADDR_W-1:0]                paddr;
  logic [APB_DATA_W-1:0]                pwdata;
  logic [           3:0]                pstrb;
  logic [           2:0]                pprot;
  logic [APB_DATA_W-1:0]                prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 ecg_sclk;
  logic                                 ecg_cs_n;
  logic                                 ecg_mosi;
  logic                                 rtrig = 1'b0;

  pcp_top #(
      .N_SECTORS   (N_SECTORS),
      .N_CRYSTALS  (N_CRYSTALS),
      .MAX_GATES   (MAX_GATES),
      .SORTER_DEPTH(SORTER_DEPTH)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_irq          (irq),
      .i_sector_tvalid(sector_tvalid),
      .o_sector_tready(sector_tready),
      .i_sector_tdata (sector_tdata),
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
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (pprot),
      .o_apb_prdata   (prdata),
      .o_apb_pready   (pready),
      .o_apb_pslverr  (pslverr),
      .o_ecg_sclk     (ecg_sclk),
      .o_ecg_cs_n     (ecg_cs_n),
      .o_ecg_mosi     (ecg_mosi),
      .i_ecg_miso     (1'b0),
      .i_ecg_drdy_n   (1'b1),
      .i_rtrig        (rtrig)
  );

  tb_sector_links #(
      .N_SECTORS(N_SECTORS)
  ) links (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_edge  (edge_next),
      .o_tvalid(sector_tvalid),
      .i_tready(sector_tready),
      .o_tdata (sector_tdata)
  );

  tb_axi_mem memory (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_edge   (edge_next),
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

  tb_apb_master apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_edge   (edge_next),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // reset levels and idle ECG outputs
  // every cycle with reset low is checked, the first one included, and X is not low
  bit reset_sampled = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      string when;
      when = reset_sampled ? "in reset" : "in the first cycle of reset";
      if (sector_tready !== '0) check(0, $sformatf("TREADY %b %s", sector_tready, when));
      if (awvalid !== 1'b0) check(0, $sformatf("AWVALID %b %s", awvalid, when));
      if (wvalid !== 1'b0) check(0, $sformatf("WVALID %b %s", wvalid, when));
      if (bready !== 1'b0) check(0, $sformatf("BREADY %b %s", bready, when));
      if (pready !== 1'b0 || pslverr !== 1'b0)
        check(0, $sformatf("PREADY %b, PSLVERR %b %s", pready, pslverr, when));
      if (irq !== 1'b0) check(0, $sformatf("o_irq %b %s", irq, when));
    end
    reset_sampled = !rst_n;
    if (ecg_sclk === 1'b1 || ecg_cs_n === 1'b0 || ecg_mosi === 1'b1)
      check(0, "ECG outputs not idle");
  end

  // test state
  string test_name;
  logic [63:0] ring_words[$];
  longint ring_edges[$];
  logic [31:0] ring_size;
  int host_pace = 50;
  bit host_enable = 0;
  logic [31:0] host_rd;
  longint words_compared;
  bit compare_done;
  bit counters_done;
  int drop_mode;
  int dma_gaps;
  bit ring_full_gaps = 0;
  int hold_closed_expected;
  int rwave_dropped_expected;
  int flush_timeout = 64;
  bit beat_counters = $test$plusargs("beat_counters");
  logic [31:0] ring_watermark = 0;

  localparam int DROP_NONE = 0;
  localparam int DROP_COINCIDENCES = 1;
  localparam int DROP_GAP = 2;

  function automatic longint edge_now();
    return longint'(edge_next);
  endfunction

  function automatic longint local_now();
    return model.local_time(edge_now());
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_write(logic [17:0] addr, logic [31:0] data);
    bit err;
    apb.write(addr, data, err);
    check(!err, $sformatf("write %h to %h refused", data, addr));
  endtask

  task automatic reg_write_expect(logic [17:0] addr, logic [31:0] data, bit expect_err);
    bit err;
    apb.write(addr, data, err);
    check(err == expect_err, $sformatf(
          "write %h to %h: PSLVERR %0d, expected %0d", data, addr, err, expect_err));
  endtask

  task automatic reg_read(logic [17:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    check(!err, $sformatf("read of %h refused", addr));
  endtask

  task automatic wait_commit_idle(logic [1:0] classes, int limit);
    logic [31:0] status;
    int polls;
    polls = 0;
    forever begin
      reg_read(REG_COMMIT_STATUS, status);
      if ((status[1:0] & classes) == 0) break;
      polls++;
      if (polls > limit) begin
        check(0, $sformatf("commit class %b still pending", status[1:0]));
        break;
      end
      clocks(20);
    end
  endtask

  task automatic set_time_step(logic [31:0] step);
    reg_write(REG_TIME_STEP, step);
  endtask

  // R-trigger: first sampled high at the returned edge
  task automatic rwave_pulse(output longint trigger_edge);
    @(posedge clk);
    rtrig <= 1'b1;
    trigger_edge = edge_now() + 1;
    model.add_rtrig(trigger_edge);
    clocks(8);
    rtrig <= 1'b0;
    clocks(8);
  endtask

  // rings and host
  task automatic setup_dma(logic [31:0] size);
    ring_size = size;
    memory.ring_base = RING_BASE;
    memory.ring_size = 64'(size);
    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, RING_BASE[63:32]);
    reg_write(REG_RING_SIZE, size);
    reg_write(REG_FLUSH_TIMEOUT, flush_timeout);
    reg_write(REG_WATERMARK, ring_watermark);
    reg_write(REG_RD_PTR, 0);
    reg_write(REG_DMA_CTRL, 1);
    host_rd = 0;
    host_enable = 1;
  endtask

  task automatic host_poll();
    logic [31:0] write_pointer;
    bit err;
    apb.read(REG_WR_PTR, write_pointer, err);
    if (err || !host_enable) return;
    if (write_pointer == host_rd) return;
    while (host_rd != write_pointer) begin
      ring_words.push_back(memory.read_word(RING_BASE + 64'(host_rd)));
      ring_edges.push_back(memory.write_edge(RING_BASE + 64'(host_rd)));
      host_rd = (host_rd + 8) % ring_size;
    end
    apb.write(REG_RD_PTR, host_rd, err);
    // a reset that lands inside the transfer ends it unanswered
    check(!err || rst_n !== 1'b1, "RD_PTR write refused");
  endtask

  initial begin : host
    forever begin
      clocks(host_pace);
      if (host_enable && rst_n) host_poll();
    end
  end

  // traffic presets
  task automatic traffic_off();
    traffic.pair_gap = 0;
    traffic.random_gap = 0;
    traffic.scatter_gap = 0;
  endtask

  // singles per second to a mean gap in scanner units
  function automatic longint gap_for(real rate);
    return longint'(250.0e9 / rate);
  endfunction

  task automatic start_links();
    links.enable = 1;
  endtask

  // fov helpers
  function automatic logic [15:0] fov_row_opposite(int row, int low_distance, int high_distance);
    logic [15:0] mask;
    mask = '0;
    for (int column = row; column < 16; column++) begin
      int distance;
      distance = column - row;
      if (distance >= low_distance && distance <= high_distance) mask[column] = 1'b1;
    end
    return mask;
  endfunction

  task automatic write_fov(int kind, int low_distance, int high_distance);
    for (int row = 0; row < 16; row++) begin
      logic [15:0] mask;
      case (kind)
        0: mask = fov_row_opposite(row, low_distance, high_distance);
        1: mask = 16'hFFFF << row;
        default: mask = 16'(fov_row_reset(row));
      endcase
      reg_write(REG_FOV_MASK_BASE + 18'(4 * row), {16'd0, mask});
    end
  endtask

  // end of test: drain, compare, counters
  task automatic stop_traffic();
    traffic.stop_time = local_now();
    traffic.generated = traffic.stop_time;
    for (int guard = 0; guard < 200000; guard++) begin
      int waiting;
      waiting = 0;
      for (int s = 0; s < N_SECTORS; s++) waiting += traffic.pending[s].size();
      if (waiting == 0) break;
      clocks(10);
    end
  endtask

  task automatic drain(longint settle_clocks);
    longint last;
    longint final_watermark;
    int stable;
    int previous;
    stop_traffic();
    last = local_now();
    final_watermark = ((last + 4 * DISORDER_BOUND) / MARK_PERIOD + 1) * MARK_PERIOD + 20000;
    traffic.cap = final_watermark + 1;
    traffic.follow_margin = -(64'd1 << 46);
    links.idle_percent = 50;
    links.gap_percent = 0;
    stable = 0;
    previous = -1;
    for (int round = 0; round < 400 && stable < 3; round++) begin
      clocks(int'(settle_clocks));
      if (ring_words.size() == previous) stable++;
      else stable = 0;
      previous = ring_words.size();
    end
    check(stable >= 3, "list-mode output never settled");
  endtask

  function automatic bit is_coincidence_word(logic [63:0] word);
    return word[63:60] == WORD_PROMPT || word[63:60] == WORD_DELAYED;
  endfunction

  task automatic show_context(string label, logic [63:0] words[$], int at);
    for (int i = (at > 4 ? at - 4 : 0); i < words.size() && i <= at + 4; i++)
      $display("  %s %s%0d: %s", label, i == at ? ">" : " ", i, word_text(words[i]));
  endtask

  // the expected word where the output resumes after a gap: the next 16 words, or all
  // words up to the next loss marker, match from there
  function automatic int find_resume(logic [63:0] actual[$], bit gap_before[$],
                                     logic [63:0] expected[$], int from_actual, int from_expected);
    for (int k = from_expected; k < expected.size(); k++) begin
      int run;
      run = 0;
      while (run < 16 && from_actual + run < actual.size() && k + run < expected.size() &&
             (run == 0 || !gap_before[from_actual+run]) &&
             actual[from_actual+run] == expected[k+run])
      run++;
      if (run == 16) return k;
      if (run > 0 && (from_actual + run == actual.size() || gap_before[from_actual+run])) return k;
    end
    return -1;
  endfunction

  task automatic compare_words(output longint dropped_p, output longint dropped_d,
                               output longint dropped_other);
    logic [63:0] actual[$];
    bit gap_before[$];
    logic [63:0] expected[$];
    int mismatches;
    int i;
    int j;
    dropped_p = 0;
    dropped_d = 0;
    dropped_other = 0;
    // after a write error the words are lost up to the DMA loss marker that restarts the ring
    begin
      bit marker_seen;
      marker_seen = 0;
      foreach (ring_words[k]) begin
        if (ring_words[k][63:56] == {WORD_LOSS, LOSS_DMA_PROMPT}) marker_seen = 1;
        if (pcp_model::compared_word(ring_words[k])) begin
          actual.push_back(ring_words[k]);
          gap_before.push_back(marker_seen);
          marker_seen = 0;
        end
      end
    end
    foreach (model.expected[k]) expected.push_back(model.expected[k]);
    mismatches = 0;
    if (drop_mode == DROP_GAP) begin
      int gaps;
      gaps = 0;
      i = 0;
      j = 0;
      while (i < actual.size() && j < expected.size()) begin
        if (gap_before[i] && actual[i] != expected[j]) begin
          int resume;
          resume = find_resume(actual, gap_before, expected, i, j);
          if (resume < 0) begin
            mismatches++;
            $display("list-mode: no gap before the loss marker at word %0d explains the output", i);
            show_context("actual  ", actual, i);
            show_context("expected", expected, j);
            break;
          end
          for (int k = j; k < resume; k++) begin
            if (expected[k][63:60] == WORD_PROMPT) dropped_p++;
            else if (expected[k][63:60] == WORD_DELAYED) dropped_d++;
            else dropped_other++;
          end
          $display("list-mode gap of %0d words before word %0d", resume - j, i);
          gaps++;
          j = resume;
        end
        if (actual[i] == expected[j]) begin
          i++;
          j++;
        end else begin
          mismatches++;
          if (mismatches <= 3) begin
            $display("list-mode mismatch at word %0d (expected word %0d)", i, j);
            show_context("actual  ", actual, i);
            show_context("expected", expected, j);
          end
          i++;
          j++;
        end
      end
      if (i != actual.size() || j != expected.size()) begin
        mismatches++;
        $display("list-mode length: %0d words written, %0d expected (stopped at %0d and %0d)",
                 actual.size(), expected.size(), i, j);
        if (i < actual.size()) show_context("actual  ", actual, i);
        if (j < expected.size()) show_context("expected", expected, j);
      end
      // a full ring leaves gaps of its own, which end at loss markers as well
      if (ring_full_gaps) $display("%0d list-mode gaps, %0d write errors", gaps, dma_gaps);
      else
        check(gaps == dma_gaps, $sformatf("%0d list-mode gaps, %0d write errors", gaps, dma_gaps));
      words_compared = i;
    end else begin
      i = 0;
      j = 0;
      while (i < actual.size() && j < expected.size()) begin
        if (actual[i] == expected[j]) begin
          i++;
          j++;
        end else if (drop_mode == DROP_COINCIDENCES && is_coincidence_word(expected[j])) begin
          if (expected[j][63:60] == WORD_PROMPT) dropped_p++;
          else dropped_d++;
          j++;
        end else begin
          mismatches++;
          if (mismatches <= 3) begin
            $display("list-mode mismatch at word %0d (expected word %0d)", i, j);
            show_context("actual  ", actual, i);
            show_context("expected", expected, j);
          end
          i++;
          j++;
        end
      end
      while (drop_mode == DROP_COINCIDENCES && j < expected.size() && is_coincidence_word(
          expected[j]
      )) begin
        if (expected[j][63:60] == WORD_PROMPT) dropped_p++;
        else dropped_d++;
        j++;
      end
      if (i != actual.size() || j != expected.size()) begin
        mismatches++;
        $display("list-mode length: %0d words written, %0d expected (stopped at %0d and %0d)",
                 actual.size(), expected.size(), i, j);
        if (i < actual.size()) show_context("actual  ", actual, i);
        if (j < expected.size()) show_context("expected", expected, j);
      end
      words_compared = i;
    end
    $display("compared %0d list-mode words (%0d expected, %0d mismatches)", words_compared,
             expected.size(), mismatches);
    begin
      int type_count[16];
      string line;
      foreach (type_count[t]) type_count[t] = 0;
      foreach (ring_words[k]) type_count[ring_words[k][63:60]]++;
      line = "ring words by type:";
      foreach (type_count[t])
      if (type_count[t] > 0) line = {line, $sformatf(" %0d:%0d", t, type_count[t])};
      $display("%s", line);
      begin
        int gated;
        int overtime;
        int nobeat;
        gated = 0;
        overtime = 0;
        nobeat = 0;
        foreach (ring_words[k]) begin
          if (!is_coincidence_word(ring_words[k])) continue;
          if (ring_words[k][16:11] == GATE_NONE) nobeat++;
          else if (ring_words[k][16:11] == GATE_OVERTIME) overtime++;
          else gated++;
        end
        $display("coincidences gated %0d, overtime %0d, no beat %0d", gated, overtime, nobeat);
      end
    end
    check(mismatches == 0, "list-mode words equal the model");
    check(words_compared > 0, "list-mode words compared");
    compare_done = 1;
  endtask

  function automatic logic [31:0] count_words(logic [3:0] word_type);
    logic [31:0] count;
    count = 0;
    foreach (ring_words[k]) if (ring_words[k][63:60] == word_type) count++;
    return count;
  endfunction

  task automatic read_counter(logic [17:0] addr, output longint value);
    logic [31:0] data;
    reg_read(addr, data);
    value = longint'(data);
  endtask


  // stale, recovery and loss words: order, placement and counts
  int marker_failures;
  int marker_failed_at[$];

  function automatic void marker_fail(string text);
    marker_failures++;
    if (marker_failures <= 10) $display("marker check: %s", text);
  endfunction

  function automatic bit loss_per_sector(logic [3:0] cause);
    return cause < INGRESS_LOSS_CAUSES;
  endfunction

  task automatic check_markers();
    int stale_seen[MAX_SECTORS];
    int recover_seen[MAX_SECTORS];
    logic [47:0] open_frontier[MAX_SECTORS];
    longint reported[16][16];
    bit has_frontier;
    logic [47:0] last_frontier;
    int loss_words;
    marker_failures = 0;
    marker_failed_at.delete();
    loss_words = 0;
    has_frontier = 0;
    last_frontier = '0;
    foreach (stale_seen[s]) begin
      stale_seen[s]   = 0;
      recover_seen[s] = 0;
    end
    foreach (reported[c, s]) reported[c][s] = 0;

    foreach (ring_words[k]) begin
      logic [63:0] word;
      logic [ 3:0] sector;
      word   = ring_words[k];
      sector = word[59:56];
      case (word[63:60])

        // stale before recovery, frontiers never backward, rejoin at or after the frontier
        WORD_STALE: begin
          if (int'(sector) >= N_SECTORS)
            marker_fail($sformatf("word %0d: STALE of sector %0d", k, sector));
          else if (stale_seen[sector] != recover_seen[sector])
            marker_fail($sformatf(
                        "word %0d: second STALE of sector %0d before its RECOVER", k, sector));
          else if (stale_seen[sector] >= links.stale_edge[sector].size())
            marker_fail($sformatf("word %0d: STALE of sector %0d that never fell silent", k, sector
                        ));
          else if (ring_edges[k] < links.stale_edge[sector][stale_seen[sector]] - 2)
            marker_fail($sformatf(
                        "word %0d: STALE of sector %0d written at edge %0d, timeout at edge %0d",
                        k,
                        sector,
                        ring_edges[k],
                        links.stale_edge[sector][stale_seen[sector]]
                        ));
          if (word[55:48] != 0) marker_fail($sformatf("word %0d: STALE reserved bits set", k));
          if (has_frontier && sext48(word[47:0] - last_frontier) < 0)
            marker_fail(
                $sformatf(
                "word %0d: STALE frontier %0d before the earlier %0d", k, word[47:0], last_frontier
                ));
          has_frontier  = 1;
          last_frontier = word[47:0];
          if (int'(sector) < N_SECTORS) begin
            open_frontier[sector] = word[47:0];
            stale_seen[sector]++;
          end
        end
        WORD_RECOVER: begin
          if (int'(sector) >= N_SECTORS)
            marker_fail($sformatf("word %0d: RECOVER of sector %0d", k, sector));
          else if (recover_seen[sector] >= stale_seen[sector])
            marker_fail($sformatf(
                        "word %0d: RECOVER of sector %0d without a STALE before it", k, sector));
          else begin
            if (recover_seen[sector] >= links.rejoin_edge[sector].size())
              marker_fail($sformatf("word %0d: RECOVER of sector %0d that never rejoined", k, sector
                          ));
            else if (ring_edges[k] < links.rejoin_edge[sector][recover_seen[sector]])
              marker_fail($sformatf(
                          "word %0d: RECOVER of sector %0d written at edge %0d, rejoin at %0d",
                          k,
                          sector,
                          ring_edges[k],
                          links.rejoin_edge[sector][recover_seen[sector]]
                          ));
            if (sext48(word[47:0] - open_frontier[sector]) < 0)
              marker_fail($sformatf(
                          "word %0d: rejoin time %0d of sector %0d before its STALE frontier %0d",
                          k,
                          word[47:0],
                          sector,
                          open_frontier[sector]
                          ));
            if (has_frontier && sext48(word[47:0] - last_frontier) < 0)
              marker_fail($sformatf(
                          "word %0d: rejoin time %0d before the frontier %0d of an earlier STALE",
                          k,
                          word[47:0],
                          last_frontier
                          ));
            recover_seen[sector]++;
          end
          if (word[55:48] != 0) marker_fail($sformatf("word %0d: RECOVER reserved bits set", k));
        end

        WORD_LOSS: begin
          logic [3:0] cause;
          logic [3:0] loss_sector;
          cause = word[59:56];
          loss_sector = word[55:52];
          loss_words++;
          if (cause > LOSS_DMA_OTHER) marker_fail($sformatf("word %0d: LOSS cause %0d", k, cause));
          else if (word[51:32] != 0) marker_fail($sformatf("word %0d: LOSS reserved bits set", k));
          else if (loss_per_sector(cause) ? int'(loss_sector) >= N_SECTORS : loss_sector != 0)
            marker_fail($sformatf("word %0d: LOSS cause %0d with sector %0d", k, cause, loss_sector
                        ));
          else if (cause < LOSS_DMA_PROMPT) begin
            int back;
            bit found;
            if (word[31:0] == 0)
              marker_fail($sformatf(
                          "word %0d: LOSS cause %0d sector %0d of count 0", k, cause, loss_sector));

            // a loss report follows a time mark, once per cause and sector before the next
            // mark; the words in between depend on clock timing
            found = 0;
            for (back = k - 1; back >= 0; back--) begin
              if (ring_words[back][63:60] == WORD_TIME_MARK) begin
                found = 1;
                break;
              end
              if (ring_words[back][63:56] == word[63:56] && ring_words[back][55:52] == loss_sector)
                marker_fail($sformatf(
                            "word %0d: two LOSS words of cause %0d sector %0d after one mark",
                            k,
                            cause,
                            loss_sector
                            ));
            end
            if (!found) begin
              marker_failed_at.push_back(k);
              marker_fail(
                  $sformatf(
                  "word %0d: LOSS cause %0d sector %0d before the first mark", k, cause, loss_sector
                  ));
            end

            // the running count never runs ahead of the drops made before the word was written
            reported[cause][loss_sector] += longint'(word[31:0]);
            if (loss_per_sector(cause)) begin
              longint made;
              made = model.drops_before(int'(loss_sector), int'(cause), ring_edges[k]);
              if (reported[cause][loss_sector] > made)
                marker_fail($sformatf(
                            "word %0d: LOSS cause %0d sector %0d brings the count to %0d, written at edge %0d when the model has %0d drops",
                            k,
                            cause,
                            loss_sector,
                            reported[cause][loss_sector],
                            ring_edges[k],
                            made
                            ));
            end
          end
        end
        default: ;
      endcase
    end
    for (int s = 0; s < N_SECTORS; s++)
      if (stale_seen[s] != links.stale_episodes[s] || recover_seen[s] != links.rejoin_edge[s].size())
        marker_fail($sformatf(
                    "sector %0d: %0d STALE and %0d RECOVER words, %0d silences and %0d rejoins",
                    s,
                    stale_seen[s],
                    recover_seen[s],
                    links.stale_episodes[s],
                    links.rejoin_edge[s].size()
                    ));
    $display("marker words checked: %0d STALE, %0d RECOVER, %0d LOSS", count_words(WORD_STALE),
             count_words(WORD_RECOVER), loss_words);
    foreach (marker_failed_at[j]) begin
      int at;
      at = marker_failed_at[j];
      if (j >= 3) break;
      for (int i = (at > 12 ? at - 12 : 0); i <= at; i++)
      $display("  ring %0d (written at edge %0d): %s", i, ring_edges[i], word_text(ring_words[i]));
    end
    check(marker_failures == 0, $sformatf("%0d marker word failures", marker_failures));
  endtask

  longint loss_sum[16][16];

  task automatic finish_and_check();
    longint dropped_p;
    longint dropped_d;
    longint dropped_other;
    longint value;
    longint formatted_p;
    longint formatted_d;
    int recover_count[MAX_SECTORS];
    int stale_count[MAX_SECTORS];
    int merge_items;

    // rejoin times, stale state, then the model
    for (int s = 0; s < MAX_SECTORS; s++) begin
      recover_count[s] = 0;
      stale_count[s]   = 0;
    end
    foreach (loss_sum[c, s]) loss_sum[c][s] = 0;
    merge_items = 0;
    foreach (ring_words[k]) begin
      logic [63:0] word;
      word = ring_words[k];

      // the places of the stale and recovery markers among the merge items, where no
      // coincidence was dropped
      if (drop_mode == DROP_NONE) begin
        if (word[63:60] == WORD_STALE || word[63:60] == WORD_RECOVER)
          model.add_marker_place(word, merge_items);
        if (is_coincidence_word(word) || word[63:60] == WORD_TIME_MARK ||
            (word[63:60] == WORD_EPOCH && word[59:58] == EPOCH_CLASS_TIME_MARK))
          merge_items++;
      end
      if (word[63:60] == WORD_RECOVER) begin
        model.add_rejoin_time(int'(word[59:56]), word[47:0]);
        recover_count[word[59:56]]++;
      end
      if (word[63:60] == WORD_STALE) stale_count[word[59:56]]++;
      if (word[63:60] == WORD_LOSS) loss_sum[word[59:56]][word[55:52]] += longint'(word[31:0]);
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      model.stale_at_end[s] = links.stale[s];
      check(recover_count[s] == links.stale_episodes[s] - int'(links.stale[s]), $sformatf(
            "sector %0d: %0d RECOVER words, %0d rejoins",
            s,
            recover_count[s],
            links.stale_episodes[s] - int'(links.stale[s])
            ));
      check(stale_count[s] == links.stale_episodes[s], $sformatf(
            "sector %0d: %0d STALE words, %0d silences past the timeout",
            s,
            stale_count[s],
            links.stale_episodes[s]
            ));
    end
    check(links.ambiguous_silences == 0, "no silence ended next to the stale timeout");
    for (int s = 0; s < N_SECTORS; s++)
      if (stale_count[s] > 0 || recover_count[s] > 0)
        $display("sector %0d: %0d STALE, %0d RECOVER words", s, stale_count[s], recover_count[s]);
    foreach (ring_words[k])
      if (ring_words[k][63:60] == WORD_RWAVE) model.add_design_rwave(ring_words[k][47:0]);
    model.end_edge = edge_now();
    model.trace = $test$plusargs("model_trace");
    model.run();
    check_markers();
    if (model.trace) begin
      foreach (model.tm_request[j])
      $display(
          "MODEL trace: commit %0d requested at edge %0d (local %0d), T %0d, range %0d",
          j + 1,
          model.tm_request[j],
          model.local_time(
              model.tm_request[j]
          ),
          model.tm_time[j],
          model.tm_epoch[j+1].ts_range
      );
    end
    check(model.errors == 0, "model inputs complete");
    if ($test$plusargs("show_expected"))
      foreach (model.expected[k]) $display("  expected %0d: %s", k, word_text(model.expected[k]));
    compare_words(dropped_p, dropped_d, dropped_other);

    // ingress counters against the model and the loss words
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int c = 0; c < SECTOR_COUNTS; c++) begin
        read_counter(REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * s + 4 * c), value);
        check(value == (model.sector_count[s][c] & 64'hFFFF_FFFF), $sformatf(
              "sector %0d counter %0d: %0d, model %0d", s, c, value, model.sector_count[s][c]));
        if (c < INGRESS_LOSS_CAUSES)
          check(value == loss_sum[c][s], $sformatf(
                "sector %0d cause %0d: counter %0d, LOSS words %0d", s, c, value, loss_sum[c][s]));
      end
    end

    // coincidence counters
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_WINDOW_FULL, value);
    check(value == model.window_full, $sformatf(
          "WINDOW_FULL %0d, model %0d", value, model.window_full));
    check(value == loss_sum[LOSS_WINDOW_FULL][0], "WINDOW_FULL equals its LOSS words");
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_DELAY_FULL, value);
    check(value == model.delay_full, $sformatf("DELAY_FULL %0d, model %0d", value, model.delay_full
          ));
    check(value == loss_sum[LOSS_DELAY_FULL][0], "DELAY_FULL equals its LOSS words");
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_HOLD_CLOSED, value);
    check(value == loss_sum[LOSS_HOLD_CLOSED][0], "HOLD_CLOSED equals its LOSS words");
    check(value == hold_closed_expected, $sformatf(
          "HOLD_CLOSED %0d, %0d expected", value, hold_closed_expected));
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_PROMPTS, value);
    check(value == model.prompts, $sformatf(
          "coincidence PROMPTS %0d, model %0d", value, model.prompts));
    read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_DELAYEDS, value);
    check(value == model.delayeds, $sformatf(
          "coincidence DELAYEDS %0d, model %0d", value, model.delayeds));

    // output counters and the dma loss markers
    read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_PROMPTS, formatted_p);
    check(formatted_p == model.prompts, $sformatf(
          "formatted PROMPTS %0d, model %0d", formatted_p, model.prompts));
    read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DELAYEDS, formatted_d);
    check(formatted_d == model.delayeds, $sformatf(
          "formatted DELAYEDS %0d, model %0d", formatted_d, model.delayeds));

    // the EPOCH_COUNTS words written add up to the formatted totals
    if (drop_mode == DROP_NONE) begin
      longint sum_p;
      longint sum_d;
      longint tail_p;
      longint tail_d;
      sum_p  = 0;
      sum_d  = 0;
      tail_p = 0;
      tail_d = 0;
      foreach (ring_words[k]) begin
        if (ring_words[k][63:60] == WORD_EPOCH_COUNTS) begin
          sum_p += longint'(ring_words[k][59:30]);
          sum_d += longint'(ring_words[k][29:0]);
          check(longint'(ring_words[k][59:30]) == tail_p && longint'(ring_words[k][29:0]) == tail_d,
                $sformatf(
                "EPOCH_COUNTS word %0d: %0d/%0d, the ring holds %0d/%0d since the previous marker",
                k,
                ring_words[k][59:30],
                ring_words[k][29:0],
                tail_p,
                tail_d
                ));
          tail_p = 0;
          tail_d = 0;
        end
        if (ring_words[k][63:60] == WORD_PROMPT) tail_p++;
        if (ring_words[k][63:60] == WORD_DELAYED) tail_d++;
      end
      check(sum_p + tail_p == formatted_p && sum_d + tail_d == formatted_d, $sformatf(
            "EPOCH_COUNTS words %0d/%0d plus the open epoch %0d/%0d equal PROMPTS/DELAYEDS %0d/%0d",
            sum_p,
            sum_d,
            tail_p,
            tail_d,
            formatted_p,
            formatted_d
            ));
    end
    read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_PROMPTS, value);
    check(value == dropped_p, $sformatf(
          "DROP_PROMPTS %0d, missing from the ring %0d", value, dropped_p));
    check(value == loss_sum[LOSS_DMA_PROMPT][0], "DROP_PROMPTS equals its LOSS words");
    read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_DELAYEDS, value);
    check(value == dropped_d, $sformatf(
          "DROP_DELAYEDS %0d, missing from the ring %0d", value, dropped_d));
    check(value == loss_sum[LOSS_DMA_DELAYED][0], "DROP_DELAYEDS equals its LOSS words");
    read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_DROP_OTHER, value);
    check(value >= dropped_other, $sformatf(
          "DROP_OTHER %0d, other words missing %0d", value, dropped_other));
    check(value == loss_sum[LOSS_DMA_OTHER][0], "DROP_OTHER equals its LOSS words");

    // beats and gates
    for (int c = BEAT_COUNT_NOBEAT_PROMPTS; c < BEAT_COUNTS; c++) begin
      read_counter(REG_BEAT_COUNT_BASE + 18'(4 * c), value);
      check(value == model.beat_count[c], $sformatf(
            "beat counter %0d: %0d, model %0d", c, value, model.beat_count[c]));
    end
    // the LEADOFF beat counter and the ECG counters are read where a test or the model
    // needs them, because the classifier of this release refuses those addresses
    if (beat_counters || model.beat_count[MODEL_BEAT_COUNT_LEADOFF] != 0 ||
        model.refractory_count != 0 || model.leadoff_entries != 0) begin
      read_counter(REG_BEAT_COUNT_BASE + 4 * MODEL_BEAT_COUNT_LEADOFF, value);
      check(value == model.beat_count[MODEL_BEAT_COUNT_LEADOFF], $sformatf(
            "beat counter LEADOFF %0d, model %0d", value, model.beat_count[MODEL_BEAT_COUNT_LEADOFF]
            ));
      read_counter(REG_ECG_COUNT_BASE + 4 * ECG_COUNT_REFRACTORY, value);
      check(value == model.refractory_count, $sformatf(
            "REFRACTORY %0d, model %0d", value, model.refractory_count));
      read_counter(REG_ECG_COUNT_BASE + 4 * ECG_COUNT_LEADOFF, value);
      check(value == model.leadoff_entries, $sformatf(
            "ECG LEADOFF entries %0d, model %0d", value, model.leadoff_entries));
    end else begin
      $display("LEADOFF and ECG counters not read: the model predicts 0 for each");
    end
    if (model.late_closes > 0)
      $display("%0d closes queued after the tagger took the next mark", model.late_closes);
    if (model.settle_decided > 0)
      $display(
          "%0d trigger arrivals next to RR_SETTLE taken from the RWAVE words", model.settle_decided
      );
    read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, value);
    check(value == 0, $sformatf("LATE_RWAVE %0d", value));
    read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_RWAVE_DROPPED, value);
    check(value == loss_sum[LOSS_RWAVE_QUEUE][0], $sformatf(
          "RWAVE_DROPPED %0d equals its LOSS words, %0d", value, loss_sum[LOSS_RWAVE_QUEUE][0]));
    check(value == rwave_dropped_expected && model.records_dropped == rwave_dropped_expected,
          $sformatf("RWAVE_DROPPED %0d, model %0d, %0d expected", value, model.records_dropped,
                    rwave_dropped_expected));
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int c = 0; c < GATE_COUNTS; c++) begin
        read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * g + 4 * c), value);
        check(value == model.gate_total[g][c], $sformatf(
              "gate %0d counter %0d: %0d, model %0d", g, c, value, model.gate_total[g][c]));
      end
    end

    // epochs
    begin
      longint sum_p;
      longint sum_d;
      longint tail_p;
      longint tail_d;
      longint epochs;
      logic [31:0] data;
      sum_p  = 0;
      sum_d  = 0;
      tail_p = 0;
      tail_d = 0;
      epochs = 0;
      foreach (model.expected[k]) begin
        logic [63:0] word;
        word = model.expected[k];
        if (word[63:60] == WORD_EPOCH_COUNTS) begin
          sum_p += longint'(word[59:30]);
          sum_d += longint'(word[29:0]);
          tail_p = 0;
          tail_d = 0;
          epochs++;
        end
        if (word[63:60] == WORD_PROMPT) tail_p++;
        if (word[63:60] == WORD_DELAYED) tail_d++;
      end
      check(sum_p + tail_p == model.prompts && sum_d + tail_d == model.delayeds,
            "epoch counts add up to the totals");
      reg_read(REG_EPOCH, data);
      check(longint'(data) == model.epoch_final, $sformatf(
            "EPOCH %0d, model %0d", data, model.epoch_final));
      reg_read(REG_LATE_COMMIT, data);
      check(data[15:0] == model.late_commit, $sformatf(
            "LATE_COMMIT %h, model %h", data, model.late_commit));
      $display("epochs %0d, prompts %0d, delayeds %0d, marks %0d, beats %0d", epochs, model.prompts,
               model.delayeds, model.marks_emitted, model.beat_count[BEAT_COUNT_BEATS]);
      $display("coincidences moved across a flagged mark: %0d old-epoch, %0d new-epoch",
               model.moved_old, model.moved_new);
      $display("beat records held for a flagged mark: %0d", model.records_held);
    end
    // a DMA loss marker is the three words of causes 8, 9 and 10 in that order
    begin
      int bad_markers;
      bad_markers = 0;
      foreach (ring_words[k]) begin
        logic [3:0] cause;
        if (ring_words[k][63:60] != WORD_LOSS) continue;
        cause = ring_words[k][59:56];
        if (cause == LOSS_DMA_PROMPT) begin
          if (k + 2 >= ring_words.size() || ring_words[k+1][63:56] != {WORD_LOSS, LOSS_DMA_DELAYED} ||
              ring_words[k+2][63:56] != {WORD_LOSS, LOSS_DMA_OTHER})
            bad_markers++;
        end else if (cause == LOSS_DMA_DELAYED) begin
          if (k < 1 || ring_words[k-1][63:56] != {WORD_LOSS, LOSS_DMA_PROMPT}) bad_markers++;
        end else if (cause == LOSS_DMA_OTHER) begin
          if (k < 2 || ring_words[k-2][63:56] != {WORD_LOSS, LOSS_DMA_PROMPT}) bad_markers++;
        end
      end
      check(bad_markers == 0, $sformatf("%0d DMA loss words outside a marker of three", bad_markers
            ));
    end

    // ring pointers once the host has caught up
    begin
      logic [31:0] write_pointer;
      logic [31:0] fill;
      host_enable = 0;
      while (apb.busy) @(posedge clk);
      reg_read(REG_WR_PTR, write_pointer);
      check(write_pointer == host_rd, $sformatf("WR_PTR %h, host read to %h", write_pointer, host_rd
            ));
      reg_read(REG_FILL, fill);
      check(fill == (write_pointer - host_rd) % ring_size, $sformatf("FILL %0d", fill));
      // NULL fill is padding, not a list-mode word, so WORDS leaves it out
      read_counter(REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_WORDS, value);
      check(value == longint'(ring_words.size() - count_words(WORD_NULL)) % (64'd1 << 32),
            $sformatf(
            "WORDS %0d, words read from the ring %0d (%0d NULL)",
            value,
            ring_words.size(),
            count_words(
                WORD_NULL
            )
            ));
      host_enable = 1;
    end
    check(memory.violations == 0, "AXI rules kept");
    $display("TREADY low on %0d clocks while a rejoin waited on its sector's pending marker",
             links.marker_wait_clocks);
    check(links.early_backpressure == 0, $sformatf(
          "TREADY low on %0d clocks before SORTER_DEPTH singles had come in (first at edge %0d)",
          links.early_backpressure,
          links.first_early_edge
          ));
    check(apb.violations == 0, "APB timing kept");
    check(apb.table_violations == 0, $sformatf(
          "%0d of %0d table accesses held the link more than two clocks",
          apb.table_violations,
          apb.table_accesses
          ));
    if (apb.table_accesses > 0)
      $display(
          "table accesses %0d: link held at most %0d clocks, at most %0d wait states",
          apb.table_accesses,
          apb.table_hold_most,
          apb.table_wait_most
      );
    counters_done = 1;
  endtask

  task automatic end_test();
    check(compare_done && counters_done, "every check group ran");
    plan_cover.check_required();
    $display("compared %0d words", words_compared);
    finish(1);
  endtask

  // shared start of every test
  task automatic bring_up(logic [31:0] ring_bytes);
    wait (rst_n === 1'b1);
    clocks(4);
    setup_dma(ring_bytes);
  endtask

  task automatic commit(logic [1:0] classes);
    reg_write(REG_COMMIT, {30'd0, classes});
  endtask

  // write both banks of the crystal tables for the crystals in use
  task automatic write_tables(int crystals);
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int c = 0; c < crystals; c++) begin
        logic [11:0] gain;
        logic [11:0] offset;
        gain   = 12'($urandom_range(2300, 1800));
        offset = 12'($signed($urandom_range(600)) - 300);
        reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * s + 4 * c), {8'd0, gain, offset});
      end
    end
  endtask

  `include "tb_top_tests.svh"

  initial begin : main
    model = new(N_SECTORS, N_CRYSTALS);
    model.sorter_depth = SORTER_DEPTH;
    links.sorter_depth = SORTER_DEPTH;
    traffic = new(N_SECTORS);
    traffic.crystal_limit = N_CRYSTALS;
    compare_done = 0;
    counters_done = 0;
    drop_mode = DROP_NONE;
    dma_gaps = 0;
    hold_closed_expected = 0;
    rwave_dropped_expected = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    if ($value$plusargs("gate_count=%d", gate_count_arg))
      $display("gate count %0d", gate_count_arg);
    $display("test %s, %0d sectors, %0d crystals", test_name, N_SECTORS, N_CRYSTALS);
    test_started = 1;
    clocks(2);
    check(test_found, $sformatf("test %s exists", test_name));
    if (test_found) wait (test_done);
    end_test();
  end

  // unknown values at the design's inputs
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int s = 0; s < N_SECTORS; s++)
      if ($isunknown(sector_tvalid[s]) || (sector_tvalid[s] && $isunknown(sector_tdata[s])))
        check(0, $sformatf("sector %0d drives an unknown beat", s));
      if ($isunknown({psel, penable}) || (psel && $isunknown({pwrite, paddr, pwdata, pstrb})))
        check(0, "APB drives an unknown value");
      if ($isunknown({awready, wready, bvalid}) || (bvalid && $isunknown(bresp)))
        check(0, "AXI memory drives an unknown value");
    end
  end

  // clocks at which the gate tagger takes each time mark and queues each close
  // The specification leaves their order to clock timing, so the model takes it
  // from here.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (dut.u_gate_tagger.take_a && dut.u_gate_tagger.a_item.kind == ITEM_TIME_MARK)
        model.add_mark_taken(longint'(dut.u_gate_tagger.a_item.stamp), edge_now());
      if (dut.u_gate_tagger.take_b && dut.u_gate_tagger.b_item.kind == ITEM_TIME_MARK)
        model.add_mark_taken(longint'(dut.u_gate_tagger.b_item.stamp), edge_now());
      if (dut.beat_event_valid && dut.beat_event.kind == BEAT_EVENT_MISSED)
        model.add_close_queued(longint'(dut.beat_event.start), edge_now());
    end
  end

  // cover points, declared last so that the random streams of the processes above stay as they were
  tb_top_cover plan_cover (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
