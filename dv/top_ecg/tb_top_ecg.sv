// named tb_top because the shared APB master reaches the links through tb_top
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
  localparam real CLOCK_NS = 15.625;
  localparam longint WRAP = 64'd1 << TIME_W;

  // clock, reset and edge numbers
  logic clk;
  logic clock_rst_n;
  logic test_rst_n = 1'b1;
  logic rst_n;
  logic [63:0] edge_next = 0;
  real edge0_ns = -1.0;

  pcp_tb_clk #(
      .MAX_CYCLES(30_000_000)
  ) clock (
      .o_clk  (clk),
      .o_rst_n(clock_rst_n)
  );

  assign rst_n = clock_rst_n & test_rst_n;

  always @(posedge clk) begin
    if (rst_n && edge_next == 0) edge0_ns = $realtime;
    edge_next <= rst_n ? edge_next + 64'd1 : 64'd0;
  end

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
  logic                                 ecg_miso;
  logic                                 ecg_drdy_n;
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
      .i_ecg_miso     (ecg_miso),
      .i_ecg_drdy_n   (ecg_drdy_n),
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

  tb_ecg_adc adc (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sclk  (ecg_sclk),
      .i_cs_n  (ecg_cs_n),
      .i_mosi  (ecg_mosi),
      .o_miso  (ecg_miso),
      .o_drdy_n(ecg_drdy_n)
  );

  // arrival edges of data-ready, as the specification defines them
  logic drdy_sampled = 1'b1;
  longint arrival_edge[$];
  longint arrival_index[$];
  longint frame_started_at = -1;
  longint frame_ended_at = -1;
  bit in_frame = 0;
  int overrun_sure = 0;
  int overrun_edge = 0;
  longint arrivals_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      drdy_sampled = 1'b1;
      in_frame = 0;
    end else begin
      longint n;
      n = longint'(edge_next);
      if (ecg_drdy_n === 1'b0 && drdy_sampled === 1'b1) begin
        arrivals_seen++;
        arrival_edge.push_back(n);
        arrival_index.push_back(adc.latest_index);
        // overrun: a falling edge while a DATA frame is in progress
        if (in_frame && n - frame_started_at > 2) overrun_sure++;
        else if (in_frame || (frame_ended_at >= 0 && n - frame_ended_at <= 2)) overrun_edge++;
      end
      drdy_sampled = ecg_drdy_n;
      if (ecg_cs_n === 1'b0 && !in_frame) begin
        in_frame = 1;
        frame_started_at = n;
      end else if (ecg_cs_n === 1'b1 && in_frame) begin
        in_frame = 0;
        frame_ended_at = n;
      end
    end
  end

  // data frame starts, checked only when a test sets start_check
  bit start_check = 0;
  logic start_cs_sampled = 1'b1;
  logic start_drdy_sampled = 1'b1;
  bit start_counting = 0;
  longint start_pending[$];
  longint start_fall = -1;
  longint start_rise = -1;
  longint start_rise_before = -1;
  longint start_arrival[$];
  longint start_fall_edge[$];
  int start_frames = 0;
  int start_wrong = 0;
  int start_orphans = 0;
  int start_overruns = 0;
  int start_delay_count[int];

  // test state
  string test_name;
  string outdir;
  logic [63:0] ring_words[$];
  logic [31:0] ring_size;
  logic [31:0] host_rd;
  bit host_enable = 0;
  int host_pace = 200;

  function automatic longint edge_now();
    return longint'(edge_next);
  endfunction

  function automatic longint local_now();
    return model.local_time(edge_now());
  endfunction

  // scanner time of a simulation time, between clock edges by proportion
  function automatic real scanner_at(real ns);
    longint n;
    real fraction;
    n = longint'($floor((ns - edge0_ns) / CLOCK_NS));
    fraction = (ns - edge0_ns) / CLOCK_NS - real'(n);
    return real'(model.local_time(
        n
    )) + fraction * real'(model.local_time(
        n + 1
    ) - model.local_time(
        n
    ));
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

  task automatic read_counter(logic [17:0] addr, output longint value);
    logic [31:0] data;
    reg_read(addr, data);
    value = longint'(data);
  endtask

  task automatic read_ecg_counter(int which, output longint value);
    read_counter(REG_ECG_COUNT_BASE + 18'(4 * which), value);
  endtask

  // ring and host
  task automatic setup_dma(logic [31:0] size);
    ring_size = size;
    memory.ring_base = RING_BASE;
    memory.ring_size = 64'(size);
    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, RING_BASE[63:32]);
    reg_write(REG_RING_SIZE, size);
    reg_write(REG_FLUSH_TIMEOUT, 256);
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
    while (host_rd != write_pointer) begin
      ring_words.push_back(memory.read_word(RING_BASE + 64'(host_rd)));
      host_rd = (host_rd + 8) % ring_size;
    end
    apb.write(REG_RD_PTR, host_rd, err);
  endtask

  initial begin : host
    forever begin
      clocks(host_pace);
      if (host_enable && rst_n) host_poll();
    end
  end

  `include "tb_top_ecg_tests.svh"

  initial begin : main
    model = new(N_SECTORS, N_CRYSTALS);
    model.sorter_depth = SORTER_DEPTH;
    links.sorter_depth = SORTER_DEPTH;
    traffic = new(N_SECTORS);
    traffic.crystal_limit = N_CRYSTALS;
    traffic.pair_gap = 0;
    traffic.random_gap = 0;
    traffic.scatter_gap = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_ecg_beats";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = {"build/top_ecg/", test_name};
    void'($system({"mkdir -p ", outdir}));
    $display("test %s, %0d sectors, %0d crystals", test_name, N_SECTORS, N_CRYSTALS);
    run_test(test_name);
    check(adc.violations == 0, $sformatf("%0d ECG ADC rule violations", adc.violations));
    check(memory.violations == 0, "AXI rules kept");
    check(apb.violations == 0, "APB timing kept");
    finish(10);
  end

  // cover points of the test plan, declared last so that the random streams above stay as they were
  tb_top_cover plan_cover (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // DATA frame starts against the frame start rule, declared last so that the random streams
  // above stay as they were. A pin first sampled changed at edge n was driven at edge n - 1,
  // which is the edge the rule names.
  always @(posedge clk) begin
    if (!rst_n || !start_check) begin
      start_cs_sampled = 1'b1;
      start_drdy_sampled = 1'b1;
      start_counting = 0;
      start_pending.delete();
      start_fall = -1;
      start_rise = -1;
    end else begin
      longint n;
      n = longint'(edge_next);
      if (ecg_drdy_n === 1'b0 && start_drdy_sampled === 1'b1 && start_counting)
        start_pending.push_back(n);
      start_drdy_sampled = ecg_drdy_n;
      if (ecg_cs_n === 1'b0 && start_cs_sampled === 1'b1) begin
        start_fall = n - 1;
        start_rise_before = start_rise;
      end
      if (ecg_cs_n === 1'b1 && start_cs_sampled === 1'b0) begin
        start_rise = n - 1;
        if (adc.bit_count == 8) begin
          start_counting = adc.converting;
          start_pending.delete();
        end else if (adc.bit_count == 24) begin
          if (start_pending.size() == 0) begin
            start_orphans++;
            if (start_orphans <= 3) $display("DATA frame at %0d without an arrival", start_fall);
          end else begin
            longint arrival;
            longint expected;
            int delay;
            arrival  = start_pending.pop_front();
            expected = arrival + 4;
            if (start_rise_before >= 0 && start_rise_before + adc.spi_div + 1 > expected)
              expected = start_rise_before + adc.spi_div + 1;
            start_frames++;
            start_arrival.push_back(arrival);
            start_fall_edge.push_back(start_fall);
            delay = int'(start_fall - arrival);
            if (!start_delay_count.exists(delay)) start_delay_count[delay] = 0;
            start_delay_count[delay]++;
            if (start_fall != expected) begin
              start_wrong++;
              if (start_wrong <= 5)
                $display("DATA frame %0d: arrival %0d, CS_N rise %0d, fall %0d, expected %0d",
                         start_frames - 1, arrival, start_rise_before, start_fall, expected);
            end
            while (start_pending.size() > 0 && start_pending[0] <= start_rise - 3) begin
              void'(start_pending.pop_front());
              start_overruns++;
            end
          end
        end
      end
      start_cs_sampled = ecg_cs_n;
    end
  end

endmodule
