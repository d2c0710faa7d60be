module pcp_coinc_order
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  item_t                    i_items       [LANES],
    input  logic  [       LANES-1:0] i_valid,
    output logic                     o_ready,
    input  logic                     i_old_done,
    output logic                     o_cur_tag,
    output logic                     o_holding,
    output time_t                    o_flag_stamp,
    output logic  [             1:0] o_close_all,
    input  logic  [LINE_COUNT_W-1:0] i_closed_count,
    output item_t                    o_items       [LANES],
    output logic  [       LANES-1:0] o_valid,
    input  logic                     i_ready,
    output logic                     o_epoch_retire,
    output logic  [            31:0] o_hold_closed,
    output logic  [            31:0] o_prompts,
    output logic  [            31:0] o_delayeds
);

  localparam int ITEM_W = $bits(item_t);
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int HOLD_CW = HOLD_W + 1;

  typedef enum logic [1:0] {
    ST_NORMAL,
    ST_WAIT,
    ST_DRAIN
  } state_e;

  // The hold keeps the fields that leave this unit: the pair of a coincidence
  // or the marker fields of a token, in one body.
  typedef struct packed {
    logic        flag;
    sector_t     sector;
    logic [3:0]  code;
    logic [31:0] value;
  } held_token_t;

  typedef struct packed {
    crystal_t                crystal_a;
    crystal_t                crystal_b;
    logic signed [TOF_W-1:0] tof;
  } held_pair_t;

  localparam int BODY_W = ($bits(held_pair_t) > $bits(held_token_t))
      ? $bits(held_pair_t) : $bits(held_token_t);

  typedef struct packed {
    item_kind_e        kind;
    logic              tag;
    time_t             stamp;
    logic [BODY_W-1:0] body;
  } held_t;

  localparam int HELD_W = $bits(held_t);

  function automatic logic [HELD_W-1:0] held_pack(item_t item);
    held_t held;
    held_pair_t pair;
    held_token_t token;
    held.kind = item.kind;
    held.tag = item.tag;
    held.stamp = item.stamp;
    pair.crystal_a = item.crystal_a;
    pair.crystal_b = item.crystal_b;
    pair.tof = item.tof;
    token.flag = item.flag;
    token.sector = item.sector;
    token.code = item.code;
    token.value = item.value;
    held.body = (item.kind inside {ITEM_PROMPT, ITEM_DELAYED}) ? BODY_W'(pair) : BODY_W'(token);
    return held;
  endfunction

  function automatic item_t held_unpack(logic [HELD_W-1:0] value);
    held_t held;
    held_pair_t pair;
    held_token_t token;
    item_t item;
    held = value;
    pair = held.body[$bits(held_pair_t)-1:0];
    token = held.body[$bits(held_token_t)-1:0];
    item = '0;
    item.kind = held.kind;
    item.tag = held.tag;
    item.stamp = held.stamp;
    if (held.kind inside {ITEM_PROMPT, ITEM_DELAYED}) begin
      item.crystal_a = pair.crystal_a;
      item.crystal_b = pair.crystal_b;
      item.tof = pair.tof;
    end else begin
      item.flag = token.flag;
      item.sector = token.sector;
      item.code = token.code;
      item.value = token.value;
    end
    return item;
  endfunction

  state_e state_r, state_nxt;
  logic tag_r, tag_nxt;
  item_t flag_r, flag_nxt;
  logic retire_r, retire_nxt;
  logic [31:0] hold_closed_r, hold_closed_nxt;
  logic [31:0] prompts_r, prompts_nxt;
  logic [31:0] delayeds_r, delayeds_nxt;

  logic [1:0] hold_push;
  logic [HELD_W-1:0] hold_in[2];
  logic [1:0] hold_pop;
  logic [HELD_W-1:0] hold_out[2];
  logic [HOLD_CW-1:0] hold_count;
  logic [1:0] out_push;
  logic [ITEM_W-1:0] out_in[2];
  logic [1:0] out_pop;
  logic [ITEM_W-1:0] out_data[2];
  logic [OUT_CW-1:0] out_count;

  logic [HOLD_CW-1:0] hold_free;
  logic [OUT_CW-1:0] out_free;
  logic hold_filled;
  logic release_now;
  state_e state_now;

  assign hold_free = HOLD_CW'(HOLD_DEPTH) - hold_count;
  assign out_free = OUT_CW'(OUT_DEPTH) - out_count;
  assign hold_filled = hold_free < HOLD_CW'(2);
  assign release_now = (state_r == ST_WAIT) && (i_old_done || hold_filled) && (out_free != '0);
  assign state_now = (state_r == ST_DRAIN && hold_count == '0) ? ST_NORMAL : state_r;
  assign o_ready = !release_now && (out_free >= OUT_CW'(2)) && !hold_filled;

  always_comb begin
    state_e lane_state;
    logic [1:0] direct;
    logic [1:0] held;

    state_nxt = state_now;
    tag_nxt = tag_r;
    flag_nxt = flag_r;
    hold_closed_nxt = hold_closed_r;
    o_close_all = '0;
    direct = '0;
    held = '0;
    hold_pop = '0;
    lane_state = state_now;

    // route each lane in stream order
    if (o_ready) begin
      for (int i = 0; i < LANES; i++) begin
        logic coinc;
        logic flagged;
        coinc   = (i_items[i].kind == ITEM_PROMPT) || (i_items[i].kind == ITEM_DELAYED);
        flagged = (i_items[i].kind == ITEM_TIME_MARK) && i_items[i].flag;
        if (i_valid[i]) begin
          case (lane_state)
            ST_NORMAL: begin
              if (coinc && i_items[i].tag != tag_r) held[i] = 1'b1;
              else if (flagged) begin
                flag_nxt   = i_items[i];
                lane_state = ST_WAIT;
              end else direct[i] = 1'b1;
            end
            ST_WAIT: begin
              if (coinc && i_items[i].tag == tag_r) direct[i] = 1'b1;
              else held[i] = 1'b1;
            end
            default: held[i] = 1'b1;
          endcase
        end
      end
      state_nxt = lane_state;
    end

    out_push   = '0;
    out_in[0]  = i_items[0];
    out_in[1]  = i_items[1];
    hold_push  = held;
    hold_in[0] = held_pack(i_items[0]);
    hold_in[1] = held_pack(i_items[1]);

    if (release_now) begin
      // the flagged mark leaves once the old epoch is out
      out_push  = 2'b01;
      out_in[0] = flag_r;
      tag_nxt   = !tag_r;
      state_nxt = ST_DRAIN;
      if (!i_old_done) begin
        o_close_all[tag_r] = 1'b1;
        hold_closed_nxt = hold_closed_r + 32'(i_closed_count);
      end
    end else if (state_now == ST_DRAIN) begin
      if (hold_count >= HOLD_CW'(2) && out_free >= OUT_CW'(2)) hold_pop = 2'd2;
      else if (hold_count != '0 && out_free != '0) hold_pop = 2'd1;
      out_push  = {hold_pop == 2'd2, hold_pop != 2'd0};
      out_in[0] = held_unpack(hold_out[0]);
      out_in[1] = held_unpack(hold_out[1]);
    end else begin
      out_push  = {direct[0] && direct[1], direct[0] || direct[1]};
      out_in[0] = direct[0] ? i_items[0] : i_items[1];
      out_in[1] = i_items[1];
    end
    if (held == 2'b10) hold_in[0] = held_pack(i_items[1]);
    hold_push = {held[0] && held[1], held[0] || held[1]};
  end

  pcp_coinc_fifo2 #(
      .WIDTH(HELD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (hold_push),
      .i_data     (hold_in),
      .i_pop_count(hold_pop),
      .o_data     (hold_out),
      .o_count    (hold_count)
  );

  pcp_coinc_fifo2 #(
      .WIDTH(ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (out_push),
      .i_data     (out_in),
      .i_pop_count(out_pop),
      .o_data     (out_data),
      .o_count    (out_count)
  );

  // output lanes
  always_comb begin
    o_items[0] = item_t'(out_data[0]);
    o_items[1] = item_t'(out_data[1]);
    o_valid = {out_count >= OUT_CW'(2), out_count != '0};
    out_pop = i_ready ? {o_valid[1], o_valid[0] && !o_valid[1]} : 2'd0;
    retire_nxt = 1'b0;
    prompts_nxt = prompts_r;
    delayeds_nxt = delayeds_r;
    for (int i = 0; i < LANES; i++) begin
      if (i_ready && o_valid[i]) begin
        if (o_items[i].kind == ITEM_PROMPT) prompts_nxt = prompts_nxt + 1'b1;
        if (o_items[i].kind == ITEM_DELAYED) delayeds_nxt = delayeds_nxt + 1'b1;
        if (o_items[i].kind == ITEM_TIME_MARK && o_items[i].flag) retire_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_NORMAL;
      tag_r <= 1'b0;
      retire_r <= 1'b0;
      hold_closed_r <= '0;
      prompts_r <= '0;
      delayeds_r <= '0;
    end else begin
      state_r <= state_nxt;
      tag_r <= tag_nxt;
      retire_r <= retire_nxt;
      hold_closed_r <= hold_closed_nxt;
      prompts_r <= prompts_nxt;
      delayeds_r <= delayeds_nxt;
    end
  end

  // qualified by state_r
  always_ff @(posedge i_clk) begin
    flag_r <= flag_nxt;
  end

  assign o_cur_tag = tag_r;
  assign o_holding = state_r == ST_WAIT;
  assign o_flag_stamp = flag_r.stamp;
  assign o_epoch_retire = retire_r;
  assign o_hold_closed = hold_closed_r;
  assign o_prompts = prompts_r;
  assign o_delayeds = delayeds_r;

`ifndef SYNTHESIS
  logic key_valid_r;
  logic key_tag_r;
  time_t key_r;
  item_t pushed[2];

  assign pushed[0] = item_t'(out_in[0]);
  assign pushed[1] = item_t'(out_in[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        if (out_push[i] && (pushed[i].kind inside {ITEM_PROMPT, ITEM_DELAYED})) begin
          key_valid_r <= 1'b1;
          key_tag_r <= pushed[i].tag;
          key_r <= pushed[i].stamp;
        end
      end
    end
  end

  // coincidences of one epoch leave in anchor order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push[0] && key_valid_r && (pushed[0].kind inside {ITEM_PROMPT, ITEM_DELAYED})
      && pushed[0].tag == key_tag_r |-> time_at_or_before(
      key_r, pushed[0].stamp
  ));

  // the hold is never pushed past its depth
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, hold_count} + (HOLD_CW + 1)'(hold_push[0]) + (HOLD_CW + 1)'(hold_push[1])
      <= (HOLD_CW + 1)'(HOLD_DEPTH) + (HOLD_CW + 1)'(hold_pop));

  // output valid and data hold while stalled
  item_t held_item_r;
  logic  stalled_r;

  always_ff @(posedge i_clk) begin
    held_item_r <= o_items[0];
    stalled_r   <= i_rst_n && o_valid[0] && !i_ready;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stalled_r |-> o_valid[0] && (o_items[0] == held_item_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0]);
`endif

endmodule
