module tb_pcp_config #(
    parameter int N_SECTORS  = 16,
    parameter int N_CRYSTALS = 2048,
    parameter int MAX_GATES  = 32,
    parameter int MAX_CYCLES = 400000
);

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;
  import pcp_config_model_pkg::*;

  // clock and reset
  logic clk;
  logic start_rst_n;
  logic test_rst_n = 1'b1;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(start_rst_n)
  );

  assign rst_n = start_rst_n && test_rst_n;

  // bus
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [17:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  pcp_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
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

  // what the other units drive
  unit_inputs_t drive;

  logic [N_SECTORS-1:0][SECTOR_COUNTS-1:0][31:0] sector_counts;
  logic [COINC_COUNTS-1:0][31:0] coinc_counts;
  logic [BEAT_COUNTS-1:0][31:0] beat_counts;
  logic [1:0][31:0] fmt_counts;
  logic [3:0][31:0] dma_counts;
  logic [MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] gate_counts;
  logic [N_SECTORS-1:0] late_commit_in;
  logic [ECG_COUNTS-1:0][31:0] ecg_counts;

  always_comb begin
    for (int c = 0; c < ECG_COUNTS; c++) ecg_counts[c] = drive.ecg_counts[c];
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int c = 0; c < SECTOR_COUNTS; c++) sector_counts[s][c] = drive.sector_counts[s][c];
    end
    for (int c = 0; c < COINC_COUNTS; c++) coinc_counts[c] = drive.coinc_counts[c];
    for (int c = 0; c < BEAT_COUNTS; c++) beat_counts[c] = drive.beat_counts[c];
    for (int c = 0; c < 2; c++) fmt_counts[c] = drive.fmt_counts[c];
    for (int c = 0; c < 4; c++) dma_counts[c] = drive.dma_counts[c];
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int c = 0; c < GATE_COUNTS; c++) gate_counts[g][c] = drive.gate_counts[g][c];
    end
    late_commit_in = drive.late_commit[N_SECTORS-1:0];
  end

  // design under test
  time_t local_time;
  logic [31:0] time_step;
  logic [31:0] commit_guard;
  tm_settings_t tm_settings[2];
  logic tm_cur_tag;
  logic tm_pending;
  time_t tm_commit_time;
  r_settings_t r_active;
  r_settings_t r_pending;
  logic r_pending_valid;
  logic [N_SECTORS-1:0] table_valid;
  logic table_write;
  logic [LOCAL_ID_W-1:0] table_addr;
  logic table_bank;
  cal_t table_wdata;
  logic [N_SECTORS-1:0] table_done;
  cal_t table_rdata[N_SECTORS];
  logic dma_enable;
  logic dma_restart;
  logic [63:0] ring_base;
  logic [31:0] ring_size;
  logic [31:0] rd_ptr;
  logic [31:0] watermark;
  logic [31:0] flush_timeout;
  logic [31:0] spi_div;
  logic ecg_enable;
  logic irq;

  pcp_timebase u_timebase (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_time_step (time_step),
      .o_local_time(local_time)
  );

  pcp_config #(
      .N_SECTORS (N_SECTORS),
      .N_CRYSTALS(N_CRYSTALS),
      .MAX_GATES (MAX_GATES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_apb_psel         (psel),
      .i_apb_penable      (penable),
      .i_apb_pwrite       (pwrite),
      .i_apb_paddr        (paddr),
      .i_apb_pwdata       (pwdata),
      .i_apb_pstrb        (pstrb),
      .i_apb_pprot        (pprot),
      .o_apb_prdata       (prdata),
      .o_apb_pready       (pready),
      .o_apb_pslverr      (pslverr),
      .o_irq              (irq),
      .i_local_time       (local_time),
      .o_time_step        (time_step),
      .o_commit_guard     (commit_guard),
      .o_tm_settings      (tm_settings),
      .o_tm_cur_tag       (tm_cur_tag),
      .o_tm_pending       (tm_pending),
      .o_tm_commit_time   (tm_commit_time),
      .i_tm_retire        (drive.tm_retire),
      .i_late_commit      (late_commit_in),
      .o_r_active         (r_active),
      .o_r_pending        (r_pending),
      .o_r_pending_valid  (r_pending_valid),
      .i_r_applied        (drive.r_applied),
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
      .i_wr_ptr           (drive.wr_ptr),
      .i_fill             (drive.fill),
      .i_dma_error        (drive.dma_error),
      .i_dma_error_event  (drive.dma_error_event),
      .i_dma_idle         (drive.dma_idle),
      .i_watermark_hit    (drive.watermark_hit),
      .o_spi_div          (spi_div),
      .o_ecg_enable       (ecg_enable),
      .i_ecg_leadoff      (drive.ecg_status[ECG_STATUS_LEAD_OFF_BIT]),
      .i_ecg_leadoff_event(drive.ecg_leadoff_event),
      .i_ecg_fit_valid    (drive.ecg_status[ECG_STATUS_FIT_VALID_BIT]),
      .i_ecg_template     (drive.ecg_status[ECG_STATUS_TEMPLATE_BIT]),
      .i_ecg_idle         (drive.ecg_status[ECG_STATUS_IDLE_BIT]),
      .i_fit_period       (drive.fit_period),
      .i_fit_time         (drive.fit_time),
      .i_fit_index        (drive.fit_index),
      .i_ecg_counts       (ecg_counts),
      .i_sector_counts    (sector_counts),
      .i_coinc_counts     (coinc_counts),
      .i_beat_counts      (beat_counts),
      .i_fmt_counts       (fmt_counts),
      .i_dma_counts       (dma_counts),
      .i_gate_counts      (gate_counts),
      .i_epoch            (drive.epoch)
  );

  // crystal tables: a memory behind each host port, answering in 1 to 4 clocks
  bit [23:0] table_memory[MODEL_SECTORS][MODEL_CRYSTALS][2];
  bit table_busy = 0;
  int table_countdown = 0;
  int table_sector_busy = 0;
  int unsigned table_accesses = 0;
  // a table read completes in the clock after done, with the data registered
  bit table_read_back = 0;

  initial begin
    table_done = '0;
    for (int s = 0; s < N_SECTORS; s++) table_rdata[s] = '0;
  end

  always @(posedge clk) begin
    int sector;
    if (!rst_n) begin
      table_done <= '0;
      table_busy = 0;
    end else if (table_done != '0) begin
      // the write lands with the done clock, as the transfer completes
      if (table_write) table_memory[table_sector_busy][table_addr][table_bank] = table_wdata;
      table_done <= '0;
      table_busy = 0;
    end else if (table_valid != '0) begin
      sector = 0;
      for (int s = 0; s < N_SECTORS; s++) if (table_valid[s]) sector = s;
      if (!table_busy) begin
        table_busy = 1;
        table_sector_busy = sector;
        table_countdown = $urandom_range(0, 3);
      end
      check(sector == table_sector_busy, "table request moved to another sector while waiting");
      if (table_countdown == 0) begin
        if (!table_write) table_rdata[sector] <= table_memory[sector][table_addr][table_bank];
        table_done[sector] <= 1'b1;
        table_accesses++;
      end else begin
        table_countdown--;
      end
    end else if (table_busy) begin
      check(0, "table request dropped before done");
      table_busy = 0;
    end
  end

  // stimulus knobs of the other units
  bit randomize_counters = 1;
  int unsigned event_percent = 0;
  int unsigned late_percent = 0;
  bit auto_retire = 1;
  int unsigned retire_delay_max = 40;
  bit auto_apply = 1;
  int unsigned apply_delay_max = 40;
  int retire_countdown = -1;
  int apply_countdown = -1;

  // reference model and monitor
  config_model model;
  int edge_index = -1;
  bit in_reset = 0;
  int unsigned transfers_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned refusals_checked = 0;
  int unsigned clear_with_event = 0;
  int unsigned searches_checked = 0;
  int last_transfer_edge = -1;
  bit [47:0] pending_time_seen;

  function automatic void randomize_inputs(ref unit_inputs_t value);
    if (randomize_counters) begin
      foreach (value.sector_counts[s, c]) value.sector_counts[s][c] = $urandom();
      foreach (value.coinc_counts[c]) value.coinc_counts[c] = $urandom();
      foreach (value.beat_counts[c]) value.beat_counts[c] = $urandom();
      foreach (value.fmt_counts[c]) value.fmt_counts[c] = $urandom();
      foreach (value.dma_counts[c]) value.dma_counts[c] = $urandom();
      foreach (value.gate_counts[g, c]) value.gate_counts[g][c] = $urandom();
      value.epoch = $urandom();
      value.wr_ptr = $urandom();
      value.fill = $urandom();
      value.dma_error = $urandom();
      value.dma_idle = $urandom();
      foreach (value.ecg_counts[c]) value.ecg_counts[c] = $urandom();
      value.ecg_status = 4'($urandom());
      value.fit_period = {$urandom(), $urandom()};
      value.fit_time   = {$urandom(), $urandom()};
      value.fit_index  = $urandom();
    end
    value.ecg_leadoff_event = ($urandom_range(0, 99) < event_percent);
    value.watermark_hit = ($urandom_range(0, 99) < event_percent);
    value.dma_error_event = ($urandom_range(0, 99) < event_percent);
    value.late_commit = 0;
    if ($urandom_range(0, 99) < late_percent) begin
      value.late_commit[$urandom_range(0, N_SECTORS-1)] = 1'b1;
      if ($urandom_range(0, 3) == 0) value.late_commit[$urandom_range(0, N_SECTORS-1)] = 1'b1;
    end
  endfunction

  task automatic check_outputs();
    tm_settings_t expected_tm;
    r_settings_t  expected_r;
    check(irq === model.irq_out, $sformatf("o_irq %b, model %b", irq, model.irq_out));
    check(local_time === model.local_time(), $sformatf(
          "local time %0d, model %0d", local_time, model.local_time()));
    check(time_step === model.time_step, "o_time_step");
    check(commit_guard === model.guard, "o_commit_guard");
    check(tm_cur_tag === model.tag, "o_tm_cur_tag");
    for (int bank = 0; bank < 2; bank++) begin
      expected_tm = model.tm_struct(bank[0]);
      check(tm_settings[bank] === expected_tm, $sformatf(
            "o_tm_settings[%0d] %h, model %h", bank, tm_settings[bank], expected_tm));
    end
    if (!model.tm_requested) begin
      check(tm_pending === 1'b0, "o_tm_pending without a request");
    end else if (tm_pending === 1'b1) begin
      check(tm_commit_time === model.commit_time, $sformatf(
            "o_tm_commit_time %0d, model T %0d (request at L %0d, guard %0d)",
            tm_commit_time,
            model.commit_time,
            model.request_time,
            model.guard
            ));
      if (!model.tm_seen_pending) searches_checked++;
      model.tm_seen_pending = 1;
    end else begin
      check(!model.tm_seen_pending, "o_tm_pending dropped before the retire");
      check(model.edges_since_request <= SEARCH_LIMIT, $sformatf(
            "o_tm_pending not raised %0d clocks after the request", model.edges_since_request));
    end
    expected_r = model.r_struct(model.r_active);
    check(r_active === expected_r, "o_r_active");
    check(r_pending_valid === model.r_pending_valid, "o_r_pending_valid");
    if (model.r_pending_valid) begin
      expected_r = model.r_struct(model.r_pending);
      check(r_pending === expected_r, "o_r_pending");
    end
    check(dma_enable === model.dma_enable, "o_dma_enable");
    check(dma_restart === model.restart_out, "o_dma_restart");
    check(ring_base === {model.ring_base_hi, model.ring_base_lo}, "o_ring_base");
    check(ring_size === model.ring_size, "o_ring_size");
    check(rd_ptr === model.rd_ptr, "o_rd_ptr");
    check(watermark === model.watermark, "o_watermark");
    check(flush_timeout === model.flush_timeout, "o_flush_timeout");
    check(spi_div === model.spi_div, "o_spi_div");
    check(ecg_enable === model.ecg_enable, "o_ecg_enable");
  endtask

  // the table request of this clock, as the model sees it
  task automatic check_table_request();
    addr_t addr;
    bit expect_request;
    logic [N_SECTORS-1:0] expected_valid;
    addr = paddr & ~18'h3;
    expect_request = (psel && penable && edge_index >= 1 && model.is_table(addr) &&
                      model.table_legal(pwrite, addr, pstrb) && !table_read_back);
    expected_valid = '0;
    if (expect_request) expected_valid[model.table_sector(addr)] = 1'b1;
    check(table_valid === expected_valid, $sformatf(
          "o_table_valid %b, model %b at 0x%05h", table_valid, expected_valid, addr));
    if (expect_request) begin
      check(table_addr === LOCAL_ID_W'(model.table_crystal(addr)), "o_table_addr");
      check(table_bank === model.shadow_bank(), "o_table_bank");
      check(table_write === pwrite, "o_table_write");
      if (pwrite) check(table_wdata === pwdata[23:0], "o_table_wdata");
    end else if (table_read_back) begin
      check(psel && penable && !pwrite && pready === 1'b1,
            "table read not completed in the clock after done");
    end else begin
      check(pready === 1'b1 || !(psel && penable) || edge_index < 1,
            "register access with a wait state");
    end
    table_read_back = (table_done != '0) && psel && penable && !pwrite;
  endtask

  always @(posedge clk) begin
    unit_inputs_t next;
    transfer_t transfer;
    bit have_transfer;
    bit expected_error;
    bit commit_refused;
    word_t expected_data;
    bit alternative_ok;
    word_t alternative;

    if (!rst_n) begin
      // registered outputs fall at the first edge of a reset
      if (in_reset) begin
        check(irq === 1'b0, "o_irq during reset");
        check(tm_pending === 1'b0, "o_tm_pending during reset");
        check(dma_enable === 1'b0, "o_dma_enable during reset");
      end
      check(pready === 1'b0 && pslverr === 1'b0, "PREADY or PSLVERR during reset");
      check(table_valid === '0, "table request during reset");
      table_read_back = 0;
      if (model != null) model.reset();
      edge_index = -1;
      in_reset = 1;
      retire_countdown = -1;
      apply_countdown = -1;
    end else if (model != null) begin
      in_reset = 0;
      edge_index++;
      check_outputs();
      check_table_request();
      if (edge_index == 0) check(!(psel && penable && pready), "transfer completed at edge 0");

      have_transfer  = psel && penable && pready;
      transfer.write = pwrite;
      transfer.addr  = paddr;
      transfer.wdata = pwdata;
      transfer.strb  = pstrb;
      if (have_transfer && !pwrite) begin
        model.read(paddr, drive, expected_data, expected_error, alternative_ok, alternative);
        check(prdata === expected_data || (alternative_ok && prdata === alternative), $sformatf(
              "read 0x%05h: 0x%08h, model 0x%08h", paddr, prdata, expected_data));
        reads_checked++;
      end
      if (have_transfer && pwrite && paddr == REG_IRQ_STATUS && pstrb == 4'hF) begin
        if ((pwdata[IRQ_BITS-1:0] & {drive.late_commit != 0, drive.dma_error_event,
                                     drive.watermark_hit}) != 0) begin
          clear_with_event++;
        end
      end
      expected_error = model.step(have_transfer, transfer, drive, commit_refused);
      if (have_transfer) begin
        check(pslverr === expected_error, $sformatf(
              "%s 0x%05h data 0x%08h strobe %b: PSLVERR %b, model %b",
              pwrite ? "write" : "read",
              paddr,
              pwdata,
              pstrb,
              pslverr,
              expected_error
              ));
        if (expected_error) refusals_checked++;
        transfers_checked++;
        last_transfer_edge = edge_index;
      end
    end

    // next inputs of the other units
    next = drive;
    randomize_inputs(next);
    next.tm_retire = 1'b0;
    next.r_applied = 1'b0;
    if (rst_n && auto_retire) begin
      if (tm_pending && retire_countdown == -1)
        retire_countdown = $urandom_range(0, retire_delay_max);
      if (retire_countdown == 0) begin
        next.tm_retire   = 1'b1;
        retire_countdown = -2;
      end else if (retire_countdown > 0) begin
        retire_countdown--;
      end else if (retire_countdown == -2 && !tm_pending) begin
        retire_countdown = -1;
      end
    end
    if (rst_n && auto_apply) begin
      if (r_pending_valid && apply_countdown == -1)
        apply_countdown = $urandom_range(0, apply_delay_max);
      if (apply_countdown == 0) begin
        next.r_applied  = 1'b1;
        apply_countdown = -2;
      end else if (apply_countdown > 0) begin
        apply_countdown--;
      end else if (apply_countdown == -2 && !r_pending_valid) begin
        apply_countdown = -1;
      end
    end
    drive <= next;
  end

  // bus helpers
  logic [31:0] read_value;
  logic error;

  task automatic write_expect(input addr_t addr, input word_t data, input bit expect_error,
                              input string what);
    u_apb.apb_write(addr, data, error);
    check(error === expect_error, $sformatf(
          "%s: write 0x%05h = 0x%08h PSLVERR %b, expected %b", what, addr, data, error, expect_error
          ));
  endtask

  task automatic read_expect_error(input addr_t addr, input bit expect_error, input string what);
    u_apb.apb_read(addr, read_value, error);
    check(error === expect_error, $sformatf(
          "%s: read 0x%05h PSLVERR %b, expected %b", what, addr, error, expect_error));
    if (expect_error) check(read_value === 32'd0, "refused read returns 0");
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // every address of the map, mapped or not, once
  function automatic void address_list(ref addr_t list[$]);
    list.delete();
    for (int a = 0; a < 18'h1000; a += 4) list.push_back(addr_t'(a));
  endfunction

  function automatic word_t interesting_value();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 32'hFFFF_FFFF;
      2: return $urandom_range(0, 3);
      3: return $urandom_range(240, 260);
      4: return $urandom_range(1990, 2010);
      5: return $urandom_range(7990, 8010);
      6: return $urandom_range(63990, 64010);
      7: return $urandom_range(0, 40) << 8;
      8: return $urandom_range(4090, 4100) | ($urandom_range(0, 1) << 28);
      default: return $urandom();
    endcase
  endfunction

  // wait until local time is at most distance before the next mark
  task automatic wait_near_mark(input longint unsigned distance);
    longint unsigned now;
    longint unsigned next_mark;
    forever begin
      @(posedge clk);
      now = model.local_time();
      next_mark = ((now / MARK) + 1) * MARK;
      if (next_mark - now <= distance && next_mark - now > distance / 2) break;
    end
  endtask

  // scenarios
  task automatic scenario_registers(input int unsigned sweep);
    addr_t list[$];
    addr_t rw[$];
    addr_t holes[$];
    address_list(list);

    // reset values, and every hole of the map
    foreach (list[i]) u_apb.apb_read(list[i], read_value, error);
    for (int i = 0; i < 64; i++) begin
      u_apb.apb_read(addr_t'($urandom_range(18'h3_0000, 18'h3_FFFF)), read_value, error);
    end

    // writable registers: random and boundary values, bad strobes
    rw = {
      REG_TIME_STEP,
      REG_COMMIT_GUARD,
      REG_IRQ_ENABLE,
      REG_SPI_DIV,
      REG_ECG_CTRL,
      REG_RD_PTR,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_WATERMARK,
      REG_FLUSH_TIMEOUT
    };
    foreach (model.tm_addrs[i]) rw.push_back(model.tm_addrs[i]);
    foreach (model.r_addrs[i]) rw.push_back(model.r_addrs[i]);
    for (int round = 0; round < 6; round++) begin
      foreach (rw[i]) begin
        u_apb.apb_write(rw[i], interesting_value(), error);
        u_apb.apb_read(rw[i], read_value, error);
        u_apb.apb_write_strobe(rw[i], $urandom(), 4'($urandom_range(0, 14)), error);
        check(error === 1'b1, "write with partial strobes refused");
        u_apb.apb_read(rw[i], read_value, error);
      end
    end

    // directed legality
    write_expect(REG_ECG_CTRL, 0, 0, "ECG disabled");
    write_expect(REG_SPI_DIV, 0, 1, "SPI_DIV zero");
    write_expect(REG_SPI_DIV, 256, 1, "SPI_DIV above 255");
    write_expect(REG_SPI_DIV, 255, 0, "SPI_DIV 255");
    write_expect(REG_SPI_DIV, 1, 0, "SPI_DIV 1");
    write_expect(REG_ECG_CTRL, 32'hFFFF_FFFF, 0, "ECG enabled");
    write_expect(REG_SPI_DIV, 2, 1, "SPI_DIV while enabled");
    u_apb.apb_read(REG_ECG_CTRL, read_value, error);
    check(read_value == 32'd1, "ECG_CTRL reads ENABLE only");
    write_expect(REG_ECG_CTRL, 0, 0, "ECG disabled again");
    write_expect(REG_SPI_DIV, 2, 0, "SPI_DIV after disable");
    for (int i = 0; i < 6; i++) begin
      u_apb.apb_read(i[0] ? REG_FIT_TIME_LO : REG_FIT_PERIOD_LO, read_value, error);
      idle($urandom_range(0, 20));
      u_apb.apb_read(i[0] ? REG_FIT_TIME_HI : REG_FIT_PERIOD_HI, read_value, error);
      u_apb.apb_read(REG_FIT_INDEX, read_value, error);
    end
    write_expect(REG_WINDOW, 249, 1, "WINDOW below range");
    write_expect(REG_WINDOW, 250, 0, "WINDOW low end");
    write_expect(REG_WINDOW, 2000, 0, "WINDOW high end");
    write_expect(REG_WINDOW, 2001, 1, "WINDOW above range");
    write_expect(REG_DELAY, 7999, 1, "DELAY below range");
    write_expect(REG_DELAY, 64000, 0, "DELAY high end");
    write_expect(REG_DELAY, 64001, 1, "DELAY above range");
    write_expect(REG_POLICY, 3, 1, "POLICY 3");
    write_expect(REG_POLICY, 2, 0, "POLICY BEST");
    write_expect(REG_STALE_TIMEOUT, 0, 1, "STALE_TIMEOUT 0");
    write_expect(REG_STALE_TIMEOUT, 63, 1, "STALE_TIMEOUT 63");
    write_expect(REG_STALE_TIMEOUT, 64, 0, "STALE_TIMEOUT 64");
    write_expect(REG_BEAT_SOURCE, 2, 1, "BEAT_SOURCE 2");
    write_expect(REG_GATE_COUNT, 0, 1, "GATE_COUNT 0");
    write_expect(REG_GATE_COUNT, 33, 1, "GATE_COUNT 33");
    write_expect(REG_GATE_COUNT, 32, 0, "GATE_COUNT 32");
    write_expect(REG_BAND_MODE, 2, 1, "BAND_MODE 2");
    write_expect(REG_RR_NOMINAL, 4095, 1, "RR_NOMINAL 4095");
    write_expect(REG_RR_NOMINAL, 32'hFF00_0FFF, 1, "RR_NOMINAL high bits ignored");
    write_expect(REG_RR_NOMINAL, 32'hFF00_1000, 0, "RR_NOMINAL 4096 with high bits");
    write_expect(REG_GATE_DELAY, 32'hFFFF_FFFF, 0, "coarse field high bits ignored");
    write_expect(REG_BAND_PERCENT, 0, 1, "BAND_PERCENT 0");
    write_expect(REG_BAND_PERCENT, 101, 1, "BAND_PERCENT 101");
    write_expect(REG_BAND_PERCENT, 100, 0, "BAND_PERCENT 100");
    write_expect(REG_RING_BASE_LO, 32'h80, 1, "RING_BASE_LO unaligned");
    write_expect(REG_RING_BASE_LO, 32'h1234_5600, 0, "RING_BASE_LO aligned");
    write_expect(REG_RING_SIZE, 768, 1, "RING_SIZE below 1024");
    write_expect(REG_RING_SIZE, 1032, 1, "RING_SIZE not a multiple of 256");
    write_expect(REG_RING_SIZE, 1280, 0, "RING_SIZE legal");
    write_expect(REG_RD_PTR, 4, 1, "RD_PTR unaligned");
    write_expect(REG_RD_PTR, 8, 0, "RD_PTR aligned");
    write_expect(REG_COMMIT, 32'h4, 0, "COMMIT of no class");
    u_apb.apb_read(REG_COMMIT, read_value, error);
    check(read_value === 0 && error === 0, "COMMIT reads 0");

    // read-only registers
    foreach (list[i]) begin
      if (!(model.tm_shadow.exists(
              list[i]
          ) || model.r_shadow.exists(
              list[i]
          ) || list[i] inside {REG_TIME_STEP, REG_COMMIT_GUARD, REG_IRQ_ENABLE, REG_IRQ_STATUS,
                               REG_LATE_COMMIT, REG_COMMIT, REG_DMA_CTRL, REG_SPI_DIV, REG_RD_PTR,
                               REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_WATERMARK,
                               REG_FLUSH_TIMEOUT, REG_ECG_CTRL})) begin
        if ($urandom_range(0, 3) == 0 || list[i] < 18'h600) begin
          u_apb.apb_write(list[i], $urandom(), error);
          check(error === 1'b1, $sformatf("write to read-only or unmapped 0x%05h refused", list[i]
                ));
        end
      end
    end

    // ring registers while the writer is enabled
    write_expect(REG_DMA_CTRL, 32'h1, 0, "ENABLE");
    write_expect(REG_RING_BASE_LO, 32'h100, 1, "RING_BASE_LO while enabled");
    write_expect(REG_RING_BASE_HI, 32'h1, 1, "RING_BASE_HI while enabled");
    write_expect(REG_RING_SIZE, 32'h1000, 1, "RING_SIZE while enabled");
    write_expect(REG_WATERMARK, 32'h100, 1, "WATERMARK while enabled");
    write_expect(REG_FLUSH_TIMEOUT, 32'h10, 1, "FLUSH_TIMEOUT while enabled");
    write_expect(REG_RD_PTR, 32'h40, 0, "RD_PTR while enabled");
    write_expect(REG_SPI_DIV, 32'h8, 0, "SPI_DIV while enabled");
    write_expect(REG_DMA_CTRL, 32'h3, 0, "RESTART");
    write_expect(REG_DMA_CTRL, 32'h0, 0, "disable");
    write_expect(REG_RING_SIZE, 32'h1000, 0, "RING_SIZE while disabled");

    // LOCAL_TIME_LO latches the high half
    write_expect(REG_TIME_STEP, 32'hFFFF_FFFF, 0, "fast local time");
    for (int i = 0; i < 8; i++) begin
      idle($urandom_range(0, 5000));
      u_apb.apb_read(REG_LOCAL_TIME_LO, read_value, error);
      idle($urandom_range(0, 200));
      u_apb.apb_read(REG_LOCAL_TIME_HI, read_value, error);
    end

    // random sweep
    holes = {
      18'h008,
      18'h01C,
      18'h038,
      18'h04C,
      18'h11C,
      18'h180,
      18'h21C,
      18'h32C,
      18'h42C,
      18'h528,
      18'h54C,
      18'h564,
      18'h8DC,
      18'h61C,
      18'h814,
      18'h868,
      18'h898,
      18'hE00,
      18'hFFFC,
      18'h3_0000,
      18'h3_FFFC
    };
    for (int i = 0; i < sweep; i++) begin
      addr_t addr;
      case ($urandom_range(
          0, 5
      ))
        0: addr = holes[$urandom_range(0, holes.size()-1)];
        1, 2: addr = rw[$urandom_range(0, rw.size()-1)];
        default: addr = list[$urandom_range(0, list.size()-1)];
      endcase
      if ($urandom_range(0, 1)) u_apb.apb_read(addr, read_value, error);
      else if ($urandom_range(0, 9) == 0)
        u_apb.apb_write_strobe(addr, $urandom(), 4'($urandom()), error);
      else if (addr != REG_COMMIT) u_apb.apb_write(addr, interesting_value(), error);
    end
  endtask

  task automatic random_tm_shadow();
    u_apb.apb_write(REG_WINDOW, $urandom_range(250, 2000), error);
    u_apb.apb_write(REG_DELAY, $urandom_range(8000, 64000), error);
    u_apb.apb_write(REG_POLICY, $urandom_range(0, 2), error);
    u_apb.apb_write(REG_ENERGY_WINDOW, $urandom(), error);
    u_apb.apb_write(REG_STALE_TIMEOUT, $urandom_range(64, 100000), error);
    u_apb.apb_write(REG_TS_RANGE, $urandom(), error);
    u_apb.apb_write(REG_CAL_CTRL, $urandom_range(0, 3), error);
    u_apb.apb_write(REG_FOV_MASK_BASE + 18'(4 * $urandom_range(0, 15)), $urandom(), error);
  endtask

  task automatic random_r_shadow();
    foreach (model.r_addrs[i]) u_apb.apb_write(model.r_addrs[i], interesting_value(), error);
    u_apb.apb_write(REG_GATE_COUNT, $urandom_range(1, MAX_GATES), error);
    u_apb.apb_write(REG_RR_NOMINAL, $urandom_range(4096, 32'hFF_FFFF), error);
  endtask

  // the monitor steps the model at the edge where a transfer returns: let it run first
  task automatic settle();
    #1;
  endtask

  task automatic wait_tm_idle();
    settle();
    while (model.tm_requested) @(posedge clk);
  endtask

  task automatic wait_r_idle();
    settle();
    while (model.r_pending_valid) @(posedge clk);
  endtask

  // a time-mark commit with the given guard, and everything refused while it pends
  task automatic commit_tm(input word_t guard, input bit probe);
    if ($test$plusargs("trace"))
      $display(
          "%t commit_tm guard %0d probe %0d L %0d", $realtime, guard, probe, model.local_time()
      );
    write_expect(REG_COMMIT_GUARD, guard, 0, "COMMIT_GUARD");
    random_tm_shadow();
    auto_retire = !probe;
    write_expect(REG_COMMIT, 32'h1, 0, "time-mark commit");
    if (probe) begin
      u_apb.apb_read(REG_COMMIT_STATUS, read_value, error);
      check(read_value[0] === 1'b1, "COMMIT_STATUS time-mark pending after the request");
      write_expect(REG_WINDOW, 500, 1, "shadow write while pending");
      write_expect(REG_FOV_MASK_BASE, 32'hFFFF, 1, "fov write while pending");
      write_expect(REG_COMMIT, 32'h1, 1, "second time-mark request");
      write_expect(REG_COMMIT, 32'h3, 1, "both classes with one pending");
      u_apb.apb_read(REG_COMMIT_STATUS, read_value, error);
      check(read_value[1] === 1'b0, "refused COMMIT started no r-wave commit");
      u_apb.apb_read(REG_IRQ_STATUS, read_value, error);
      check(read_value[IRQ_COMMIT_REFUSED_BIT] === 1'b1, "COMMIT_REFUSED set");
      u_apb.apb_write(REG_IRQ_STATUS, 32'h3F, error);
      read_expect_error(REG_TABLE_BASE + 18'(4 * $urandom_range(0, N_CRYSTALS - 1)), 1,
                        "table read while pending");
      u_apb.apb_read(REG_COMMIT_TIME_LO, read_value, error);
      u_apb.apb_read(REG_EPOCH, read_value, error);
      auto_retire = 1;
    end
    wait_tm_idle();
    u_apb.apb_read(REG_COMMIT_TIME_LO, read_value, error);
    u_apb.apb_read(REG_COMMIT_TIME_HI, read_value, error);
    u_apb.apb_read(REG_WINDOW + ACTIVE_OFFSET, read_value, error);
    u_apb.apb_read(REG_CAL_CTRL + ACTIVE_OFFSET, read_value, error);
  endtask

  task automatic scenario_commit();
    int unsigned tm_before;
    write_expect(REG_TIME_STEP, 32'hFFFF_0000, 0, "fast local time");

    // well before a mark, and close to one
    retire_delay_max = 60;
    for (int i = 0; i < 6; i++) begin
      wait_near_mark(100_000_000);
      commit_tm(1000, i < 3);
    end
    for (int i = 0; i < 6; i++) begin
      wait_near_mark(4_000_000);
      commit_tm(6_000_000, i < 3);
    end
    // a guard equal to the distance from the request to a mark, and one more
    for (int extra = 0; extra < 2; extra++) begin
      int target;
      longint unsigned time_at_target;
      longint unsigned mark;
      bit [47:0] expected;
      settle();
      target = edge_index + 40;
      time_at_target = (model.time_acc + longint'(target - edge_index - 1) * model.time_step) >> 16;
      mark = ((time_at_target / MARK) + 1) * MARK;
      write_expect(REG_COMMIT_GUARD, word_t'(mark - time_at_target + extra), 0, "exact guard");
      auto_retire = 0;
      forever begin
        @(posedge clk);
        settle();
        if (edge_index + 3 == target) break;
      end
      write_expect(REG_COMMIT, 32'h1, 0, "commit at a known local time");
      settle();
      expected = extra ? 48'(mark + MARK) : 48'(mark);
      check(model.request_time == 48'(time_at_target), "request taken at the planned edge");
      check(model.commit_time == expected, $sformatf(
            "guard %0d from a mark: T %0d, expected %0d", extra, model.commit_time, expected));
      auto_retire = 1;
      wait_tm_idle();
    end

    // the longest search, a zero guard, and random guards
    commit_tm(32'hFFFF_FFFF, 1);
    commit_tm(0, 0);
    for (int i = 0; i < 12; i++) begin
      idle($urandom_range(0, 4000));
      commit_tm($urandom(), i[0]);
    end

    check(model.marks_skipped.exists(0), "a commit took the first mark");
    check(model.marks_skipped.exists(1), "a commit within the guard of a mark took the next one");
    check(model.marks_skipped.exists(17) || model.marks_skipped.exists(18),
          "a commit searched 17 marks or more");
    foreach (model.marks_skipped[k])
      $display("T at %0d marks past the first: %0d commits", k, model.marks_skipped[k]);

    // r-wave class
    for (int i = 0; i < 8; i++) begin
      random_r_shadow();
      auto_apply = 0;
      write_expect(REG_COMMIT, 32'h2, 0, "r-wave commit");
      u_apb.apb_read(REG_COMMIT_STATUS, read_value, error);
      write_expect(REG_GATE_COUNT, 4, 1, "r-wave shadow write while pending");
      write_expect(REG_COMMIT, 32'h2, 1, "second r-wave request");
      write_expect(REG_WINDOW, 300, 0, "time-mark shadow write while r-wave pends");
      foreach (model.r_addrs[j])
      u_apb.apb_read(model.r_addrs[j] + ACTIVE_OFFSET, read_value, error);
      auto_apply = 1;
      wait_r_idle();
      foreach (model.r_addrs[j])
      u_apb.apb_read(model.r_addrs[j] + ACTIVE_OFFSET, read_value, error);
    end

    // both at once
    for (int i = 0; i < 4; i++) begin
      random_tm_shadow();
      random_r_shadow();
      auto_retire = 0;
      auto_apply  = 0;
      write_expect(REG_COMMIT, 32'h3, 0, "both classes");
      write_expect(REG_COMMIT, 32'h2, 1, "r-wave request while both pend");
      auto_retire = 1;
      auto_apply  = 1;
      wait_tm_idle();
      wait_r_idle();
    end

    // the datapath holds the commit: no retire until released
    auto_retire = 0;
    tm_before   = model.commits_tm;
    write_expect(REG_COMMIT, 32'h1, 0, "held commit");
    idle(200);
    u_apb.apb_read(REG_COMMIT_STATUS, read_value, error);
    check(read_value[0] === 1'b1, "commit pends until retired");
    auto_retire = 1;
    wait_tm_idle();
    settle();
    check(model.commits_tm == tm_before + 1, "held commit counted once");
  endtask

  // a table write waits up to 4 clocks for the table, a read one clock more
  task automatic table_access(input int sector, input int crystal);
    addr_t addr = REG_TABLE_BASE + addr_t'(TABLE_SECTOR_STRIDE * sector) + addr_t'(4 * crystal);
    int unsigned wait_limit = 4;
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2: begin
        u_apb.apb_read(addr, read_value, error);
        wait_limit = 5;
      end
      3, 4: u_apb.apb_write(addr, $urandom(), error);
      default: u_apb.apb_write_strobe(addr, $urandom(), 4'($urandom_range(0, 14)), error);
    endcase
    check(u_apb.last_wait <= wait_limit, $sformatf(
          "table access took %0d wait states", u_apb.last_wait));
  endtask

  task automatic scenario_table(input int unsigned accesses);
    int unsigned max_wait = 0;
    for (int i = 0; i < accesses; i++) begin
      int sector = $urandom_range(0, 15);
      int crystal = $urandom_range(0, 2047);
      if ($urandom_range(0, 3) != 0) begin
        sector  = $urandom_range(0, N_SECTORS - 1);
        crystal = $urandom_range(0, N_CRYSTALS - 1);
      end
      table_access(sector, crystal);
      if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;

      // switch the active bank now and then
      if (i % 150 == 149) begin
        u_apb.apb_write(REG_CAL_CTRL, $urandom_range(0, 3), error);
        u_apb.apb_write(REG_COMMIT_GUARD, $urandom_range(0, 50_000_000), error);
        retire_delay_max = 400;
        write_expect(REG_COMMIT, 32'h1, 0, "bank switch commit");
        for (int j = 0; j < 6; j++) begin
          table_access($urandom_range(0, N_SECTORS - 1), $urandom_range(0, N_CRYSTALS - 1));
          settle();
          check(error === 1'b1 || !model.tm_requested, "table access while pending refused");
        end
        wait_tm_idle();
      end
    end
    check(max_wait >= 3, "table waits reached 3 or more");

    // both banks of every table hold what the model expects
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int c = 0; c < N_CRYSTALS; c++) begin
        for (int b = 0; b < 2; b++) begin
          if (table_memory[s][c][b] !== model.table_image[s][c][b]) begin
            check(0, $sformatf(
                  "table %0d crystal %0d bank %0d: 0x%06h, model 0x%06h",
                  s,
                  c,
                  b,
                  table_memory[s][c][b],
                  model.table_image[s][c][b]
                  ));
          end
        end
      end
    end
    check(1, "table contents compared");
  endtask

  task automatic scenario_irq(input int unsigned rounds);
    event_percent = 30;
    late_percent = 20;
    retire_delay_max = 10;
    apply_delay_max = 10;
    for (int i = 0; i < rounds; i++) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: u_apb.apb_write(REG_IRQ_STATUS, $urandom(), error);
        3: u_apb.apb_write(REG_IRQ_ENABLE, $urandom(), error);
        4: u_apb.apb_write(REG_LATE_COMMIT, $urandom(), error);
        5: u_apb.apb_read(REG_LATE_COMMIT, read_value, error);
        6: u_apb.apb_write(REG_COMMIT, $urandom_range(1, 3), error);
        7: begin
          event_percent = $urandom_range(0, 60);
          late_percent  = $urandom_range(0, 40);
          u_apb.apb_read(REG_IRQ_STATUS, read_value, error);
        end
        8: u_apb.apb_write(REG_COMMIT_GUARD, $urandom_range(0, 100_000), error);
        default: u_apb.apb_read(REG_IRQ_STATUS, read_value, error);
      endcase
      idle($urandom_range(0, 3));
    end
    check(clear_with_event > 0, "an IRQ_STATUS clear met a new event");
    event_percent = 0;
    late_percent  = 0;
    idle(10);
  endtask

  task automatic reset_pulse(input int cycles);
    @(posedge clk);
    test_rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    test_rst_n <= 1'b1;
  endtask

  task automatic scenario_reset();
    // reset in the access phase of a register write
    fork
      u_apb.apb_write(REG_SPI_DIV, 32'h55, error);
      begin
        @(posedge clk);
        @(posedge clk);
        test_rst_n <= 1'b0;
      end
    join
    check(u_apb.aborted, "write caught by reset");
    @(posedge clk);
    test_rst_n <= 1'b1;

    // the first access after reset completes at edge 1
    u_apb.start_now = 1;
    u_apb.apb_read(REG_ID, read_value, error);
    #1;
    check(last_transfer_edge == 1, $sformatf(
          "first access completed at edge %0d, not 1", last_transfer_edge));
    check(read_value === ID_VALUE, "ID after reset");

    // an access phase held through reset completes at edge 1, not at edge 0
    for (int cycles = 1; cycles <= 3; cycles++) begin
      @(posedge clk);
      test_rst_n <= 1'b0;
      u_apb.hold_through_reset = 1;
      fork
        u_apb.apb_read(REG_ID, read_value, error);
        begin
          repeat (cycles + 2) @(posedge clk);
          test_rst_n <= 1'b1;
        end
      join
      u_apb.hold_through_reset = 0;
      #1;
      check(last_transfer_edge == 1, $sformatf(
            "access held through reset completed at edge %0d", last_transfer_edge));
      check(read_value === ID_VALUE && error === 1'b0, "ID read held through reset");
    end

    // reset while a table access waits
    for (int i = 0; i < 6; i++) begin
      fork
        u_apb.apb_read(REG_TABLE_BASE + 18'(4 * i), read_value, error);
        begin
          @(posedge clk);
          @(posedge clk);
          repeat (i % 3) @(posedge clk);
          test_rst_n <= 1'b0;
        end
      join
      @(posedge clk);
      test_rst_n <= 1'b1;
      idle(2);
      scenario_table(20);
    end

    // reset during the commit time search and while the commit pends
    write_expect(REG_TIME_STEP, 32'hFFFF_0000, 0, "fast local time");
    auto_retire = 0;
    write_expect(REG_COMMIT_GUARD, 32'hFFFF_FFFF, 0, "long search");
    random_tm_shadow();
    write_expect(REG_COMMIT, 32'h1, 0, "commit before reset");
    reset_pulse(3);
    u_apb.start_now = 1;
    u_apb.apb_read(REG_COMMIT_STATUS, read_value, error);
    check(read_value === 0, "no commit pends after reset");
    random_tm_shadow();
    random_r_shadow();
    write_expect(REG_COMMIT, 32'h3, 0, "both classes before reset");
    idle(40);
    check(tm_pending === 1'b1, "commit pending before the reset");
    reset_pulse(1);
    auto_retire = 1;
    idle(3);
    scenario_registers(200);

    // reset with interrupts raised
    write_expect(REG_IRQ_ENABLE, 32'h3F, 0, "enable interrupts");
    event_percent = 50;
    idle(20);
    event_percent = 0;
    reset_pulse(2);
    idle(5);
    u_apb.apb_read(REG_IRQ_STATUS, read_value, error);
    check(read_value === 0, "IRQ_STATUS cleared by reset");
  endtask

  initial begin
    string test;
    int unsigned sweep;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    if (!$value$plusargs("sweep=%d", sweep)) sweep = 3000;

    // tables are not reset: the model starts from the same contents
    model = new(N_SECTORS, N_CRYSTALS, MAX_GATES);
    for (int s = 0; s < MODEL_SECTORS; s++) begin
      for (int c = 0; c < MODEL_CRYSTALS; c++) begin
        for (int b = 0; b < 2; b++) begin
          table_memory[s][c][b] = 24'($urandom());
          model.table_image[s][c][b] = table_memory[s][c][b];
        end
      end
    end
    randomize_inputs(drive);
    drive.tm_retire = 0;
    drive.r_applied = 0;

    wait (rst_n === 1'b1);
    @(posedge clk);
    case (test)
      "registers": scenario_registers(sweep);
      "commit": scenario_commit();
      "table": scenario_table(sweep);
      "irq": scenario_irq(sweep);
      "reset": scenario_reset();
      default: check(0, {"unknown test ", test});
    endcase
    idle(4);
    $display("%0d transfers checked (%0d reads, %0d refused), %0d table accesses, %0d commit times",
             transfers_checked, reads_checked, refusals_checked, table_accesses, searches_checked);
    check(transfers_checked >= 100, "enough transfers checked");
    finish(1000);
  end

endmodule
