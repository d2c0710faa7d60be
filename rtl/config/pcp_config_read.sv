module pcp_config_read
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
    // bits [1:0] are ignored, as on the bus
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_addr_t                                                 i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [             31:0]                          o_rdata,
    output logic                                                      o_mapped,
    input  logic         [             31:0]                          i_local_time_low,
    input  logic         [             15:0]                          i_local_time_high,
    input  logic         [  TIME_STEP_W-1:0]                          i_time_step,
    input  logic         [              1:0]                          i_commit_status,
    input  time_t                                                     i_commit_time,
    input  logic         [             31:0]                          i_epoch,
    input  logic         [             31:0]                          i_commit_guard,
    input  logic         [     IRQ_BITS-1:0]                          i_irq_status,
    input  logic         [     IRQ_BITS-1:0]                          i_irq_enable,
    input  logic         [    N_SECTORS-1:0]                          i_late_commit,
    input  tm_settings_t                                              i_tm_shadow,
    input  tm_settings_t                                              i_tm_active,
    input  r_settings_t                                               i_r_shadow,
    input  r_settings_t                                               i_r_active,
    input  logic                                                      i_dma_enable,
    input  logic                                                      i_dma_error,
    input  logic                                                      i_dma_idle,
    input  logic         [             63:0]                          i_ring_base,
    input  logic         [             31:0]                          i_ring_size,
    input  logic         [             31:0]                          i_wr_ptr,
    input  logic         [             31:0]                          i_rd_ptr,
    input  logic         [             31:0]                          i_watermark,
    input  logic         [             31:0]                          i_flush_timeout,
    input  logic         [             31:0]                          i_fill,
    input  logic         [             31:0]                          i_spi_div,
    input  logic                                                      i_ecg_enable,
    input  logic         [              3:0]                          i_ecg_status,
    input  logic         [             31:0]                          i_fit_period_low,
    input  logic         [ECG_PERIOD_W-33:0]                          i_fit_period_high,
    input  logic         [             31:0]                          i_fit_time_low,
    input  logic         [      TIME_W-33:0]                          i_fit_time_high,
    input  logic         [  ECG_INDEX_W-1:0]                          i_fit_index,
    input  logic         [   ECG_COUNTS-1:0][             31:0]       i_ecg_counts,
    input  logic         [    N_SECTORS-1:0][SECTOR_COUNTS-1:0][31:0] i_sector_counts,
    input  logic         [ COINC_COUNTS-1:0][             31:0]       i_coinc_counts,
    input  logic         [  BEAT_COUNTS-1:0][             31:0]       i_beat_counts,
    input  logic         [              1:0][             31:0]       i_fmt_counts,
    input  logic         [              3:0][             31:0]       i_dma_counts,
    input  logic         [    MAX_GATES-1:0][  GATE_COUNTS-1:0][31:0] i_gate_counts
);

  localparam logic [31:0] BUILD_VALUE = {
    8'd0, 8'(MAX_GATES), 8'($clog2(N_CRYSTALS)), 3'd0, 5'(N_SECTORS)
  };

  // the gate window spans every gate code, 0xA00 to 0xDFF
  localparam int GATE_WINDOW = 2 ** GATE_W;
  localparam reg_addr_t GATE_WINDOW_END =
      REG_GATE_COUNT_BASE + reg_addr_t'(GATE_COUNT_STRIDE * GATE_WINDOW);
  localparam reg_addr_t SECTOR_WINDOW_END =
      REG_SECTOR_COUNT_BASE + reg_addr_t'(SECTOR_COUNT_STRIDE * MAX_SECTORS);

  localparam reg_addr_t TM_SHADOW_PAGE = REG_WINDOW;
  localparam reg_addr_t TM_ACTIVE_PAGE = REG_WINDOW + ACTIVE_OFFSET;
  localparam reg_addr_t R_SHADOW_PAGE = REG_BEAT_SOURCE;
  localparam reg_addr_t R_ACTIVE_PAGE = REG_BEAT_SOURCE + ACTIVE_OFFSET;

  localparam int PAGE_SHIFT = PAGE_W;

  reg_addr_t                 word_addr;
  page_offset_t              offset;
  logic                      page_mapped;
  logic         [      31:0] page_data;

  logic         [       8:2] sector_offset;
  logic         [       9:2] gate_offset;
  logic         [       3:0] sector_index;
  logic         [       2:0] sector_count_index;
  logic         [GATE_W-1:0] gate_index;
  logic         [       1:0] gate_count_index;
  logic         [       3:0] small_index;

  assign word_addr = {i_addr[APB_ADDR_W-1:2], 2'b00};
  assign offset = word_addr[PAGE_W-1:0];

  assign sector_offset = word_addr[8:2] - REG_SECTOR_COUNT_BASE[8:2];
  assign sector_index = sector_offset[8:5];
  assign sector_count_index = sector_offset[4:2];

  assign gate_offset = word_addr[9:2] - REG_GATE_COUNT_BASE[9:2];
  assign gate_index = gate_offset[4+:GATE_W];
  assign gate_count_index = gate_offset[3:2];

  assign small_index = word_addr[5:2];

  always_comb begin
    page_data   = '0;
    page_mapped = 1'b0;
    case (word_addr[APB_ADDR_W-1:PAGE_SHIFT])
      TM_SHADOW_PAGE[APB_ADDR_W-1:PAGE_SHIFT]:
      page_data = tm_read(i_tm_shadow, offset, page_mapped);
      TM_ACTIVE_PAGE[APB_ADDR_W-1:PAGE_SHIFT]:
      page_data = tm_read(i_tm_active, offset, page_mapped);
      R_SHADOW_PAGE[APB_ADDR_W-1:PAGE_SHIFT]: page_data = r_read(i_r_shadow, offset, page_mapped);
      R_ACTIVE_PAGE[APB_ADDR_W-1:PAGE_SHIFT]: page_data = r_read(i_r_active, offset, page_mapped);
      default: ;
    endcase
  end

  always_comb begin
    o_rdata  = '0;
    o_mapped = 1'b1;

    if (page_mapped) begin
      o_rdata = page_data;

    end else if (word_addr >= REG_SECTOR_COUNT_BASE && word_addr < SECTOR_WINDOW_END) begin
      if (32'(sector_count_index) >= SECTOR_COUNTS) begin
        o_mapped = 1'b0;
      end else if (32'(sector_index) < N_SECTORS) begin
        o_rdata = i_sector_counts[sector_index][sector_count_index];
      end

    end else if (word_addr >= REG_GATE_COUNT_BASE && word_addr < GATE_WINDOW_END) begin
      if (32'(gate_index) < MAX_GATES) begin
        o_rdata = i_gate_counts[gate_index][gate_count_index];
      end

    end else if (word_addr >= REG_COINC_COUNT_BASE &&
                 word_addr < REG_COINC_COUNT_BASE + reg_addr_t'(4 * COINC_COUNTS)) begin
      for (int index = 0; index < COINC_COUNTS; index++) begin
        if (small_index == 4'(index)) o_rdata = i_coinc_counts[index];
      end

    end else if (word_addr >= REG_BEAT_COUNT_BASE &&
                 word_addr < REG_BEAT_COUNT_BASE + reg_addr_t'(4 * BEAT_COUNTS)) begin
      for (int index = 0; index < BEAT_COUNTS; index++) begin
        if (small_index == 4'(index)) o_rdata = i_beat_counts[index];
      end

    end else if (word_addr >= REG_OUTPUT_COUNT_BASE &&
                 word_addr < REG_OUTPUT_COUNT_BASE + reg_addr_t'(4 * OUTPUT_COUNTS)) begin
      for (int index = 0; index < OUTPUT_COUNTS; index++) begin
        if (small_index == 4'(index)) begin
          o_rdata = (index < 2) ? i_fmt_counts[index%2] : i_dma_counts[(index+2)%4];
        end
      end

    end else if (word_addr >= REG_ECG_COUNT_BASE &&
                 word_addr < REG_ECG_COUNT_BASE + reg_addr_t'(4 * ECG_COUNTS)) begin
      for (int index = 0; index < ECG_COUNTS; index++) begin
        if (small_index == 4'(index)) o_rdata = i_ecg_counts[index];
      end

    end else begin
      case (word_addr)
        REG_ID:             o_rdata = ID_VALUE;
        REG_BUILD:          o_rdata = BUILD_VALUE;
        REG_TIME_STEP:      o_rdata = i_time_step;
        REG_LOCAL_TIME_LO:  o_rdata = i_local_time_low;
        REG_LOCAL_TIME_HI:  o_rdata[15:0] = i_local_time_high;
        REG_COMMIT:         o_rdata = '0;
        REG_COMMIT_STATUS:  o_rdata[1:0] = i_commit_status;
        REG_COMMIT_TIME_LO: o_rdata = i_commit_time[31:0];
        REG_COMMIT_TIME_HI: o_rdata[15:0] = i_commit_time[TIME_W-1:32];
        REG_EPOCH:          o_rdata = i_epoch;
        REG_COMMIT_GUARD:   o_rdata = i_commit_guard;
        REG_IRQ_STATUS:     o_rdata[IRQ_BITS-1:0] = i_irq_status;
        REG_IRQ_ENABLE:     o_rdata[IRQ_BITS-1:0] = i_irq_enable;
        REG_LATE_COMMIT:    o_rdata[N_SECTORS-1:0] = i_late_commit;
        REG_DMA_CTRL:       o_rdata[DMA_ENABLE_BIT] = i_dma_enable;
        REG_DMA_STATUS: begin
          o_rdata[DMA_STATUS_ERROR_BIT] = i_dma_error;
          o_rdata[DMA_STATUS_IDLE_BIT]  = i_dma_idle;
        end
        REG_RING_BASE_LO:   o_rdata = i_ring_base[31:0];
        REG_RING_BASE_HI:   o_rdata = i_ring_base[63:32];
        REG_RING_SIZE:      o_rdata = i_ring_size;
        REG_WR_PTR:         o_rdata = i_wr_ptr;
        REG_RD_PTR:         o_rdata = i_rd_ptr;
        REG_WATERMARK:      o_rdata = i_watermark;
        REG_FLUSH_TIMEOUT:  o_rdata = i_flush_timeout;
        REG_FILL:           o_rdata = i_fill;
        REG_SPI_DIV:        o_rdata = i_spi_div;
        REG_ECG_CTRL:       o_rdata[ECG_ENABLE_BIT] = i_ecg_enable;
        REG_ECG_STATUS:     o_rdata[3:0] = i_ecg_status;
        REG_FIT_PERIOD_LO:  o_rdata = i_fit_period_low;
        REG_FIT_PERIOD_HI:  o_rdata[ECG_PERIOD_W-33:0] = i_fit_period_high;
        REG_FIT_TIME_LO:    o_rdata = i_fit_time_low;
        REG_FIT_TIME_HI:    o_rdata[TIME_W-33:0] = i_fit_time_high;
        REG_FIT_INDEX:      o_rdata = i_fit_index;
        default:            o_mapped = 1'b0;
      endcase
    end
  end

endmodule
