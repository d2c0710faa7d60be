module pcp_config
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_config_pkg::*;
#(
    parameter int N_SECTORS  = 16,
    parameter int N_CRYSTALS = 2048,
    // the build parameter shares its name with the package bound, which it never exceeds
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_GATES  = 32
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic             i_apb_psel,
    input  logic             i_apb_penable,
    input  logic             i_apb_pwrite,
    // bits [1:0] are ignored, as the registers are words
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_addr_t        i_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [31:0] i_apb_pwdata,
    input  logic      [ 3:0] i_apb_pstrb,
    // protection attributes carry no meaning for this slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ 2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [31:0] o_apb_prdata,
    output logic             o_apb_pready,
    output logic             o_apb_pslverr,
    output logic             o_irq,

    // local time
    input  time_t                   i_local_time,
    output logic  [TIME_STEP_W-1:0] o_time_step,
    output logic  [           31:0] o_commit_guard,

    // time-mark class
    output tm_settings_t                 o_tm_settings   [2],
    output logic                         o_tm_cur_tag,
    output logic                         o_tm_pending,
    output time_t                        o_tm_commit_time,
    input  logic                         i_tm_retire,
    input  logic         [N_SECTORS-1:0] i_late_commit,

    // r-wave class
    output r_settings_t o_r_active,
    output r_settings_t o_r_pending,
    output logic        o_r_pending_valid,
    input  logic        i_r_applied,

    // crystal table host ports
    output logic [ N_SECTORS-1:0] o_table_valid,
    output logic                  o_table_write,
    output logic [LOCAL_ID_W-1:0] o_table_addr,
    output logic                  o_table_bank,
    output cal_t                  o_table_wdata,
    input  logic [ N_SECTORS-1:0] i_table_done,
    input  cal_t                  i_table_rdata[N_SECTORS],

    // host memory writer
    output logic        o_dma_enable,
    output logic        o_dma_restart,
    output logic [63:0] o_ring_base,
    output logic [31:0] o_ring_size,
    output logic [31:0] o_rd_ptr,
    output logic [31:0] o_watermark,
    output logic [31:0] o_flush_timeout,
    input  logic [31:0] i_wr_ptr,
    input  logic [31:0] i_fill,
    input  logic        i_dma_error,
    input  logic        i_dma_error_event,
    input  logic        i_dma_idle,
    input  logic        i_watermark_hit,
    output logic [31:0] o_spi_div,

    // ecg path
    output logic                           o_ecg_enable,
    input  logic                           i_ecg_leadoff,
    input  logic                           i_ecg_leadoff_event,
    input  logic                           i_ecg_fit_valid,
    input  logic                           i_ecg_template,
    input  logic                           i_ecg_idle,
    input  logic  [ECG_PERIOD_W-1:0]       i_fit_period,
    input  time_t                          i_fit_time,
    input  logic  [ ECG_INDEX_W-1:0]       i_fit_index,
    input  logic  [  ECG_COUNTS-1:0][31:0] i_ecg_counts,

    // counters
    input logic [   N_SECTORS-1:0][SECTOR_COUNTS-1:0][31:0] i_sector_counts,
    input logic [COINC_COUNTS-1:0][             31:0]       i_coinc_counts,
    input logic [ BEAT_COUNTS-1:0][             31:0]       i_beat_counts,
    input logic [             1:0][             31:0]       i_fmt_counts,
    input logic [             3:0][             31:0]       i_dma_counts,
    input logic [   MAX_GATES-1:0][  GATE_COUNTS-1:0][31:0] i_gate_counts,
    input logic [            31:0]                          i_epoch
);

  localparam int SECTOR_INDEX_W = SECTOR_W;

  // bus phase
  logic held_r;
  reg_addr_t addr_r;
  logic access;
  logic complete;
  logic write_ok;
  logic strobe_ok;
  reg_addr_t word_addr;
  page_offset_t offset;

  // crystal table window
  logic table_hit;
  logic table_legal;
  logic table_done;
  logic table_wait;
  logic bus_complete;
  logic [SECTOR_INDEX_W-1:0] table_sector;
  logic [LOCAL_ID_W-1:0] table_crystal;
  cal_t table_rdata;
  cal_t table_data_r;
  logic table_returned_r;

  // read path
  logic [31:0] read_data;
  logic read_mapped;

  // write decode
  logic write_legal;
  logic commit_refused;
  logic request_tm;
  logic request_r;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [N_SECTORS-1:0] late_clear;

  // registers
  logic [TIME_STEP_W-1:0] time_step_r, time_step_nxt;
  logic [31:0] commit_guard_r, commit_guard_nxt;
  logic [15:0] time_high_r, time_high_nxt;

  tm_settings_t tm_shadow_r, tm_shadow_nxt;
  tm_settings_t tm_bank_r[2];
  logic tm_tag_r;
  logic tm_requested_r;
  logic tm_search_r;
  logic tm_first_r;
  logic tm_pending_r;
  time_t tm_candidate_r;
  time_t tm_request_time_r;
  time_t time_prev_r;
  time_t candidate;
  time_t request_time;
  logic [31:0] tm_guard_r;
  time_t commit_time_r;
  time_t mark_r, mark_nxt;
  time_t mark_step_r;
  logic [MARK_LEAD_W-1:0] mark_lead;
  logic mark_passed;
  logic [SEARCH_W-1:0] search_margin;
  logic candidate_found;

  r_settings_t r_shadow_r, r_shadow_nxt;
  r_settings_t r_pending_r;
  r_settings_t r_active_r;
  logic r_pending_valid_r;

  logic [IRQ_BITS-1:0] irq_status_r, irq_status_nxt;
  logic [IRQ_BITS-1:0] irq_enable_r, irq_enable_nxt;
  logic [IRQ_BITS-1:0] irq_events;
  logic irq_r;
  logic [N_SECTORS-1:0] late_commit_r, late_commit_nxt;

  logic dma_enable_r, dma_enable_nxt;
  logic dma_restart_r, dma_restart_nxt;
  logic [63:0] ring_base_r, ring_base_nxt;
  logic [31:0] ring_size_r, ring_size_nxt;
  logic [31:0] rd_ptr_r, rd_ptr_nxt;
  logic [31:0] watermark_r, watermark_nxt;
  logic [31:0] flush_timeout_r, flush_timeout_nxt;
  logic [31:0] spi_div_r, spi_div_nxt;
  logic ecg_enable_r, ecg_enable_nxt;
  logic [ECG_PERIOD_W-33:0] fit_period_high_r;
  logic [TIME_W-33:0] fit_time_high_r;
  logic [ECG_INDEX_W-1:0] fit_index_r;
  logic read_done;

  tm_settings_t tm_written;
  r_settings_t r_written;
  logic tm_write_legal;
  logic r_write_legal;

  // bus phase and decode
  // The address is registered in the setup phase, so the read multiplexer
  // does not hang off the address port. A transfer without a setup phase (one
  // held through reset) waits a clock for it.
  assign access = i_apb_psel && i_apb_penable && held_r && i_rst_n;
  assign strobe_ok = (i_apb_pstrb == 4'hF);
  assign word_addr = {addr_r[APB_ADDR_W-1:2], 2'b00};
  assign offset = word_addr[PAGE_W-1:0];

  assign table_hit = (word_addr[17:16] == 2'b01) || (word_addr[17:16] == 2'b10);
  assign table_sector = {word_addr[17], word_addr[15:13]};
  assign table_crystal = word_addr[12:2];
  assign table_legal = (32'(table_sector) < N_SECTORS) && (32'(table_crystal) < N_CRYSTALS) &&
      !tm_requested_r && (!i_apb_pwrite || strobe_ok);
  assign table_done = |(i_table_done & o_table_valid);

  // a legal table access waits for the sector's table, a read one clock more for its
  // registered data, and everything else is done at once
  assign table_wait = table_hit && table_legal && (i_apb_pwrite ? !table_done : !table_returned_r);
  assign complete = access && !table_wait;

  assign write_ok = complete && i_apb_pwrite && !table_hit && write_legal;

  // crystal table requests
  always_comb begin
    o_table_valid = '0;
    table_rdata   = '0;
    for (int sector = 0; sector < N_SECTORS; sector++) begin
      if (table_sector == SECTOR_INDEX_W'(sector)) begin
        o_table_valid[sector] = access && table_hit && table_legal && !table_returned_r;
        table_rdata           = i_table_rdata[sector];
      end
    end
  end

  assign o_table_write = i_apb_pwrite;
  assign o_table_addr = table_crystal;
  assign o_table_bank = ~tm_bank_r[tm_tag_r].bank_select;
  assign o_table_wdata = i_apb_pwdata[CAL_W-1:0];

  // first mark at or after the local time of this clock
  // Local time is within one period of mark_r and moves by at most 2^16 per
  // clock, so the low bits of the difference tell whether the mark has passed.
  // Marks are thousands of clocks apart, so the next one is formed a clock late.
  assign mark_lead = mark_r[MARK_LEAD_W-1:0] - i_local_time[MARK_LEAD_W-1:0];
  assign mark_passed = mark_lead[MARK_LEAD_W-1];
  assign mark_nxt = mark_passed ? mark_step_r : mark_r;

  // commit time search
  // The first step takes the mark and local time of the request clock from
  // registers that follow them in every clock, so the write decode does not
  // reach the candidate adder. While the search runs, the candidate's margin
  // over the guard lies within +-2^32, so its sign in 33 bits decides.
  assign candidate = tm_first_r ? mark_r : tm_candidate_r;
  assign request_time = tm_first_r ? time_prev_r : tm_request_time_r;
  assign search_margin = candidate[SEARCH_W-1:0] - request_time[SEARCH_W-1:0] -
      SEARCH_W'(tm_guard_r);
  assign candidate_found = !search_margin[SEARCH_W-1];

  // register writes
  always_comb begin
    tm_written = tm_write(tm_shadow_r, offset, i_apb_pwdata, tm_write_legal);
    r_written  = r_write(r_shadow_r, offset, i_apb_pwdata, MAX_GATES, r_write_legal);
  end

  always_comb begin
    write_legal       = 1'b0;
    commit_refused    = 1'b0;
    request_tm        = 1'b0;
    request_r         = 1'b0;
    irq_clear         = '0;
    late_clear        = '0;
    time_step_nxt     = time_step_r;
    commit_guard_nxt  = commit_guard_r;
    tm_shadow_nxt     = tm_shadow_r;
    r_shadow_nxt      = r_shadow_r;
    irq_enable_nxt    = irq_enable_r;
    dma_enable_nxt    = dma_enable_r;
    dma_restart_nxt   = 1'b0;
    ring_base_nxt     = ring_base_r;
    ring_size_nxt     = ring_size_r;
    rd_ptr_nxt        = rd_ptr_r;
    watermark_nxt     = watermark_r;
    flush_timeout_nxt = flush_timeout_r;
    spi_div_nxt       = spi_div_r;
    ecg_enable_nxt    = ecg_enable_r;

    if (strobe_ok) begin
      case (word_addr[APB_ADDR_W-1:PAGE_W])
        REG_WINDOW[APB_ADDR_W-1:PAGE_W]: begin
          write_legal   = tm_write_legal && !tm_requested_r;
          tm_shadow_nxt = tm_written;
        end
        REG_BEAT_SOURCE[APB_ADDR_W-1:PAGE_W]: begin
          write_legal  = r_write_legal && !r_pending_valid_r;
          r_shadow_nxt = r_written;
        end
        default: begin
          case (word_addr)
            REG_TIME_STEP: begin
              write_legal   = 1'b1;
              time_step_nxt = i_apb_pwdata;
            end
            REG_COMMIT: begin
              commit_refused = (i_apb_pwdata[COMMIT_TIME_MARK_BIT] && tm_requested_r) ||
                  (i_apb_pwdata[COMMIT_RWAVE_BIT] && r_pending_valid_r);
              write_legal = !commit_refused;
              request_tm = i_apb_pwdata[COMMIT_TIME_MARK_BIT];
              request_r = i_apb_pwdata[COMMIT_RWAVE_BIT];
            end
            REG_COMMIT_GUARD: begin
              write_legal      = 1'b1;
              commit_guard_nxt = i_apb_pwdata;
            end
            REG_IRQ_STATUS: begin
              write_legal = 1'b1;
              irq_clear   = i_apb_pwdata[IRQ_BITS-1:0];
            end
            REG_IRQ_ENABLE: begin
              write_legal    = 1'b1;
              irq_enable_nxt = i_apb_pwdata[IRQ_BITS-1:0];
            end
            REG_LATE_COMMIT: begin
              write_legal = 1'b1;
              late_clear  = i_apb_pwdata[N_SECTORS-1:0];
            end
            REG_DMA_CTRL: begin
              write_legal     = 1'b1;
              dma_enable_nxt  = i_apb_pwdata[DMA_ENABLE_BIT];
              dma_restart_nxt = i_apb_pwdata[DMA_RESTART_BIT];
            end
            REG_RING_BASE_LO: begin
              write_legal = !dma_enable_r && (i_apb_pwdata[7:0] == '0);
              ring_base_nxt[31:0] = i_apb_pwdata;
            end
            REG_RING_BASE_HI: begin
              write_legal = !dma_enable_r;
              ring_base_nxt[63:32] = i_apb_pwdata;
            end
            REG_RING_SIZE: begin
              write_legal = !dma_enable_r && (i_apb_pwdata[7:0] == '0) &&
                  (i_apb_pwdata >= 32'd1024);
              ring_size_nxt = i_apb_pwdata;
            end
            REG_RD_PTR: begin
              write_legal = (i_apb_pwdata[2:0] == '0);
              rd_ptr_nxt  = i_apb_pwdata;
            end
            REG_WATERMARK: begin
              write_legal   = !dma_enable_r;
              watermark_nxt = i_apb_pwdata;
            end
            REG_FLUSH_TIMEOUT: begin
              write_legal       = !dma_enable_r;
              flush_timeout_nxt = i_apb_pwdata;
            end
            REG_SPI_DIV: begin
              write_legal = !ecg_enable_r && (i_apb_pwdata >= 32'd1) &&
                  (i_apb_pwdata <= SPI_DIV_MAX);
              spi_div_nxt = i_apb_pwdata;
            end
            REG_ECG_CTRL: begin
              write_legal    = 1'b1;
              ecg_enable_nxt = i_apb_pwdata[ECG_ENABLE_BIT];
            end
            default: write_legal = 1'b0;
          endcase
        end
      endcase
    end
  end

  // interrupt events, where a new event wins over a clear in the same clock
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_WATERMARK_BIT] = i_watermark_hit;
    irq_events[IRQ_DMA_ERROR_BIT] = i_dma_error_event;
    irq_events[IRQ_LATE_COMMIT_BIT] = |i_late_commit;
    irq_events[IRQ_COMMIT_REFUSED_BIT] = complete && i_apb_pwrite && !table_hit &&
        (word_addr == REG_COMMIT) && strobe_ok && commit_refused;
    irq_events[IRQ_TM_APPLIED_BIT] = i_tm_retire && tm_pending_r;
    irq_events[IRQ_R_APPLIED_BIT] = i_r_applied && r_pending_valid_r;
    irq_events[IRQ_LEAD_OFF_BIT] = i_ecg_leadoff_event;

    irq_status_nxt = irq_status_r & ~(write_ok ? irq_clear : '0) | irq_events;
    late_commit_nxt = late_commit_r & ~(write_ok ? late_clear : '0) | i_late_commit;
  end

  // local time high half, latched by a read of the low half
  assign read_done = complete && !i_apb_pwrite && !table_hit;
  assign time_high_nxt = (read_done && (word_addr == REG_LOCAL_TIME_LO)) ?
      i_local_time[TIME_W-1:32] : time_high_r;

  // fit registers, latched the same way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_period_high_r <= '0;
      fit_time_high_r   <= '0;
      fit_index_r       <= '0;
    end else if (read_done) begin
      if (word_addr == REG_FIT_PERIOD_LO) begin
        fit_period_high_r <= i_fit_period[ECG_PERIOD_W-1:32];
      end
      if (word_addr == REG_FIT_TIME_LO) begin
        fit_time_high_r <= i_fit_time[TIME_W-1:32];
        fit_index_r     <= i_fit_index;
      end
    end
  end

  // bus state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r           <= 1'b0;
      addr_r           <= '0;
      table_returned_r <= 1'b0;
      table_data_r     <= '0;
    end else begin
      held_r <= i_apb_psel && !complete;
      if (i_apb_psel && !held_r) begin
        addr_r <= i_apb_paddr;
      end
      table_returned_r <= access && table_done && !i_apb_pwrite;
      if (table_done) begin
        table_data_r <= table_rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_step_r     <= TIME_STEP_RESET;
      commit_guard_r  <= COMMIT_GUARD_RESET;
      time_high_r     <= '0;
      tm_shadow_r     <= tm_reset_value();
      r_shadow_r      <= r_reset_value();
      irq_status_r    <= '0;
      irq_enable_r    <= '0;
      irq_r           <= 1'b0;
      late_commit_r   <= '0;
      dma_enable_r    <= 1'b0;
      dma_restart_r   <= 1'b0;
      ring_base_r     <= '0;
      ring_size_r     <= '0;
      rd_ptr_r        <= '0;
      watermark_r     <= '0;
      flush_timeout_r <= FLUSH_TIMEOUT_RESET;
      spi_div_r       <= SPI_DIV_RESET;
      ecg_enable_r    <= 1'b0;
    end else begin
      time_high_r   <= time_high_nxt;
      irq_status_r  <= irq_status_nxt;
      irq_r         <= |(irq_status_nxt & (write_ok ? irq_enable_nxt : irq_enable_r));
      late_commit_r <= late_commit_nxt;
      dma_restart_r <= write_ok && dma_restart_nxt;
      if (write_ok) begin
        time_step_r     <= time_step_nxt;
        commit_guard_r  <= commit_guard_nxt;
        tm_shadow_r     <= tm_shadow_nxt;
        r_shadow_r      <= r_shadow_nxt;
        irq_enable_r    <= irq_enable_nxt;
        dma_enable_r    <= dma_enable_nxt;
        ring_base_r     <= ring_base_nxt;
        ring_size_r     <= ring_size_nxt;
        rd_ptr_r        <= rd_ptr_nxt;
        watermark_r     <= watermark_nxt;
        flush_timeout_r <= flush_timeout_nxt;
        spi_div_r       <= spi_div_nxt;
        ecg_enable_r    <= ecg_enable_nxt;
      end
    end
  end

  // time-mark class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tm_bank_r[0]      <= tm_reset_value();
      tm_bank_r[1]      <= tm_reset_value();
      tm_tag_r          <= 1'b0;
      tm_requested_r    <= 1'b0;
      tm_search_r       <= 1'b0;
      tm_first_r        <= 1'b0;
      tm_pending_r      <= 1'b0;
      tm_candidate_r    <= '0;
      tm_request_time_r <= '0;
      time_prev_r       <= '0;
      tm_guard_r        <= '0;
      commit_time_r     <= '0;
      mark_r            <= TIME_MARK_PERIOD;
      mark_step_r       <= 2 * TIME_MARK_PERIOD;
    end else begin
      mark_r      <= mark_nxt;
      mark_step_r <= mark_r + TIME_MARK_PERIOD;
      time_prev_r <= i_local_time;
      if (write_ok && request_tm) begin
        tm_bank_r[~tm_tag_r] <= tm_shadow_r;
        tm_requested_r       <= 1'b1;
        tm_search_r          <= 1'b1;
        tm_first_r           <= 1'b1;
        tm_guard_r           <= commit_guard_r;
      end else if (tm_search_r) begin
        tm_first_r        <= 1'b0;
        tm_request_time_r <= request_time;
        if (candidate_found) begin
          tm_search_r   <= 1'b0;
          tm_pending_r  <= 1'b1;
          commit_time_r <= candidate;
        end else begin
          tm_candidate_r <= candidate + TIME_MARK_PERIOD;
        end
      end else if (i_tm_retire && tm_pending_r) begin
        tm_tag_r       <= ~tm_tag_r;
        tm_requested_r <= 1'b0;
        tm_pending_r   <= 1'b0;
      end
    end
  end

  // r-wave class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_pending_r       <= r_reset_value();
      r_active_r        <= r_reset_value();
      r_pending_valid_r <= 1'b0;
    end else begin
      if (write_ok && request_r) begin
        r_pending_r       <= r_shadow_r;
        r_pending_valid_r <= 1'b1;
      end else if (i_r_applied && r_pending_valid_r) begin
        r_active_r        <= r_pending_r;
        r_pending_valid_r <= 1'b0;
      end
    end
  end

  // register reads
  pcp_config_read #(
      .N_SECTORS (N_SECTORS),
      .N_CRYSTALS(N_CRYSTALS),
      .MAX_GATES (MAX_GATES)
  ) u_read (
      .i_addr           (word_addr),
      .o_rdata          (read_data),
      .o_mapped         (read_mapped),
      .i_local_time_low (i_local_time[31:0]),
      .i_local_time_high(time_high_r),
      .i_time_step      (time_step_r),
      .i_commit_status  ({r_pending_valid_r, tm_requested_r}),
      .i_commit_time    (commit_time_r),
      .i_epoch          (i_epoch),
      .i_commit_guard   (commit_guard_r),
      .i_irq_status     (irq_status_r),
      .i_irq_enable     (irq_enable_r),
      .i_late_commit    (late_commit_r),
      .i_tm_shadow      (tm_shadow_r),
      .i_tm_active      (tm_bank_r[tm_tag_r]),
      .i_r_shadow       (r_shadow_r),
      .i_r_active       (r_active_r),
      .i_dma_enable     (dma_enable_r),
      .i_dma_error      (i_dma_error),
      .i_dma_idle       (i_dma_idle),
      .i_ring_base      (ring_base_r),
      .i_ring_size      (ring_size_r),
      .i_wr_ptr         (i_wr_ptr),
      .i_rd_ptr         (rd_ptr_r),
      .i_watermark      (watermark_r),
      .i_flush_timeout  (flush_timeout_r),
      .i_fill           (i_fill),
      .i_spi_div        (spi_div_r),
      .i_ecg_enable     (ecg_enable_r),
      .i_ecg_status     ({i_ecg_idle, i_ecg_template, i_ecg_fit_valid, i_ecg_leadoff}),
      .i_fit_period_low (i_fit_period[31:0]),
      .i_fit_period_high(fit_period_high_r),
      .i_fit_time_low   (i_fit_time[31:0]),
      .i_fit_time_high  (fit_time_high_r),
      .i_fit_index      (fit_index_r),
      .i_ecg_counts     (i_ecg_counts),
      .i_sector_counts  (i_sector_counts),
      .i_coinc_counts   (i_coinc_counts),
      .i_beat_counts    (i_beat_counts),
      .i_fmt_counts     (i_fmt_counts),
      .i_dma_counts     (i_dma_counts),
      .i_gate_counts    (i_gate_counts)
  );

  // PREADY and PSLVERR are low while reset is asserted. PRDATA is not gated by
  // reset, which only the clock in which reset is asserted could show, because
  // the path from the reset port to PRDATA missed the clock inside pcp_top.
  assign bus_complete = i_apb_psel && i_apb_penable && held_r && !table_wait;

  always_comb begin
    o_apb_pready  = i_rst_n && held_r && !table_wait;
    o_apb_pslverr = 1'b0;
    o_apb_prdata  = '0;
    if (bus_complete) begin
      if (table_hit) begin
        o_apb_pslverr = !table_legal;
        if (table_legal && !i_apb_pwrite) begin
          o_apb_prdata[CAL_W-1:0] = table_data_r;
        end
      end else if (i_apb_pwrite) begin
        o_apb_pslverr = !write_legal;
      end else begin
        o_apb_pslverr = !read_mapped;
        o_apb_prdata  = read_mapped ? read_data : '0;
      end
    end
    if (!i_rst_n) begin
      o_apb_pslverr = 1'b0;
    end
  end

  assign o_irq = irq_r;

  assign o_time_step = time_step_r;
  assign o_commit_guard = commit_guard_r;

  assign o_tm_settings[0] = tm_bank_r[0];
  assign o_tm_settings[1] = tm_bank_r[1];
  assign o_tm_cur_tag = tm_tag_r;
  assign o_tm_pending = tm_pending_r;
  assign o_tm_commit_time = commit_time_r;

  assign o_r_active = r_active_r;
  assign o_r_pending = r_pending_r;
  assign o_r_pending_valid = r_pending_valid_r;

  assign o_dma_enable = dma_enable_r;
  assign o_dma_restart = dma_restart_r;
  assign o_ring_base = ring_base_r;
  assign o_ring_size = ring_size_r;
  assign o_rd_ptr = rd_ptr_r;
  assign o_watermark = watermark_r;
  assign o_flush_timeout = flush_timeout_r;
  assign o_spi_div = spi_div_r;
  assign o_ecg_enable = ecg_enable_r;

`ifndef SYNTHESIS
  a_retire_only_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tm_retire |-> tm_pending_r)
  else $error("pcp_config: time-mark retire without a pending commit");

  a_applied_only_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_applied |-> r_pending_valid_r)
  else $error("pcp_config: r-wave commit applied without a pending commit");

  a_one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_table_valid))
  else $error("pcp_config: more than one table request");

  a_table_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_table_done & ~o_table_valid) == '0)
  else $error("pcp_config: table done without a request");

  a_search_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      tm_search_r
  ) |-> ##[1:19] !tm_search_r)
  else $error("pcp_config: commit time search too long");

  a_pending_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tm_pending_r |-> tm_requested_r)
  else $error("pcp_config: pending without a request");

  a_mark_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_passed == time_before(
      mark_r, i_local_time
  ))
  else $error("pcp_config: narrow mark comparison disagrees");

  a_mark_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_passed |-> mark_step_r == mark_r + TIME_MARK_PERIOD)
  else $error("pcp_config: mark successor not ready");

  a_candidate_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_search_r |-> candidate_found == ((candidate - request_time) >= time_t'(tm_guard_r)))
  else $error("pcp_config: narrow commit time comparison disagrees");

  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && held_r |-> i_apb_paddr == addr_r)
  else $error("pcp_config: address changed within a transfer");
`endif

endmodule
