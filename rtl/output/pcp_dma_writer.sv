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

  localparam int ROOM_W = 12;
  localparam int HALF_W = RING_W / 2;
  localparam int RING_BLOCK_W = $clog2(BURST_BYTES);

  // state
  logic active_r, active_nxt;
  logic [1:0] settle_r, settle_nxt;
  logic error_r, error_nxt;
  logic restart_req_r, restart_req_nxt;
  logic restart_marker_r, restart_marker_nxt;
  logic loss_pending_r, loss_pending_nxt;
  logic marker_phase_r, marker_phase_nxt;
  logic [RING_W-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [RING_W-1:0] wr_wrap_r, wr_wrap_nxt;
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
  logic [RING_W-1:0] limit_coinc_r;
  logic [RING_W-1:0] limit_coinc_next_r;
  logic [RING_W-1:0] limit_other_r;
  logic [RING_W-1:0] limit_other_next_r;
  logic [LOSS_COUNTS-1:0][31:0] since_r, since_nxt;
  logic [LOSS_COUNTS-1:0][31:0] since_now;
  logic [LOSS_COUNTS-1:0][31:0] returned_pack_r;
  logic [LOSS_COUNTS-1:0][31:0] returned_burst_r;
  logic [LOSS_COUNTS-1:0][31:0] returned_r, returned_nxt;
  logic [RING_BLOCK_W-4:0] block_word_r, block_word_nxt;
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] lost_r;
  logic [LOSS_COUNTS-1:0][31:0] dropped;
  logic [LOST_W-1:0] acked_add;
  logic [31:0] acked_words;

  // between the packing and the bursts
  logic beat_push;
  ring_beat_t beat_push_data;
  logic beat_full;
  logic emit_first;
  logic emit_last;
  logic [1:0] accepted;
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] pack_lost;
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] burst_lost;
  logic [LOSS_COUNTS-1:0][31:0] pack_returned;
  logic [LOSS_COUNTS-1:0][31:0] burst_returned;
  logic half_valid;
  logic in_empty;
  logic flush;
  logic b_error;
  logic b_done;
  logic [BURST_LEN_W-1:0] b_len;
  logic [LOST_W-1:0] b_words;
  logic burst_quiet;
  logic [BURST_LEN_W-1:0] awlen;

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
  logic [1:0] fits_coinc;
  logic [1:0] fits_other;

  function automatic logic room_fits(logic near, logic negative, logic signed [ROOM_W-1:0] low,
                                     logic signed [ROOM_W-1:0] limit);
    return near ? (low <= limit) : negative;
  endfunction

  assign pending_bytes = ROOM_W'({3'(accepted_prev_r) + 3'(accepted_prev2_r), 3'b000});
  assign excess_near = (excess_high_zeros && excess[HALF_W-1:ROOM_W-1] == '0) ||
      (excess_high_ones && excess[HALF_W-1:ROOM_W-1] == '1);
  assign excess_low = excess[ROOM_W-1:0];
  assign fits_coinc[0] = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(0) - pending_bytes
  );
  assign fits_coinc[1] = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(-WORD_BYTES) - pending_bytes
  );
  assign fits_other[0] = room_fits(
      excess_near, excess[RING_W], excess_low, ROOM_W'(LIMIT_COINC - LIMIT_OTHER) - pending_bytes
  );
  assign fits_other[1] = room_fits(
      excess_near,
      excess[RING_W],
      excess_low,
      ROOM_W'(LIMIT_COINC - LIMIT_OTHER - WORD_BYTES) - pending_bytes
  );

  // admission and packing
  pcp_dma_pack u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_words         (i_words),
      .i_word_valid    (i_word_valid),
      .o_word_ready    (o_word_ready),
      .i_active        (active_r),
      .i_error         (error_r),
      .i_settling      (settling),
      .i_marker_phase  (marker_phase_r),
      .i_loss_pending  (loss_pending_r),
      .i_restart_marker(restart_marker_r),
      .i_since         (since_now),
      .i_block_tail    (block_word_r[RING_BLOCK_W-4:1] == '1),
      .i_fits_coinc    (fits_coinc),
      .i_fits_other    (fits_other),
      .i_flush_timeout (flush_timeout_r),
      .o_beat_push     (beat_push),
      .o_beat          (beat_push_data),
      .i_beat_full     (beat_full),
      .o_emit_first    (emit_first),
      .o_emit_last     (emit_last),
      .o_accepted      (accepted),
      .o_lost          (pack_lost),
      .o_returned      (pack_returned),
      .o_half_valid    (half_valid),
      .o_in_empty      (in_empty),
      .o_flush         (flush)
  );

  // bursts
  logic drained;
  logic start;
  logic restart_now;

  pcp_dma_burst u_burst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_push     (beat_push),
      .i_beat          (beat_push_data),
      .o_beat_full     (beat_full),
      .i_error         (error_r),
      .i_settling      (settling),
      .i_flush         (flush),
      .i_start         (start),
      .i_restart       (restart_now),
      .i_restart_offset(wr_ptr_r),
      .i_ring_size     (ring_size_r),
      .i_ring_base     (ring_base_r),
      .i_ring_base_up  (ring_base_up_r),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wlast     (o_axi_wlast),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .i_axi_bresp     (i_axi_bresp),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .o_b_error       (b_error),
      .o_done          (b_done),
      .o_done_len      (b_len),
      .o_done_words    (b_words),
      .o_lost          (burst_lost),
      .o_returned      (burst_returned),
      .o_quiet         (burst_quiet)
  );

  // losses by class
  logic [LOSS_COUNTS-1:0][LOST_W-1:0] lost;

  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      lost[cause] = pack_lost[cause] + burst_lost[cause];
    end
  end

  // The losses of a clock come late, so since_r takes them from lost_r a
  // clock later and the loss marker reads since_r with lost_r added. Each
  // count is cleared by the marker word that carries it. The counts of a lost
  // marker come back through the returned registers, which are clear by the
  // time the next marker is due, as a restart waits for every response and
  // then settles for two clocks. The two sources are registered apart and
  // summed a clock later, because their sum in the clock of the return would
  // follow the late error decision with a carry chain.
  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      since_now[cause] = since_r[cause] + 32'(lost_r[cause]);
      since_nxt[cause] = since_r[cause] + 32'(lost_r[cause]) + returned_r[cause];
      returned_nxt[cause] = returned_pack_r[cause] + returned_burst_r[cause];
    end
    if (emit_first) begin
      since_nxt[LOSS_COUNT_PROMPT]  = '0;
      since_nxt[LOSS_COUNT_DELAYED] = '0;
    end
    if (emit_last) begin
      since_nxt[LOSS_COUNT_OTHER] = '0;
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

  assign acked_add = b_done ? b_words : '0;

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
  assign wr_step = RING_W'({b_len, 4'h0}) + RING_W'(BEAT_BYTES);
  assign wr_carry = ({1'b0, wr_ptr_r[RING_BLOCK_W-1:4]} + {1'b0, b_len} + 5'd1) > 5'd15;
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

  // word position in the block
  // The words of a clock come late, so they select one of the positions
  // summed from the register.
  logic [RING_BLOCK_W-4:0] block_word_one;
  logic [RING_BLOCK_W-4:0] block_word_two;

  assign block_word_one = block_word_r + 1'b1;
  assign block_word_two = block_word_r + (RING_BLOCK_W - 3)'(2);

  // control
  assign drained = burst_quiet && !half_valid && in_empty && !marker_phase_r && !b_done;
  assign start = i_enable && !active_r && drained;
  assign restart_now = error_r && restart_req_r && burst_quiet && !half_valid;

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
    end else if (emit_last || error_r) begin
      marker_phase_nxt = 1'b0;
    end
    // while an offset rests, its companions follow the ring size and the limit
    wr_ptr_nxt  = wr_ptr_r;
    wr_wrap_nxt = wr_ptr_r + ring_size_r;
    if (b_done) begin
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
    accepted_nxt = accepted;
    accepted_prev_nxt = accepted_prev_r;
    block_word_nxt = accepted[1] ? block_word_two : accepted[0] ? block_word_one : block_word_r;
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
      block_word_nxt = wr_ptr_r[RING_BLOCK_W-1:3];
    end
    if (start) begin
      active_nxt = 1'b1;
      settle_nxt = 2'b01;
      wr_ptr_nxt = '0;
      wr_wrap_nxt = ring_size_r;
      accept_base_nxt = '0;
      accepted_nxt = '0;
      accepted_prev_nxt = '0;
      block_word_nxt = '0;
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
      wr_ptr_r <= '0;
      wr_wrap_r <= '0;
      accept_base_r <= '0;
      excess_direct_r <= '0;
      excess_wrap_r <= '0;
      accepted_prev_r <= '0;
      accepted_prev2_r <= '0;
      since_r <= '0;
      lost_r <= '0;
      returned_pack_r <= '0;
      returned_burst_r <= '0;
      returned_r <= '0;
      block_word_r <= '0;
    end else begin
      active_r <= active_nxt;
      settle_r <= settle_nxt;
      error_r <= error_nxt;
      restart_req_r <= restart_req_nxt;
      restart_marker_r <= restart_marker_nxt;
      loss_pending_r <= loss_pending_nxt;
      marker_phase_r <= marker_phase_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      wr_wrap_r <= wr_wrap_nxt;
      accept_base_r <= accept_base_nxt;
      excess_direct_r <= excess_direct_nxt;
      excess_wrap_r <= excess_wrap_nxt;
      accepted_prev_r <= accepted_nxt;
      accepted_prev2_r <= accepted_prev_nxt;
      since_r <= since_nxt;
      lost_r <= lost;
      returned_pack_r <= pack_returned;
      returned_burst_r <= burst_returned;
      returned_r <= returned_nxt;
      block_word_r <= block_word_nxt;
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
  assign o_axi_awlen = 8'(awlen);
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awqos = '0;
  assign o_axi_wstrb = '1;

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

  logic [31:0] wr_ptr_prev;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_prev <= '0;
    end else begin
      wr_ptr_prev <= wr_ptr_r;
    end
  end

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
    end else begin
      accept_off_plain <= ring_add(accept_off_plain, RING_W'({accepted, 3'b000}), i_ring_size);
      if (restart_now) accept_off_plain <= wr_ptr_r;
      if (start) accept_off_plain <= '0;
      used_plain <= ring_distance(accept_off_plain, i_rd_ptr, i_ring_size);
      accepted_plain <= accepted;
      ring_size_prev <= i_ring_size;
      ring_steady <= (ring_size_prev == i_ring_size) && (i_ring_size[RING_BLOCK_W-1:0] == '0);
    end
  end

  a_ring_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !settling && !error_r |-> used_now <= i_ring_size - RING_W'(WORD_BYTES))
  else $error("pcp_dma_writer: ring space overrun");

  a_restart_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_now |-> !b_done)
  else $error("pcp_dma_writer: restart with a response still to be taken");

  a_room_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_plain_valid |-> used_now == used_now_plain &&
      fits_coinc[0] == (used_now_plain <= limit_coinc_r) &&
      fits_coinc[1] == (used_now_plain <= limit_coinc_next_r) &&
      fits_other[0] == (used_now_plain <= limit_other_r) &&
      fits_other[1] == (used_now_plain <= limit_other_next_r))
  else $error("pcp_dma_writer: room differs from its plain form");

  // FILL is defined only while RD_PTR is below RING_SIZE
  a_fill_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && ring_steady && (i_rd_ptr < i_ring_size) |=> fill == ring_distance(
      $past(wr_ptr_r), $past(i_rd_ptr), $past(i_ring_size)
  ))
  else $error("pcp_dma_writer: FILL differs from its plain form");

  a_wr_ptr_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_done && !start && ring_steady |-> wr_ptr_nxt ==
      ring_add(
      wr_ptr_r, RING_W'({b_len, 4'h0}) + RING_W'(BEAT_BYTES), i_ring_size
  ))
  else $error("pcp_dma_writer: WR_PTR step differs from its plain form");

  a_marker_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_first || emit_last |-> returned_r == '0 && returned_pack_r == '0 &&
      returned_burst_r == '0 && pack_returned == '0 && burst_returned == '0)
  else $error("pcp_dma_writer: loss marker written before the counts of a lost one came back");

  a_block_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !error_r |-> block_word_r[0] == half_valid &&
      block_word_r == accept_off_plain[RING_BLOCK_W-1:3])
  else $error("pcp_dma_writer: word position in the block differs from the accept offset");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axi_awvalid && !o_axi_wvalid &&
                   !o_axi_bready && !o_word_ready)
  else $error("pcp_dma_writer: AXI valid or ready during reset");

`endif

endmodule
