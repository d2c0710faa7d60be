module pcp_coinc_enum
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 32,
    parameter int unsigned SLOT_DEPTH = 32,
    parameter int unsigned LINE_SLOTS = 80,
    localparam int unsigned SLOT_W = $clog2(SLOT_DEPTH),
    localparam int unsigned BUF_CW = $clog2(BUFFER_DEPTH + 1),
    localparam int unsigned BANKS = (LINE_SLOTS + BANK_SLOTS - 1) / BANK_SLOTS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  entry_t                    i_entries     [     LANES],
    input  logic     [     LANES-1:0] i_entry_valid,
    input  seq_t                      i_next,
    output logic                      o_room,
    input  logic     [     TOF_W-1:0] i_slot_start  [SLOT_DEPTH],
    input  crystal_t                  i_slot_crystal[SLOT_DEPTH],
    input  logic                      i_slot_tag    [SLOT_DEPTH],
    input  crystal_t                  i_line_crystal[LINE_SLOTS],
    input  logic     [     TOF_W-1:0] i_line_start  [LINE_SLOTS],
    input  logic     [LINE_SLOTS-1:0] i_line_tag,
    input  logic     [          31:0] i_hold_closed,
    input  logic                      i_queue_room,
    input  logic                      i_queue_busy,
    input  seq_t                      i_queue_head,
    output record_t                   o_records     [     LANES],
    output logic     [     LANES-1:0] o_record_valid,
    output seq_t                      o_done
);

  localparam int BUFFERED_W = $bits(buffered_t);
  // prompt positions, then delayed openers, while a token uses bit 0 and a time
  // mark bits 1 to 3 for its loss reports
  localparam int ITEM_N = PROMPT_N + OPEN_MAX;
  localparam int INDEX_W = $clog2(ITEM_N);
  localparam int BANK_SHIFT = $clog2(BANK_SLOTS);

  logic [1:0] buf_push;
  logic [BUFFERED_W-1:0] buf_in[2];
  logic [1:0] buf_pop;
  logic [BUFFERED_W-1:0] buf_out[2];
  logic [BUF_CW-1:0] buf_count;
  buffered_t head[2];

  logic started_r, started_nxt;
  logic [ITEM_N-1:0] rest_r, rest_nxt;
  logic [31:0] hold_closed_r;
  logic [31:0] reported_r, reported_nxt;

  // picked items
  logic [1:0] sel_valid_r, sel_valid_nxt;
  buffered_t sel_entry_r[2], sel_entry_nxt[2];
  logic [INDEX_W-1:0] sel_index_r[2], sel_index_nxt[2];
  logic sel_report;

  // records after the ring read and the bank read of the delay-line slots
  logic [1:0] read_valid_r;
  record_t read_record_r[2], read_record_nxt[2];
  crystal_t read_crystal_r[2], read_crystal_nxt[2];
  line_data_t read_bank_r[2][BANKS], read_bank_nxt[2][BANKS];

  // partner buffer, prompt partners kept as distances back
  function automatic buffered_t compact(entry_t entry);
    buffered_t word;
    arrival_t  arrival;
    partners_t partners;
    arrival = arrival_t'(entry.body);
    word.kind = entry.kind;
    word.tag = entry.tag;
    word.stamp = entry.stamp;
    word.seq = entry.seq;
    word.body = BUFFER_BODY_W'(entry.body[$bits(token_t)-1:0]);
    if (entry.kind == ITEM_SINGLE) begin
      partners.crystal = arrival.crystal;
      partners.prompt = arrival.prompt;
      partners.prompt_pass = arrival.prompt_pass;
      for (int j = 0; j < PROMPT_N; j++) begin
        partners.prompt_back[j] = BACK_W'(entry.seq - arrival.prompt_seq[j]);
      end
      partners.delayed = arrival.delayed;
      partners.delayed_pass = arrival.delayed_pass;
      partners.delayed_id = arrival.delayed_id;
      partners.live_mult = arrival.live_mult;
      partners.live_best_valid = arrival.live_best_valid;
      partners.live_best = arrival.live_best;
      word.body = BUFFER_BODY_W'(partners);
    end
    return word;
  endfunction

  always_comb begin
    buf_in[0] = compact(i_entry_valid[0] ? i_entries[0] : i_entries[1]);
    buf_in[1] = compact(i_entries[1]);
    buf_push  = {i_entry_valid[0] && i_entry_valid[1], i_entry_valid[0] || i_entry_valid[1]};
  end

  pcp_coinc_fifo2 #(
      .WIDTH(BUFFERED_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_push     (buf_push),
      .i_data     (buf_in),
      .i_pop_count(buf_pop),
      .o_data     (buf_out),
      .o_count    (buf_count)
  );

  assign head[0] = buffered_t'(buf_out[0]);
  assign head[1] = buffered_t'(buf_out[1]);
  assign o_room  = buf_count <= BUF_CW'(BUFFER_DEPTH - 2);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ITEM_N-1:0] items_of(buffered_t entry, logic hold_closed);
    logic [ITEM_N-1:0] items;
    partners_t partners;
    token_t token;
    partners = partners_t'(entry.body);
    token = token_t'(entry.body[$bits(token_t)-1:0]);
    items = '0;
    if (entry.kind == ITEM_SINGLE) begin
      items = {partners.delayed, partners.prompt};
    end else begin
      items[0] = 1'b1;
      if (entry.kind == ITEM_TIME_MARK) begin
        items[1] = token.window_full != '0;
        items[2] = token.delay_full != '0;
        items[3] = hold_closed;
      end
    end
    return items;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The first and second set bits as one-hot masks. Each bit takes the number
  // of set bits below it, saturated at 2, from a prefix scan, so neither pick
  // waits on the other.
  function automatic logic [1:0][ITEM_N-1:0] first_two(logic [ITEM_N-1:0] items);
    logic [ITEM_N-1:0][1:0] below;
    logic [ITEM_N-1:0][1:0] scan;
    logic [1:0][ITEM_N-1:0] picks;
    for (int i = 0; i < ITEM_N; i++) scan[i] = {1'b0, items[i]};
    for (int step = 1; step < ITEM_N; step = step * 2) begin
      for (int i = ITEM_N - 1; i >= step; i--) begin
        scan[i] = (scan[i][1] || scan[i-step][1] || (scan[i][0] && scan[i-step][0])) ? 2'd2
            : scan[i] | scan[i-step];
      end
    end
    below[0] = '0;
    for (int i = 1; i < ITEM_N; i++) below[i] = scan[i-1];
    for (int i = 0; i < ITEM_N; i++) begin
      picks[0][i] = items[i] && below[i] == 2'd0;
      picks[1][i] = items[i] && below[i] == 2'd1;
    end
    return picks;
  endfunction

  function automatic logic [ITEM_N-1:0] first_set(logic [ITEM_N-1:0] items);
    logic [ITEM_N-1:0] any;
    any = items;
    for (int step = 1; step < ITEM_N; step = step * 2) begin
      for (int i = ITEM_N - 1; i >= step; i--) any[i] = any[i] || any[i-step];
    end
    return items & ~{any[ITEM_N-2:0], 1'b0};
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(logic [ITEM_N-1:0] one_hot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < ITEM_N; i++) index = index | ({INDEX_W{one_hot[i]}} & INDEX_W'(i));
    return index;
  endfunction

  // items of an entry, saturated at 3
  function automatic logic [1:0] upto_three(logic [ITEM_N-1:0] items);
    logic [5:0] count;
    count = 6'(ones(16'(items))) + 6'(ones(16'(items >> 16)));
    return (count > 6'd3) ? 2'd3 : count[1:0];
  endfunction

  // Pick up to two items from the two oldest entries. The pops and the entry
  // that each lane takes come from the item counts alone, so the buffer count
  // does not wait on the picks.
  always_comb begin
    logic [ITEM_N-1:0] rest;
    logic [ITEM_N-1:0] next_items;
    logic closed_any;
    logic [1:0] rest_count;
    logic [1:0] next_count;
    logic [1:0][ITEM_N-1:0] rest_picks;
    logic [ITEM_N-1:0] next_first;
    logic second_entry;

    closed_any = hold_closed_r != reported_r && !sel_report;
    started_nxt = started_r;
    rest_nxt = rest_r;
    buf_pop = '0;
    sel_valid_nxt = '0;
    sel_entry_nxt[0] = head[0];
    sel_entry_nxt[1] = head[0];
    sel_index_nxt[0] = '0;
    sel_index_nxt[1] = '0;

    // one HOLD_CLOSED report a pick
    rest = started_r ? rest_r : items_of(head[0], closed_any);
    next_items = items_of(head[1], closed_any && !(head[0].kind == ITEM_TIME_MARK && rest[3]));
    rest_count = upto_three(rest);
    next_count = upto_three(next_items);
    rest_picks = first_two(rest);
    next_first = first_set(next_items);
    second_entry = buf_count >= BUF_CW'(2);

    if (i_queue_room && buf_count != '0) begin
      if (rest_count != 2'd3) begin
        buf_pop = 2'd1;
        if (second_entry && 3'(rest_count) + 3'(next_count) <= 3'd2) buf_pop = 2'd2;
      end

      // an entry is never written without items, so rest_count is at least 1
      sel_valid_nxt[0] = rest_count != 2'd0;
      sel_index_nxt[0] = index_of(rest_picks[0]);
      if (rest_count != 2'd1) begin
        sel_valid_nxt[1] = rest_count != 2'd0;
        sel_index_nxt[1] = index_of(rest_picks[1]);
      end else if (second_entry) begin
        sel_valid_nxt[1] = next_count != 2'd0;
        sel_entry_nxt[1] = head[1];
        sel_index_nxt[1] = index_of(next_first);
      end

      if (rest_count == 2'd3) begin
        started_nxt = 1'b1;
        rest_nxt = rest & ~rest_picks[0] & ~rest_picks[1];
      end else if (rest_count == 2'd2) begin
        started_nxt = second_entry && next_count != 2'd0;
        rest_nxt = next_items;
      end else begin
        started_nxt = second_entry && next_count > 2'd1;
        rest_nxt = next_items & ~next_first;
      end
    end
  end

  // a HOLD_CLOSED report takes the count so far, and no other is picked meanwhile
  always_comb begin
    sel_report = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (sel_valid_r[k] && sel_entry_r[k].kind == ITEM_TIME_MARK && sel_index_r[k] == INDEX_W'(3))
        sel_report = 1'b1;
    end
    reported_nxt = sel_report ? hold_closed_r : reported_r;
  end

  // ring read and bank read
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      buffered_t entry;
      // verilator lint_off UNUSEDSIGNAL
      partners_t partners;
      // verilator lint_on UNUSEDSIGNAL
      token_t token;
      record_t record;
      logic [INDEX_W-1:0] index;
      seq_t opener;
      logic [SLOT_W-1:0] slot;
      line_id_t line;
      logic [2:0] position;
      logic [3:0] code;
      logic [31:0] value;
      opener = '0;
      slot = '0;
      line = '0;
      position = '0;
      code = LOSS_HOLD_CLOSED;
      value = hold_closed_r - reported_r;
      entry = sel_entry_r[k];
      index = sel_index_r[k];
      partners = partners_t'(entry.body);
      token = token_t'(entry.body[$bits(token_t)-1:0]);
      record = '0;
      record.anchor = entry.seq;
      read_crystal_nxt[k] = partners.crystal;
      if (entry.kind == ITEM_SINGLE) begin
        if (index < INDEX_W'(PROMPT_N)) begin
          opener = entry.seq - seq_t'(partners.prompt_back[4'(index)]);
          slot = SLOT_W'(opener);
          record.item = out_pair(
            1'b0,
            i_slot_tag[slot],
            i_slot_start[slot],
            i_slot_crystal[slot],
            entry.stamp,
            partners.crystal
          );
          record.pass = partners.prompt_pass[4'(index)];
          record.opener = opener;
        end else begin
          position = 3'(index - INDEX_W'(PROMPT_N));
          line = partners.delayed_id[position];
          record.item.kind = ITEM_DELAYED;
          record.item.stamp = entry.stamp;
          record.pass = partners.delayed_pass[position];
          record.line = line;
          record.live_mult = partners.live_mult;
          record.live_best_valid = partners.live_best_valid;
          record.live_best = partners.live_best;
        end
      end else if (index == '0) begin
        record.item = out_token(entry.kind, entry.tag, entry.stamp, token.flag, token.sector,
                                token.code, token.value);
      end else begin
        if (index == INDEX_W'(1)) begin
          code  = LOSS_WINDOW_FULL;
          value = token.window_full;
        end else if (index == INDEX_W'(2)) begin
          code  = LOSS_DELAY_FULL;
          value = token.delay_full;
        end
        record.item = out_token(ITEM_LOSS, 1'b0, entry.stamp, 1'b0, '0, code, value);
      end
      read_record_nxt[k] = record;

      for (int b = 0; b < BANKS; b++) begin
        int s;
        s = b * BANK_SLOTS + int'(line[BANK_SHIFT-1:0]);
        read_bank_nxt[k][b] = '0;
        if (s < int'(LINE_SLOTS)) begin
          read_bank_nxt[k][b].tag = i_line_tag[s];
          read_bank_nxt[k][b].start = i_line_start[s];
          read_bank_nxt[k][b].crystal = i_line_crystal[s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      hold_closed_r <= '0;
      reported_r <= '0;
      sel_valid_r <= '0;
      read_valid_r <= '0;
    end else begin
      started_r <= started_nxt;
      hold_closed_r <= i_hold_closed;
      reported_r <= reported_nxt;
      sel_valid_r <= sel_valid_nxt;
      read_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rest_r <= rest_nxt;
    sel_entry_r <= sel_entry_nxt;
    sel_index_r <= sel_index_nxt;
    read_record_r <= read_record_nxt;
    read_crystal_r <= read_crystal_nxt;
    read_bank_r <= read_bank_nxt;
  end

  // delayed records take their opener from its bank
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      line_data_t opener;
      record_t record;
      record = read_record_r[k];
      // a line past the last bank reads 0, not x, so that the netlist pairs with
      // the RTL register by register
      opener = (int'(record.line[LINE_ID_W-1:BANK_SHIFT]) < int'(BANKS)) ?
          read_bank_r[k][record.line[LINE_ID_W-1:BANK_SHIFT]] : '0;
      if (record.item.kind == ITEM_DELAYED) begin
        record.item = out_pair(1'b1, opener.tag, opener.start, opener.crystal, record.item.stamp,
                               read_crystal_r[k]);
      end
      o_records[k] = record;
    end
    o_record_valid = read_valid_r;
  end

  // every anchor before this one is decided
  always_comb begin
    if (i_queue_busy) o_done = i_queue_head;
    else if (read_valid_r[0]) o_done = read_record_r[0].anchor;
    else if (sel_valid_r[0]) o_done = sel_entry_r[0].seq;
    else if (buf_count != '0) o_done = head[0].seq;
    else o_done = i_next;
  end

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS <= (1 << LINE_ID_W) && SLOT_DEPTH <= (1 << BACK_W))
    else $fatal(1, "pcp_coinc_enum: LINE_SLOTS %0d, SLOT_DEPTH %0d", LINE_SLOTS, SLOT_DEPTH);
  end

  // the second record of a clock is valid only with the first
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r[1] |-> sel_valid_r[0]);

  // a prompt partner lies within the ring behind its arrival
  for (genvar l = 0; l < LANES; l++) begin : g_back
    // verilator lint_off UNUSEDSIGNAL
    arrival_t arrival;
    // verilator lint_on UNUSEDSIGNAL
    assign arrival = arrival_t'(i_entries[l].body);

    // an arrival reaches the buffer only with a partner
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_entry_valid[l] && i_entries[l].kind == ITEM_SINGLE |->
        arrival.prompt != '0 || arrival.delayed != '0);

    for (genvar j = 0; j < PROMPT_N; j++) begin : g_position
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_entry_valid[l] && i_entries[l].kind == ITEM_SINGLE && arrival.prompt[j] |->
          seq_t'(i_entries[l].seq - arrival.prompt_seq[j]) < seq_t'(SLOT_DEPTH));
    end
  end
`endif

endmodule
