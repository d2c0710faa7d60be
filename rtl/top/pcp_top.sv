module pcp_top
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_ecg_pkg::*;
#(
    parameter int N_SECTORS    = 16,
    parameter int N_CRYSTALS   = 2048,
    // the build parameter shares its name with the package bound, which it never exceeds
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_GATES    = 32,
    /* verilator lint_on VARHIDDEN */
    parameter int SORTER_DEPTH = 32
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_irq,

    // sector links
    input  logic [N_SECTORS-1:0]             i_sector_tvalid,
    output logic [N_SECTORS-1:0]             o_sector_tready,
    input  logic [N_SECTORS-1:0][BEAT_W-1:0] i_sector_tdata,

    // host memory
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic [           3:0] o_axi_awqos,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,

    // registers
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // ecg adc and r-trigger
    output logic o_ecg_sclk,
    output logic o_ecg_cs_n,
    output logic o_ecg_mosi,
    input  logic i_ecg_miso,
    input  logic i_ecg_drdy_n,
    input  logic i_rtrig
);

  // handshakes gated by reset
  logic [N_SECTORS-1:0] sector_tready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic irq;

  // local time and settings
  time_t local_time;
  logic [TIME_STEP_W-1:0] time_step;
  logic [31:0] commit_guard;
  tm_settings_t tm_settings[2];
  logic tm_cur_tag;
  logic tm_pending;
  time_t tm_commit_time;
  logic tm_retire;
  logic [N_SECTORS-1:0] late_commit;
  r_settings_t r_active;
  r_settings_t r_pending;
  logic r_pending_valid;
  logic r_applied;

  // crystal table host access
  logic [N_SECTORS-1:0] table_valid;
  logic table_write;
  logic [LOCAL_ID_W-1:0] table_addr;
  logic table_bank;
  cal_t table_wdata;
  logic [N_SECTORS-1:0] table_done;
  cal_t table_rdata[N_SECTORS];

  // sectors to merge
  single_t [N_SECTORS-1:0] singles;
  logic [N_SECTORS-1:0] single_valid;
  logic [N_SECTORS-1:0] single_ready;
  time_t [N_SECTORS-1:0] horizons;
  logic [N_SECTORS-1:0] stale;
  logic [N_SECTORS-1:0] rejoin;
  logic [N_SECTORS-1:0] marker_busy;
  time_t frontier;
  logic report;
  logic [N_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] loss_reports;
  logic [N_SECTORS-1:0][SECTOR_COUNTS-1:0][31:0] sector_counts;

  // item stream
  item_t [LANES-1:0] merge_items;
  logic [LANES-1:0] merge_valid;
  time_t merge_horizon;
  item_t coinc_in[LANES];
  logic coinc_ready;
  item_t coinc_items[LANES];
  logic [LANES-1:0] coinc_valid;
  logic tagger_ready;
  item_t tagger_items[LANES];
  logic [LANES-1:0] tagger_valid;
  logic fmt_ready;
  logic [LANES-1:0][WORD_W-1:0] words;
  logic [LANES-1:0] word_valid;
  logic word_ready;

  // beats
  logic trigger_valid;
  time_t trigger_time;
  beat_event_t beat_event;
  logic beat_event_valid;
  logic [pcp_beat_pkg::RECORD_CW-1:0] beat_record_count;
  logic [31:0] refractory_count;

  // host memory writer
  logic dma_enable;
  logic dma_restart;
  logic [63:0] ring_base;
  logic [31:0] ring_size;
  logic [31:0] rd_ptr;
  logic [31:0] watermark;
  logic [31:0] flush_timeout;
  logic [31:0] wr_ptr;
  logic [31:0] fill;
  logic dma_error;
  logic dma_error_event;
  logic dma_idle;
  logic watermark_hit;
  // legal SPI_DIV values fit in the low byte
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] spi_div;
  /* verilator lint_on UNUSEDSIGNAL */

  // ecg path
  logic ecg_enable;
  logic ecg_sclk;
  logic ecg_cs_n;
  logic ecg_mosi;
  ecg_raw_t ecg_raw;
  logic ecg_raw_valid;
  logic ecg_restart;
  fit_line_t ecg_line;
  logic ecg_line_update;
  logic ecg_leadoff_event;
  logic ecg_idle;
  logic ecg_fit_valid;
  logic [ECG_PERIOD_W-1:0] ecg_fit_period;
  time_t ecg_fit_time;
  logic [ECG_INDEX_W-1:0] ecg_fit_index;
  logic [FRONTEND_COUNTS-1:0][31:0] ecg_frontend_counts;
  logic [ECG_COUNTS-1:0][31:0] ecg_counts;
  ecg_sample_t ecg_sample;
  logic ecg_sample_valid;
  logic ecg_leadoff;
  ecg_filtered_t ecg_filtered;
  logic ecg_filtered_valid;
  logic ecg_rwave_valid;
  time_t ecg_rwave_time;
  logic ecg_leadoff_valid;
  time_t ecg_leadoff_time;
  logic ecg_template_valid;
  logic [1:0][31:0] detector_counts;

  // counters
  logic [COINC_COUNTS-1:0][31:0] coinc_counts;
  logic [BEAT_COUNTS-1:0][31:0] beat_counts;
  logic [MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] gate_counts;
  logic [1:0][31:0] fmt_counts;
  logic [3:0][31:0] dma_counts;
  logic [31:0] epoch;

  // local time and configuration
  pcp_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_step (time_step),
      .o_local_time(local_time)
  );

  pcp_config #(
      .N_SECTORS (N_SECTORS),
      .N_CRYSTALS(N_CRYSTALS),
      .MAX_GATES (MAX_GATES)
  ) u_config (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pready       (o_apb_pready),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_irq              (irq),
      .i_local_time       (local_time),
      .o_time_step        (time_step),
      .o_commit_guard     (commit_guard),
      .o_tm_settings      (tm_settings),
      .o_tm_cur_tag       (tm_cur_tag),
      .o_tm_pending       (tm_pending),
      .o_tm_commit_time   (tm_commit_time),
      .i_tm_retire        (tm_retire),
      .i_late_commit      (late_commit),
      .o_r_active         (r_active),
      .o_r_pending        (r_pending),
      .o_r_pending_valid  (r_pending_valid),
      .i_r_applied        (r_applied),
      .o_table_valid      (table_valid),
      .o_table_write      (table_write),
      .o_table_addr       (table_addr),
      .o_table_bank       (table_bank),
      .o_table_wdata      (table_wdata),
      .i_table_done       (table_done),
      .i_table_rdata      (table_rdata),
      .o_dma_enable       (dma_enable),
      .o_dma_restart      (dma_restart),
      .o_ring_base        (ring_base),
      .o_ring_size        (ring_size),
      .o_rd_ptr           (rd_ptr),
      .o_watermark        (watermark),
      .o_flush_timeout    (flush_timeout),
      .i_wr_ptr           (wr_ptr),
      .i_fill             (fill),
      .i_dma_error        (dma_error),
      .i_dma_error_event  (dma_error_event),
      .i_dma_idle         (dma_idle),
      .i_watermark_hit    (watermark_hit),
      .o_spi_div          (spi_div),
      .o_ecg_enable       (ecg_enable),
      .i_ecg_leadoff      (ecg_leadoff),
      .i_ecg_leadoff_event(ecg_leadoff_event),
      .i_ecg_fit_valid    (ecg_fit_valid),
      .i_ecg_template     (ecg_template_valid),
      .i_ecg_idle         (ecg_idle),
      .i_fit_period       (ecg_fit_period),
      .i_fit_time         (ecg_fit_time),
      .i_fit_index        (ecg_fit_index),
      .i_ecg_counts       (ecg_counts),
      .i_sector_counts    (sector_counts),
      .i_coinc_counts     (coinc_counts),
      .i_beat_counts      (beat_counts),
      .i_fmt_counts       (fmt_counts),
      .i_dma_counts       (dma_counts),
      .i_gate_counts      (gate_counts),
      .i_epoch            (epoch)
  );

  // ecg front end and clock fit
  pcp_ecg_frontend u_ecg_frontend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (ecg_enable),
      .i_spi_div      (spi_div[SPI_DIV_W-1:0]),
      .i_settings     (r_active),
      .i_local_time   (local_time),
      .o_sclk         (ecg_sclk),
      .o_cs_n         (ecg_cs_n),
      .o_mosi         (ecg_mosi),
      .i_miso         (i_ecg_miso),
      .i_drdy_n       (i_ecg_drdy_n),
      .i_line         (ecg_line),
      .i_line_update  (ecg_line_update),
      .o_raw          (ecg_raw),
      .o_raw_valid    (ecg_raw_valid),
      .o_restart      (ecg_restart),
      .o_leadoff      (ecg_leadoff),
      .o_leadoff_event(ecg_leadoff_event),
      .o_idle         (ecg_idle),
      .o_counts       (ecg_frontend_counts)
  );

  pcp_ecg_clockfit u_ecg_clockfit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (ecg_restart),
      .i_raw         (ecg_raw),
      .i_raw_valid   (ecg_raw_valid),
      .o_sample      (ecg_sample),
      .o_sample_valid(ecg_sample_valid),
      .o_line        (ecg_line),
      .o_line_update (ecg_line_update),
      .o_fit_valid   (ecg_fit_valid),
      .o_fit_period  (ecg_fit_period),
      .o_fit_time    (ecg_fit_time),
      .o_fit_index   (ecg_fit_index)
  );

  pcp_rwave_filter u_rwave_filter (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (ecg_restart),
      .i_sample        (ecg_sample),
      .i_sample_valid  (ecg_sample_valid),
      .i_leadoff_level (r_active.leadoff_level),
      .o_filtered      (ecg_filtered),
      .o_filtered_valid(ecg_filtered_valid)
  );

  pcp_rwave_detector u_rwave_detector (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (ecg_restart),
      .i_filtered      (ecg_filtered),
      .i_filtered_valid(ecg_filtered_valid),
      .i_settings      (r_active),
      .o_rwave_valid   (ecg_rwave_valid),
      .o_rwave_time    (ecg_rwave_time),
      .o_leadoff_valid (ecg_leadoff_valid),
      .o_leadoff_time  (ecg_leadoff_time),
      .o_template_valid(ecg_template_valid),
      .o_counts        (detector_counts)
  );

  // ecg counters in register order
  always_comb begin
    ecg_counts = '0;
    ecg_counts[FRONTEND_COUNTS-1:0] = ecg_frontend_counts;
    ecg_counts[ECG_COUNT_RWAVES] = detector_counts[0];
    ecg_counts[ECG_COUNT_REFRACTORY] = refractory_count;
    ecg_counts[ECG_COUNT_RELEARN] = detector_counts[1];
  end

  // sectors
  for (genvar sector = 0; sector < N_SECTORS; sector++) begin : g_sector
    logic table_read;
    logic [LOCAL_ID_W-1:0] table_read_addr;
    cal_t table_read_data[2];
    logic table_hold;

    pcp_crystal_table #(
        .N_CRYSTALS(N_CRYSTALS)
    ) u_table (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_read      (table_read),
        .i_read_addr (table_read_addr),
        .o_read_data (table_read_data),
        .o_hold      (table_hold),
        .i_host_valid(table_valid[sector]),
        .i_host_write(table_write),
        .i_host_addr (table_addr),
        .i_host_bank (table_bank),
        .i_host_wdata(table_wdata),
        .o_host_done (table_done[sector]),
        .o_host_rdata(table_rdata[sector])
    );

    pcp_ingress #(
        .SECTOR      (sector),
        .N_CRYSTALS  (N_CRYSTALS),
        .SORTER_DEPTH(SORTER_DEPTH)
    ) u_ingress (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tvalid        (i_sector_tvalid[sector]),
        .o_tready        (sector_tready[sector]),
        .i_tdata         (beat_t'(i_sector_tdata[sector])),
        .i_local_time    (local_time),
        .i_tm_settings   (tm_settings),
        .i_tm_cur_tag    (tm_cur_tag),
        .i_tm_pending    (tm_pending),
        .i_tm_commit_time(tm_commit_time),
        .o_late_commit   (late_commit[sector]),
        .o_table_read    (table_read),
        .o_table_addr    (table_read_addr),
        .i_table_data    (table_read_data),
        .i_table_hold    (table_hold),
        .o_single        (singles[sector]),
        .o_single_valid  (single_valid[sector]),
        .i_single_ready  (single_ready[sector]),
        .o_horizon       (horizons[sector]),
        .o_stale         (stale[sector]),
        .o_rejoin        (rejoin[sector]),
        .i_marker_busy   (marker_busy[sector]),
        .i_frontier      (frontier),
        .i_report        (report),
        .o_loss_report   (loss_reports[sector]),
        .o_counts        (sector_counts[sector])
    );
  end

  pcp_merge #(
      .N_SECTORS(N_SECTORS)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_single        (singles),
      .i_single_valid  (single_valid),
      .o_single_ready  (single_ready),
      .i_horizon       (horizons),
      .i_stale         (stale),
      .i_rejoin        (rejoin),
      .o_marker_busy   (marker_busy),
      .o_frontier      (frontier),
      .i_local_time    (local_time),
      .i_tm_pending    (tm_pending),
      .i_tm_commit_time(tm_commit_time),
      .o_report        (report),
      .i_loss_report   (loss_reports),
      .o_items         (merge_items),
      .o_valid         (merge_valid),
      .i_ready         (coinc_ready),
      .o_horizon       (merge_horizon)
  );

  // the merge hands its lanes over packed, the coincidence unit takes them unpacked
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign coinc_in[lane] = merge_items[lane];
  end

  pcp_coinc u_coinc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_items       (coinc_in),
      .i_valid       (merge_valid),
      .o_ready       (coinc_ready),
      .i_horizon     (merge_horizon),
      .i_tm_settings (tm_settings),
      .i_tm_cur_tag  (tm_cur_tag),
      .i_tm_pending  (tm_pending),
      .o_items       (coinc_items),
      .o_valid       (coinc_valid),
      .i_ready       (tagger_ready),
      .o_epoch_retire(tm_retire),
      .o_counts      (coinc_counts)
  );

  // beat sources: the external trigger, and the ECG detector once it is connected
  pcp_trigger u_trigger (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rtrig          (i_rtrig),
      .i_local_time     (local_time),
      .i_trigger_latency(r_active.trigger_latency),
      .o_rwave_valid    (trigger_valid),
      .o_rwave_time     (trigger_time)
  );

  pcp_beat_classifier u_beat_classifier (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_trigger_valid   (trigger_valid),
      .i_trigger_time    (trigger_time),
      .i_ecg_rwave_valid (ecg_rwave_valid),
      .i_ecg_rwave_time  (ecg_rwave_time),
      .i_leadoff_valid   (ecg_leadoff_valid),
      .i_leadoff_time    (ecg_leadoff_time),
      .i_local_time      (local_time),
      .i_commit_guard    (commit_guard),
      .i_r_active        (r_active),
      .i_r_pending_valid (r_pending_valid),
      .i_r_pending       (r_pending),
      .i_record_count    (beat_record_count),
      .o_r_applied       (r_applied),
      .o_event           (beat_event),
      .o_event_valid     (beat_event_valid),
      .o_refractory_count(refractory_count)
  );


  pcp_gate_tagger #(
      .MAX_GATES(MAX_GATES)
  ) u_gate_tagger (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_items         (coinc_items),
      .i_valid         (coinc_valid),
      .o_ready         (tagger_ready),
      .i_event         (beat_event),
      .i_event_valid   (beat_event_valid),
      .o_record_count  (beat_record_count),
      .i_tm_pending    (tm_pending),
      .i_tm_commit_time(tm_commit_time),
      .o_items         (tagger_items),
      .o_valid         (tagger_valid),
      .i_ready         (fmt_ready),
      .o_counts        (beat_counts),
      .o_gate_counts   (gate_counts)
  );

  // list-mode output
  pcp_listmode_fmt u_listmode_fmt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_items     (tagger_items),
      .i_valid     (tagger_valid),
      .o_ready     (fmt_ready),
      .o_words     (words),
      .o_word_valid(word_valid),
      .i_word_ready(word_ready),
      .o_epoch     (epoch),
      .o_counts    (fmt_counts)
  );

  pcp_dma_writer u_dma_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_words        (words),
      .i_word_valid   (word_valid),
      .o_word_ready   (word_ready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awlock   (o_axi_awlock),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awqos    (o_axi_awqos),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (axi_bready),
      .i_enable       (dma_enable),
      .i_restart      (dma_restart),
      .i_ring_base    (ring_base),
      .i_ring_size    (ring_size),
      .i_rd_ptr       (rd_ptr),
      .i_watermark    (watermark),
      .i_flush_timeout(flush_timeout),
      .o_wr_ptr       (wr_ptr),
      .o_fill         (fill),
      .o_error        (dma_error),
      .o_error_event  (dma_error_event),
      .o_idle         (dma_idle),
      .o_watermark_hit(watermark_hit),
      .o_counts       (dma_counts)
  );

  // registered outputs still hold their old state in the first cycle of a reset,
  // so every handshake and the interrupt are also gated by the reset input
  assign o_sector_tready = i_rst_n ? sector_tready : '0;
  assign o_axi_awvalid = i_rst_n && axi_awvalid;
  assign o_axi_wvalid = i_rst_n && axi_wvalid;
  assign o_axi_bready = i_rst_n && axi_bready;
  assign o_irq = i_rst_n && irq;

  assign o_ecg_cs_n = !i_rst_n || ecg_cs_n;
  assign o_ecg_sclk = i_rst_n && ecg_sclk;
  assign o_ecg_mosi = i_rst_n && ecg_mosi;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_sector_tready == '0 && !o_apb_pready &&
                    !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready && !o_irq &&
                    o_ecg_cs_n && !o_ecg_sclk && !o_ecg_mosi)
  else $error("pcp_top: an output is active during reset");
`endif

endmodule
