module pcp_dma_burst
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_beat_push,
    input  ring_beat_t i_beat,
    output logic       o_beat_full,

    input logic                         i_error,
    input logic                         i_settling,
    input logic                         i_flush,
    input logic                         i_start,
    input logic                         i_restart,
    input logic [           RING_W-1:0] i_restart_offset,
    input logic [           RING_W-1:0] i_ring_size,
    input logic [       AXI_ADDR_W-1:0] i_ring_base,
    input logic [AXI_ADDR_W-RING_W-1:0] i_ring_base_up,

    output logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [BURST_LEN_W-1:0] o_axi_awlen,
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic [ AXI_DATA_W-1:0] o_axi_wdata,
    output logic                   o_axi_wlast,
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    input  logic [            1:0] i_axi_bresp,
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,

    output logic                               o_b_error,
    output logic                               o_done,
    output logic [BURST_LEN_W-1:0]             o_done_len,
    output logic [     LOST_W-1:0]             o_done_words,
    output logic [LOSS_COUNTS-1:0][LOST_W-1:0] o_lost,
    output logic [LOSS_COUNTS-1:0][      31:0] o_returned,
    output logic                               o_quiet
);

  localparam int RING_BLOCK_W = $clog2(BURST_BYTES);

  logic [RING_W-1:0] issue_off_r, issue_off_nxt;
  logic [RING_W:0] issue_low_r;
  logic [RING_W-RING_BLOCK_W-1:0] issue_block_up_r;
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
  logic b_done_r;
  logic [BURST_LEN_W-1:0] b_len_r;
  logic [LOST_W-1:0] b_words_r;

  // fifo ports
  ring_beat_t beat_head;
  logic beat_pop;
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

  // the data and the word classes are kept apart, because one array of both
  // would exceed the largest register array that synthesis builds
  pcp_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_beat_push),
      .i_data (i_beat.data),
      .o_full (o_beat_full),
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
      .i_push (i_beat_push),
      .i_data (i_beat.classes),
      .o_full (class_full),
      .i_pop  (beat_pop),
      .o_data (beat_head.classes),
      .o_empty(class_empty),
      .o_count(class_count)
  );

  // burst issue
  logic [BEAT_COUNT_W-1:0] unclaimed;
  logic [4:0] burst_limit;
  logic full_burst;
  logic issue;
  logic [4:0] issue_beats;
  logic issue_end;
  logic [RING_W-1:0] issue_next_block;
  logic [RING_W-1:0] issue_in_block;
  logic aw_fire;

  assign unclaimed = beat_count - claimed_r;
  assign burst_limit = 5'd16 - {1'b0, issue_off_r[7:4]};
  assign full_burst = {1'b0, unclaimed} >= {{(BEAT_COUNT_W - 4) {1'b0}}, burst_limit};
  assign issue = !awvalid_r && (outstanding_r < OUTSTANDING_W'(MAX_OUTSTANDING)) && !i_error &&
      !o_b_error && !i_settling && (full_burst || (i_flush && unclaimed != '0));
  assign issue_beats = full_burst ? burst_limit : 5'(unclaimed);
  // A full burst ends on the next block boundary and a flushed one inside its
  // block, so neither needs an adder after the beat count. issue_block_up_r
  // holds the next block a clock late, as the offset never moves in the clock
  // before an issue.
  assign issue_end = issue_block_up_r == i_ring_size[RING_W-1:RING_BLOCK_W];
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
        issue_low_r[RING_W] ? i_ring_base_up : i_ring_base[AXI_ADDR_W-1:RING_W],
        issue_low_r[RING_W-1:0]
      };
      awlen_nxt = BURST_LEN_W'(issue_beats - 5'd1);
      issue_off_nxt = full_burst ? issue_next_block : issue_in_block;
    end
    if (i_restart) begin
      issue_off_nxt = i_restart_offset;
    end
    if (i_start) begin
      issue_off_nxt = '0;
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
  logic b_fire;
  logic discard;
  logic [1:0] beat_prompts;
  logic [1:0] beat_delayeds;
  logic [1:0] beat_others;

  assign o_axi_wvalid = !wlen_empty;
  assign o_axi_wdata = beat_head.data;
  assign o_axi_wlast = (w_beat_r == wlen_head);
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign wlen_pop = w_fire && o_axi_wlast;

  // After an error, beats that no burst claims are thrown away once the
  // claimed ones are out. A discard waits out a response clock, so that the
  // marker counts of the two are returned in different clocks.
  assign discard = i_error && (claimed_r == '0) && !beat_empty && !b_fire;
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
  logic b_okay;
  logic b_lost;

  assign o_axi_bready = bready_r;
  assign b_fire = i_axi_bvalid && bready_r;
  assign o_b_error = b_fire && (i_axi_bresp != AXI_RESP_OKAY);
  assign b_okay = b_fire && !o_b_error && !i_error;
  assign b_lost = b_fire && !b_okay;
  assign info_pop = b_fire;

  // loss marker counts
  // The counts of the marker words in each burst are summed as its beats
  // leave, a clock late, and queued until its response. A lost burst or a
  // discarded beat returns them, so the next marker carries them again.
  logic [LOSS_COUNTS-1:0][31:0] beat_marker;
  logic [LOSS_COUNTS-1:0][31:0] popped_marker_r;
  logic [LOSS_COUNTS-1:0][31:0] burst_marker_r;
  logic [LOSS_COUNTS-1:0][31:0] burst_marker_sum;
  logic [LOSS_COUNTS-1:0][31:0] marker_head;
  logic popped_written_r;
  logic popped_last_r;
  logic popped_discard_r;
  logic b_fire_r;
  logic b_lost_r;
  logic marker_push;
  logic marker_full;
  logic marker_empty;
  // fill count not needed, the flags are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUTSTANDING_W-1:0] marker_count_words;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      beat_marker[cause] = marker_count(beat_head.data[WORD_W-1:0], 2'(cause)) |
          marker_count(beat_head.data[2*WORD_W-1:WORD_W], 2'(cause));
      burst_marker_sum[cause] = burst_marker_r[cause] + popped_marker_r[cause];
    end
  end

  assign marker_push = popped_written_r && popped_last_r;

  pcp_fifo #(
      .WIDTH(LOSS_COUNTS * 32),
      .DEPTH(MAX_OUTSTANDING)
  ) u_marker_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (marker_push),
      .i_data (burst_marker_sum),
      .o_full (marker_full),
      .i_pop  (b_fire_r),
      .o_data (marker_head),
      .o_empty(marker_empty),
      .o_count(marker_count_words)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_marker_r <= '0;
      popped_written_r <= 1'b0;
      popped_last_r <= 1'b0;
      popped_discard_r <= 1'b0;
      burst_marker_r <= '0;
      b_fire_r <= 1'b0;
      b_lost_r <= 1'b0;
    end else begin
      popped_marker_r <= beat_marker;
      popped_written_r <= w_fire;
      popped_last_r <= o_axi_wlast;
      popped_discard_r <= discard;
      if (popped_written_r) begin
        burst_marker_r <= popped_last_r ? '0 : burst_marker_sum;
      end
      b_fire_r <= b_fire;
      b_lost_r <= b_lost;
    end
  end

  always_comb begin
    o_returned = '0;
    if (b_lost_r) begin
      o_returned = marker_head;
    end else if (popped_discard_r) begin
      o_returned = popped_marker_r;
    end
  end

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (issue) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (b_fire) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  // words lost after the packing
  always_comb begin
    o_lost = '0;
    if (discard) begin
      o_lost[LOSS_COUNT_PROMPT] += LOST_W'(beat_prompts);
      o_lost[LOSS_COUNT_DELAYED] += LOST_W'(beat_delayeds);
      o_lost[LOSS_COUNT_OTHER] += LOST_W'(beat_others);
    end
    if (b_lost) begin
      o_lost[LOSS_COUNT_PROMPT] += LOST_W'(info_head.prompts);
      o_lost[LOSS_COUNT_DELAYED] += LOST_W'(info_head.delayeds);
      o_lost[LOSS_COUNT_OTHER] += LOST_W'(info_head.others);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_off_r <= '0;
      issue_low_r <= '0;
      issue_block_up_r <= '0;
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
      b_done_r <= 1'b0;
      b_len_r <= '0;
      b_words_r <= '0;
    end else begin
      issue_off_r <= issue_off_nxt;
      issue_low_r <= {1'b0, i_ring_base[RING_W-1:0]} + {1'b0, issue_off_r};
      issue_block_up_r <= issue_off_r[RING_W-1:RING_BLOCK_W] + 1'b1;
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
      b_done_r <= b_okay;
      b_len_r <= info_head.len;
      b_words_r <= LOST_W'(info_head.prompts) + LOST_W'(info_head.delayeds) +
          LOST_W'(info_head.others);
    end
  end

  assign o_axi_awaddr = awaddr_r;
  assign o_axi_awlen = awlen_r;
  assign o_axi_awvalid = awvalid_r;
  assign o_done = b_done_r;
  assign o_done_len = b_len_r;
  assign o_done_words = b_words_r;
  assign o_quiet = (outstanding_r == '0) && !awvalid_r && beat_empty && !b_fire_r &&
      !popped_discard_r;

`ifndef SYNTHESIS

  // words conserved: buffered = written + lost + held
  logic [63:0] pushed_words;
  logic [63:0] written_words;
  logic [63:0] lost_words;
  logic [63:0] fifo_words;
  logic [63:0] flight_words;
  logic [ 1:0] push_words;
  logic [ 1:0] beat_words;

  always_comb begin
    push_words = 2'(i_beat.classes[0] != CLASS_NULL) + 2'(i_beat.classes[1] != CLASS_NULL);
    beat_words = beat_prompts + beat_delayeds + beat_others;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_words <= '0;
      written_words <= '0;
      lost_words <= '0;
      fifo_words <= '0;
      flight_words <= '0;
    end else begin
      pushed_words <= pushed_words + (i_beat_push ? 64'(push_words) : 64'd0);
      written_words <= written_words + (b_okay ? 64'(info_head.prompts) +
          64'(info_head.delayeds) + 64'(info_head.others) : 64'd0);
      lost_words <= lost_words + 64'(o_lost[0]) + 64'(o_lost[1]) + 64'(o_lost[2]);
      fifo_words <= fifo_words + (i_beat_push ? 64'(push_words) : 64'd0) -
          (beat_pop ? 64'(beat_words) : 64'd0);
      flight_words <= flight_words + (w_fire ? 64'(beat_words) : 64'd0) -
          (b_fire ? 64'(info_head.prompts) + 64'(info_head.delayeds) +
           64'(info_head.others) : 64'd0);
    end
  end

  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pushed_words == written_words + lost_words + fifo_words + flight_words)
  else $error("pcp_dma_burst: words not conserved");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("pcp_dma_burst: AW changed while waiting");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("pcp_dma_burst: W changed while waiting");

  a_no_256_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> ({1'b0, o_axi_awaddr[7:4]} + {1'b0, awlen_r}) <= 5'd15)
  else $error("pcp_dma_burst: burst crosses a 256-byte boundary");

  a_fifo_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wlen_push && wlen_full) && !(info_push && info_full) && !(i_beat_push && o_beat_full))
  else $error("pcp_dma_burst: push into a full queue");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("pcp_dma_burst: more than MAX_OUTSTANDING bursts");

  a_claimed_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed_r <= beat_count)
  else $error("pcp_dma_burst: burst claims more beats than are buffered");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> !beat_empty)
  else $error("pcp_dma_burst: write data without a buffered beat");

  a_marker_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(marker_push && marker_full) && !(b_fire_r && marker_empty))
  else $error("pcp_dma_burst: marker count queue out of step with the bursts");

  // the lanes of a beat are or-ed, as no beat holds two marker words of one class
  logic [LOSS_COUNTS-1:0] marker_both_lanes;

  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      marker_both_lanes[cause] = (marker_count(beat_head.data[WORD_W-1:0], 2'(cause)) != '0) &&
          (marker_count(beat_head.data[2*WORD_W-1:WORD_W], 2'(cause)) != '0);
    end
  end

  a_marker_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_pop |-> marker_both_lanes == '0)
  else $error("pcp_dma_burst: two marker words of one class in a beat");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> !info_empty)
  else $error("pcp_dma_burst: write response before the last beat of its burst");

  // the ring copies lag the writer's ports by a clock, so a steady setting is
  // one that held over the last two clocks
  logic [RING_W-1:0] ring_size_prev;
  logic [AXI_ADDR_W-1:0] ring_base_prev;
  logic ring_prev_valid;
  logic ring_steady;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_size_prev  <= '0;
      ring_base_prev  <= '0;
      ring_prev_valid <= 1'b0;
    end else begin
      ring_size_prev  <= i_ring_size;
      ring_base_prev  <= i_ring_base;
      ring_prev_valid <= 1'b1;
    end
  end

  assign ring_steady = ring_prev_valid && (ring_size_prev == i_ring_size) &&
      (ring_base_prev == i_ring_base) && (i_ring_size[RING_BLOCK_W-1:0] == '0);

  a_issue_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ring_steady |-> awaddr_nxt == i_ring_base + {32'd0, issue_off_r} &&
      issue_off_nxt == ring_add(
      issue_off_r, RING_W'({issue_beats, 4'h0}), i_ring_size
  ))
  else $error("pcp_dma_burst: burst address differs from its plain form");
`endif

endmodule
