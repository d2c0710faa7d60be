package pcp_config_pkg;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;

  // offset of a register within the 256-byte page of its class
  localparam int PAGE_W = 8;
  typedef logic [PAGE_W-1:0] page_offset_t;

  localparam page_offset_t TM_WINDOW = REG_WINDOW[PAGE_W-1:0];
  localparam page_offset_t TM_DELAY = REG_DELAY[PAGE_W-1:0];
  localparam page_offset_t TM_POLICY = REG_POLICY[PAGE_W-1:0];
  localparam page_offset_t TM_ENERGY_WINDOW = REG_ENERGY_WINDOW[PAGE_W-1:0];
  localparam page_offset_t TM_STALE_TIMEOUT = REG_STALE_TIMEOUT[PAGE_W-1:0];
  localparam page_offset_t TM_TS_RANGE = REG_TS_RANGE[PAGE_W-1:0];
  localparam page_offset_t TM_CAL_CTRL = REG_CAL_CTRL[PAGE_W-1:0];
  localparam page_offset_t TM_FOV_MASK = REG_FOV_MASK_BASE[PAGE_W-1:0];
  localparam page_offset_t TM_FOV_MASK_LAST =
      TM_FOV_MASK + page_offset_t'(FOV_MASK_STRIDE * (MAX_SECTORS - 1));

  localparam page_offset_t R_BEAT_SOURCE = REG_BEAT_SOURCE[PAGE_W-1:0];
  localparam page_offset_t R_TRIGGER_LATENCY = REG_TRIGGER_LATENCY[PAGE_W-1:0];
  localparam page_offset_t R_GATE_DELAY = REG_GATE_DELAY[PAGE_W-1:0];
  localparam page_offset_t R_GATE_COUNT = REG_GATE_COUNT[PAGE_W-1:0];
  localparam page_offset_t R_BAND_MODE = REG_BAND_MODE[PAGE_W-1:0];
  localparam page_offset_t R_RR_LOW = REG_RR_LOW[PAGE_W-1:0];
  localparam page_offset_t R_RR_HIGH = REG_RR_HIGH[PAGE_W-1:0];
  localparam page_offset_t R_RR_NOMINAL = REG_RR_NOMINAL[PAGE_W-1:0];
  localparam page_offset_t R_MISSED_LIMIT = REG_MISSED_LIMIT[PAGE_W-1:0];
  localparam page_offset_t R_DETECT_LATENCY = REG_DETECT_LATENCY[PAGE_W-1:0];
  localparam page_offset_t R_BAND_PERCENT = REG_BAND_PERCENT[PAGE_W-1:0];
  localparam page_offset_t R_REFRACTORY = REG_REFRACTORY[PAGE_W-1:0];
  localparam page_offset_t R_DETECT_THRESHOLD = REG_DETECT_THRESHOLD[PAGE_W-1:0];
  localparam page_offset_t R_DETECT_ADAPT = REG_DETECT_ADAPT[PAGE_W-1:0];
  localparam page_offset_t R_LEARN_THRESHOLD = REG_LEARN_THRESHOLD[PAGE_W-1:0];
  localparam page_offset_t R_LEADOFF_LEVEL = REG_LEADOFF_LEVEL[PAGE_W-1:0];
  localparam page_offset_t R_LEADOFF_TIME = REG_LEADOFF_TIME[PAGE_W-1:0];
  localparam page_offset_t R_LEADOFF_RECOVER = REG_LEADOFF_RECOVER[PAGE_W-1:0];

  // low bits of local time that tell whether a mark has passed
  localparam int MARK_LEAD_W = 29;

  // low bits of the distance from a commit request to its candidate mark
  localparam int SEARCH_W = 33;

  // fov row i keeps only the bits j >= i
  function automatic logic [MAX_SECTORS-1:0] fov_row_mask(int unsigned row);
    logic [MAX_SECTORS-1:0] mask;
    for (int unsigned column = 0; column < MAX_SECTORS; column++) begin
      mask[column] = (column >= row);
    end
    return mask;
  endfunction

  function automatic tm_settings_t tm_reset_value();
    tm_settings_t value;
    value.window        = WINDOW_RESET[WINDOW_W-1:0];
    value.delay         = DELAY_RESET[DELAY_W-1:0];
    value.policy        = policy_e'(POLICY_RESET[1:0]);
    value.energy_low    = ENERGY_WINDOW_RESET[ENERGY_W-1:0];
    value.energy_high   = ENERGY_WINDOW_RESET[16+:ENERGY_W];
    value.stale_timeout = STALE_TIMEOUT_RESET;
    value.ts_range      = TS_RANGE_RESET;
    value.cal_enable    = CAL_CTRL_RESET[CAL_ENABLE_BIT];
    value.bank_select   = CAL_CTRL_RESET[CAL_BANK_BIT];
    for (int row = 0; row < MAX_SECTORS; row++) begin
      value.fov_mask[row] = fov_row_reset(row) [MAX_SECTORS-1:0];
    end
    return value;
  endfunction

  function automatic r_settings_t r_reset_value();
    r_settings_t value;
    value.beat_source      = BEAT_SOURCE_RESET[0];
    value.trigger_latency  = TRIGGER_LATENCY_RESET[COARSE_W-1:0];
    value.gate_delay       = GATE_DELAY_RESET[COARSE_W-1:0];
    value.gate_count       = GATE_COUNT_RESET[GATE_COUNT_W-1:0];
    value.band_mode        = BAND_MODE_RESET[0];
    value.rr_low           = RR_LOW_RESET[COARSE_W-1:0];
    value.rr_high          = RR_HIGH_RESET[COARSE_W-1:0];
    value.rr_nominal       = RR_NOMINAL_RESET[COARSE_W-1:0];
    value.missed_limit     = MISSED_LIMIT_RESET[COARSE_W-1:0];
    value.detect_latency   = DETECT_LATENCY_RESET[COARSE_W-1:0];
    value.band_below       = BAND_PERCENT_RESET[BAND_BELOW_LSB+:7];
    value.band_above       = BAND_PERCENT_RESET[BAND_ABOVE_LSB+:7];
    value.refractory       = REFRACTORY_RESET[COARSE_W-1:0];
    value.detect_threshold = DETECT_THRESHOLD_RESET[15:0];
    value.detect_adapt     = DETECT_ADAPT_RESET[7:0];
    value.learn_threshold  = LEARN_THRESHOLD_RESET[7:0];
    value.leadoff_level    = LEADOFF_LEVEL_RESET[ECG_SAMPLE_W-1:0];
    value.leadoff_time     = LEADOFF_TIME_RESET[15:0];
    value.leadoff_recover  = LEADOFF_RECOVER_RESET[15:0];
    return value;
  endfunction

  // register view of one time-mark class bank
  function automatic logic [31:0] tm_read(tm_settings_t settings, page_offset_t offset,
                                          output logic mapped);
    logic [31:0] data;
    data   = '0;
    mapped = 1'b1;
    if (offset >= TM_FOV_MASK && offset <= TM_FOV_MASK_LAST && offset[1:0] == 2'b00) begin
      data[MAX_SECTORS-1:0] = settings.fov_mask[offset[5:2]];
    end else begin
      case (offset)
        TM_WINDOW:        data[WINDOW_W-1:0] = settings.window;
        TM_DELAY:         data[DELAY_W-1:0] = settings.delay;
        TM_POLICY:        data[1:0] = settings.policy;
        TM_ENERGY_WINDOW: begin
          data[ENERGY_W-1:0] = settings.energy_low;
          data[16+:ENERGY_W] = settings.energy_high;
        end
        TM_STALE_TIMEOUT: data = settings.stale_timeout;
        TM_TS_RANGE:      data = settings.ts_range;
        TM_CAL_CTRL: begin
          data[CAL_ENABLE_BIT] = settings.cal_enable;
          data[CAL_BANK_BIT]   = settings.bank_select;
        end
        default:          mapped = 1'b0;
      endcase
    end
    return data;
  endfunction

  // a host write to a time-mark class shadow register; legal is low for an
  // illegal value or an address that holds no such register
  function automatic tm_settings_t tm_write(tm_settings_t settings, page_offset_t offset,
                                            logic [31:0] data, output logic legal);
    tm_settings_t value;
    value = settings;
    legal = 1'b1;
    if (offset >= TM_FOV_MASK && offset <= TM_FOV_MASK_LAST && offset[1:0] == 2'b00) begin
      value.fov_mask[offset[5:2]] = data[MAX_SECTORS-1:0] & fov_row_mask(32'(offset[5:2]));
    end else begin
      case (offset)
        TM_WINDOW: begin
          legal        = (data >= WINDOW_MIN) && (data <= WINDOW_MAX);
          value.window = data[WINDOW_W-1:0];
        end
        TM_DELAY: begin
          legal       = (data >= DELAY_MIN) && (data <= DELAY_MAX);
          value.delay = data[DELAY_W-1:0];
        end
        TM_POLICY: begin
          legal        = (data < 32'(POLICY_RSVD));
          value.policy = policy_e'(data[1:0]);
        end
        TM_ENERGY_WINDOW: begin
          value.energy_low  = data[ENERGY_W-1:0];
          value.energy_high = data[16+:ENERGY_W];
        end
        TM_STALE_TIMEOUT: begin
          legal               = (data >= STALE_TIMEOUT_MIN);
          value.stale_timeout = data;
        end
        TM_TS_RANGE: value.ts_range = data;
        TM_CAL_CTRL: begin
          value.cal_enable  = data[CAL_ENABLE_BIT];
          value.bank_select = data[CAL_BANK_BIT];
        end
        default: legal = 1'b0;
      endcase
    end
    return value;
  endfunction

  function automatic logic [31:0] r_read(r_settings_t settings, page_offset_t offset,
                                         output logic mapped);
    logic [31:0] data;
    data   = '0;
    mapped = 1'b1;
    case (offset)
      R_BEAT_SOURCE:      data[0] = settings.beat_source;
      R_TRIGGER_LATENCY:  data[COARSE_W-1:0] = settings.trigger_latency;
      R_GATE_DELAY:       data[COARSE_W-1:0] = settings.gate_delay;
      R_GATE_COUNT:       data[GATE_COUNT_W-1:0] = settings.gate_count;
      R_BAND_MODE:        data[0] = settings.band_mode;
      R_RR_LOW:           data[COARSE_W-1:0] = settings.rr_low;
      R_RR_HIGH:          data[COARSE_W-1:0] = settings.rr_high;
      R_RR_NOMINAL:       data[COARSE_W-1:0] = settings.rr_nominal;
      R_MISSED_LIMIT:     data[COARSE_W-1:0] = settings.missed_limit;
      R_DETECT_LATENCY:   data[COARSE_W-1:0] = settings.detect_latency;
      R_BAND_PERCENT: begin
        data[BAND_BELOW_LSB+:7] = settings.band_below;
        data[BAND_ABOVE_LSB+:7] = settings.band_above;
      end
      R_REFRACTORY:       data[COARSE_W-1:0] = settings.refractory;
      R_DETECT_THRESHOLD: data[15:0] = settings.detect_threshold;
      R_DETECT_ADAPT:     data[7:0] = settings.detect_adapt;
      R_LEARN_THRESHOLD:  data[7:0] = settings.learn_threshold;
      R_LEADOFF_LEVEL:    data[ECG_SAMPLE_W-1:0] = settings.leadoff_level;
      R_LEADOFF_TIME:     data[15:0] = settings.leadoff_time;
      R_LEADOFF_RECOVER:  data[15:0] = settings.leadoff_recover;
      default:            mapped = 1'b0;
    endcase
    return data;
  endfunction

  // coarse fields drop bits [31:24] before the check
  function automatic r_settings_t r_write(r_settings_t settings, page_offset_t offset,
                                          logic [31:0] data, int unsigned max_gates,
                                          output logic legal);
    r_settings_t value;
    coarse_t     coarse;
    value  = settings;
    coarse = data[COARSE_W-1:0];
    legal  = 1'b1;
    case (offset)
      R_BEAT_SOURCE: begin
        legal             = (data <= 32'd1);
        value.beat_source = data[0];
      end
      R_TRIGGER_LATENCY:  value.trigger_latency = coarse;
      R_GATE_DELAY:       value.gate_delay = coarse;
      R_GATE_COUNT: begin
        legal            = (data >= 32'd1) && (data <= max_gates);
        value.gate_count = data[GATE_COUNT_W-1:0];
      end
      R_BAND_MODE: begin
        legal           = (data <= 32'd1);
        value.band_mode = data[0];
      end
      R_RR_LOW:           value.rr_low = coarse;
      R_RR_HIGH:          value.rr_high = coarse;
      R_RR_NOMINAL: begin
        legal            = (coarse >= COARSE_W'(RR_NOMINAL_MIN));
        value.rr_nominal = coarse;
      end
      R_MISSED_LIMIT:     value.missed_limit = coarse;
      R_DETECT_LATENCY:   value.detect_latency = coarse;
      R_BAND_PERCENT: begin
        legal = (data[BAND_BELOW_LSB+:8] >= 8'd1) &&
            (data[BAND_BELOW_LSB+:8] <= 8'(BAND_PERCENT_MAX)) &&
            (data[BAND_ABOVE_LSB+:8] <= 8'(BAND_PERCENT_MAX));
        value.band_below = data[BAND_BELOW_LSB+:7];
        value.band_above = data[BAND_ABOVE_LSB+:7];
      end
      R_REFRACTORY: begin
        legal            = (coarse >= COARSE_W'(REFRACTORY_MIN));
        value.refractory = coarse;
      end
      R_DETECT_THRESHOLD: value.detect_threshold = data[15:0];
      R_DETECT_ADAPT:     value.detect_adapt = data[7:0];
      R_LEARN_THRESHOLD: begin
        legal                 = (data[7:0] != 8'd0);
        value.learn_threshold = data[7:0];
      end
      R_LEADOFF_LEVEL:    value.leadoff_level = data[ECG_SAMPLE_W-1:0];
      R_LEADOFF_TIME: begin
        legal              = (data[15:0] != 16'd0);
        value.leadoff_time = data[15:0];
      end
      R_LEADOFF_RECOVER: begin
        legal                 = (data[15:0] != 16'd0);
        value.leadoff_recover = data[15:0];
      end
      default:            legal = 1'b0;
    endcase
    return value;
  endfunction

endpackage
