package pcp_reg_pkg;

  localparam int APB_ADDR_W = 18;
  localparam int APB_DATA_W = 32;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  // identification and time
  localparam reg_addr_t REG_ID = 18'h0_0000;
  localparam reg_addr_t REG_BUILD = 18'h0_0004;
  localparam reg_addr_t REG_TIME_STEP = 18'h0_0010;
  localparam reg_addr_t REG_LOCAL_TIME_LO = 18'h0_0014;
  localparam reg_addr_t REG_LOCAL_TIME_HI = 18'h0_0018;

  // commits and epochs
  localparam reg_addr_t REG_COMMIT = 18'h0_0020;
  localparam reg_addr_t REG_COMMIT_STATUS = 18'h0_0024;
  localparam reg_addr_t REG_COMMIT_TIME_LO = 18'h0_0028;
  localparam reg_addr_t REG_COMMIT_TIME_HI = 18'h0_002C;
  localparam reg_addr_t REG_EPOCH = 18'h0_0030;
  localparam reg_addr_t REG_COMMIT_GUARD = 18'h0_0034;

  // interrupts and sticky errors
  localparam reg_addr_t REG_IRQ_STATUS = 18'h0_0040;
  localparam reg_addr_t REG_IRQ_ENABLE = 18'h0_0044;
  localparam reg_addr_t REG_LATE_COMMIT = 18'h0_0048;

  // time-mark class, shadow bank; the active bank reads at ACTIVE_OFFSET above
  localparam reg_addr_t REG_WINDOW = 18'h0_0100;
  localparam reg_addr_t REG_DELAY = 18'h0_0104;
  localparam reg_addr_t REG_POLICY = 18'h0_0108;
  localparam reg_addr_t REG_ENERGY_WINDOW = 18'h0_010C;
  localparam reg_addr_t REG_STALE_TIMEOUT = 18'h0_0110;
  localparam reg_addr_t REG_TS_RANGE = 18'h0_0114;
  localparam reg_addr_t REG_CAL_CTRL = 18'h0_0118;
  localparam reg_addr_t REG_FOV_MASK_BASE = 18'h0_0140;
  localparam int FOV_MASK_STRIDE = 4;

  // r-wave class, shadow bank
  localparam reg_addr_t REG_BEAT_SOURCE = 18'h0_0300;
  localparam reg_addr_t REG_TRIGGER_LATENCY = 18'h0_0304;
  localparam reg_addr_t REG_GATE_DELAY = 18'h0_0308;
  localparam reg_addr_t REG_GATE_COUNT = 18'h0_030C;
  localparam reg_addr_t REG_BAND_MODE = 18'h0_0310;
  localparam reg_addr_t REG_RR_LOW = 18'h0_0314;
  localparam reg_addr_t REG_RR_HIGH = 18'h0_0318;
  localparam reg_addr_t REG_RR_NOMINAL = 18'h0_031C;
  localparam reg_addr_t REG_MISSED_LIMIT = 18'h0_0320;
  localparam reg_addr_t REG_DETECT_LATENCY = 18'h0_0324;
  localparam reg_addr_t REG_BAND_PERCENT = 18'h0_0328;
  localparam reg_addr_t REG_REFRACTORY = 18'h0_032C;
  localparam reg_addr_t REG_DETECT_THRESHOLD = 18'h0_0330;
  localparam reg_addr_t REG_DETECT_ADAPT = 18'h0_0334;
  localparam reg_addr_t REG_LEARN_THRESHOLD = 18'h0_0338;
  localparam reg_addr_t REG_LEADOFF_LEVEL = 18'h0_033C;
  localparam reg_addr_t REG_LEADOFF_TIME = 18'h0_0340;
  localparam reg_addr_t REG_LEADOFF_RECOVER = 18'h0_0344;

  localparam reg_addr_t ACTIVE_OFFSET = 18'h0_0100;

  // host interface settings, written while the function is disabled
  localparam reg_addr_t REG_DMA_CTRL = 18'h0_0500;
  localparam reg_addr_t REG_DMA_STATUS = 18'h0_0504;
  localparam reg_addr_t REG_RING_BASE_LO = 18'h0_0508;
  localparam reg_addr_t REG_RING_BASE_HI = 18'h0_050C;
  localparam reg_addr_t REG_RING_SIZE = 18'h0_0510;
  localparam reg_addr_t REG_WR_PTR = 18'h0_0514;
  localparam reg_addr_t REG_RD_PTR = 18'h0_0518;
  localparam reg_addr_t REG_WATERMARK = 18'h0_051C;
  localparam reg_addr_t REG_FLUSH_TIMEOUT = 18'h0_0520;
  localparam reg_addr_t REG_FILL = 18'h0_0524;
  localparam reg_addr_t REG_SPI_DIV = 18'h0_0540;
  localparam reg_addr_t REG_ECG_CTRL = 18'h0_0544;
  localparam reg_addr_t REG_ECG_STATUS = 18'h0_0548;
  localparam reg_addr_t REG_FIT_PERIOD_LO = 18'h0_0550;
  localparam reg_addr_t REG_FIT_PERIOD_HI = 18'h0_0554;
  localparam reg_addr_t REG_FIT_TIME_LO = 18'h0_0558;
  localparam reg_addr_t REG_FIT_TIME_HI = 18'h0_055C;
  localparam reg_addr_t REG_FIT_INDEX = 18'h0_0560;

  // counters
  localparam reg_addr_t REG_SECTOR_COUNT_BASE = 18'h0_0600;
  localparam int SECTOR_COUNT_STRIDE = 32;
  localparam int SECTOR_COUNTS = 7;
  localparam int SECTOR_COUNT_INVALID = 0;
  localparam int SECTOR_COUNT_RANGE = 1;
  localparam int SECTOR_COUNT_LATE = 2;
  localparam int SECTOR_COUNT_STALE_LATE = 3;
  localparam int SECTOR_COUNT_FILTERED = 4;
  localparam int SECTOR_COUNT_SINGLES = 5;
  localparam int SECTOR_COUNT_FORCED = 6;

  localparam reg_addr_t REG_COINC_COUNT_BASE = 18'h0_0800;
  localparam int COINC_COUNTS = 5;
  localparam int COINC_COUNT_WINDOW_FULL = 0;
  localparam int COINC_COUNT_DELAY_FULL = 1;
  localparam int COINC_COUNT_HOLD_CLOSED = 2;
  localparam int COINC_COUNT_PROMPTS = 3;
  localparam int COINC_COUNT_DELAYEDS = 4;

  localparam reg_addr_t REG_BEAT_COUNT_BASE = 18'h0_0840;
  localparam int BEAT_COUNTS = 11;
  localparam int BEAT_COUNT_LATE_RWAVE = 0;
  localparam int BEAT_COUNT_RWAVE_DROPPED = 1;
  localparam int BEAT_COUNT_NOBEAT_PROMPTS = 2;
  localparam int BEAT_COUNT_NOBEAT_DELAYEDS = 3;
  localparam int BEAT_COUNT_OVERTIME_PROMPTS = 4;
  localparam int BEAT_COUNT_OVERTIME_DELAYEDS = 5;
  localparam int BEAT_COUNT_BEATS = 6;
  localparam int BEAT_COUNT_ACCEPTED = 7;
  localparam int BEAT_COUNT_REJECTED = 8;
  localparam int BEAT_COUNT_MISSED = 9;
  localparam int BEAT_COUNT_LEADOFF = 10;

  localparam reg_addr_t REG_OUTPUT_COUNT_BASE = 18'h0_0880;
  localparam int OUTPUT_COUNTS = 6;
  localparam int OUTPUT_COUNT_PROMPTS = 0;
  localparam int OUTPUT_COUNT_DELAYEDS = 1;
  localparam int OUTPUT_COUNT_DROP_PROMPTS = 2;
  localparam int OUTPUT_COUNT_DROP_DELAYEDS = 3;
  localparam int OUTPUT_COUNT_DROP_OTHER = 4;
  localparam int OUTPUT_COUNT_WORDS = 5;

  localparam reg_addr_t REG_ECG_COUNT_BASE = 18'h0_08C0;
  localparam int ECG_COUNTS = 7;
  localparam int ECG_COUNT_SAMPLES = 0;
  localparam int ECG_COUNT_MISSING = 1;
  localparam int ECG_COUNT_OVERRUN = 2;
  localparam int ECG_COUNT_LEADOFF = 3;
  localparam int ECG_COUNT_RWAVES = 4;
  localparam int ECG_COUNT_REFRACTORY = 5;
  localparam int ECG_COUNT_RELEARN = 6;

  localparam reg_addr_t REG_GATE_COUNT_BASE = 18'h0_0A00;
  localparam int GATE_COUNT_STRIDE = 16;
  localparam int GATE_COUNTS = 4;
  localparam int GATE_COUNT_ACC_PROMPTS = 0;
  localparam int GATE_COUNT_ACC_DELAYEDS = 1;
  localparam int GATE_COUNT_REJ_PROMPTS = 2;
  localparam int GATE_COUNT_REJ_DELAYEDS = 3;

  // crystal table window
  localparam reg_addr_t REG_TABLE_BASE = 18'h1_0000;
  localparam int TABLE_SECTOR_STRIDE = 32'h0000_2000;

  // register fields
  localparam int COMMIT_TIME_MARK_BIT = 0;
  localparam int COMMIT_RWAVE_BIT = 1;

  localparam int IRQ_WATERMARK_BIT = 0;
  localparam int IRQ_DMA_ERROR_BIT = 1;
  localparam int IRQ_LATE_COMMIT_BIT = 2;
  localparam int IRQ_COMMIT_REFUSED_BIT = 3;
  localparam int IRQ_TM_APPLIED_BIT = 4;
  localparam int IRQ_R_APPLIED_BIT = 5;
  localparam int IRQ_LEAD_OFF_BIT = 6;
  localparam int IRQ_BITS = 7;

  localparam int CAL_ENABLE_BIT = 0;
  localparam int CAL_BANK_BIT = 1;

  localparam int DMA_ENABLE_BIT = 0;
  localparam int DMA_RESTART_BIT = 1;
  localparam int DMA_STATUS_ERROR_BIT = 0;
  localparam int DMA_STATUS_IDLE_BIT = 1;

  localparam int ECG_ENABLE_BIT = 0;
  localparam int ECG_STATUS_LEAD_OFF_BIT = 0;
  localparam int ECG_STATUS_FIT_VALID_BIT = 1;
  localparam int ECG_STATUS_TEMPLATE_BIT = 2;
  localparam int ECG_STATUS_IDLE_BIT = 3;

  localparam int BAND_BELOW_LSB = 0;
  localparam int BAND_ABOVE_LSB = 8;

  // reset values
  localparam logic [31:0] ID_VALUE = 32'h5043_5031;
  localparam logic [31:0] TIME_STEP_RESET = 32'h0F42_4000;
  localparam logic [31:0] COMMIT_GUARD_RESET = 32'd2_500_000;
  localparam logic [31:0] WINDOW_RESET = 32'd1000;
  localparam logic [31:0] DELAY_RESET = 32'd25000;
  localparam logic [31:0] POLICY_RESET = 32'd1;
  localparam logic [31:0] ENERGY_WINDOW_RESET = 32'h0FFF_0000;
  localparam logic [31:0] STALE_TIMEOUT_RESET = 32'd65536;
  localparam logic [31:0] STALE_TIMEOUT_MIN = 32'd64;
  localparam logic [31:0] TS_RANGE_RESET = 32'hFFFF_FFFF;
  localparam logic [31:0] CAL_CTRL_RESET = 32'd0;
  localparam logic [31:0] BEAT_SOURCE_RESET = 32'd0;
  localparam logic [31:0] TRIGGER_LATENCY_RESET = 32'd0;
  localparam logic [31:0] GATE_DELAY_RESET = 32'd762_939;
  localparam logic [31:0] GATE_COUNT_RESET = 32'd8;
  localparam logic [31:0] BAND_MODE_RESET = 32'd0;
  localparam logic [31:0] RR_LOW_RESET = 32'd1_525_879;
  localparam logic [31:0] RR_HIGH_RESET = 32'd5_722_046;
  localparam logic [31:0] RR_NOMINAL_RESET = 32'd3_814_697;
  localparam logic [31:0] MISSED_LIMIT_RESET = 32'd7_629_395;
  localparam logic [31:0] DETECT_LATENCY_RESET = 32'd610_352;
  localparam logic [31:0] BAND_PERCENT_RESET = 32'd20;
  localparam logic [31:0] REFRACTORY_RESET = 32'd762_939;
  localparam logic [31:0] DETECT_THRESHOLD_RESET = 32'h0000_8000;
  localparam logic [31:0] DETECT_ADAPT_RESET = 32'd160;
  localparam logic [31:0] LEARN_THRESHOLD_RESET = 32'd128;
  localparam logic [31:0] LEADOFF_LEVEL_RESET = 32'd65_536;
  localparam logic [31:0] LEADOFF_TIME_RESET = 32'd200;
  localparam logic [31:0] LEADOFF_RECOVER_RESET = 32'd1000;
  localparam logic [31:0] FLUSH_TIMEOUT_RESET = 32'd1024;
  localparam logic [31:0] SPI_DIV_RESET = 32'd16;
  localparam logic [31:0] SPI_DIV_MAX = 32'd255;

  // fov row i: bit j passes the pair (i, j) for j >= i
  function automatic logic [31:0] fov_row_reset(int row);
    logic [31:0] value;
    value = '0;
    for (int column = 0; column < 16; column++) begin
      if (column > row) value[column] = 1'b1;
    end
    return value;
  endfunction

endpackage
