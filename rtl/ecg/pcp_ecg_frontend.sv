module pcp_ecg_frontend
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input logic                        i_enable,
    input logic        [SPI_DIV_W-1:0] i_spi_div,
    // only the lead-off fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input r_settings_t                 i_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t                       i_local_time,

    // adc
    output logic o_sclk,
    output logic o_cs_n,
    output logic o_mosi,
    input  logic i_miso,
    input  logic i_drdy_n,

    // fit line from the clock fit
    input fit_line_t i_line,
    input logic      i_line_update,

    // samples
    output ecg_raw_t o_raw,
    output logic     o_raw_valid,
    output logic     o_restart,

    // status and counters
    output logic                             o_leadoff,
    output logic                             o_leadoff_event,
    output logic                             o_idle,
    output logic [FRONTEND_COUNTS-1:0][31:0] o_counts
);

  localparam int ENTRY_W = $bits(slot_entry_t);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic signed [ECG_SAMPLE_W+1:0] RAIL_HIGH = (ECG_SAMPLE_W + 2)'(2 ** (ECG_SAMPLE_W - 1) - 1);
  localparam logic signed [ECG_SAMPLE_W+1:0] RAIL_LOW = -(ECG_SAMPLE_W + 2)'(2 ** (ECG_SAMPLE_W - 1));
  localparam int DEADLINE_LOW_W = FIX_W / 2;
  localparam int DEADLINE_MID_W = (FIX_W - DEADLINE_LOW_W) / 2;
  localparam int DEADLINE_TOP_W = FIX_W - DEADLINE_LOW_W - DEADLINE_MID_W;
  localparam int DEADLINE_TOP_AT = DEADLINE_LOW_W + DEADLINE_MID_W;
  localparam int INDEX_LOW_W = ECG_INDEX_W / 2;

  typedef enum logic [2:0] {
    C_OFF,
    C_START_REQUEST,
    C_START,
    C_RUN,
    C_DRAIN,
    C_STOP_REQUEST,
    C_STOP,
    C_STOP_GAP
  } control_state_e;

  // data ready and local time at the arrival edge
  logic drdy_sync;
  logic drdy_prev_r;
  logic drdy_fall;
  logic arrival;
  logic arrival_new_r;
  time_t time_delay_r[ARRIVAL_DELAY];
  time_t arrival_time;

  // control
  control_state_e control_r;
  logic restart_r;
  logic armed;

  // spi engine
  frame_request_e frame_request;
  logic [SPI_COMMAND_W-1:0] command;
  logic spi_idle;
  logic frame_done;
  logic data_done;
  logic [SPI_FRAME_W-1:0] spi_rx;

  // timeline
  fit_line_t line_r;
  logic line_update_r;
  logic [ECG_INDEX_W-1:0] next_index_r;
  logic pending_r;
  logic pending_overrun_r;
  time_t pending_time_r;
  logic [DEADLINE_LOW_W-1:0] deadline_low_r;
  logic [DEADLINE_MID_W-1:0] deadline_mid_r;
  logic [DEADLINE_TOP_W-1:0] deadline_top_r;
  logic deadline_mid_carry_r;
  logic deadline_carry_r;
  logic [DEADLINE_LOW_W:0] deadline_low_sum;
  logic [DEADLINE_MID_W:0] deadline_mid_sum;
  logic [DEADLINE_MID_W:0] deadline_mid_carried;
  logic [DEADLINE_TOP_W-1:0] deadline_top_carried;
  logic deadline_step;
  logic push_step_r;
  logic deadline_ok_r;
  logic catching_r;
  logic [CATCH_UP_W-1:0] catch_up_r;
  logic [ECG_PERIOD_W-1:0] period_r;
  logic [INDEX_LOW_W+1:0] catch_low;
  logic [INDEX_LOW_W-1:0] catch_low_r;
  logic [1:0] catch_carry_r;
  logic [ECG_INDEX_W-INDEX_LOW_W-1:0] catch_index_high_r;
  logic [ECG_INDEX_W-INDEX_LOW_W-1:0] catch_line_high_r;
  logic [ECG_INDEX_W-INDEX_LOW_W-1:0] catch_high;
  logic catch_start_r;
  time_t deadline_time;
  time_t pending_time_nxt;
  time_t deadline_ahead;
  logic deadline_moved_r;
  logic pending_after_r;
  logic arrival_after_r;
  logic pending_late;
  logic deadline_passed;
  logic deciding;
  logic take_arrival;
  logic take_missing;
  logic data_busy_r;
  logic data_request_r;

  // sample queue
  slot_entry_t push_entry;
  logic queue_push;
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  logic [ENTRY_W-1:0] queue_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_entry_t head;
  logic data_ready_r;
  logic [SPI_FRAME_W-1:0] data_r;

  // output and lead-off
  ecg_raw_t raw_r;
  logic raw_valid_r;
  logic signed [ECG_SAMPLE_W-1:0] last_value_r;
  logic signed [ECG_SAMPLE_W-1:0] head_value;
  logic signed [ECG_SAMPLE_W+1:0] rail_high;
  logic signed [ECG_SAMPLE_W+1:0] rail_low;
  logic at_rail;
  logic leadoff_r;
  logic leadoff_event_r;
  logic [RUN_W-1:0] rail_run_r;
  logic [RUN_W-1:0] clear_run_r;
  logic [RUN_W-1:0] rail_run_next;
  logic [RUN_W-1:0] clear_run_next;
  logic leadoff_nxt;
  logic leadoff_entry;
  logic [RUN_W-1:0] rail_run_nxt;
  logic [RUN_W-1:0] clear_run_nxt;
  logic emit_timed;
  logic emit_untimed;
  logic count_timed_r;
  logic count_overrun_r;
  logic count_missing_r;
  logic [FRONTEND_COUNTS-1:0][31:0] counts_r;

  function automatic logic time_after(time_t a, time_t b);
    time_t difference;
    difference = a - b;
    return (difference != '0) && !difference[TIME_W-1];
  endfunction

  // data ready, reset low so that a line held low through reset is not taken for an edge
  pcp_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_drdy_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (!i_drdy_n),
      .o_data (drdy_sync)
  );

  // drdy_sync is the inverted line, so a rising edge here is the falling edge of drdy
  assign drdy_fall = drdy_sync && !drdy_prev_r;

  // the synchronizer shows an edge two clocks after the edge that sampled it
  assign arrival_time = time_delay_r[ARRIVAL_DELAY-1];

  // An edge counts only if the path still runs in the next clock, which requests
  // its frame. A stop after that lets the frame end and the index be placed.
  assign arrival = armed && i_enable && drdy_fall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drdy_prev_r <= 1'b1;
      for (int stage = 0; stage < ARRIVAL_DELAY; stage++) begin
        time_delay_r[stage] <= '0;
      end
    end else begin
      drdy_prev_r     <= drdy_sync;
      time_delay_r[0] <= i_local_time;
      for (int stage = 1; stage < ARRIVAL_DELAY; stage++) begin
        time_delay_r[stage] <= time_delay_r[stage-1];
      end
    end
  end

  // enable, start and stop
  assign armed = (control_r == C_RUN);

  always_comb begin
    frame_request = FRAME_NONE;
    command       = SPI_START;
    case (control_r)
      C_START_REQUEST: frame_request = FRAME_COMMAND;
      C_STOP_REQUEST: begin
        frame_request = FRAME_COMMAND;
        command       = SPI_STOP;
      end
      default: begin
        if (data_request_r) begin
          frame_request = FRAME_DATA;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      control_r <= C_OFF;
      restart_r <= 1'b0;
    end else begin
      restart_r <= 1'b0;
      case (control_r)
        C_OFF: begin
          if (i_enable && spi_idle) begin
            restart_r <= 1'b1;
            control_r <= C_START_REQUEST;
          end
        end
        C_START_REQUEST: begin
          if (spi_idle) begin
            control_r <= C_START;
          end
        end
        C_START: begin
          if (frame_done) begin
            control_r <= i_enable ? C_RUN : C_STOP_REQUEST;
          end
        end
        C_RUN: begin
          if (!i_enable) begin
            control_r <= C_DRAIN;
          end
        end
        C_DRAIN: begin
          if (!data_busy_r) begin
            control_r <= C_STOP_REQUEST;
          end
        end
        C_STOP_REQUEST: begin
          if (spi_idle) begin
            control_r <= C_STOP;
          end
        end
        C_STOP: begin
          if (frame_done) begin
            control_r <= C_STOP_GAP;
          end
        end
        C_STOP_GAP: begin
          if (spi_idle) begin
            control_r <= C_OFF;
          end
        end
        default: control_r <= C_OFF;
      endcase
    end
  end

  // spi engine
  pcp_ecg_spi u_spi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_spi_div      (i_spi_div),
      .i_frame_request(frame_request),
      .i_command      (command),
      .o_idle         (spi_idle),
      .o_frame_done   (frame_done),
      .o_data_done    (data_done),
      .o_rx           (spi_rx),
      .o_sclk         (o_sclk),
      .o_cs_n         (o_cs_n),
      .o_mosi         (o_mosi),
      .i_miso         (i_miso)
  );

  // timeline: every index is taken by an arrival or declared missing at its deadline
  // The deadline of index k is E(k-1) + 1.5 P on the latest fit line, kept in 48.16.
  // After a line update it is rebuilt by stepping P from the line's own index, one
  // step per clock, and decisions wait meanwhile so that no arrival is judged early.
  // The deadline is added in three parts of 32, 16 and 16 bits, each a clock behind
  // the one below, and an index's step and the next index are added a clock after its
  // decision. Decisions wait for the step and its carries, so that no compare runs
  // into an adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r        <= '0;
      line_update_r <= 1'b0;
    end else begin
      line_update_r <= i_line_update;
      if (i_line_update) begin
        line_r <= i_line;
      end
    end
  end

  assign deadline_time = {
    deadline_top_r, deadline_mid_r, deadline_low_r[DEADLINE_LOW_W-1:ECG_PERIOD_FRAC_W]
  };
  // The distance from the line's index to the next index is taken in halves.
  // The low half and its carry (up to two, with the pending step) are
  // registered at the line update and the high half is added a clock later.
  assign catch_low = (INDEX_LOW_W + 2)'(next_index_r[INDEX_LOW_W-1:0]) +
      (INDEX_LOW_W + 2)'(push_step_r) + {2'b00, ~line_r.index[INDEX_LOW_W-1:0]} +
      (INDEX_LOW_W + 2)'(1);
  assign catch_high = catch_index_high_r + ~catch_line_high_r +
      (ECG_INDEX_W - INDEX_LOW_W)'(catch_carry_r);
  assign deciding = (armed || pending_r) && !restart_r && !catching_r && !line_update_r &&
      !catch_start_r && !push_step_r && !deadline_carry_r && !deadline_mid_carry_r &&
      !deadline_moved_r;

  // The compares against the deadline are registered a clock ahead, from the
  // times and the carried deadline of the next clock, so no decision waits on a
  // 48-bit compare. A step or a new line moves the deadline otherwise, and a
  // decision waits for the clock after it.
  assign pending_time_nxt = arrival ? arrival_time : pending_time_r;
  assign deadline_ahead = {
    deadline_top_carried,
    deadline_mid_carried[DEADLINE_MID_W-1:0],
    deadline_low_r[DEADLINE_LOW_W-1:ECG_PERIOD_FRAC_W]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_moved_r <= 1'b1;
      pending_after_r  <= 1'b0;
      arrival_after_r  <= 1'b0;
    end else begin
      deadline_moved_r <= (line_update_r && !restart_r) || deadline_step;
      pending_after_r <= time_after(pending_time_nxt, deadline_ahead);
      arrival_after_r <= time_after(time_delay_r[ARRIVAL_DELAY-2], deadline_ahead);
    end
  end

  assign pending_late = pending_r && deadline_ok_r && pending_after_r;
  assign deadline_passed = deadline_ok_r && arrival_after_r;
  assign take_arrival = deciding && pending_r && !pending_late;
  assign take_missing = deciding && !take_arrival && (pending_late || deadline_passed);

  always_comb begin
    push_entry.index = next_index_r;
    if (take_arrival) begin
      push_entry.kind    = pending_overrun_r ? KIND_OVERRUN : KIND_TIMED;
      push_entry.arrival = pending_time_r;
    end else begin
      push_entry.kind    = KIND_MISSING;
      push_entry.arrival = deadline_time;
    end
  end

  assign queue_push = take_arrival || take_missing;

  // deadline in three parts, each taking the carry of the one below a clock later
  assign deadline_step = catching_r ? (catch_up_r != '0) : push_step_r;
  assign deadline_low_sum = {1'b0, deadline_low_r} + {1'b0, period_r[DEADLINE_LOW_W-1:0]};
  assign deadline_mid_sum = (DEADLINE_MID_W + 1)'(deadline_mid_r) +
      (DEADLINE_MID_W + 1)'(period_r[DEADLINE_LOW_W+:DEADLINE_MID_W]) +
      (DEADLINE_MID_W + 1)'(deadline_carry_r);
  assign deadline_mid_carried = (DEADLINE_MID_W + 1)'(deadline_mid_r) +
      (DEADLINE_MID_W + 1)'(deadline_carry_r);
  assign deadline_top_carried = deadline_top_r + DEADLINE_TOP_W'(deadline_mid_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_low_r       <= '0;
      deadline_mid_r       <= '0;
      deadline_top_r       <= '0;
      deadline_carry_r     <= 1'b0;
      deadline_mid_carry_r <= 1'b0;
      push_step_r          <= 1'b0;
    end else if (line_update_r && !restart_r) begin
      push_step_r <= 1'b0;
      {deadline_carry_r, deadline_low_r} <= {1'b0, line_r.time_fixed[DEADLINE_LOW_W-1:0]} +
          (DEADLINE_LOW_W + 1)'(line_r.period[DEADLINE_LOW_W:1]);
      {deadline_mid_carry_r, deadline_mid_r} <=
          (DEADLINE_MID_W + 1)'(line_r.time_fixed[DEADLINE_LOW_W+:DEADLINE_MID_W]) +
          (DEADLINE_MID_W + 1)'(DEADLINE_MID_W'(line_r.period >> (DEADLINE_LOW_W + 1)));
      deadline_top_r <= line_r.time_fixed[FIX_W-1:DEADLINE_TOP_AT];
    end else if (deadline_step) begin
      push_step_r <= 1'b0;
      {deadline_carry_r, deadline_low_r} <= deadline_low_sum;
      {deadline_mid_carry_r, deadline_mid_r} <= deadline_mid_sum;
      deadline_top_r <= deadline_top_carried;
    end else begin
      push_step_r                            <= queue_push;
      deadline_carry_r                       <= 1'b0;
      {deadline_mid_carry_r, deadline_mid_r} <= deadline_mid_carried;
      deadline_top_r                         <= deadline_top_carried;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_index_r       <= '0;
      catch_low_r        <= '0;
      catch_carry_r      <= '0;
      catch_index_high_r <= '0;
      catch_line_high_r  <= '0;
      catch_start_r      <= 1'b0;
      pending_r          <= 1'b0;
      pending_overrun_r  <= 1'b0;
      pending_time_r     <= '0;
      deadline_ok_r      <= 1'b0;
      catching_r         <= 1'b0;
      catch_up_r         <= '0;
      period_r           <= '0;
      data_busy_r        <= 1'b0;
      data_request_r     <= 1'b0;
      arrival_new_r      <= 1'b0;
    end else begin
      catch_start_r <= 1'b0;
      if (restart_r) begin
        next_index_r  <= '0;
        deadline_ok_r <= 1'b0;
        catching_r    <= 1'b0;
      end else if (line_update_r) begin
        deadline_ok_r      <= 1'b0;
        catching_r         <= 1'b0;
        catch_start_r      <= 1'b1;
        catch_low_r        <= catch_low[INDEX_LOW_W-1:0];
        catch_carry_r      <= catch_low[INDEX_LOW_W+1:INDEX_LOW_W];
        catch_index_high_r <= next_index_r[ECG_INDEX_W-1:INDEX_LOW_W];
        catch_line_high_r  <= line_r.index[ECG_INDEX_W-1:INDEX_LOW_W];
        period_r           <= line_r.period;
      end else if (catch_start_r) begin
        catching_r <= line_r.valid;
        catch_up_r <= (catch_high != '0 || catch_low_r[INDEX_LOW_W-1:CATCH_UP_W] != '0) ? '1 :
            catch_low_r[CATCH_UP_W-1:0];
      end else if (catching_r) begin
        if (catch_up_r == '0) begin
          catching_r    <= 1'b0;
          deadline_ok_r <= 1'b1;
        end else begin
          catch_up_r <= catch_up_r - 1'b1;
        end
      end
      if (push_step_r && !restart_r) begin
        next_index_r <= next_index_r + 1'b1;
      end

      // frame from the arrival, index once the deadline is ready
      arrival_new_r <= arrival;
      if (take_arrival || restart_r) begin
        pending_r <= 1'b0;
      end
      if (arrival) begin
        pending_r         <= 1'b1;
        // busy in the next clock, when the frame would be requested
        pending_overrun_r <= data_busy_r && !data_done;
        pending_time_r    <= arrival_time;
      end

      if (arrival_new_r && !data_busy_r) begin
        data_busy_r    <= 1'b1;
        data_request_r <= 1'b1;
      end else begin
        if (spi_idle && frame_request == FRAME_DATA) begin
          data_request_r <= 1'b0;
        end
        if (data_done) begin
          data_busy_r <= 1'b0;
        end
      end
    end
  end

  // sample queue
  pcp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !restart_r),
      .i_push (queue_push),
      .i_data (push_entry),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_data),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign head = slot_entry_t'(queue_data);
  assign emit_timed = !queue_empty && (head.kind == KIND_TIMED) && data_ready_r;
  assign emit_untimed = !queue_empty && (head.kind != KIND_TIMED);
  assign queue_pop = emit_timed || emit_untimed;

  // lead-off runs
  assign head_value = data_r;
  assign rail_high = RAIL_HIGH - (ECG_SAMPLE_W + 2)'(i_settings.leadoff_level);
  assign rail_low = RAIL_LOW + (ECG_SAMPLE_W + 2)'(i_settings.leadoff_level);
  assign at_rail = ((ECG_SAMPLE_W + 2)'(head_value) >= rail_high) ||
      ((ECG_SAMPLE_W + 2)'(head_value) <= rail_low);
  assign rail_run_next = (rail_run_r == '1) ? rail_run_r : rail_run_r + 1'b1;
  assign clear_run_next = (clear_run_r == '1) ? clear_run_r : clear_run_r + 1'b1;

  always_comb begin
    leadoff_nxt   = leadoff_r;
    rail_run_nxt  = rail_run_r;
    clear_run_nxt = clear_run_r;
    leadoff_entry = 1'b0;
    if (emit_timed) begin
      if (!leadoff_r) begin
        if (!at_rail) begin
          rail_run_nxt = '0;
        end else if (rail_run_next >= i_settings.leadoff_time) begin
          leadoff_nxt   = 1'b1;
          leadoff_entry = 1'b1;
          rail_run_nxt  = '0;
          clear_run_nxt = '0;
        end else begin
          rail_run_nxt = rail_run_next;
        end
      end else begin
        if (at_rail) begin
          clear_run_nxt = '0;
        end else if (clear_run_next >= i_settings.leadoff_recover) begin
          leadoff_nxt   = 1'b0;
          rail_run_nxt  = '0;
          clear_run_nxt = '0;
        end else begin
          clear_run_nxt = clear_run_next;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_ready_r    <= 1'b0;
      data_r          <= '0;
      raw_r           <= '0;
      raw_valid_r     <= 1'b0;
      last_value_r    <= '0;
      leadoff_r       <= 1'b0;
      leadoff_event_r <= 1'b0;
      rail_run_r      <= '0;
      clear_run_r     <= '0;
      count_timed_r   <= 1'b0;
      count_overrun_r <= 1'b0;
      count_missing_r <= 1'b0;
    end else begin
      raw_valid_r     <= 1'b0;
      leadoff_event_r <= 1'b0;
      count_timed_r   <= 1'b0;
      count_overrun_r <= 1'b0;
      count_missing_r <= 1'b0;

      if (data_done) begin
        data_ready_r <= 1'b1;
        data_r       <= spi_rx;
      end else if (emit_timed) begin
        data_ready_r <= 1'b0;
      end

      if (restart_r) begin
        last_value_r <= '0;
        leadoff_r    <= 1'b0;
        rail_run_r   <= '0;
        clear_run_r  <= '0;
      end else begin
        leadoff_r       <= leadoff_nxt;
        leadoff_event_r <= leadoff_entry;
        rail_run_r      <= rail_run_nxt;
        clear_run_r     <= clear_run_nxt;
        if (emit_timed) begin
          last_value_r <= head_value;
        end
        count_timed_r   <= emit_timed;
        count_overrun_r <= emit_untimed && head.kind == KIND_OVERRUN;
        count_missing_r <= emit_untimed && head.kind != KIND_OVERRUN;
      end

      if (queue_pop && !restart_r) begin
        raw_valid_r   <= 1'b1;
        raw_r.value   <= emit_timed ? head_value : last_value_r;
        raw_r.index   <= head.index;
        raw_r.arrival <= head.arrival;
        raw_r.missing <= !emit_timed;
        raw_r.leadoff <= leadoff_nxt;
      end
    end
  end

  // counters
  // Each counter takes its event from a register, a clock after the decision, so that
  // the lead-off and queue logic does not run into the 32-bit increments.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counts_r <= '0;
    end else begin
      if (count_timed_r) begin
        counts_r[ECG_COUNT_SAMPLES] <= counts_r[ECG_COUNT_SAMPLES] + 1'b1;
      end
      if (count_overrun_r) begin
        counts_r[ECG_COUNT_OVERRUN] <= counts_r[ECG_COUNT_OVERRUN] + 1'b1;
      end
      if (count_missing_r) begin
        counts_r[ECG_COUNT_MISSING] <= counts_r[ECG_COUNT_MISSING] + 1'b1;
      end
      if (leadoff_event_r) begin
        counts_r[ECG_COUNT_LEADOFF] <= counts_r[ECG_COUNT_LEADOFF] + 1'b1;
      end
    end
  end

  assign o_raw           = raw_r;
  assign o_raw_valid     = raw_valid_r;
  assign o_restart       = restart_r;
  assign o_leadoff       = leadoff_r;
  assign o_leadoff_event = leadoff_event_r;
  assign o_idle          = (control_r == C_OFF);
  assign o_counts        = counts_r;

  // assertions
  // the period reaches no further than the middle part of the deadline
  if (ECG_PERIOD_W > DEADLINE_TOP_AT) begin : g_period_width
    $error("pcp_ecg_frontend: the period reaches the top part of the deadline");
  end

`ifndef SYNTHESIS
  initial begin
    assert (ARRIVAL_DELAY >= 2)
    else $fatal(1, "pcp_ecg_frontend: ARRIVAL_DELAY %0d", ARRIVAL_DELAY);
  end

  // nothing is compared with a value from before a reset
  a_compares_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deciding && $past(i_rst_n) |->
      pending_after_r == time_after(pending_time_r, deadline_time) &&
          arrival_after_r == time_after(arrival_time, deadline_time))
  else $error("pcp_ecg_frontend: a registered deadline compare is stale");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full)
  else $error("pcp_ecg_frontend: index taken with the sample queue full");

  a_arrival_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival |-> !pending_r || take_arrival)
  else $error("pcp_ecg_frontend: arrival before the previous one was placed");

  a_frame_from_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrival_new_r && $past(i_rst_n) |-> pending_overrun_r == data_busy_r)
  else $error("pcp_ecg_frontend: overrun judged apart from the frame start");

  logic [ECG_INDEX_W-1:0] catch_distance;
  logic [ECG_INDEX_W-1:0] catch_expected_r;

  assign catch_distance = next_index_r + ECG_INDEX_W'(push_step_r) - line_r.index;

  always_ff @(posedge i_clk) begin
    if (line_update_r) catch_expected_r <= catch_distance;
  end

  a_catch_up_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      catch_start_r && $past(i_rst_n) && !restart_r && !line_update_r |=>
      catch_up_r == ((catch_expected_r >= ECG_INDEX_W'(2 ** CATCH_UP_W)) ? '1 :
      catch_expected_r[CATCH_UP_W-1:0]))
  else $error("pcp_ecg_frontend: catch-up count differs from the index distance");

  a_catch_up_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_update_r && line_r.valid && !restart_r |->
      catch_distance < ECG_INDEX_W'(2 ** CATCH_UP_W))
  else $error("pcp_ecg_frontend: fit line too far behind the sample index");

  a_one_data_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_done |-> !data_ready_r || emit_timed)
  else $error("pcp_ecg_frontend: sample read before the previous one left");

  a_index_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_valid_r && $past(
      raw_valid_r
  ) && $past(
      i_rst_n
  ) |-> raw_r.index == $past(
      raw_r.index
  ) + 1'b1)
  else $error("pcp_ecg_frontend: consecutive samples out of order");
`endif

endmodule
