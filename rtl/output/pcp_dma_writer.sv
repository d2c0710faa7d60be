module pcp_dma_writer
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [1:0][WORD_W-1:0] i_words,
    input  logic [1:0]             i_word_valid,
    output logic                   o_word_ready,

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
    // every burst has ID 0, so the response ID carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,

    input  logic                    i_enable,
    input  logic                    i_restart,
    input  logic [      63:0]       i_ring_base,
    input  logic [RING_W-1:0]       i_ring_size,
    input  logic [RING_W-1:0]       i_rd_ptr,
    input  logic [      31:0]       i_watermark,
    input  logic [      31:0]       i_flush_timeout,
    output logic [RING_W-1:0]       o_wr_ptr,
    output logic [RING_W-1:0]       o_fill,
    output logic                    o_error,
    output logic                    o_error_event,
    output logic                    o_idle,
    output logic                    o_watermark_hit,
    output logic [       3:0][31:0] o_counts
);

  localparam int IN_COUNT_W = $clog2(IN_FIFO_DEPTH + 1);
  localparam int LOST_W = BURST_WORDS_W + 1;
  localparam int ROOM_W = 12;
  localparam int HALF_W = RING_W / 2;
  localparam int RING_BLOCK_W = $clog2(BURST_BYTES);
  localparam logic [WORD_W-1:0] NULL_WORD = '0;

  // plain ring arithmetic, the reference for the assertions
  function automatic logic [RING_W-1:0] ring_add(logic [RING_W-1:0] offset,
                                                 logic [RING_W-1:0] delta, logic [RING_W-1:0] size);
    logic [RING_W:0] sum;
    sum = {1'b0, offset} + {1'b0, delta};
    return (sum >= {1'b0, size}) ? RING_W'(sum - {1'b0, size}) : sum[RING_W-1:0];
  endfunction

  function automatic logic [RING_W-1:0] ring_distance(
      logic [RING_W-1:0] to, logic [RING_W-1:0] from, logic [RING_W-1:0] size);
    return (to >= from) ? to - from : to - from + size;
  endfunction

  // state
  logic active_r, active_nxt;
  logic [1:0] settle_r, settle_nxt;
  logic error_r, error_nxt;
  logic restart_req_r, restart_req_nxt;
  logic restart_marker_r, restart_marker_nxt;
  logic loss_pending_r, loss_pending_nxt;
  logic marker_phase_r, marker_phase_nxt;
  logic lane0_done_r, lane0_done_nxt;
  logic half_valid_r, half_valid_nxt;
  logic [WORD_W-1:0] half_word_r, half_word_nxt;
  word_class_e half_class_r, half_class_nxt;
  logic [RING_W-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [RING_W-1:0] wr_wrap_r, wr_wrap_nxt;
  logic [RING_W-1:0] issue_off_r, issue_off_nxt;
  logic [RING_W:0] issue_low_r;
  logic [RING_W-1:0] accept_base_r, accept_base_nxt;
  logic [RING_W:0] excess_direct_r, excess_direct_nxt;
  logic [RING_W:0] excess_wrap_r, excess_wrap_nxt;
  logic [1:0] accepted_prev_r;
  logic [1:0] accepted_prev2_r;
  logic [RING_W-1:0] ring_size_r;
  logic [RING_W-RING_BLOCK_W-1:0] ring_last_block_r;
  logic [1:0][RING_W:0] excess_at_end_r;
  logic [AXI_ADDR_W-1:0] ring_base_r;
  logic [AXI_ADDR_W-RING_W-1:0] ring_base_up_r;
  logic [31:0] flush_timeout_r;
  logic b_done_r;
  logic [BURST_LEN_W-1:0] b_len_r;
  logic [LOST_W-1:0] b_words_r;
  logic [RING_W-1:0] limit_coinc_r;
  logic [RING_W-1:0] limit_coinc_next_r;
  logic [RING_W-1:0] limit_other_r;
  logic [RING_W-1:0] limit_other_next_r;
  logic [31:0] idle_count_r, idle_count_nxt;
  logic [BEAT_COUNT_W-1:0] claimed_r, claimed_nxt;
  logic awvalid_r, awvalid_nxt;
  logic [AXI_ADDR_W-1:0] awaddr_r, awaddr_nxt;
  logic [BURST_LEN_W-1:0] awlen_r, awlen_nxt;
  logic [OUTSTANDING_W-1:0] outstanding_r, outstanding_nxt;
  logic [BURST_LEN_W-1:0] w_beat_r, w_beat_nxt;
  logic [BURST_WORDS_W-1:0] w_prompts_r, w_prompts_nxt;
  logic [BURST_WORDS_W-1:0] w_delayeds_r, w_delayeds_nxt;
  logic [BURST_WORDS_W-1:0] w_others_r, w_others_nxt;
  logic bready_r;
  logic [LOSS_COUNTS-1:0][31:0] since_r, since_nxt;
  logic [LOSS_COUNTS-1:0][31:0] since_now;
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] lost_r;
  logic [LOSS_COUNTS-1:0][31:0] dropped;
  logic [LOST_W-1:0] acked_add;
  logic [31:0] acked_words;

  // fifo ports
  word_pair_t in_push_data;
  word_pair_t in_head;
  logic in_push;
  logic in_pop;
  logic in_full;
  logic in_empty;
  // fill count not needed, the flags are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_COUNT_W-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ring_beat_t beat_push_data;
  ring_beat_t beat_head;
  logic beat_push;
  logic beat_pop;
  logic beat_full;
  logic beat_empty;
  logic [BEAT_COUNT_W-1:0] beat_count;
  // the class fifo moves with the data fifo, so its flags repeat the data fifo's
  /* verilator lint_off UNUSEDSIGNAL */
  logic class_full;
  logic class_empty;
  logic [BEAT_COUNT_W-1:0] class_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic wlen_push;
  logic wlen_pop;
  logic wlen_full;
  logic wlen_empty;
  logic [BURST_LEN_W-1:0] wlen_head;
  // fill count not needed, the flags are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUTSTANDING_W-1:0] wlen_count;
  /* verilator lint_on UNUSEDSIGNAL */

  burst_info_t info_push_data;
  burst_info_t info_head;
  logic info_push;
  logic info_pop;
  logic info_full;
  logic info_empty;
  // fill count not needed, the flags are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUTSTANDING_W-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // input pairs
  assign o_word_ready = active_r && !in_full;
  assign in_push = i_word_valid[0] && o_word_ready;
  assign in_push_data = '{valid1: i_word_valid[1], word1: i_words[1], word0: i_words[0]};

  pcp_fifo #(
      .WIDTH($bits(word_pair_t)),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (in_push),
      .i_data (in_push_data),
      .o_full (in_full),
      .i_pop  (in_pop),
      .o_data (in_head),
      .o_empty(in_empty),
      .o_count(in_count)
  );

  // A start or restart settles for two clocks, in which the room registers
  // follow the new offset before the first word is admitted.
  logic settling;

  assign settling = settle_r != '0;

  // room for the words of this clock
  // The used bytes are kept as their excess over the coincidence limit, so
  // every limit is a small constant and only the low bits of the excess are
  // compared. The words of the last two clocks are not in the excess yet.
  logic [RING_W:0] excess;
  logic excess_high_zeros;
  logic excess_high_ones;
  logic excess_near;
  logic signed [ROOM_W-1:0] excess_low;
  logic [ROOM_W-1:0] pending_bytes;
  logic fits_coinc_first;
  logic fits_coinc_second;
  logic fits_other_first;
  logic fits_other_second;

  function automatic logic room_fits(logic near, logic negative, logic signed [ROOM_W-1:0] low,
                                     logic signed [ROOM_W-1:0] limit);
    return near ? (low <= limit) : negative;
  endfunction

  assign pending_bytes = ROOM_W'({3'(accepted_prev_r) + 3'(accepted_prev2_r), 3'b000});
  assign excess_near = (excess_high_zeros && excess[HALF_W-1:ROOM_W-1] == '0) ||
      (excess_high_ones && excess[HALF_W-1:ROOM_W-1] == '1);
  assign excess_low = excess[ROOM_W-1:0];
  assign fits_coinc_first = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(0) - pending_bytes
  );
  assign fits_coinc_second = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(-WORD_BYTES) - pending_bytes
  );
  assign fits_other_first = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(LIMIT_COINC - LIMIT_OTHER) - pending_bytes
  );
  assign fits_other_second = room_fits(
      excess_near,
      excess[RING_W],
      excess_low,
      ROOM_W'(LIMIT_COINC - LIMIT_OTHER - WORD_BYTES) - pending_bytes
  );

  // admission
  logic [1:0][WORD_W-1:0] lane_word;
  logic [1:0] lane_valid;
  word_class_e [1:0] lane_class;
  logic [1:0] lane_coinc;
  logic [1:0] take;
  logic [1:0] drop;
  logic emit_first;
  logic emit_last;
  logic accept_first;
  logic b_error;

  always_comb begin
    lane_word[0]  = lane0_done_r ? in_head.word1 : in_head.word0;
    lane_word[1]  = in_head.word1;
    lane_valid[0] = !in_empty;
    lane_valid[1] = !in_empty && !lane0_done_r && in_head.valid1;
    for (int lane = 0; lane < 2; lane++) begin
      lane_class[lane] = word_class(word_type_e'(lane_word[lane][WORD_W-1-:4]));
      lane_coinc[lane] = (lane_class[lane] == CLASS_PROMPT) || (lane_class[lane] == CLASS_DELAYED);
    end
    accept_first = lane_valid[0] && (lane_coinc[0] ? fits_coinc_first : fits_other_first);
  end

  always_comb begin
    take = '0;
    drop = '0;
    emit_first = 1'b0;
    emit_last = 1'b0;
    if (error_r) begin
      drop = lane_valid;
    end else if (marker_phase_r) begin
      emit_last = fits_other_first && !beat_full;
    end else if (!settling) begin
      if (loss_pending_r && (restart_marker_r || accept_first)) begin
        emit_first = fits_other_second && !beat_full;
      end else if (lane_valid[0]) begin
        if (lane_coinc[0] && !fits_coinc_first) begin
          drop[0] = 1'b1;
        end else if (accept_first && !beat_full) begin
          take[0] = 1'b1;
        end

        // a word that follows a drop waits for the marker, unless it is dropped as well
        if (lane_valid[1]) begin
          if (take[0]) begin
            if (lane_coinc[1]) begin
              take[1] = fits_coinc_second;
              drop[1] = !fits_coinc_second;
            end else begin
              take[1] = fits_other_second;
            end
          end else if (drop[0]) begin
            drop[1] = lane_coinc[1] && !fits_coinc_first;
          end
        end
      end
    end
  end

  always_comb begin
    logic lane0_handled;
    logic lane1_handled;
    lane0_handled = take[0] || drop[0];
    lane1_handled = take[1] || drop[1];
    in_pop = 1'b0;
    lane0_done_nxt = lane0_done_r;
    if (lane0_done_r) begin
      if (lane0_handled) begin
        in_pop = 1'b1;
        lane0_done_nxt = 1'b0;
      end
    end else if (lane0_handled) begin
      if (!lane_valid[1] || lane1_handled) begin
        in_pop = 1'b1;
      end else begin
        lane0_done_nxt = 1'b1;
      end
    end
  end

  // new ring words of this clock
  logic [1:0][WORD_W-1:0] new_word;
  word_class_e [1:0] new_class;
  logic [1:0] new_count;
  logic flush_due;
  logic pad;

  always_comb begin
    new_word  = lane_word;
    new_class = lane_class;
    new_count = 2'd0;
    if (emit_first) begin
      new_word[0] = dma_loss_word(LOSS_DMA_PROMPT, since_now[LOSS_COUNT_PROMPT]);
      new_word[1] = dma_loss_word(LOSS_DMA_DELAYED, since_now[LOSS_COUNT_DELAYED]);
      new_class   = {CLASS_OTHER, CLASS_OTHER};
      new_count   = 2'd2;
    end else if (emit_last) begin
      new_word[0] = dma_loss_word(LOSS_DMA_OTHER, since_now[LOSS_COUNT_OTHER]);
      new_class[0] = CLASS_OTHER;
      new_count = 2'd1;
    end else if (take[0]) begin
      new_count = take[1] ? 2'd2 : 2'd1;
    end
  end

  assign flush_due = (idle_count_r >= flush_timeout_r) || (!active_r && in_empty);
  assign pad = (new_count == 2'd0) && half_valid_r && !error_r && !marker_phase_r &&
      flush_due && !beat_full;

  // packing into beats
  always_comb begin
    beat_push = 1'b0;
    beat_push_data = '0;
    half_valid_nxt = half_valid_r;
    half_word_nxt = half_word_r;
    half_class_nxt = half_class_r;
    if (pad) begin
      beat_push = 1'b1;
      beat_push_data.data = {NULL_WORD, half_word_r};
      beat_push_data.classes = {CLASS_NULL, half_class_r};
      half_valid_nxt = 1'b0;
    end else if (error_r) begin
      half_valid_nxt = 1'b0;
    end else if (half_valid_r && new_count != 2'd0) begin
      beat_push = 1'b1;
      beat_push_data.data = {new_word[0], half_word_r};
      beat_push_data.classes = {new_class[0], half_class_r};
      half_valid_nxt = (new_count == 2'd2);
      half_word_nxt = new_word[1];
      half_class_nxt = new_class[1];
    end else if (new_count == 2'd2) begin
      beat_push = 1'b1;
      beat_push_data.data = {new_word[1], new_word[0]};
      beat_push_data.classes = {new_class[1], new_class[0]};
    end else if (new_count == 2'd1) begin
      half_valid_nxt = 1'b1;
      half_word_nxt  = new_word[0];
      half_class_nxt = new_class[0];
    end
  end

  // the data and the word classes are kept apart, because one array of both
  // would exceed the largest register array that synthesis builds
  pcp_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_push_data.data),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_head.data),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  pcp_fifo #(
      .WIDTH($bits(beat_classes_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_class_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_push_data.classes),
      .o_full (class_full),
      .i_pop  (beat_pop),
      .o_data (beat_head.classes),
      .o_empty(class_empty),
      .o_count(class_count)
  );

  always_comb begin
    if (new_count != 2'd0) begin
      idle_count_nxt = '0;
    end else if (idle_count_r != '1) begin
      idle_count_nxt = idle_count_r + 32'd1;
    end else begin
      idle_count_nxt = idle_count_r;
    end
  end

  // burst issue
  logic [BEAT_COUNT_W-1:0] unclaimed;
  logic [4:0] burst_limit;
  logic full_burst;
  logic issue;
  logic [4:0] issue_beats;
  logic [RING_W-RING_BLOCK_W-1:0] issue_block_up_r;
  logic issue_end;
  logic [RING_W-1:0] issue_next_block;
  logic [RING_W-1:0] issue_in_block;
  logic aw_fire;

  assign unclaimed = beat_count - claimed_r;
  assign burst_limit = 5'd16 - {1'b0, issue_off_r[7:4]};
  assign full_burst = {1'b0, unclaimed} >= {{(BEAT_COUNT_W - 4) {1'b0}}, burst_limit};
  assign issue = !awvalid_r && (outstanding_r < OUTSTANDING_W'(MAX_OUTSTANDING)) && !error_r &&
      !b_error && !settling && (full_burst || (flush_due && !half_valid_r && unclaimed != '0));
  assign issue_beats = full_burst ? burst_limit : 5'(unclaimed);
  // A full burst ends on the next block boundary and a flushed one inside its
  // block, so neither needs an adder after the beat count. issue_block_up_r
  // holds the next block a clock late, as the offset never moves in the clock
  // before an issue.
  assign issue_end = issue_block_up_r == ring_size_r[RING_W-1:RING_BLOCK_W];
  assign issue_next_block = issue_end ? '0 : {issue_block_up_r, RING_BLOCK_W'(0)};
  assign issue_in_block = {
    issue_off_r[RING_W-1:RING_BLOCK_W], issue_off_r[RING_BLOCK_W-1:4] + unclaimed[3:0], 4'h0
  };
  assign aw_fire = awvalid_r && i_axi_awready;

  always_comb begin
    awvalid_nxt = awvalid_r;
    awaddr_nxt = awaddr_r;
    awlen_nxt = awlen_r;
    issue_off_nxt = issue_off_r;
    if (aw_fire) begin
      awvalid_nxt = 1'b0;
    end
    // The address is summed a clock ahead in issue_low_r. The issue offset
    // never moves in the clock before an issue (AW is still valid after an
    // issue, and a start or restart settles).
    if (issue) begin
      awvalid_nxt = 1'b1;
      awaddr_nxt = {
        issue_low_r[RING_W] ? ring_base_up_r : ring_base_r[AXI_ADDR_W-1:RING_W],
        issue_low_r[RING_W-1:0]
      };
      awlen_nxt = BURST_LEN_W'(issue_beats - 5'd1);
      issue_off_nxt = full_burst ? issue_next_block : issue_in_block;
    end
  end

  assign wlen_push = aw_fire;

  pcp_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_wlen_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wlen_push),
      .i_data (awlen_r),
      .o_full (wlen_full),
      .i_pop  (wlen_pop),
      .o_data (wlen_head),
      .o_empty(wlen_empty),
      .o_count(wlen_count)
  );

  // write data
  logic w_fire;
  logic discard;
  logic [1:0] beat_prompts;
  logic [1:0] beat_delayeds;
  logic [1:0] beat_others;

  assign o_axi_wvalid = !wlen_empty;
  assign o_axi_wdata = beat_head.data;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = (w_beat_r == wlen_head);
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign wlen_pop = w_fire && o_axi_wlast;

  // after an error, beats that no burst claims are thrown away once the claimed ones are out
  assign discard = error_r && (claimed_r == '0) && !beat_empty;
  assign beat_pop = w_fire || discard;

  always_comb begin
    beat_prompts  = '0;
    beat_delayeds = '0;
    beat_others   = '0;
    for (int lane = 0; lane < 2; lane++) begin
      beat_prompts += 2'((beat_head.classes[lane] == CLASS_PROMPT));
      beat_delayeds += 2'((beat_head.classes[lane] == CLASS_DELAYED));
      beat_others += 2'((beat_head.classes[lane] == CLASS_OTHER));
    end
  end

  always_comb begin
    w_beat_nxt = w_beat_r;
    w_prompts_nxt = w_prompts_r;
    w_delayeds_nxt = w_delayeds_r;
    w_others_nxt = w_others_r;
    info_push = 1'b0;
    info_push_data = '{
        len: wlen_head,
        prompts: w_prompts_r + BURST_WORDS_W'(beat_prompts),
        delayeds: w_delayeds_r + BURST_WORDS_W'(beat_delayeds),
        others: w_others_r + BURST_WORDS_W'(beat_others)
    };
    if (w_fire) begin
      if (o_axi_wlast) begin
        info_push = 1'b1;
        w_beat_nxt = '0;
        w_prompts_nxt = '0;
        w_delayeds_nxt = '0;
        w_others_nxt = '0;
      end else begin
        w_beat_nxt = w_beat_r + 1'b1;
        w_prompts_nxt = info_push_data.prompts;
        w_delayeds_nxt = info_push_data.delayeds;
        w_others_nxt = info_push_data.others;
      end
    end
  end

  always_comb begin
    claimed_nxt = claimed_r;
    if (issue) begin
      claimed_nxt = claimed_nxt + BEAT_COUNT_W'(issue_beats);
    end
    if (w_fire) begin
      claimed_nxt = claimed_nxt - 1'b1;
    end
  end

  pcp_fifo #(
      .WIDTH($bits(burst_info_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (info_push),
      .i_data (info_push_data),
      .o_full (info_full),
      .i_pop  (info_pop),
      .o_data (info_head),
      .o_empty(info_empty),
      .o_count(info_count)
  );

  // write response
  logic b_fire;
  logic b_okay;
  logic b_lost;

  assign o_axi_bready = bready_r;
  assign b_fire = i_axi_bvalid && bready_r;
  assign b_error = b_fire && (i_axi_bresp != AXI_RESP_OKAY);
  assign b_okay = b_fire && !b_error && !error_r;
  assign b_lost = b_fire && !b_okay;
  assign info_pop = b_fire;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (issue) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (b_fire) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  // losses by class
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] lost;

  always_comb begin
    lost = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (drop[lane]) begin
        case (lane_class[lane])
          CLASS_PROMPT:  lost[LOSS_COUNT_PROMPT] += 1'b1;
          CLASS_DELAYED: lost[LOSS_COUNT_DELAYED] += 1'b1;
          default:       lost[LOSS_COUNT_OTHER] += 1'b1;
        endcase
      end
    end
    if (error_r && half_valid_r) begin
      case (half_class_r)
        CLASS_PROMPT:  lost[LOSS_COUNT_PROMPT] += 1'b1;
        CLASS_DELAYED: lost[LOSS_COUNT_DELAYED] += 1'b1;
        CLASS_OTHER:   lost[LOSS_COUNT_OTHER] += 1'b1;
        default:       ;
      endcase
    end
    if (discard) begin
      lost[LOSS_COUNT_PROMPT] += LOST_W'(beat_prompts);
      lost[LOSS_COUNT_DELAYED] += LOST_W'(beat_delayeds);
      lost[LOSS_COUNT_OTHER] += LOST_W'(beat_others);
    end
    if (b_lost) begin
      lost[LOSS_COUNT_PROMPT] += LOST_W'(info_head.prompts);
      lost[LOSS_COUNT_DELAYED] += LOST_W'(info_head.delayeds);
      lost[LOSS_COUNT_OTHER] += LOST_W'(info_head.others);
    end
  end

  // The losses of a clock come late, so since_r takes them from lost_r a
  // clock later and the loss marker reads since_r with lost_r added.
  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      since_now[cause] = since_r[cause] + 32'(lost_r[cause]);
      since_nxt[cause] = emit_last ? 32'd0 : since_now[cause];
    end
  end

  // register counters
  for (genvar cause = 0; cause < LOSS_COUNTS; cause++) begin : g_dropped
    pcp_dma_counter #(
        .STEP_W(LOST_W)
    ) u_dropped (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_step (lost[cause]),
        .o_count(dropped[cause])
    );
  end

  assign acked_add = b_done_r ? b_words_r : '0;

  pcp_dma_counter #(
      .STEP_W(LOST_W)
  ) u_acked (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_step (acked_add),
      .o_count(acked_words)
  );

  // ring offsets
  // WR_PTR and the accept offset step a clock after their response or words,
  // from registers. Each distance from RD_PTR takes one subtraction from a
  // register with the offset and one from a register with the offset past the
  // ring end (wr_wrap_r, excess_wrap_r).
  logic [RING_W-1:0] wr_step;
  logic wr_carry;
  logic [RING_W-1:0] wr_sum;
  logic wr_end;
  logic [RING_W-1:0] accept_step;
  logic [RING_BLOCK_W-1:0] accept_low;
  logic accept_carry;
  logic [RING_W-1:0] accept_sum;
  logic accept_end;
  logic [1:0] accepted_nxt;
  logic [1:0] accepted_prev_nxt;
  logic [RING_W-1:0] fill;
  // the fill level is below the ring size, so its sign and flags are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RING_W:0] fill_difference;
  logic fill_high_zeros;
  logic fill_high_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ring sizes are multiples of 256 and no step passes the ring end by a whole
  // block, so a step reaches the end exactly when its block is the last one
  // and it carries out of the block, or it lands on the end's block. A burst
  // never crosses a block, so WR_PTR wraps only to zero.
  assign wr_step = RING_W'({b_len_r, 4'h0}) + RING_W'(BEAT_BYTES);
  assign wr_carry = ({1'b0, wr_ptr_r[RING_BLOCK_W-1:4]} + {1'b0, b_len_r} + 5'd1) > 5'd15;
  assign wr_sum = wr_ptr_r + wr_step;
  assign wr_end = wr_carry && (wr_ptr_r[RING_W-1:RING_BLOCK_W] == ring_last_block_r);
  assign accept_step = RING_W'({accepted_prev_r, 3'b000});
  assign {accept_carry, accept_low} = {1'b0, accept_base_r[RING_BLOCK_W-1:0]} +
      (RING_BLOCK_W + 1)'({accepted_prev_r, 3'b000});
  assign accept_sum = accept_base_r + accept_step;
  assign accept_end = accept_carry ? (accept_base_r[RING_W-1:RING_BLOCK_W] == ring_last_block_r) :
      (accept_base_r[RING_W-1:RING_BLOCK_W] == ring_size_r[RING_W-1:RING_BLOCK_W]);

  // The step of excess_direct_r is added as a carry select. The high part is
  // incremented from the register alone, so the step only ripples through its
  // own bits, where a plain sum missed the clock by a carry chain of 33 bits.
  localparam int EXCESS_STEP_W = 5;
  logic [EXCESS_STEP_W-1:0] excess_step_low;
  logic excess_step_carry;
  logic [RING_W-EXCESS_STEP_W:0] excess_high_up;
  logic [RING_W:0] excess_stepped;

  assign {excess_step_carry, excess_step_low} = {1'b0, excess_direct_r[EXCESS_STEP_W-1:0]} +
      {1'b0, accepted_prev_r, 3'b000};
  assign excess_high_up = excess_direct_r[RING_W:EXCESS_STEP_W] + 1'b1;
  assign excess_stepped = {
    excess_step_carry ? excess_high_up : excess_direct_r[RING_W:EXCESS_STEP_W], excess_step_low
  };

  pcp_dma_distance u_fill (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_to        (wr_ptr_r),
      .i_direct    ({1'b0, wr_ptr_r}),
      .i_wrapped   ({1'b0, wr_wrap_r}),
      .i_from      (i_rd_ptr),
      .o_difference(fill_difference),
      .o_high_zeros(fill_high_zeros),
      .o_high_ones (fill_high_ones)
  );

  assign fill = fill_difference[RING_W-1:0];

  pcp_dma_distance u_room (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_to        (accept_base_r),
      .i_direct    (excess_direct_r),
      .i_wrapped   (excess_wrap_r),
      .i_from      (i_rd_ptr),
      .o_difference(excess),
      .o_high_zeros(excess_high_zeros),
      .o_high_ones (excess_high_ones)
  );

  // control
  logic drained;
  logic start;
  logic restart_now;

  assign drained = (outstanding_r == '0) && !awvalid_r && beat_empty && !half_valid_r &&
      in_empty && !marker_phase_r && !b_done_r;
  assign start = i_enable && !active_r && drained;
  assign restart_now = error_r && restart_req_r && (outstanding_r == '0) && !awvalid_r &&
      beat_empty && !half_valid_r;

  always_comb begin
    active_nxt = active_r;
    settle_nxt = {settle_r[0], 1'b0};
    error_nxt = error_r || b_error;
    restart_req_nxt = error_r && (restart_req_r || i_restart);
    restart_marker_nxt = restart_marker_r && !emit_first;
    loss_pending_nxt = (loss_pending_r && !emit_last) || (lost != '0);
    marker_phase_nxt = marker_phase_r;
    if (emit_first) begin
      marker_phase_nxt = 1'b1;
    end else if (emit_last || b_error || error_r) begin
      marker_phase_nxt = 1'b0;
    end
    // while an offset rests, its companions follow the ring size and the limit
    wr_ptr_nxt  = wr_ptr_r;
    wr_wrap_nxt = wr_ptr_r + ring_size_r;
    if (b_done_r) begin
      wr_ptr_nxt  = wr_end ? '0 : wr_sum;
      wr_wrap_nxt = wr_end ? wr_sum : wr_wrap_r + wr_step;
    end
    accept_base_nxt = accept_end ? RING_W'(accept_low) : accept_sum;
    if (accepted_prev_r == '0) begin
      excess_direct_nxt = {1'b0, accept_base_r} - {1'b0, limit_coinc_r};
      excess_wrap_nxt   = {1'b0, accept_base_r} + (RING_W + 1)'(LIMIT_COINC);
    end else if (accept_end) begin
      excess_direct_nxt = excess_at_end_r[accept_low[3]];
      excess_wrap_nxt   = (RING_W + 1)'(accept_low) + (RING_W + 1)'(LIMIT_COINC);
    end else begin
      excess_direct_nxt = excess_stepped;
      excess_wrap_nxt   = excess_wrap_r + {1'b0, accept_step};
    end
    accepted_nxt = new_count + 2'(pad);
    accepted_prev_nxt = accepted_prev_r;
    if (!i_enable) begin
      active_nxt = 1'b0;
    end
    if (restart_now) begin
      error_nxt = 1'b0;
      restart_req_nxt = 1'b0;
      restart_marker_nxt = 1'b1;
      loss_pending_nxt = 1'b1;
      settle_nxt = 2'b01;
      accept_base_nxt = wr_ptr_r;
      accepted_nxt = '0;
      accepted_prev_nxt = '0;
    end
    if (start) begin
      active_nxt = 1'b1;
      settle_nxt = 2'b01;
      wr_ptr_nxt = '0;
      wr_wrap_nxt = ring_size_r;
      accept_base_nxt = '0;
      accepted_nxt = '0;
      accepted_prev_nxt = '0;
    end
  end

  // restart and start move the issue offset
  logic [RING_W-1:0] issue_base_off;
  always_comb begin
    issue_base_off = issue_off_nxt;
    if (restart_now) begin
      issue_base_off = wr_ptr_r;
    end
    if (start) begin
      issue_base_off = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      settle_r <= '0;
      error_r <= 1'b0;
      restart_req_r <= 1'b0;
      restart_marker_r <= 1'b0;
      loss_pending_r <= 1'b0;
      marker_phase_r <= 1'b0;
      lane0_done_r <= 1'b0;
      half_valid_r <= 1'b0;
      half_word_r <= '0;
      half_class_r <= CLASS_NULL;
      wr_ptr_r <= '0;
      wr_wrap_r <= '0;
      issue_off_r <= '0;
      issue_low_r <= '0;
      issue_block_up_r <= '0;
      accept_base_r <= '0;
      excess_direct_r <= '0;
      excess_wrap_r <= '0;
      accepted_prev_r <= '0;
      accepted_prev2_r <= '0;
      b_done_r <= 1'b0;
      b_len_r <= '0;
      b_words_r <= '0;
      idle_count_r <= '0;
      claimed_r <= '0;
      awvalid_r <= 1'b0;
      awaddr_r <= '0;
      awlen_r <= '0;
      outstanding_r <= '0;
      w_beat_r <= '0;
      w_prompts_r <= '0;
      w_delayeds_r <= '0;
      w_others_r <= '0;
      bready_r <= 1'b0;
      since_r <= '0;
      lost_r <= '0;
    end else begin
      active_r <= active_nxt;
      settle_r <= settle_nxt;
      error_r <= error_nxt;
      restart_req_r <= restart_req_nxt;
      restart_marker_r <= restart_marker_nxt;
      loss_pending_r <= loss_pending_nxt;
      marker_phase_r <= marker_phase_nxt;
      lane0_done_r <= lane0_done_nxt;
      half_valid_r <= half_valid_nxt;
      half_word_r <= half_word_nxt;
      half_class_r <= half_class_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      wr_wrap_r <= wr_wrap_nxt;
      issue_off_r <= issue_base_off;
      issue_low_r <= {1'b0, ring_base_r[RING_W-1:0]} + {1'b0, issue_off_r};
      issue_block_up_r <= issue_off_r[RING_W-1:RING_BLOCK_W] + 1'b1;
      accept_base_r <= accept_base_nxt;
      excess_direct_r <= excess_direct_nxt;
      excess_wrap_r <= excess_wrap_nxt;
      accepted_prev_r <= accepted_nxt;
      accepted_prev2_r <= accepted_prev_nxt;
      b_done_r <= b_okay;
      b_len_r <= info_head.len;
      b_words_r <= LOST_W'(info_head.prompts) + LOST_W'(info_head.delayeds) +
          LOST_W'(info_head.others);
      idle_count_r <= idle_count_nxt;
      claimed_r <= claimed_nxt;
      awvalid_r <= awvalid_nxt;
      awaddr_r <= awaddr_nxt;
      awlen_r <= awlen_nxt;
      outstanding_r <= outstanding_nxt;
      w_beat_r <= w_beat_nxt;
      w_prompts_r <= w_prompts_nxt;
      w_delayeds_r <= w_delayeds_nxt;
      w_others_r <= w_others_nxt;
      bready_r <= 1'b1;
      since_r <= since_nxt;
      lost_r <= lost;
    end
  end

  // The ring settings are copied in every clock, in reset as well, so the
  // copies are valid when the writer starts in the first clock after reset.
  always_ff @(posedge i_clk) begin
    ring_size_r <= i_ring_size;
    ring_last_block_r <= i_ring_size[RING_W-1:RING_BLOCK_W] - 1'b1;
    excess_at_end_r[0] <= '0 - {1'b0, limit_coinc_r};
    excess_at_end_r[1] <= (RING_W + 1)'(WORD_BYTES) - {1'b0, limit_coinc_r};
    ring_base_r <= i_ring_base;
    ring_base_up_r <= ring_base_r[AXI_ADDR_W-1:RING_W] + 1'b1;
    flush_timeout_r <= i_flush_timeout;
    limit_coinc_r <= i_ring_size - RING_W'(LIMIT_COINC);
    limit_coinc_next_r <= i_ring_size - RING_W'(LIMIT_COINC + WORD_BYTES);
    limit_other_r <= i_ring_size - RING_W'(LIMIT_OTHER);
    limit_other_next_r <= i_ring_size - RING_W'(LIMIT_OTHER + WORD_BYTES);
  end

  // outputs
  assign o_axi_awid = '0;
  assign o_axi_awaddr = awaddr_r;
  assign o_axi_awlen = 8'(awlen_r);
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awqos = '0;
  assign o_axi_awvalid = awvalid_r;

  assign o_wr_ptr = wr_ptr_r;
  assign o_fill = fill;
  assign o_error = error_r;
  assign o_error_event = b_error && !error_r;
  assign o_idle = !active_r && drained;
  assign o_watermark_hit = (i_watermark != '0) && (fill >= i_watermark);
  assign o_counts[0] = dropped[LOSS_COUNT_PROMPT];
  assign o_counts[1] = dropped[LOSS_COUNT_DELAYED];
  assign o_counts[2] = dropped[LOSS_COUNT_OTHER];
  assign o_counts[3] = acked_words;

`ifndef SYNTHESIS

  // words conserved: taken = written + dropped + held
  logic [63:0] taken_words;
  logic [63:0] marker_words;
  logic [63:0] lost_words;
  logic [63:0] written_words;
  logic [63:0] input_words;
  logic [63:0] stage_words;
  logic [63:0] flight_words;
  logic [ 1:0] pushed_words;
  logic [ 1:0] handled_words;
  logic [ 1:0] beat_words;
  logic [ 1:0] stage_out_words;
  logic [31:0] wr_ptr_prev;

  always_comb begin
    pushed_words = in_push ? (i_word_valid[1] ? 2'd2 : 2'd1) : 2'd0;
    handled_words = 2'(take[0]) + 2'(take[1]) + 2'(drop[0]) + 2'(drop[1]);
    beat_words = beat_prompts + beat_delayeds + beat_others;
    stage_out_words = (beat_pop ? beat_words : 2'd0) + 2'(error_r && half_valid_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_words <= '0;
      marker_words <= '0;
      lost_words <= '0;
      written_words <= '0;
      input_words <= '0;
      stage_words <= '0;
      flight_words <= '0;
    end else begin
      taken_words <= taken_words + 64'(pushed_words);
      marker_words <= marker_words + (emit_first ? 64'd2 : 64'd0) + (emit_last ? 64'd1 : 64'd0);
      lost_words <= lost_words + 64'(lost[0]) + 64'(lost[1]) + 64'(lost[2]);
      written_words <= written_words + (b_okay ? 64'(info_head.prompts) +
          64'(info_head.delayeds) + 64'(info_head.others) : 64'd0);
      input_words <= input_words + 64'(pushed_words) - 64'(handled_words);
      stage_words <= stage_words + 64'(new_count) - 64'(stage_out_words);
      flight_words <= flight_words + (w_fire ? 64'(beat_words) : 64'd0) -
          (b_fire ? 64'(info_head.prompts) + 64'(info_head.delayeds) +
           64'(info_head.others) : 64'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    wr_ptr_prev <= wr_ptr_r;
  end

  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_words + marker_words ==
      written_words + lost_words + input_words + stage_words + flight_words)
  else $error("pcp_dma_writer: words not conserved");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("pcp_dma_writer: AW changed while waiting");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("pcp_dma_writer: W changed while waiting");

  a_no_256_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> ({1'b0, o_axi_awaddr[7:4]} + {1'b0, awlen_r}) <= 5'd15)
  else $error("pcp_dma_writer: burst crosses a 256-byte boundary");

  a_fifo_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wlen_push && wlen_full) && !(info_push && info_full) && !(beat_push && beat_full))
  else $error("pcp_dma_writer: push into a full queue");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("pcp_dma_writer: more than MAX_OUTSTANDING bursts");

  a_claimed_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed_r <= beat_count)
  else $error("pcp_dma_writer: burst claims more beats than are buffered");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> !beat_empty)
  else $error("pcp_dma_writer: write data without a buffered beat");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> !info_empty)
  else $error("pcp_dma_writer: write response before the last beat of its burst");

  a_wr_ptr_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      start
  ) && (wr_ptr_r != wr_ptr_prev) |-> ring_distance(
      wr_ptr_r, wr_ptr_prev, i_ring_size
  ) <= RING_W'(BURST_BYTES))
  else $error("pcp_dma_writer: WR_PTR moved backward");

  // the room, the pointers and the address against their plain forms
  logic [RING_W-1:0] used_now;
  logic [RING_W-1:0] accept_off_plain;
  logic [RING_W-1:0] used_plain;
  logic [RING_W-1:0] used_now_plain;
  logic [1:0] accepted_plain;
  logic [RING_W-1:0] ring_size_prev;
  logic ring_steady;
  logic [AXI_ADDR_W-1:0] ring_base_prev;
  logic ring_base_steady;
  logic room_plain_valid;

  assign used_now = RING_W'(excess + {1'b0, limit_coinc_r}) + RING_W'(pending_bytes);
  assign used_now_plain = used_plain + RING_W'({accepted_plain, 3'b000});
  assign room_plain_valid = active_r && !settling && !error_r && ring_steady &&
      (i_ring_size >= 32'd1024);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_off_plain <= '0;
      used_plain <= '0;
      accepted_plain <= '0;
      ring_size_prev <= '0;
      ring_steady <= 1'b0;
      ring_base_prev <= '0;
      ring_base_steady <= 1'b0;
    end else begin
      accept_off_plain <= ring_add(
          accept_off_plain, RING_W'({new_count + 2'(pad), 3'b000}), i_ring_size
      );
      if (restart_now) accept_off_plain <= wr_ptr_r;
      if (start) accept_off_plain <= '0;
      used_plain <= ring_distance(accept_off_plain, i_rd_ptr, i_ring_size);
      accepted_plain <= new_count + 2'(pad);
      ring_size_prev <= i_ring_size;
      ring_steady <= (ring_size_prev == i_ring_size) && (i_ring_size[RING_BLOCK_W-1:0] == '0);
      ring_base_prev <= i_ring_base;
      ring_base_steady <= (ring_base_prev == i_ring_base);
    end
  end

  a_ring_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !settling && !error_r |-> used_now <= i_ring_size - RING_W'(WORD_BYTES))
  else $error("pcp_dma_writer: ring space overrun");

  a_restart_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_now |-> !b_done_r)
  else $error("pcp_dma_writer: restart with a response still to be taken");

  a_room_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_plain_valid |-> used_now == used_now_plain &&
      fits_coinc_first == (used_now_plain <= limit_coinc_r) &&
      fits_coinc_second == (used_now_plain <= limit_coinc_next_r) &&
      fits_other_first == (used_now_plain <= limit_other_r) &&
      fits_other_second == (used_now_plain <= limit_other_next_r))
  else $error("pcp_dma_writer: room differs from its plain form");

  a_fill_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_steady |=> fill == ring_distance(
      $past(wr_ptr_r), $past(i_rd_ptr), $past(i_ring_size)
  ))
  else $error("pcp_dma_writer: FILL differs from its plain form");

  a_wr_ptr_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_done_r && !start && ring_steady |-> wr_ptr_nxt ==
      ring_add(
      wr_ptr_r, RING_W'({b_len_r, 4'h0}) + RING_W'(BEAT_BYTES), i_ring_size
  ))
  else $error("pcp_dma_writer: WR_PTR step differs from its plain form");

  a_issue_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ring_steady && ring_base_steady && $stable(
      i_ring_base
  ) |-> awaddr_nxt == i_ring_base + {32'd0, issue_off_r} && issue_off_nxt == ring_add(
      issue_off_r, RING_W'({issue_beats, 4'h0}), i_ring_size
  ))
  else $error("pcp_dma_writer: burst address differs from its plain form");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axi_awvalid && !o_axi_wvalid &&
                   !o_axi_bready && !o_word_ready)
  else $error("pcp_dma_writer: AXI valid or ready during reset");

`endif

endmodule
