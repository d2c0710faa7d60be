package pcp_config_model_pkg;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;

  typedef bit [17:0] addr_t;
  typedef bit [31:0] word_t;

  localparam int MODEL_SECTORS = 16;
  localparam int MODEL_CRYSTALS = 2048;
  localparam int MODEL_GATES = 32;
  localparam int SEARCH_LIMIT = 19;
  localparam longint unsigned MARK = 64'd250_000_000;
  localparam longint unsigned TIME_MOD = 64'h1_0000_0000_0000;

  // what the other units drive, as seen in one clock
  typedef struct {
    word_t     sector_counts[MODEL_SECTORS][SECTOR_COUNTS];
    word_t     coinc_counts[COINC_COUNTS];
    word_t     beat_counts[BEAT_COUNTS];
    word_t     fmt_counts[2];
    word_t     dma_counts[4];
    word_t     gate_counts[MODEL_GATES][GATE_COUNTS];
    word_t     epoch;
    word_t     wr_ptr;
    word_t     fill;
    bit        dma_error;
    bit        dma_idle;
    bit        dma_error_event;
    bit        watermark_hit;
    bit [15:0] late_commit;
    bit        tm_retire;
    bit        r_applied;
    word_t     ecg_counts[ECG_COUNTS];
    bit [3:0]  ecg_status;
    bit        ecg_leadoff_event;
    bit [47:0] fit_period;
    bit [47:0] fit_time;
    word_t     fit_index;
  } unit_inputs_t;

  // one completed bus transfer
  typedef struct {
    bit    write;
    addr_t addr;
    word_t wdata;
    bit [3:0] strb;
  } transfer_t;

  function automatic bit in_list(addr_t addr, addr_t list[$]);
    foreach (list[i]) if (list[i] == addr) return 1;
    return 0;
  endfunction

  class config_model;
    int n_sectors;
    int n_crystals;
    int max_gates;

    // control
    word_t time_step;
    word_t guard;
    bit [15:0] time_high;
    bit [63:0] time_acc;
    bit [IRQ_BITS-1:0] irq_status;
    bit [IRQ_BITS-1:0] irq_enable;
    bit irq_out;
    bit [15:0] late_commit;

    // time-mark class
    addr_t tm_addrs[$];
    word_t tm_shadow[addr_t];
    word_t tm_bank0[addr_t];
    word_t tm_bank1[addr_t];
    bit tag;
    bit tm_requested;
    bit tm_seen_pending;
    int unsigned edges_since_request;
    bit [47:0] commit_time;
    bit [47:0] commit_time_before;
    bit [47:0] request_time;
    int unsigned commits_tm;
    // requests by the number of marks T lies past the first mark at or after L
    int unsigned marks_skipped[int];

    // r-wave class
    addr_t r_addrs[$];
    word_t r_shadow[addr_t];
    word_t r_pending[addr_t];
    word_t r_active[addr_t];
    bit r_pending_valid;
    int unsigned commits_r;

    // host interface
    bit dma_enable;
    bit restart_out;
    word_t ring_base_lo, ring_base_hi, ring_size, rd_ptr, watermark, flush_timeout, spi_div;
    bit ecg_enable;
    bit [15:0] fit_period_high, fit_time_high;
    word_t fit_index;

    // expected crystal tables, both banks
    bit [23:0] table_image[MODEL_SECTORS][MODEL_CRYSTALS][2];

    function new(int n_sectors, int n_crystals, int max_gates);
      this.n_sectors = n_sectors;
      this.n_crystals = n_crystals;
      this.max_gates = max_gates;
      tm_addrs = {
        REG_WINDOW,
        REG_DELAY,
        REG_POLICY,
        REG_ENERGY_WINDOW,
        REG_STALE_TIMEOUT,
        REG_TS_RANGE,
        REG_CAL_CTRL
      };
      for (int row = 0; row < 16; row++) tm_addrs.push_back(REG_FOV_MASK_BASE + 18'(4 * row));
      r_addrs = {
        REG_BEAT_SOURCE,
        REG_TRIGGER_LATENCY,
        REG_GATE_DELAY,
        REG_GATE_COUNT,
        REG_BAND_MODE,
        REG_RR_LOW,
        REG_RR_HIGH,
        REG_RR_NOMINAL,
        REG_MISSED_LIMIT,
        REG_DETECT_LATENCY,
        REG_BAND_PERCENT,
        REG_REFRACTORY,
        REG_DETECT_THRESHOLD,
        REG_DETECT_ADAPT,
        REG_LEARN_THRESHOLD,
        REG_LEADOFF_LEVEL,
        REG_LEADOFF_TIME,
        REG_LEADOFF_RECOVER
      };
      reset();
    endfunction

    function automatic word_t tm_reset_of(addr_t addr);
      case (addr)
        REG_WINDOW:        return 1000;
        REG_DELAY:         return 25000;
        REG_POLICY:        return 1;
        REG_ENERGY_WINDOW: return 32'h0FFF_0000;
        REG_STALE_TIMEOUT: return 65536;
        REG_TS_RANGE:      return 32'hFFFF_FFFF;
        REG_CAL_CTRL:      return 0;
        default: begin
          int row = (addr - REG_FOV_MASK_BASE) / 4;
          word_t value = 0;
          for (int j = row + 1; j < 16; j++) value[j] = 1;
          return value;
        end
      endcase
    endfunction

    function automatic word_t r_reset_of(addr_t addr);
      case (addr)
        REG_BEAT_SOURCE:      return 0;
        REG_TRIGGER_LATENCY:  return 0;
        REG_GATE_DELAY:       return 762939;
        REG_GATE_COUNT:       return 8;
        REG_BAND_MODE:        return 0;
        REG_RR_LOW:           return 1525879;
        REG_RR_HIGH:          return 5722046;
        REG_RR_NOMINAL:       return 3814697;
        REG_MISSED_LIMIT:     return 7629395;
        REG_DETECT_LATENCY:   return 610352;
        REG_REFRACTORY:       return 762939;
        REG_DETECT_THRESHOLD: return 32'h8000;
        REG_DETECT_ADAPT:     return 160;
        REG_LEARN_THRESHOLD:  return 128;
        REG_LEADOFF_LEVEL:    return 65536;
        REG_LEADOFF_TIME:     return 200;
        REG_LEADOFF_RECOVER:  return 1000;
        default:              return 20;
      endcase
    endfunction

    // reset clears everything except the crystal tables
    function void reset();
      time_step = 32'h0F42_4000;
      guard = 2_500_000;
      time_high = 0;
      time_acc = 0;
      irq_status = 0;
      irq_enable = 0;
      irq_out = 0;
      late_commit = 0;
      foreach (tm_addrs[i]) begin
        tm_shadow[tm_addrs[i]] = tm_reset_of(tm_addrs[i]);
        tm_bank0[tm_addrs[i]]  = tm_reset_of(tm_addrs[i]);
        tm_bank1[tm_addrs[i]]  = tm_reset_of(tm_addrs[i]);
      end
      tag = 0;
      tm_requested = 0;
      tm_seen_pending = 0;
      edges_since_request = 0;
      commit_time = 0;
      commit_time_before = 0;
      request_time = 0;
      foreach (r_addrs[i]) begin
        r_shadow[r_addrs[i]]  = r_reset_of(r_addrs[i]);
        r_pending[r_addrs[i]] = r_reset_of(r_addrs[i]);
        r_active[r_addrs[i]]  = r_reset_of(r_addrs[i]);
      end
      r_pending_valid = 0;
      dma_enable = 0;
      restart_out = 0;
      ring_base_lo = 0;
      ring_base_hi = 0;
      ring_size = 0;
      rd_ptr = 0;
      watermark = 0;
      flush_timeout = 1024;
      spi_div = 16;
      ecg_enable = 0;
      fit_period_high = 0;
      fit_time_high = 0;
      fit_index = 0;
    endfunction

    function automatic bit [47:0] local_time();
      return time_acc[63:16];
    endfunction

    function automatic word_t tm_active(addr_t addr);
      return tag ? tm_bank1[addr] : tm_bank0[addr];
    endfunction

    // legality and stored value of a time-mark shadow write
    function automatic bit tm_legal(addr_t addr, word_t data, output word_t stored);
      stored = data;
      case (addr)
        REG_WINDOW:        return data >= 250 && data <= 2000;
        REG_DELAY:         return data >= 8000 && data <= 64000;
        REG_POLICY:        return data <= 2;
        REG_ENERGY_WINDOW: stored = data & 32'h0FFF_0FFF;
        REG_STALE_TIMEOUT: return data >= 64;
        REG_TS_RANGE:      ;
        REG_CAL_CTRL:      stored = data & 32'h3;
        default: begin
          int row = (addr - REG_FOV_MASK_BASE) / 4;
          stored = data & 32'hFFFF & ~((32'd1 << row) - 1);
        end
      endcase
      return 1;
    endfunction

    function automatic bit r_legal(addr_t addr, word_t data, output word_t stored);
      stored = data & 32'h00FF_FFFF;
      case (addr)
        REG_BEAT_SOURCE: begin
          stored = data;
          return data <= 1;
        end
        REG_GATE_COUNT: begin
          stored = data;
          return data >= 1 && data <= max_gates;
        end
        REG_BAND_MODE: begin
          stored = data;
          return data <= 1;
        end
        REG_RR_NOMINAL: return stored >= 4096;
        REG_BAND_PERCENT: begin
          stored = data & 32'h0000_7F7F;
          return data[7:0] >= 1 && data[7:0] <= 100 && data[15:8] <= 100;
        end
        REG_REFRACTORY: return stored >= 1;
        REG_DETECT_THRESHOLD: stored = data & 32'hFFFF;
        REG_DETECT_ADAPT: stored = data & 32'hFF;
        REG_LEARN_THRESHOLD: begin
          stored = data & 32'hFF;
          return stored != 0;
        end
        REG_LEADOFF_TIME, REG_LEADOFF_RECOVER: begin
          stored = data & 32'hFFFF;
          return stored != 0;
        end
        default: return 1;
      endcase
      return 1;
    endfunction

    function automatic bit is_table(addr_t addr);
      return addr >= 18'h1_0000 && addr < 18'h3_0000;
    endfunction

    function automatic int table_sector(addr_t addr);
      return (addr - 18'h1_0000) >> 13;
    endfunction

    function automatic int table_crystal(addr_t addr);
      return ((addr - 18'h1_0000) >> 2) & 11'h7FF;
    endfunction

    function automatic bit table_legal(bit write, addr_t addr, bit [3:0] strb);
      return table_sector(addr) < n_sectors && table_crystal(addr) < n_crystals && !tm_requested &&
          (!write || strb == 4'hF);
    endfunction

    function automatic bit shadow_bank();
      word_t cal = tm_active(REG_CAL_CTRL);
      return !cal[CAL_BANK_BIT];
    endfunction

    // T: first mark at or after L with M - L >= guard
    function automatic bit [47:0] commit_time_for(bit [47:0] now, word_t guard_value);
      longint unsigned k;
      longint unsigned mark;
      k = (longint'(now) + MARK - 1) / MARK;
      if (k == 0) k = 1;
      mark = (k * MARK) % TIME_MOD;
      while (((mark - now) % TIME_MOD) < guard_value) begin
        k++;
        mark = (k * MARK) % TIME_MOD;
      end
      return mark[47:0];
    endfunction

    // register read: data, refusal, and an alternative accepted while T is searched
    function automatic void read(addr_t addr_in, const ref unit_inputs_t in, output word_t data,
                                 output bit error, output bit alternative_ok,
                                 output word_t alternative);
      addr_t addr = addr_in & ~18'h3;
      bit [47:0] now = local_time();
      data = 0;
      error = 0;
      alternative_ok = 0;
      alternative = 0;
      if (is_table(addr)) begin
        if (!table_legal(0, addr, 0)) error = 1;
        else data = 32'(table_image[table_sector(addr)][table_crystal(addr)][shadow_bank()]);
        return;
      end
      if (tm_shadow.exists(addr)) begin
        data = tm_shadow[addr];
        return;
      end
      if (tm_shadow.exists(addr - 18'h100)) begin
        data = tm_active(addr - 18'h100);
        return;
      end
      if (r_shadow.exists(addr)) begin
        data = r_shadow[addr];
        return;
      end
      if (r_shadow.exists(addr - 18'h100)) begin
        data = r_active[addr-18'h100];
        return;
      end
      if (addr >= 18'h600 && addr < 18'h800) begin
        int sector = (addr - 18'h600) / 32;
        int index = ((addr - 18'h600) % 32) / 4;
        if (index >= SECTOR_COUNTS) error = 1;
        else if (sector < n_sectors) data = in.sector_counts[sector][index];
        return;
      end
      if (addr >= 18'hA00 && addr < 18'hE00) begin
        int gate = (addr - 18'hA00) / 16;
        int index = ((addr - 18'hA00) % 16) / 4;
        if (gate < max_gates) data = in.gate_counts[gate][index];
        return;
      end
      if (addr >= 18'h800 && addr < 18'h800 + 4 * COINC_COUNTS) begin
        data = in.coinc_counts[(addr-18'h800)/4];
        return;
      end
      if (addr >= 18'h840 && addr < 18'h840 + 4 * BEAT_COUNTS) begin
        data = in.beat_counts[(addr-18'h840)/4];
        return;
      end
      if (addr >= 18'h880 && addr < 18'h880 + 4 * OUTPUT_COUNTS) begin
        int index = (addr - 18'h880) / 4;
        data = index < 2 ? in.fmt_counts[index] : in.dma_counts[index-2];
        return;
      end
      if (addr >= 18'h8C0 && addr < 18'h8C0 + 4 * ECG_COUNTS) begin
        data = in.ecg_counts[(addr-18'h8C0)/4];
        return;
      end
      case (addr)
        REG_ID: data = 32'h5043_5031;
        REG_BUILD: data = {8'd0, 8'(max_gates), 8'($clog2(n_crystals)), 3'd0, 5'(n_sectors)};
        REG_TIME_STEP: data = time_step;
        REG_LOCAL_TIME_LO: data = now[31:0];
        REG_LOCAL_TIME_HI: data = 32'(time_high);
        REG_COMMIT: data = 0;
        REG_COMMIT_STATUS: data = {30'd0, r_pending_valid, tm_requested};
        REG_COMMIT_TIME_LO: begin
          data = commit_time[31:0];
          alternative_ok = tm_requested && !tm_seen_pending;
          alternative = commit_time_before[31:0];
        end
        REG_COMMIT_TIME_HI: begin
          data = 32'(commit_time[47:32]);
          alternative_ok = tm_requested && !tm_seen_pending;
          alternative = 32'(commit_time_before[47:32]);
        end
        REG_EPOCH: data = in.epoch;
        REG_COMMIT_GUARD: data = guard;
        REG_IRQ_STATUS: data = 32'(irq_status);
        REG_IRQ_ENABLE: data = 32'(irq_enable);
        REG_LATE_COMMIT: data = 32'(late_commit);
        REG_DMA_CTRL: data = 32'(dma_enable);
        REG_DMA_STATUS: data = {30'd0, in.dma_idle, in.dma_error};
        REG_RING_BASE_LO: data = ring_base_lo;
        REG_RING_BASE_HI: data = ring_base_hi;
        REG_RING_SIZE: data = ring_size;
        REG_WR_PTR: data = in.wr_ptr;
        REG_RD_PTR: data = rd_ptr;
        REG_WATERMARK: data = watermark;
        REG_FLUSH_TIMEOUT: data = flush_timeout;
        REG_FILL: data = in.fill;
        REG_SPI_DIV: data = spi_div;
        REG_ECG_CTRL: data = 32'(ecg_enable);
        REG_ECG_STATUS: data = 32'(in.ecg_status);
        REG_FIT_PERIOD_LO: data = in.fit_period[31:0];
        REG_FIT_PERIOD_HI: data = 32'(fit_period_high);
        REG_FIT_TIME_LO: data = in.fit_time[31:0];
        REG_FIT_TIME_HI: data = 32'(fit_time_high);
        REG_FIT_INDEX: data = fit_index;
        default: error = 1;
      endcase
    endfunction

    // one rising edge; returns the refusal expected for the transfer, if any
    function automatic bit step(bit have_transfer, transfer_t transfer, const ref unit_inputs_t in,
                                output bit commit_refused);
      addr_t addr = transfer.addr & ~18'h3;
      word_t data = transfer.wdata;
      word_t stored;
      bit error = 0;
      bit [IRQ_BITS-1:0] clear = 0;
      bit [15:0] late_clear = 0;
      bit [IRQ_BITS-1:0] events = 0;
      bit [47:0] now = local_time();
      word_t unused_data;
      bit unused_alt_ok;
      word_t unused_alt;
      word_t step_before = time_step;
      commit_refused = 0;
      restart_out = 0;

      if (have_transfer && !transfer.write) begin
        read(addr, in, unused_data, error, unused_alt_ok, unused_alt);
        if (addr == REG_LOCAL_TIME_LO) time_high = now[47:32];
        if (addr == REG_FIT_PERIOD_LO) fit_period_high = in.fit_period[47:32];
        if (addr == REG_FIT_TIME_LO) begin
          fit_time_high = in.fit_time[47:32];
          fit_index = in.fit_index;
        end
      end else if (have_transfer && is_table(addr)) begin
        error = !table_legal(1, addr, transfer.strb);
        if (!error)
          table_image[table_sector(addr)][table_crystal(addr)][shadow_bank()] = data[23:0];
      end else if (have_transfer) begin
        if (transfer.strb != 4'hF) error = 1;
        else if (tm_shadow.exists(addr)) begin
          error = tm_requested || !tm_legal(addr, data, stored);
          if (!error) tm_shadow[addr] = stored;
        end else if (r_shadow.exists(addr)) begin
          error = r_pending_valid || !r_legal(addr, data, stored);
          if (!error) r_shadow[addr] = stored;
        end else begin
          case (addr)
            REG_TIME_STEP:    time_step = data;
            REG_COMMIT_GUARD: guard = data;
            REG_COMMIT: begin
              if ((data[0] && tm_requested) || (data[1] && r_pending_valid)) begin
                error = 1;
                commit_refused = 1;
              end else begin
                if (data[0]) begin
                  foreach (tm_addrs[i]) begin
                    if (tag) tm_bank0[tm_addrs[i]] = tm_shadow[tm_addrs[i]];
                    else tm_bank1[tm_addrs[i]] = tm_shadow[tm_addrs[i]];
                  end
                  tm_requested = 1;
                  tm_seen_pending = 0;
                  edges_since_request = 0;
                  request_time = now;
                  commit_time_before = commit_time;
                  commit_time = commit_time_for(now, guard);
                  marks_skipped[int'(((commit_time-commit_time_for(now, 0))%TIME_MOD)/MARK)]++;
                  commits_tm++;
                end
                if (data[1]) begin
                  foreach (r_addrs[i]) r_pending[r_addrs[i]] = r_shadow[r_addrs[i]];
                  r_pending_valid = 1;
                  commits_r++;
                end
              end
            end
            REG_IRQ_STATUS:   clear = data[IRQ_BITS-1:0];
            REG_IRQ_ENABLE:   irq_enable = data[IRQ_BITS-1:0];
            REG_LATE_COMMIT:  late_clear = data[15:0];
            REG_DMA_CTRL: begin
              dma_enable  = data[0];
              restart_out = data[1];
            end
            REG_RING_BASE_LO: begin
              error = dma_enable || data[7:0] != 0;
              if (!error) ring_base_lo = data;
            end
            REG_RING_BASE_HI: begin
              error = dma_enable;
              if (!error) ring_base_hi = data;
            end
            REG_RING_SIZE: begin
              error = dma_enable || data[7:0] != 0 || data < 1024;
              if (!error) ring_size = data;
            end
            REG_RD_PTR: begin
              error = data[2:0] != 0;
              if (!error) rd_ptr = data;
            end
            REG_WATERMARK: begin
              error = dma_enable;
              if (!error) watermark = data;
            end
            REG_FLUSH_TIMEOUT: begin
              error = dma_enable;
              if (!error) flush_timeout = data;
            end
            REG_SPI_DIV: begin
              error = ecg_enable || data < 1 || data > 255;
              if (!error) spi_div = data;
            end
            REG_ECG_CTRL:     ecg_enable = data[ECG_ENABLE_BIT];
            default:          error = 1;
          endcase
        end
      end

      // commits applied by the datapath
      if (in.tm_retire && tm_requested) begin
        tag = !tag;
        tm_requested = 0;
        events[IRQ_TM_APPLIED_BIT] = 1;
      end
      if (in.r_applied && r_pending_valid) begin
        foreach (r_addrs[i]) r_active[r_addrs[i]] = r_pending[r_addrs[i]];
        r_pending_valid = 0;
        events[IRQ_R_APPLIED_BIT] = 1;
      end
      if (tm_requested) edges_since_request++;

      events[IRQ_WATERMARK_BIT] = in.watermark_hit;
      events[IRQ_DMA_ERROR_BIT] = in.dma_error_event;
      events[IRQ_LATE_COMMIT_BIT] = |in.late_commit;
      events[IRQ_COMMIT_REFUSED_BIT] = commit_refused;
      events[IRQ_LEAD_OFF_BIT] = in.ecg_leadoff_event;
      irq_status = (irq_status & ~clear) | events;
      late_commit = (late_commit & ~late_clear) | in.late_commit;
      irq_out = |(irq_status & irq_enable);

      time_acc = time_acc + 64'(step_before);
      return error;
    endfunction

    // settings as the units see them
    function automatic tm_settings_t tm_struct(bit bank);
      tm_settings_t value;
      word_t image[addr_t];
      image = bank ? tm_bank1 : tm_bank0;
      value.window = image[REG_WINDOW][WINDOW_W-1:0];
      value.delay = image[REG_DELAY][DELAY_W-1:0];
      value.policy = policy_e'(image[REG_POLICY][1:0]);
      value.energy_low = image[REG_ENERGY_WINDOW][11:0];
      value.energy_high = image[REG_ENERGY_WINDOW][27:16];
      value.stale_timeout = image[REG_STALE_TIMEOUT];
      value.ts_range = image[REG_TS_RANGE];
      value.cal_enable = image[REG_CAL_CTRL][0];
      value.bank_select = image[REG_CAL_CTRL][1];
      for (int row = 0; row < 16; row++) begin
        value.fov_mask[row] = image[REG_FOV_MASK_BASE+18'(4*row)][15:0];
      end
      return value;
    endfunction

    function automatic r_settings_t r_struct(const ref word_t image[addr_t]);
      r_settings_t value;
      value.beat_source = image[REG_BEAT_SOURCE][0];
      value.trigger_latency = image[REG_TRIGGER_LATENCY][23:0];
      value.gate_delay = image[REG_GATE_DELAY][23:0];
      value.gate_count = image[REG_GATE_COUNT][GATE_COUNT_W-1:0];
      value.band_mode = image[REG_BAND_MODE][0];
      value.rr_low = image[REG_RR_LOW][23:0];
      value.rr_high = image[REG_RR_HIGH][23:0];
      value.rr_nominal = image[REG_RR_NOMINAL][23:0];
      value.missed_limit = image[REG_MISSED_LIMIT][23:0];
      value.detect_latency = image[REG_DETECT_LATENCY][23:0];
      value.band_below = image[REG_BAND_PERCENT][6:0];
      value.band_above = image[REG_BAND_PERCENT][14:8];
      value.refractory = image[REG_REFRACTORY][23:0];
      value.detect_threshold = image[REG_DETECT_THRESHOLD][15:0];
      value.detect_adapt = image[REG_DETECT_ADAPT][7:0];
      value.learn_threshold = image[REG_LEARN_THRESHOLD][7:0];
      value.leadoff_level = image[REG_LEADOFF_LEVEL][23:0];
      value.leadoff_time = image[REG_LEADOFF_TIME][15:0];
      value.leadoff_recover = image[REG_LEADOFF_RECOVER][15:0];
      return value;
    endfunction

  endclass

endpackage
