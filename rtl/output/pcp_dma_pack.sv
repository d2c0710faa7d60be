module pcp_dma_pack
  import pcp_pkg::*;
  import pcp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [1:0][WORD_W-1:0] i_words,
    input  logic [1:0]             i_word_valid,
    output logic                   o_word_ready,

    input logic                         i_active,
    input logic                         i_error,
    input logic                         i_settling,
    input logic                         i_marker_phase,
    input logic                         i_loss_pending,
    input logic                         i_restart_marker,
    input logic [LOSS_COUNTS-1:0][31:0] i_since,
    input logic                         i_block_tail,
    input logic [            1:0]       i_fits_coinc,
    input logic [            1:0]       i_fits_other,
    input logic [           31:0]       i_flush_timeout,

    output logic       o_beat_push,
    output ring_beat_t o_beat,
    input  logic       i_beat_full,

    output logic                               o_emit_first,
    output logic                               o_emit_last,
    output logic [            1:0]             o_accepted,
    output logic [LOSS_COUNTS-1:0][LOST_W-1:0] o_lost,
    output logic [LOSS_COUNTS-1:0][      31:0] o_returned,
    output logic                               o_half_valid,
    output logic                               o_in_empty,
    output logic                               o_flush
);

  localparam int IN_COUNT_W = $clog2(IN_FIFO_DEPTH + 1);
  localparam logic [WORD_W-1:0] NULL_WORD = '0;

  logic lane0_done_r, lane0_done_nxt;
  logic half_valid_r, half_valid_nxt;
  logic [WORD_W-1:0] half_word_r, half_word_nxt;
  word_class_e half_class_r, half_class_nxt;
  logic [31:0] idle_count_r, idle_count_nxt;

  // input pairs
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

  assign o_word_ready = i_active && !in_full;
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

  // admission
  logic [1:0][WORD_W-1:0] lane_word;
  logic [1:0] lane_valid;
  word_class_e [1:0] lane_class;
  logic [1:0] lane_coinc;
  logic [1:0] take;
  logic [1:0] drop;
  logic accept_first;
  logic marker_due;
  logic block_pad;

  always_comb begin
    lane_word[0]  = lane0_done_r ? in_head.word1 : in_head.word0;
    lane_word[1]  = in_head.word1;
    lane_valid[0] = !in_empty;
    lane_valid[1] = !in_empty && !lane0_done_r && in_head.valid1;
    for (int lane = 0; lane < 2; lane++) begin
      lane_class[lane] = word_class(word_type_e'(lane_word[lane][WORD_W-1-:4]));
      lane_coinc[lane] = (lane_class[lane] == CLASS_PROMPT) || (lane_class[lane] == CLASS_DELAYED);
    end
    accept_first = lane_valid[0] && (lane_coinc[0] ? i_fits_coinc[0] : i_fits_other[0]);
    marker_due   = i_loss_pending && (i_restart_marker || accept_first);
  end

  always_comb begin
    take = '0;
    drop = '0;
    o_emit_first = 1'b0;
    o_emit_last = 1'b0;
    block_pad = 1'b0;
    if (i_error) begin
      drop = lane_valid;
    end else if (i_marker_phase) begin
      o_emit_last = i_fits_other[0] && !i_beat_full;
    end else if (!i_settling) begin
      if (marker_due) begin
        // A marker that would start in the last beat of a block is put after
        // NULL words up to the block end, as bursts are cut at block ends.
        if (i_block_tail) begin
          block_pad = (half_valid_r ? i_fits_other[0] : i_fits_other[1]) && !i_beat_full;
        end else begin
          o_emit_first = i_fits_other[1] && !i_beat_full;
        end
      end else if (lane_valid[0]) begin
        if (lane_coinc[0] && !i_fits_coinc[0]) begin
          drop[0] = 1'b1;
        end else if (accept_first && !i_beat_full) begin
          take[0] = 1'b1;
        end

        // a word that follows a drop waits for the marker, unless it is dropped as well
        if (lane_valid[1]) begin
          if (take[0]) begin
            if (lane_coinc[1]) begin
              take[1] = i_fits_coinc[1];
              drop[1] = !i_fits_coinc[1];
            end else begin
              take[1] = i_fits_other[1];
            end
          end else if (drop[0]) begin
            drop[1] = lane_coinc[1] && !i_fits_coinc[0];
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
  logic [1:0] pad_count;

  always_comb begin
    new_word  = lane_word;
    new_class = lane_class;
    new_count = 2'd0;
    if (o_emit_first) begin
      new_word[0] = dma_loss_word(LOSS_DMA_PROMPT, i_since[LOSS_COUNT_PROMPT]);
      new_word[1] = dma_loss_word(LOSS_DMA_DELAYED, i_since[LOSS_COUNT_DELAYED]);
      new_class   = {CLASS_OTHER, CLASS_OTHER};
      new_count   = 2'd2;
    end else if (o_emit_last) begin
      new_word[0] = dma_loss_word(LOSS_DMA_OTHER, i_since[LOSS_COUNT_OTHER]);
      new_class[0] = CLASS_OTHER;
      new_count = 2'd1;
    end else if (take[0]) begin
      new_count = take[1] ? 2'd2 : 2'd1;
    end
  end

  assign flush_due = (idle_count_r >= i_flush_timeout) || (!i_active && in_empty);
  assign pad = (new_count == 2'd0) && half_valid_r && !i_error && !i_marker_phase &&
      flush_due && !i_beat_full;
  assign pad_count = block_pad && !half_valid_r ? 2'd2 : 2'(pad || block_pad);

  // packing into beats
  always_comb begin
    o_beat_push = 1'b0;
    o_beat = '0;
    half_valid_nxt = half_valid_r;
    half_word_nxt = half_word_r;
    half_class_nxt = half_class_r;
    if (pad || block_pad) begin
      o_beat_push = 1'b1;
      o_beat.data = {NULL_WORD, half_valid_r ? half_word_r : NULL_WORD};
      o_beat.classes = {CLASS_NULL, half_valid_r ? half_class_r : CLASS_NULL};
      half_valid_nxt = 1'b0;
    end else if (i_error) begin
      half_valid_nxt = 1'b0;
    end else if (half_valid_r && new_count != 2'd0) begin
      o_beat_push = 1'b1;
      o_beat.data = {new_word[0], half_word_r};
      o_beat.classes = {new_class[0], half_class_r};
      half_valid_nxt = (new_count == 2'd2);
      half_word_nxt = new_word[1];
      half_class_nxt = new_class[1];
    end else if (new_count == 2'd2) begin
      o_beat_push = 1'b1;
      o_beat.data = {new_word[1], new_word[0]};
      o_beat.classes = {new_class[1], new_class[0]};
    end else if (new_count == 2'd1) begin
      half_valid_nxt = 1'b1;
      half_word_nxt  = new_word[0];
      half_class_nxt = new_class[0];
    end
  end

  always_comb begin
    if (new_count != 2'd0) begin
      idle_count_nxt = '0;
    end else if (idle_count_r != '1) begin
      idle_count_nxt = idle_count_r + 32'd1;
    end else begin
      idle_count_nxt = idle_count_r;
    end
  end

  // words lost before the packing
  always_comb begin
    o_lost = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (drop[lane]) begin
        case (lane_class[lane])
          CLASS_PROMPT:  o_lost[LOSS_COUNT_PROMPT] += 1'b1;
          CLASS_DELAYED: o_lost[LOSS_COUNT_DELAYED] += 1'b1;
          default:       o_lost[LOSS_COUNT_OTHER] += 1'b1;
        endcase
      end
    end
    // a marker cut by the error counts its missing last word as well
    if (i_error && i_marker_phase) begin
      o_lost[LOSS_COUNT_OTHER] += 1'b1;
    end
    if (i_error && half_valid_r) begin
      case (half_class_r)
        CLASS_PROMPT:  o_lost[LOSS_COUNT_PROMPT] += 1'b1;
        CLASS_DELAYED: o_lost[LOSS_COUNT_DELAYED] += 1'b1;
        CLASS_OTHER:   o_lost[LOSS_COUNT_OTHER] += 1'b1;
        default:       ;
      endcase
    end
  end

  // a marker word lost from the half register gives its count back
  always_comb begin
    for (int cause = 0; cause < LOSS_COUNTS; cause++) begin
      o_returned[cause] = (i_error && half_valid_r) ? marker_count(half_word_r, 2'(cause)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane0_done_r <= 1'b0;
      half_valid_r <= 1'b0;
      half_word_r  <= '0;
      half_class_r <= CLASS_NULL;
      idle_count_r <= '0;
    end else begin
      lane0_done_r <= lane0_done_nxt;
      half_valid_r <= half_valid_nxt;
      half_word_r  <= half_word_nxt;
      half_class_r <= half_class_nxt;
      idle_count_r <= idle_count_nxt;
    end
  end

  assign o_accepted = new_count + pad_count;
  assign o_half_valid = half_valid_r;
  assign o_in_empty = in_empty;
  // no flush between the words of a marker
  assign o_flush = flush_due && !half_valid_r && !i_marker_phase;

`ifndef SYNTHESIS

  // words conserved: taken and markers = packed + dropped + held
  logic [63:0] taken_words;
  logic [63:0] marker_words;
  logic [63:0] packed_words;
  logic [63:0] lost_words;
  logic [63:0] input_words;
  logic [63:0] half_words;
  logic [ 1:0] pushed_words;
  logic [ 1:0] handled_words;
  logic [ 1:0] beat_words;

  always_comb begin
    pushed_words = in_push ? (i_word_valid[1] ? 2'd2 : 2'd1) : 2'd0;
    handled_words = 2'(take[0]) + 2'(take[1]) + 2'(drop[0]) + 2'(drop[1]);
    beat_words = o_beat_push ? 2'(o_beat.classes[0] != CLASS_NULL) +
        2'(o_beat.classes[1] != CLASS_NULL) : 2'd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_words  <= '0;
      marker_words <= '0;
      packed_words <= '0;
      lost_words   <= '0;
      input_words  <= '0;
      half_words   <= '0;
    end else begin
      taken_words <= taken_words + 64'(pushed_words);
      marker_words <= marker_words + (o_emit_first ? 64'd2 : 64'd0) + (o_emit_last ? 64'd1 : 64'd0) +
          64'(i_error && i_marker_phase);
      packed_words <= packed_words + 64'(beat_words);
      lost_words <= lost_words + 64'(o_lost[0]) + 64'(o_lost[1]) + 64'(o_lost[2]);
      input_words <= input_words + 64'(pushed_words) - 64'(handled_words);
      half_words <= half_words + 64'(new_count) - 64'(beat_words) - 64'(i_error && half_valid_r);
    end
  end

  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_words + marker_words == packed_words + lost_words + input_words + half_words)
  else $error("pcp_dma_pack: words not conserved");

  a_half_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_words == 64'(half_valid_r))
  else $error("pcp_dma_pack: held word count differs from the half register");
`endif

endmodule
