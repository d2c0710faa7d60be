module pcp_coinc_order
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned HOLD_DEPTH = pcp_pkg::HOLD_DEPTH
    // verilator lint_on VARHIDDEN
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  out_t                 i_items       [LANES],
    input  logic  [   LANES-1:0] i_valid,
    output logic                 o_ready,
    input  logic                 i_old_done,
    output logic                 o_cur_tag,
    output logic                 o_holding,
    output time_t                o_flag_end,
    output logic  [         1:0] o_close_all,
    input  logic  [CREDIT_W-1:0] i_closed_count,
    output item_t                o_items       [LANES],
    output logic  [   LANES-1:0] o_valid,
    input  logic                 i_ready,
    output logic                 o_epoch_retire,
    output logic  [        31:0] o_hold_closed,
    output logic  [        31:0] o_prompts,
    output logic  [        31:0] o_delayeds
);

  localparam int ITEM_W = $bits(out_t);
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int HOLD_CW = $clog2(HOLD_DEPTH) + 1;

  typedef enum logic [1:0] {
    ST_NORMAL,
    ST_WAIT,
    ST_DRAIN
  } state_e;

  state_e state_r, state_nxt;
  logic tag_r, tag_nxt;
  out_t flag_r, flag_nxt;
  time_t flag_end_r;
  logic retire_r, retire_nxt;
  logic [31:0] hold_closed_r, hold_closed_nxt;
  logic [31:0] prompts_r, prompts_nxt;
  logic [31:0] delayeds_r, delayeds_nxt;
  logic [1:0] prompt_add_r, prompt_add_nxt;
  logic [1:0] delayed_add_r, delayed_add_nxt;

  logic [1:0] hold_push;
  logic [ITEM_W-1:0] hold_in[2];
  logic [1:0] hold_pop;
  logic [ITEM_W-1:0] hold_out[2];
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
    // the delayed match reports the windows it closed a clock after the close
    hold_closed_nxt = hold_closed_r + 32'(i_closed_count);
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
        coinc   = is_pair(i_items[i].kind);
        flagged = (i_items[i].kind == ITEM_TIME_MARK) && out_item(i_items[i]).flag;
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
    hold_in[0] = i_items[0];
    hold_in[1] = i_items[1];

    if (release_now) begin
      // the flagged mark leaves once the old epoch is out
      out_push  = 2'b01;
      out_in[0] = flag_r;
      tag_nxt   = !tag_r;
      state_nxt = ST_DRAIN;
      if (!i_old_done) o_close_all[tag_r] = 1'b1;
    end else if (state_now == ST_DRAIN) begin
      if (hold_count >= HOLD_CW'(2) && out_free >= OUT_CW'(2)) hold_pop = 2'd2;
      else if (hold_count != '0 && out_free != '0) hold_pop = 2'd1;
      out_push  = {hold_pop == 2'd2, hold_pop != 2'd0};
      out_in[0] = hold_out[0];
      out_in[1] = hold_out[1];
    end else begin
      out_push  = {direct[0] && direct[1], direct[0] || direct[1]};
      out_in[0] = direct[0] ? i_items[0] : i_items[1];
      out_in[1] = i_items[1];
    end
    if (held == 2'b10) hold_in[0] = i_items[1];
    hold_push = {held[0] && held[1], held[0] || held[1]};
  end

  pcp_coinc_fifo2 #(
      .WIDTH(ITEM_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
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
      .i_flush    (1'b0),
      .i_push     (out_push),
      .i_data     (out_in),
      .i_pop_count(out_pop),
      .o_data     (out_data),
      .o_count    (out_count)
  );

  // output lanes
  always_comb begin
    o_items[0] = out_item(out_t'(out_data[0]));
    o_items[1] = out_item(out_t'(out_data[1]));
    o_valid = {out_count >= OUT_CW'(2), out_count != '0};
    out_pop = i_ready ? {o_valid[1], o_valid[0] && !o_valid[1]} : 2'd0;
    retire_nxt = 1'b0;
    prompt_add_nxt = '0;
    delayed_add_nxt = '0;
    for (int i = 0; i < LANES; i++) begin
      if (i_ready && o_valid[i]) begin
        if (o_items[i].kind == ITEM_PROMPT) prompt_add_nxt = prompt_add_nxt + 1'b1;
        if (o_items[i].kind == ITEM_DELAYED) delayed_add_nxt = delayed_add_nxt + 1'b1;
        if (o_items[i].kind == ITEM_TIME_MARK && o_items[i].flag) retire_nxt = 1'b1;
      end
    end
    // the counters take the items a clock after they leave
    prompts_nxt  = count_add(prompts_r, 4'(prompt_add_r));
    delayeds_nxt = count_add(delayeds_r, 4'(delayed_add_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_NORMAL;
      tag_r <= 1'b0;
      retire_r <= 1'b0;
      hold_closed_r <= '0;
      prompts_r <= '0;
      delayeds_r <= '0;
      prompt_add_r <= '0;
      delayed_add_r <= '0;
    end else begin
      state_r <= state_nxt;
      tag_r <= tag_nxt;
      retire_r <= retire_nxt;
      hold_closed_r <= hold_closed_nxt;
      prompts_r <= prompts_nxt;
      delayeds_r <= delayeds_nxt;
      prompt_add_r <= prompt_add_nxt;
      delayed_add_r <= delayed_add_nxt;
    end
  end

  // qualified by state_r; a single of the old tag is corrected at most OLD_TAG_SPAN past it
  always_ff @(posedge i_clk) begin
    flag_r <= flag_nxt;
    flag_end_r <= time_add(flag_nxt.stamp, OLD_TAG_SPAN);
  end

  assign o_cur_tag = tag_r;
  assign o_holding = state_r == ST_WAIT;
  assign o_flag_end = flag_end_r;
  assign o_epoch_retire = retire_r;
  assign o_hold_closed = hold_closed_r;
  assign o_prompts = prompts_r;
  assign o_delayeds = delayeds_r;

`ifndef SYNTHESIS
  logic key_valid_r;
  logic key_tag_r;
  time_t key_r;
  out_t pushed[2];

  assign pushed[0] = out_t'(out_in[0]);
  assign pushed[1] = out_t'(out_in[1]);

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
