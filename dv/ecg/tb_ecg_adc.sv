module tb_ecg_adc #(
    parameter int SAMPLE_W = 24
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_sclk,
    input  logic i_cs_n,
    input  logic i_mosi,
    output logic o_miso,
    output logic o_drdy_n
);

  localparam logic [7:0] CMD_START = 8'h08;
  localparam logic [7:0] CMD_STOP = 8'h0A;
  localparam int CMD_BITS = 8;
  localparam int DATA_BITS = 24;
  localparam int MAX_SAMPLES = 1 << 21;

  // sample clock, set by the test
  real period_ns = 2125.0;
  real offset_ppm = 0.0;
  // change of the offset per 1000 samples
  real drift_ppm = 0.0;
  real jitter_ns = 0.0;
  real start_ns = 333.3;
  // data-ready goes high this long before a tick when the last sample was not read
  real drdy_high_ns = 62.5;
  bit drdy_release_on_sclk = 1;
  // clocks from the first falling SCLK edge to the release, 0 releasing at that edge
  int drdy_release_clocks = 0;
  event drdy_release;
  int settle_ticks = 2;

  // timing rules in clocks
  int spi_div = 16;
  bit check_timing = 1;

  // sample source: a file, or the queue that push_sample fills
  int source_fd = 0;
  logic signed [SAMPLE_W-1:0] queue_values[$];
  logic signed [SAMPLE_W-1:0] hold_value = '0;
  // lead-off: a rail for a number of samples
  int rail_left = 0;
  bit rail_high = 1;
  // missing: ticks that announce nothing
  int skip_next = 0;
  int skip_at[$];

  // what happened, indexed by the ADC's own sample index
  bit converting = 0;
  int ticks_to_first;
  longint index_next = 0;
  real tick_time[longint];
  real fall_time[longint];
  logic signed [SAMPLE_W-1:0] value_of[longint];
  bit announced[longint];
  longint latest_index = -1;
  logic signed [SAMPLE_W-1:0] latest_value = '0;
  int starts = 0;
  int stops = 0;
  int frames_read = 0;
  int bad_frames = 0;
  int violations = 0;
  longint read_index[$];
  logic signed [SAMPLE_W-1:0] read_value[$];

  function automatic void violation(string text);
    violations++;
    if (violations <= 20) $error("ECG ADC: %s", text);
  endfunction

  // sample source
  task automatic open_file(string path);
    source_fd = $fopen(path, "r");
    if (source_fd == 0) violation($sformatf("cannot open %s", path));
  endtask

  task automatic push_sample(logic signed [SAMPLE_W-1:0] value);
    queue_values.push_back(value);
  endtask

  task automatic lead_off(int samples, bit high);
    rail_left = samples;
    rail_high = high;
  endtask

  task automatic skip(longint index);
    skip_at.push_back(int'(index));
  endtask

  function automatic logic signed [SAMPLE_W-1:0] next_value();
    int value;
    if (queue_values.size() > 0) return queue_values.pop_front();
    if (source_fd != 0 && $fscanf(source_fd, "%d", value) == 1) return SAMPLE_W'(value);
    return hold_value;
  endfunction

  function automatic real current_period();
    real ppm;
    ppm = offset_ppm + drift_ppm * real'(index_next) / 1000.0;
    return period_ns / (1.0 + ppm * 1.0e-6);
  endfunction

  // a data-ready edge on a clock edge would race the design's sampling
  real clock_ns = 15.625;
  real clock_phase_ns = 7.8125;
  function automatic real clear_of_clock(real at);
    real offset;
    offset = at - clock_phase_ns - clock_ns * $floor((at - clock_phase_ns) / clock_ns);
    if (offset < 0.05) return at + 0.1;
    if (offset > clock_ns - 0.05) return at + 0.2;
    return at;
  endfunction

  function automatic real jitter();
    if (jitter_ns == 0.0) return 0.0;
    return jitter_ns * (real'($urandom_range(2000)) / 1000.0 - 1.0);
  endfunction

  // free-running sample clock
  initial begin : sample_clock
    real next_tick;
    o_drdy_n = 1'b1;
    o_miso   = 1'b0;
    #(start_ns);
    next_tick = $realtime;
    forever begin
      real fall;
      fall = next_tick + jitter();
      fall = clear_of_clock(fall);
      if (fall > $realtime + drdy_high_ns) begin
        #(fall - drdy_high_ns - $realtime);
        if (o_drdy_n == 1'b0) o_drdy_n = 1'b1;
        #(drdy_high_ns);
      end else begin
        if (fall > $realtime) #(fall - $realtime);
        o_drdy_n = 1'b1;
      end
      tick(next_tick);
      next_tick = next_tick + current_period();
    end
  end

  task automatic tick(real ideal);
    logic signed [SAMPLE_W-1:0] value;
    bit quiet;
    if (!converting) return;
    if (ticks_to_first > 0) begin
      ticks_to_first--;
      return;
    end
    value = next_value();
    if (rail_left > 0) begin
      value = rail_high ? SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1 - $urandom_range(200)) :
          SAMPLE_W'(-(1 << (SAMPLE_W - 1)) + $urandom_range(200));
      rail_left--;
    end
    quiet = skip_next > 0;
    if (skip_next > 0) skip_next--;
    foreach (skip_at[k]) if (longint'(skip_at[k]) == index_next) quiet = 1;
    if (index_next < MAX_SAMPLES) begin
      tick_time[index_next] = ideal;
      fall_time[index_next] = $realtime;
      value_of[index_next]  = value;
      announced[index_next] = !quiet;
    end
    if (!quiet) begin
      latest_index = index_next;
      latest_value = value;
      o_drdy_n = 1'b0;
    end
    index_next++;
  endtask

  // spi slave, mode 0
  int bit_count = 0;
  logic [DATA_BITS-1:0] shift_out;
  logic [DATA_BITS-1:0] shift_in;
  longint frame_index;

  always @(negedge i_cs_n) begin
    bit_count = 0;
    shift_in = '0;
    frame_index = latest_index;
    shift_out = latest_value;
    o_miso = shift_out[DATA_BITS-1];
  end

  always @(posedge i_sclk) begin
    if (i_cs_n == 1'b0) begin
      shift_in = {shift_in[DATA_BITS-2:0], i_mosi};
      bit_count++;
    end
  end

  always @(negedge i_sclk) begin
    if (i_cs_n == 1'b0) begin
      if (drdy_release_on_sclk && bit_count == 1) begin
        if (drdy_release_clocks == 0) o_drdy_n = 1'b1;
        else -> drdy_release;
      end
      shift_out = {shift_out[DATA_BITS-2:0], 1'b0};
      o_miso = shift_out[DATA_BITS-1];
    end
  end

  always @(posedge i_cs_n) begin
    if (i_rst_n !== 1'b1) begin
      // a frame cut by reset is no command
    end else if (bit_count == CMD_BITS) begin
      if (shift_in[7:0] == CMD_START) begin
        // a start while converting restarts the conversions
        starts++;
        converting = 1;
        ticks_to_first = settle_ticks;
        index_next = 0;
      end else if (shift_in[7:0] == CMD_STOP) begin
        stops++;
        converting = 0;
      end else begin
        bad_frames++;
        violation($sformatf("command %h", shift_in[7:0]));
      end
    end else if (bit_count == DATA_BITS) begin
      if (shift_in != '0) violation($sformatf("MOSI %h in a DATA frame", shift_in));
      frames_read++;
      read_index.push_back(frame_index);
      read_value.push_back(SAMPLE_W'(latest_value_at(frame_index)));
    end else if (bit_count != 0) begin
      bad_frames++;
      violation($sformatf("frame of %0d bits", bit_count));
    end
    o_miso = 1'b0;
  end

  function automatic logic signed [SAMPLE_W-1:0] latest_value_at(longint index);
    if (index >= 0 && value_of.exists(index)) return value_of[index];
    return '0;
  endfunction

  // timing against the clock, in clocks between pin changes seen at rising edges
  logic last_sclk = 1'b0;
  logic last_cs_n = 1'b1;
  logic last_mosi = 1'b0;
  longint clock_count = 0;
  longint cs_fall_at = -1;
  longint cs_rise_at = -1;
  longint sclk_edge_at = -1;
  bit sclk_seen = 0;

  always @(posedge i_clk) begin
    clock_count++;
    if (i_rst_n !== 1'b1) begin
      if (i_sclk !== 1'b0 || i_cs_n !== 1'b1 || i_mosi !== 1'b0)
        violation("SPI outputs not idle in reset");
      cs_fall_at = -1;
      cs_rise_at = -1;
      sclk_seen  = 0;
    end else if (check_timing) begin
      if (i_cs_n !== last_cs_n) begin
        if (i_sclk !== 1'b0) violation("CS_N moved with SCLK high");
        if (i_cs_n == 1'b0) begin
          if (cs_rise_at >= 0 && clock_count - cs_rise_at < spi_div)
            violation($sformatf("CS_N high %0d clocks", clock_count - cs_rise_at));
          cs_fall_at = clock_count;
          sclk_seen  = 0;
        end else begin
          if (sclk_seen && clock_count - sclk_edge_at != spi_div)
            violation($sformatf("CS_N rose %0d clocks after SCLK fell", clock_count - sclk_edge_at
                      ));
          cs_rise_at = clock_count;
        end
      end
      if (i_sclk !== last_sclk) begin
        if (i_cs_n !== 1'b0) violation("SCLK moved with CS_N high");
        else if (!sclk_seen) begin
          if (clock_count - cs_fall_at != spi_div)
            violation($sformatf("first SCLK edge %0d clocks after CS_N", clock_count - cs_fall_at));
        end else if (clock_count - sclk_edge_at != spi_div) begin
          violation($sformatf("SCLK half period %0d clocks", clock_count - sclk_edge_at));
        end
        sclk_seen = 1;
        sclk_edge_at = clock_count;
      end
      // mosi changes with a falling SCLK or a falling CS_N, never before a rising SCLK
      if (i_mosi !== last_mosi && !(i_cs_n === 1'b0 && last_cs_n === 1'b1) &&
          !(i_sclk === 1'b0 && last_sclk === 1'b1))
        violation("MOSI changed away from a falling SCLK");
      if (i_cs_n === 1'b1 && i_mosi !== 1'b0 && last_cs_n === 1'b1)
        violation("MOSI high between frames");
    end
    last_sclk = i_sclk;
    last_cs_n = i_cs_n;
    last_mosi = i_mosi;
  end

  // delayed release, clear of the clock edge that the design samples
  always @(drdy_release) begin
    #(clear_of_clock($realtime + real'(drdy_release_clocks) * clock_ns) - $realtime);
    o_drdy_n = 1'b1;
  end

endmodule
