module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  window_out_t                                    i_in,
    input  logic                                           i_in_valid,
    output logic                                           o_in_taken,
    output anchor_t                                        o_anchor,
    output logic                                           o_anchor_push,
    input  logic                                           i_anchor_full,
    output token_t                                         o_token,
    output logic                                           o_token_push,
    input  logic                                           i_token_full,
    input  time_t                                          i_proven,
    output line_entry_t                                    o_line        [2][LINE_DEPTH],
    output logic        [             1:0][LINE_DEPTH-1:0] o_line_valid,
    output logic        [             1:0][    LINE_W-1:0] o_line_head,
    input  logic        [             1:0][LINE_DEPTH-1:0] i_release,
    input  logic        [             1:0]                 i_close_all,
    output logic        [LINE_COUNT_W-1:0]                 o_closed_count,
    output logic        [LINE_COUNT_W-1:0]                 o_delay_full
);

  line_entry_t line_r  [2][LINE_DEPTH];
  line_entry_t line_nxt[2][LINE_DEPTH];
  logic [1:0][LINE_DEPTH-1:0] valid_r, valid_nxt;
  logic [1:0][LINE_W-1:0] head_r, head_nxt;
  logic [1:0][LINE_W-1:0] tail_r, tail_nxt;
  logic [1:0][LINE_W:0] used_r, used_nxt;
  logic [POS_W-1:0] anchors_r, anchors_nxt;
  logic [31:0] delay_full_r, delay_full_nxt;

  logic [1:0][LINE_DEPTH-1:0] candidate;
  logic [1:0][LINE_DEPTH-1:0] dropped;
  logic [1:0][LINE_DEPTH-1:0] contained;
  logic [LINE_W-1:0] list[2][OPEN_MAX];
  logic [1:0][LINE_W:0] listed;
  logic [LINE_COUNT_W-1:0] dropped_count;
  logic [1:0][LINE_DEPTH-1:0] passed;
  logic [1:0][LINE_DEPTH-1:0] still_open;
  logic [1:0][LINE_DEPTH-1:0] passing;
  logic [SUM_W-1:0] sum[2][LINE_DEPTH];
  logic [LINE_COUNT_W-1:0] open_count;
  logic [LINE_COUNT_W-1:0] live_count;
  logic [1:0] free_head;
  logic [1:0] line_best_found;
  logic [SEQ_W-1:0] line_best_seq[2];
  logic [SUM_W-1:0] line_best_sum[2];
  logic live_best_valid;
  logic [SEQ_W-1:0] live_best_seq;
  logic is_single;
  logic tag;
  logic full;
  logic advance;
  logic [LINE_W-1:0] slot;

  assign is_single = i_in_valid && i_in.single;
  assign tag = i_in.info.tag;

  // windows that contain the live single, and windows it has passed
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        time_t diff;
        logic  ahead;
        logic  over;
        diff = i_in.info.stamp - line_r[l][j].info.start;
        ahead = diff[TIME_W-1];
        over = !ahead && ((diff[TIME_W-1:WINDOW_W] != '0)
            || (diff[WINDOW_W-1:0] > line_r[l][j].info.window));
        candidate[l][j] = is_single && valid_r[l][j] && !line_r[l][j].closed && !ahead && !over;
        passed[l][j] = is_single && over;
        sum[l][j] = {1'b0, line_r[l][j].info.energy} + {1'b0, i_in.info.energy};
      end
    end
  end

  // candidates of each line in opener order; one epoch per line keeps them at
  // OPEN_MAX or fewer, so only the two lines together can exceed it
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      listed[l] = '0;
      for (int n = 0; n < OPEN_MAX; n++) list[l][n] = '0;
      for (int k = 0; k < LINE_DEPTH; k++) begin
        logic [LINE_W-1:0] j;
        j = head_r[l] + LINE_W'(k);
        if (candidate[l][j] && listed[l] < (LINE_W + 1)'(OPEN_MAX)) begin
          list[l][listed[l][OPEN_W-1:0]] = j;
          listed[l] = listed[l] + 1'b1;
        end
      end
    end
  end

  // past OPEN_MAX windows, the ones that start latest are closed; only the
  // start and the opener order of an entry are read here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    dropped = '0;
    for (int l = 0; l < 2; l++) begin
      for (int n = 0; n < OPEN_MAX; n++) begin
        logic [LINE_W:0] rank;
        line_entry_t own;
        own  = line_r[l][list[l][n]];
        rank = (LINE_W + 1)'(n);
        for (int m = 0; m < OPEN_MAX; m++) begin
          line_entry_t other;
          logic earlier;
          other = line_r[1-l][list[1-l][m]];
          earlier = time_before(other.info.start, own.info.start) ||
              (other.info.start == own.info.start && seq_before(other.info.seq, own.info.seq));
          if ((LINE_W + 1)'(m) < listed[1-l] && earlier) rank = rank + 1'b1;
        end
        if ((LINE_W + 1)'(n) < listed[l] && rank >= (LINE_W + 1)'(OPEN_MAX)) begin
          dropped[l][list[l][n]] = 1'b1;
        end
      end
    end
    for (int l = 0; l < 2; l++) begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        contained[l][j] = candidate[l][j] && !dropped[l][j];
        still_open[l][j] = valid_r[l][j] && !line_r[l][j].closed && !passed[l][j] && !dropped[l][j];
        passing[l][j] = contained[l][j] && line_r[l][j].info.pass[i_in.info.sector];
      end
    end
    open_count = LINE_COUNT_W'(line_count(still_open[0])) +
        LINE_COUNT_W'(line_count(still_open[1]));
    live_count = LINE_COUNT_W'(line_count(contained[0])) + LINE_COUNT_W'(line_count(contained[1]));
    dropped_count = LINE_COUNT_W'(line_count(dropped[0])) + LINE_COUNT_W'(line_count(dropped[1]));
  end
  // verilator lint_on UNUSEDSIGNAL

  // best window for the live single, earliest opener on a tie
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      line_best_found[l] = 1'b0;
      line_best_seq[l]   = '0;
      line_best_sum[l]   = '0;
      for (int k = 0; k < LINE_DEPTH; k++) begin
        logic [LINE_W-1:0] j;
        j = head_r[l] + LINE_W'(k);
        if (passing[l][j] && (!line_best_found[l] || sum[l][j] > line_best_sum[l])) begin
          line_best_found[l] = 1'b1;
          line_best_seq[l]   = line_r[l][j].info.seq;
          line_best_sum[l]   = sum[l][j];
        end
      end
    end
    live_best_valid = |line_best_found;
    live_best_seq   = line_best_seq[0];
    if (line_best_found[1]) begin
      if (!line_best_found[0] || line_best_sum[1] > line_best_sum[0]
          || (line_best_sum[1] == line_best_sum[0]
              && seq_before(
              line_best_seq[1], line_best_seq[0]
          ))) begin
        live_best_seq = line_best_seq[1];
      end
    end
  end

  assign full = open_count >= LINE_COUNT_W'(DELAY_LINE_DEPTH);
  assign slot = tail_r[tag];
  assign advance = i_in_valid && (i_in.single
      ? (!i_anchor_full && (full || used_r[tag] != (LINE_W + 1)'(LINE_DEPTH)))
      : !i_token_full);

  // a head window is freed once no later single can fall in it and its pairs are out
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      line_entry_t head_entry;
      time_t window_end;
      head_entry = line_r[l][head_r[l]];
      window_end = head_entry.info.start + time_t'(head_entry.info.window);
      free_head[l] = valid_r[l][head_r[l]] && (head_entry.refs == '0)
          && (head_entry.closed || time_at_or_before(window_end, i_proven));
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    line_nxt = line_r;
    valid_nxt = valid_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    used_nxt = used_r;
    anchors_nxt = anchors_r;
    delay_full_nxt = delay_full_r;
    o_delay_full = '0;
    o_closed_count = '0;
    o_anchor = '0;
    o_anchor_push = 1'b0;
    o_token = '0;
    o_token_push = 1'b0;

    for (int l = 0; l < 2; l++) begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        if (i_release[l][j]) line_nxt[l][j].refs = line_nxt[l][j].refs - 1'b1;
      end
      if (free_head[l]) begin
        valid_nxt[l][head_r[l]] = 1'b0;
        head_nxt[l] = head_r[l] + 1'b1;
        used_nxt[l] = used_nxt[l] - 1'b1;
      end
    end

    if (advance && i_in.single) begin
      for (int l = 0; l < 2; l++) begin
        for (int j = 0; j < LINE_DEPTH; j++) begin
          if (passed[l][j] || dropped[l][j]) line_nxt[l][j].closed = 1'b1;
          if (contained[l][j]) begin
            line_nxt[l][j].mult = mult_inc(line_nxt[l][j].mult);
            line_nxt[l][j].refs = line_nxt[l][j].refs + 1'b1;
            if (passing[l][j] && (!line_r[l][j].best_valid || sum[l][j] > line_r[l][j].best_sum)) begin
              line_nxt[l][j].best_valid = 1'b1;
              line_nxt[l][j].best_seq   = i_in.info.seq;
              line_nxt[l][j].best_sum   = sum[l][j];
            end
          end
        end
      end
      delay_full_nxt = delay_full_r + 32'(dropped_count) + 32'(full);
      o_delay_full   = dropped_count + LINE_COUNT_W'(full);
      if (!full) begin
        line_nxt[tag][slot] = '0;
        line_nxt[tag][slot].info = i_in.info;
        valid_nxt[tag][slot] = 1'b1;
        tail_nxt[tag] = tail_r[tag] + 1'b1;
        used_nxt[tag] = used_nxt[tag] + 1'b1;
      end
      o_anchor.info = i_in.info;
      o_anchor.decide = i_in.decide;
      o_anchor.slot = i_in.slot;
      o_anchor.partners = i_in.partners;
      o_anchor.windows = contained;
      o_anchor.live_mult = (live_count > LINE_COUNT_W'({MULT_W{1'b1}})) ? '1 : MULT_W'(live_count);
      o_anchor.live_best_valid = live_best_valid;
      o_anchor.live_best_seq = live_best_seq;
      o_anchor_push = 1'b1;
      anchors_nxt = anchors_r + 1'b1;
    end else if (advance) begin
      o_token.item = i_in.item;
      o_token.pos  = anchors_r;
      if (i_in.item.kind == ITEM_TIME_MARK) begin
        o_token.window_full = i_in.window_full;
        o_token.delay_full = delay_full_r;
        delay_full_nxt = '0;
      end
      o_token_push = 1'b1;
    end

    // ahead close of a line that the epoch hold gives up on
    for (int l = 0; l < 2; l++) begin
      if (i_close_all[l]) begin
        for (int j = 0; j < LINE_DEPTH; j++) begin
          if (valid_r[l][j] && !line_nxt[l][j].closed) begin
            line_nxt[l][j].closed = 1'b1;
            o_closed_count = o_closed_count + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      used_r <= '0;
      anchors_r <= '0;
      delay_full_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      used_r <= used_nxt;
      anchors_r <= anchors_nxt;
      delay_full_r <= delay_full_nxt;
    end
  end

  // entry data is qualified by valid_r
  always_ff @(posedge i_clk) begin
    line_r <= line_nxt;
  end

  assign o_in_taken = advance;
  assign o_line = line_r;
  assign o_line_valid = valid_r;
  assign o_line_head = head_r;

`ifndef SYNTHESIS
  // one epoch per line keeps at most OPEN_MAX windows around a live single
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_single |-> line_count(
      candidate[0]
  ) <= (LINE_W + 1)'(OPEN_MAX) && line_count(
      candidate[1]
  ) <= (LINE_W + 1)'(OPEN_MAX));

  // a live single pairs with at most OPEN_MAX windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_count <= LINE_COUNT_W'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~valid_r) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_anchor_push |-> !i_anchor_full);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token_push |-> !i_token_full);
`endif

endmodule
