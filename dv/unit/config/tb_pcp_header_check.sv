module tb_pcp_header_check;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;

  longint unsigned expected[string];
  longint unsigned dumped[string];
  string package_names[$];

  function automatic void expect_value(string name, longint unsigned value);
    if (expected.exists(name)) check(0, {"expected twice: ", name});
    expected[name] = value;
  endfunction

  function automatic longint unsigned bit_mask(int position);
    return 64'd1 << position;
  endfunction

  function automatic longint unsigned field_mask(int low, int width);
    return ((64'd1 << width) - 1) << low;
  endfunction

  initial begin
    string out_dir;
    string line;
    string name;
    longint unsigned value;
    int file;
    int status;
    int matched;

    matched = 0;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/config/header";
    status = $system({"bash dv/unit/config/header_dump.sh ", out_dir});
    check(status == 0, $sformatf("header_dump.sh exit status %0d", status));

    // the register package, constant by constant
    expect_value("APB_ADDR_W", 64'(APB_ADDR_W));
    expect_value("APB_DATA_W", 64'(APB_DATA_W));
    expect_value("REG_ID", 64'(REG_ID));
    expect_value("REG_BUILD", 64'(REG_BUILD));
    expect_value("REG_TIME_STEP", 64'(REG_TIME_STEP));
    expect_value("REG_LOCAL_TIME_LO", 64'(REG_LOCAL_TIME_LO));
    expect_value("REG_LOCAL_TIME_HI", 64'(REG_LOCAL_TIME_HI));
    expect_value("REG_COMMIT", 64'(REG_COMMIT));
    expect_value("REG_COMMIT_STATUS", 64'(REG_COMMIT_STATUS));
    expect_value("REG_COMMIT_TIME_LO", 64'(REG_COMMIT_TIME_LO));
    expect_value("REG_COMMIT_TIME_HI", 64'(REG_COMMIT_TIME_HI));
    expect_value("REG_EPOCH", 64'(REG_EPOCH));
    expect_value("REG_COMMIT_GUARD", 64'(REG_COMMIT_GUARD));
    expect_value("REG_IRQ_STATUS", 64'(REG_IRQ_STATUS));
    expect_value("REG_IRQ_ENABLE", 64'(REG_IRQ_ENABLE));
    expect_value("REG_LATE_COMMIT", 64'(REG_LATE_COMMIT));
    expect_value("REG_WINDOW", 64'(REG_WINDOW));
    expect_value("REG_DELAY", 64'(REG_DELAY));
    expect_value("REG_POLICY", 64'(REG_POLICY));
    expect_value("REG_ENERGY_WINDOW", 64'(REG_ENERGY_WINDOW));
    expect_value("REG_STALE_TIMEOUT", 64'(REG_STALE_TIMEOUT));
    expect_value("REG_TS_RANGE", 64'(REG_TS_RANGE));
    expect_value("REG_CAL_CTRL", 64'(REG_CAL_CTRL));
    expect_value("REG_FOV_MASK_BASE", 64'(REG_FOV_MASK_BASE));
    expect_value("FOV_MASK_STRIDE", 64'(FOV_MASK_STRIDE));
    expect_value("REG_BEAT_SOURCE", 64'(REG_BEAT_SOURCE));
    expect_value("REG_TRIGGER_LATENCY", 64'(REG_TRIGGER_LATENCY));
    expect_value("REG_GATE_DELAY", 64'(REG_GATE_DELAY));
    expect_value("REG_GATE_COUNT", 64'(REG_GATE_COUNT));
    expect_value("REG_BAND_MODE", 64'(REG_BAND_MODE));
    expect_value("REG_RR_LOW", 64'(REG_RR_LOW));
    expect_value("REG_RR_HIGH", 64'(REG_RR_HIGH));
    expect_value("REG_RR_NOMINAL", 64'(REG_RR_NOMINAL));
    expect_value("REG_MISSED_LIMIT", 64'(REG_MISSED_LIMIT));
    expect_value("REG_DETECT_LATENCY", 64'(REG_DETECT_LATENCY));
    expect_value("REG_BAND_PERCENT", 64'(REG_BAND_PERCENT));
    expect_value("ACTIVE_OFFSET", 64'(ACTIVE_OFFSET));
    expect_value("REG_DMA_CTRL", 64'(REG_DMA_CTRL));
    expect_value("REG_DMA_STATUS", 64'(REG_DMA_STATUS));
    expect_value("REG_RING_BASE_LO", 64'(REG_RING_BASE_LO));
    expect_value("REG_RING_BASE_HI", 64'(REG_RING_BASE_HI));
    expect_value("REG_RING_SIZE", 64'(REG_RING_SIZE));
    expect_value("REG_WR_PTR", 64'(REG_WR_PTR));
    expect_value("REG_RD_PTR", 64'(REG_RD_PTR));
    expect_value("REG_WATERMARK", 64'(REG_WATERMARK));
    expect_value("REG_FLUSH_TIMEOUT", 64'(REG_FLUSH_TIMEOUT));
    expect_value("REG_FILL", 64'(REG_FILL));
    expect_value("REG_SPI_DIV", 64'(REG_SPI_DIV));
    expect_value("REG_SECTOR_COUNT_BASE", 64'(REG_SECTOR_COUNT_BASE));
    expect_value("SECTOR_COUNT_STRIDE", 64'(SECTOR_COUNT_STRIDE));
    expect_value("SECTOR_COUNTS", 64'(SECTOR_COUNTS));
    expect_value("SECTOR_COUNT_INVALID", 64'(SECTOR_COUNT_INVALID));
    expect_value("SECTOR_COUNT_RANGE", 64'(SECTOR_COUNT_RANGE));
    expect_value("SECTOR_COUNT_LATE", 64'(SECTOR_COUNT_LATE));
    expect_value("SECTOR_COUNT_STALE_LATE", 64'(SECTOR_COUNT_STALE_LATE));
    expect_value("SECTOR_COUNT_FILTERED", 64'(SECTOR_COUNT_FILTERED));
    expect_value("SECTOR_COUNT_SINGLES", 64'(SECTOR_COUNT_SINGLES));
    expect_value("SECTOR_COUNT_FORCED", 64'(SECTOR_COUNT_FORCED));
    expect_value("REG_COINC_COUNT_BASE", 64'(REG_COINC_COUNT_BASE));
    expect_value("COINC_COUNTS", 64'(COINC_COUNTS));
    expect_value("COINC_COUNT_WINDOW_FULL", 64'(COINC_COUNT_WINDOW_FULL));
    expect_value("COINC_COUNT_DELAY_FULL", 64'(COINC_COUNT_DELAY_FULL));
    expect_value("COINC_COUNT_HOLD_CLOSED", 64'(COINC_COUNT_HOLD_CLOSED));
    expect_value("COINC_COUNT_PROMPTS", 64'(COINC_COUNT_PROMPTS));
    expect_value("COINC_COUNT_DELAYEDS", 64'(COINC_COUNT_DELAYEDS));
    expect_value("REG_BEAT_COUNT_BASE", 64'(REG_BEAT_COUNT_BASE));
    expect_value("BEAT_COUNTS", 64'(BEAT_COUNTS));
    expect_value("BEAT_COUNT_LATE_RWAVE", 64'(BEAT_COUNT_LATE_RWAVE));
    expect_value("BEAT_COUNT_RWAVE_DROPPED", 64'(BEAT_COUNT_RWAVE_DROPPED));
    expect_value("BEAT_COUNT_NOBEAT_PROMPTS", 64'(BEAT_COUNT_NOBEAT_PROMPTS));
    expect_value("BEAT_COUNT_NOBEAT_DELAYEDS", 64'(BEAT_COUNT_NOBEAT_DELAYEDS));
    expect_value("BEAT_COUNT_OVERTIME_PROMPTS", 64'(BEAT_COUNT_OVERTIME_PROMPTS));
    expect_value("BEAT_COUNT_OVERTIME_DELAYEDS", 64'(BEAT_COUNT_OVERTIME_DELAYEDS));
    expect_value("BEAT_COUNT_BEATS", 64'(BEAT_COUNT_BEATS));
    expect_value("BEAT_COUNT_ACCEPTED", 64'(BEAT_COUNT_ACCEPTED));
    expect_value("BEAT_COUNT_REJECTED", 64'(BEAT_COUNT_REJECTED));
    expect_value("BEAT_COUNT_MISSED", 64'(BEAT_COUNT_MISSED));
    expect_value("BEAT_COUNT_LEADOFF", 64'(BEAT_COUNT_LEADOFF));
    expect_value("REG_OUTPUT_COUNT_BASE", 64'(REG_OUTPUT_COUNT_BASE));
    expect_value("OUTPUT_COUNTS", 64'(OUTPUT_COUNTS));
    expect_value("OUTPUT_COUNT_PROMPTS", 64'(OUTPUT_COUNT_PROMPTS));
    expect_value("OUTPUT_COUNT_DELAYEDS", 64'(OUTPUT_COUNT_DELAYEDS));
    expect_value("OUTPUT_COUNT_DROP_PROMPTS", 64'(OUTPUT_COUNT_DROP_PROMPTS));
    expect_value("OUTPUT_COUNT_DROP_DELAYEDS", 64'(OUTPUT_COUNT_DROP_DELAYEDS));
    expect_value("OUTPUT_COUNT_DROP_OTHER", 64'(OUTPUT_COUNT_DROP_OTHER));
    expect_value("OUTPUT_COUNT_WORDS", 64'(OUTPUT_COUNT_WORDS));
    expect_value("REG_GATE_COUNT_BASE", 64'(REG_GATE_COUNT_BASE));
    expect_value("GATE_COUNT_STRIDE", 64'(GATE_COUNT_STRIDE));
    expect_value("GATE_COUNTS", 64'(GATE_COUNTS));
    expect_value("GATE_COUNT_ACC_PROMPTS", 64'(GATE_COUNT_ACC_PROMPTS));
    expect_value("GATE_COUNT_ACC_DELAYEDS", 64'(GATE_COUNT_ACC_DELAYEDS));
    expect_value("GATE_COUNT_REJ_PROMPTS", 64'(GATE_COUNT_REJ_PROMPTS));
    expect_value("GATE_COUNT_REJ_DELAYEDS", 64'(GATE_COUNT_REJ_DELAYEDS));
    expect_value("REG_TABLE_BASE", 64'(REG_TABLE_BASE));
    expect_value("TABLE_SECTOR_STRIDE", 64'(TABLE_SECTOR_STRIDE));
    expect_value("COMMIT_TIME_MARK_BIT", 64'(COMMIT_TIME_MARK_BIT));
    expect_value("COMMIT_RWAVE_BIT", 64'(COMMIT_RWAVE_BIT));
    expect_value("IRQ_WATERMARK_BIT", 64'(IRQ_WATERMARK_BIT));
    expect_value("IRQ_DMA_ERROR_BIT", 64'(IRQ_DMA_ERROR_BIT));
    expect_value("IRQ_LATE_COMMIT_BIT", 64'(IRQ_LATE_COMMIT_BIT));
    expect_value("IRQ_COMMIT_REFUSED_BIT", 64'(IRQ_COMMIT_REFUSED_BIT));
    expect_value("IRQ_TM_APPLIED_BIT", 64'(IRQ_TM_APPLIED_BIT));
    expect_value("IRQ_R_APPLIED_BIT", 64'(IRQ_R_APPLIED_BIT));
    expect_value("IRQ_BITS", 64'(IRQ_BITS));
    expect_value("CAL_ENABLE_BIT", 64'(CAL_ENABLE_BIT));
    expect_value("CAL_BANK_BIT", 64'(CAL_BANK_BIT));
    expect_value("DMA_ENABLE_BIT", 64'(DMA_ENABLE_BIT));
    expect_value("DMA_RESTART_BIT", 64'(DMA_RESTART_BIT));
    expect_value("DMA_STATUS_ERROR_BIT", 64'(DMA_STATUS_ERROR_BIT));
    expect_value("DMA_STATUS_IDLE_BIT", 64'(DMA_STATUS_IDLE_BIT));
    expect_value("ID_VALUE", 64'(ID_VALUE));
    expect_value("TIME_STEP_RESET", 64'(TIME_STEP_RESET));
    expect_value("COMMIT_GUARD_RESET", 64'(COMMIT_GUARD_RESET));
    expect_value("WINDOW_RESET", 64'(WINDOW_RESET));
    expect_value("DELAY_RESET", 64'(DELAY_RESET));
    expect_value("POLICY_RESET", 64'(POLICY_RESET));
    expect_value("ENERGY_WINDOW_RESET", 64'(ENERGY_WINDOW_RESET));
    expect_value("STALE_TIMEOUT_RESET", 64'(STALE_TIMEOUT_RESET));
    expect_value("STALE_TIMEOUT_MIN", 64'(STALE_TIMEOUT_MIN));
    expect_value("TS_RANGE_RESET", 64'(TS_RANGE_RESET));
    expect_value("CAL_CTRL_RESET", 64'(CAL_CTRL_RESET));
    expect_value("BEAT_SOURCE_RESET", 64'(BEAT_SOURCE_RESET));
    expect_value("TRIGGER_LATENCY_RESET", 64'(TRIGGER_LATENCY_RESET));
    expect_value("GATE_DELAY_RESET", 64'(GATE_DELAY_RESET));
    expect_value("GATE_COUNT_RESET", 64'(GATE_COUNT_RESET));
    expect_value("BAND_MODE_RESET", 64'(BAND_MODE_RESET));
    expect_value("RR_LOW_RESET", 64'(RR_LOW_RESET));
    expect_value("RR_HIGH_RESET", 64'(RR_HIGH_RESET));
    expect_value("RR_NOMINAL_RESET", 64'(RR_NOMINAL_RESET));
    expect_value("MISSED_LIMIT_RESET", 64'(MISSED_LIMIT_RESET));
    expect_value("DETECT_LATENCY_RESET", 64'(DETECT_LATENCY_RESET));
    expect_value("BAND_PERCENT_RESET", 64'(BAND_PERCENT_RESET));
    expect_value("FLUSH_TIMEOUT_RESET", 64'(FLUSH_TIMEOUT_RESET));
    expect_value("SPI_DIV_RESET", 64'(SPI_DIV_RESET));

    // fields
    expect_value("COMMIT_TIME_MARK", bit_mask(COMMIT_TIME_MARK_BIT));
    expect_value("COMMIT_RWAVE", bit_mask(COMMIT_RWAVE_BIT));
    expect_value("IRQ_WATERMARK", bit_mask(IRQ_WATERMARK_BIT));
    expect_value("IRQ_DMA_ERROR", bit_mask(IRQ_DMA_ERROR_BIT));
    expect_value("IRQ_LATE_COMMIT", bit_mask(IRQ_LATE_COMMIT_BIT));
    expect_value("IRQ_COMMIT_REFUSED", bit_mask(IRQ_COMMIT_REFUSED_BIT));
    expect_value("IRQ_TM_APPLIED", bit_mask(IRQ_TM_APPLIED_BIT));
    expect_value("IRQ_R_APPLIED", bit_mask(IRQ_R_APPLIED_BIT));
    expect_value("REG_REFRACTORY", 64'(REG_REFRACTORY));
    expect_value("REG_DETECT_THRESHOLD", 64'(REG_DETECT_THRESHOLD));
    expect_value("REG_DETECT_ADAPT", 64'(REG_DETECT_ADAPT));
    expect_value("REG_LEARN_THRESHOLD", 64'(REG_LEARN_THRESHOLD));
    expect_value("REG_LEADOFF_LEVEL", 64'(REG_LEADOFF_LEVEL));
    expect_value("REG_LEADOFF_TIME", 64'(REG_LEADOFF_TIME));
    expect_value("REG_LEADOFF_RECOVER", 64'(REG_LEADOFF_RECOVER));
    expect_value("REG_ECG_CTRL", 64'(REG_ECG_CTRL));
    expect_value("REG_ECG_STATUS", 64'(REG_ECG_STATUS));
    expect_value("REG_FIT_PERIOD_LO", 64'(REG_FIT_PERIOD_LO));
    expect_value("REG_FIT_PERIOD_HI", 64'(REG_FIT_PERIOD_HI));
    expect_value("REG_FIT_TIME_LO", 64'(REG_FIT_TIME_LO));
    expect_value("REG_FIT_TIME_HI", 64'(REG_FIT_TIME_HI));
    expect_value("REG_FIT_INDEX", 64'(REG_FIT_INDEX));
    expect_value("REG_ECG_COUNT_BASE", 64'(REG_ECG_COUNT_BASE));
    expect_value("ECG_COUNTS", 64'(ECG_COUNTS));
    expect_value("ECG_COUNT_SAMPLES", 64'(ECG_COUNT_SAMPLES));
    expect_value("ECG_COUNT_MISSING", 64'(ECG_COUNT_MISSING));
    expect_value("ECG_COUNT_OVERRUN", 64'(ECG_COUNT_OVERRUN));
    expect_value("ECG_COUNT_LEADOFF", 64'(ECG_COUNT_LEADOFF));
    expect_value("ECG_COUNT_RWAVES", 64'(ECG_COUNT_RWAVES));
    expect_value("ECG_COUNT_REFRACTORY", 64'(ECG_COUNT_REFRACTORY));
    expect_value("ECG_COUNT_RELEARN", 64'(ECG_COUNT_RELEARN));
    expect_value("IRQ_LEAD_OFF_BIT", 64'(IRQ_LEAD_OFF_BIT));
    expect_value("ECG_ENABLE_BIT", 64'(ECG_ENABLE_BIT));
    expect_value("ECG_STATUS_LEAD_OFF_BIT", 64'(ECG_STATUS_LEAD_OFF_BIT));
    expect_value("ECG_STATUS_FIT_VALID_BIT", 64'(ECG_STATUS_FIT_VALID_BIT));
    expect_value("ECG_STATUS_TEMPLATE_BIT", 64'(ECG_STATUS_TEMPLATE_BIT));
    expect_value("ECG_STATUS_IDLE_BIT", 64'(ECG_STATUS_IDLE_BIT));
    expect_value("BAND_BELOW_LSB", 64'(BAND_BELOW_LSB));
    expect_value("BAND_ABOVE_LSB", 64'(BAND_ABOVE_LSB));
    expect_value("REFRACTORY_RESET", 64'(REFRACTORY_RESET));
    expect_value("DETECT_THRESHOLD_RESET", 64'(DETECT_THRESHOLD_RESET));
    expect_value("DETECT_ADAPT_RESET", 64'(DETECT_ADAPT_RESET));
    expect_value("LEARN_THRESHOLD_RESET", 64'(LEARN_THRESHOLD_RESET));
    expect_value("LEADOFF_LEVEL_RESET", 64'(LEADOFF_LEVEL_RESET));
    expect_value("LEADOFF_TIME_RESET", 64'(LEADOFF_TIME_RESET));
    expect_value("LEADOFF_RECOVER_RESET", 64'(LEADOFF_RECOVER_RESET));
    expect_value("SPI_DIV_MAX", 64'(SPI_DIV_MAX));
    expect_value("IRQ_LEAD_OFF", bit_mask(IRQ_LEAD_OFF_BIT));
    expect_value("ECG_ENABLE", bit_mask(ECG_ENABLE_BIT));
    expect_value("ECG_STATUS_LEAD_OFF", bit_mask(ECG_STATUS_LEAD_OFF_BIT));
    expect_value("ECG_STATUS_FIT_VALID", bit_mask(ECG_STATUS_FIT_VALID_BIT));
    expect_value("ECG_STATUS_TEMPLATE", bit_mask(ECG_STATUS_TEMPLATE_BIT));
    expect_value("ECG_STATUS_IDLE", bit_mask(ECG_STATUS_IDLE_BIT));
    expect_value("ECG_STATUS_RESET", bit_mask(ECG_STATUS_IDLE_BIT));
    expect_value("BAND_BELOW_MASK", field_mask(BAND_BELOW_LSB, 8));
    expect_value("BAND_ABOVE_MASK", field_mask(BAND_ABOVE_LSB, 8));
    expect_value("CAL_ENABLE", bit_mask(CAL_ENABLE_BIT));
    expect_value("CAL_BANK", bit_mask(CAL_BANK_BIT));
    expect_value("DMA_ENABLE", bit_mask(DMA_ENABLE_BIT));
    expect_value("DMA_RESTART", bit_mask(DMA_RESTART_BIT));
    expect_value("DMA_STATUS_ERROR", bit_mask(DMA_STATUS_ERROR_BIT));
    expect_value("DMA_STATUS_IDLE", bit_mask(DMA_STATUS_IDLE_BIT));
    expect_value("DMA_STATUS_RESET", bit_mask(DMA_STATUS_IDLE_BIT));
    expect_value("TABLE_OFFSET_SHIFT", 0);
    expect_value("TABLE_OFFSET_MASK", field_mask(0, OFFSET_W));
    expect_value("TABLE_GAIN_SHIFT", OFFSET_W);
    expect_value("TABLE_GAIN_MASK", field_mask(OFFSET_W, GAIN_W));
    expect_value("ENERGY_LOW_SHIFT", 0);
    expect_value("ENERGY_LOW_MASK", field_mask(0, ENERGY_W));
    expect_value("ENERGY_HIGH_SHIFT", 16);
    expect_value("ENERGY_HIGH_MASK", field_mask(16, ENERGY_W));
    expect_value("COARSE_MASK", field_mask(0, COARSE_W));
    expect_value("BUILD_SECTORS_SHIFT", 0);
    expect_value("BUILD_SECTORS_MASK", field_mask(0, 5));
    expect_value("BUILD_LOG2_CRYSTALS_SHIFT", 8);
    expect_value("BUILD_LOG2_CRYSTALS_MASK", field_mask(8, 8));
    expect_value("BUILD_MAX_GATES_SHIFT", 16);
    expect_value("BUILD_MAX_GATES_MASK", field_mask(16, 8));
    expect_value("POLICY_DISCARD", POLICY_DISCARD);
    expect_value("POLICY_ALL", POLICY_ALL);
    expect_value("POLICY_BEST", POLICY_BEST);

    // list-mode codes
    expect_value("WORD_TYPE_SHIFT", WORD_W - 4);
    expect_value("WORD_NULL", WORD_NULL);
    expect_value("WORD_PROMPT", WORD_PROMPT);
    expect_value("WORD_DELAYED", WORD_DELAYED);
    expect_value("WORD_TIME_MARK", WORD_TIME_MARK);
    expect_value("WORD_RWAVE", WORD_RWAVE);
    expect_value("WORD_VERDICT", WORD_VERDICT);
    expect_value("WORD_EPOCH", WORD_EPOCH);
    expect_value("WORD_EPOCH_COUNTS", WORD_EPOCH_COUNTS);
    expect_value("WORD_STALE", WORD_STALE);
    expect_value("WORD_RECOVER", WORD_RECOVER);
    expect_value("WORD_LOSS", WORD_LOSS);
    expect_value("LOSS_INVALID_ID", LOSS_INVALID_ID);
    expect_value("LOSS_RANGE", LOSS_RANGE);
    expect_value("LOSS_LATE", LOSS_LATE);
    expect_value("LOSS_STALE_LATE", LOSS_STALE_LATE);
    expect_value("LOSS_WINDOW_FULL", LOSS_WINDOW_FULL);
    expect_value("LOSS_DELAY_FULL", LOSS_DELAY_FULL);
    expect_value("LOSS_HOLD_CLOSED", LOSS_HOLD_CLOSED);
    expect_value("LOSS_RWAVE_QUEUE", LOSS_RWAVE_QUEUE);
    expect_value("LOSS_DMA_PROMPT", LOSS_DMA_PROMPT);
    expect_value("LOSS_DMA_DELAYED", LOSS_DMA_DELAYED);
    expect_value("LOSS_DMA_OTHER", LOSS_DMA_OTHER);
    expect_value("VERDICT_ACCEPTED", VERDICT_ACCEPTED);
    expect_value("VERDICT_REJECTED", VERDICT_REJECTED);
    expect_value("VERDICT_MISSED", VERDICT_MISSED);
    expect_value("VERDICT_LEAD_OFF", VERDICT_LEAD_OFF);
    expect_value("EPOCH_CLASS_TIME_MARK", EPOCH_CLASS_TIME_MARK);
    expect_value("EPOCH_CLASS_RWAVE", EPOCH_CLASS_RWAVE);
    expect_value("GATE_OVERTIME", GATE_OVERTIME);
    expect_value("GATE_NONE", GATE_NONE);
    expect_value("TIME_MARK_PERIOD", TIME_MARK_PERIOD);

    // function-like macros at the sample arguments of the dump
    for (int row = 0; row < MAX_SECTORS; row++) begin
      expect_value($sformatf("REG_FOV_MASK_%0d", row), REG_FOV_MASK_BASE + FOV_MASK_STRIDE * row);
      expect_value($sformatf("FOV_ROW_RESET_%0d", row), 64'(fov_row_reset(row)));
    end
    expect_value("REG_ACTIVE_WINDOW", REG_WINDOW + ACTIVE_OFFSET);
    expect_value("REG_ACTIVE_BAND_PERCENT", REG_BAND_PERCENT + ACTIVE_OFFSET);
    expect_value("REG_SECTOR_COUNT_15_6",
                 REG_SECTOR_COUNT_BASE + SECTOR_COUNT_STRIDE * 15 + 4 * SECTOR_COUNT_FORCED);
    expect_value("REG_SECTOR_COUNT_3_1",
                 REG_SECTOR_COUNT_BASE + SECTOR_COUNT_STRIDE * 3 + 4 * SECTOR_COUNT_RANGE);
    expect_value("REG_COINC_COUNT_4", REG_COINC_COUNT_BASE + 4 * COINC_COUNT_DELAYEDS);
    expect_value("REG_BEAT_COUNT_9", REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_MISSED);
    expect_value("REG_OUTPUT_COUNT_5", REG_OUTPUT_COUNT_BASE + 4 * OUTPUT_COUNT_WORDS);
    expect_value("REG_GATE_COUNTER_31_3",
                 REG_GATE_COUNT_BASE + GATE_COUNT_STRIDE * 31 + 4 * GATE_COUNT_REJ_DELAYEDS);
    expect_value("REG_TABLE_15_2047", REG_TABLE_BASE + TABLE_SECTOR_STRIDE * 15 + 4 * 2047);
    expect_value("REG_TABLE_8_1", REG_TABLE_BASE + TABLE_SECTOR_STRIDE * 8 + 4 * 1);

    // what the header holds
    file = $fopen({out_dir, "/pcp_regs_dump.txt"}, "r");
    check(file != 0, "header dump readable");
    if (file != 0) begin
      while ($fgets(
          line, file
      )) begin
        if ($sscanf(line, "%s %d", name, value) == 2) begin
          check(!dumped.exists(name), {"header defines twice: ", name});
          dumped[name] = value;
        end
      end
      $fclose(file);
    end

    // every constant of the register package is in the expected table
    file = $fopen({out_dir, "/pcp_reg_pkg_names.txt"}, "r");
    check(file != 0, "package name list readable");
    if (file != 0) begin
      while ($fscanf(file, "%s", name) == 1) package_names.push_back(name);
      $fclose(file);
    end
    check(package_names.size() > 100, $sformatf("%0d package constants listed", package_names.size()
          ));
    foreach (package_names[i]) begin
      check(expected.exists(package_names[i]), {
            "package constant without an expected value: ", package_names[i]});
      check(dumped.exists(package_names[i]), {"header lacks ", package_names[i]});
    end

    foreach (expected[key]) begin
      if (!dumped.exists(key)) begin
        check(0, {"header lacks ", key});
      end else begin
        check(dumped[key] == expected[key], $sformatf(
              "%s: header %0d, package %0d", key, dumped[key], expected[key]));
        matched++;
      end
    end
    foreach (dumped[key]) check(expected.exists(key), {"header macro not checked: ", key});

    $display("%0d header values compared", matched);
    finish(200);
  end

endmodule
