module pcp_coinc_window
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  stage_t                       i_stage,
    input  logic                         i_stage_valid,
    output logic                         o_stage_taken,
    output window_out_t                  o_out,
    output logic                         o_out_valid,
    input  logic                         i_out_taken,
    output ring_entry_t                  o_ring       [RING_DEPTH],
    output logic        [RING_DEPTH-1:0] o_ring_valid,
    output logic        [    RING_W-1:0] o_ring_head,
    input  logic        [RING_DEPTH-1:0] i_release,
    input  logic                         i_done_valid,
    input  logic        [    RING_W-1:0] i_done_slot,
    output logic                         o_window_full
);

  ring_entry_t ring_r  [RING_DEPTH];
  ring_entry_t ring_nxt[RING_DEPTH];
  logic [RING_DEPTH-1:0] valid_r, valid_nxt;
  logic [RING_W-1:0] head_r, head_nxt;
  logic [RING_W-1:0] tail_r, tail_nxt;
  logic [RING_W:0] used_r, used_nxt;
  window_out_t out_r, out_nxt;
  logic out_valid_r, out_valid_nxt;
  logic [31:0] window_full_r, window_full_nxt;

  logic [AGE_W-1:0] age_new[RING_DEPTH];
  logic [RING_DEPTH-1:0] open;
  logic [RING_DEPTH-1:0] passing;
  logic [SUM_W-1:0] sum[RING_DEPTH];
  logic [RING_W:0] partner_count;
  logic is_single;
  logic keep;
  logic ring_full;
  logic advance;
  logic free_head;
  logic best_found;
  logic [SEQ_W-1:0] best_seq;
  logic [SUM_W-1:0] best_sum;
  logic [RING_W-1:0] slot;

  // partners of the single in this stage
  always_comb begin
    for (int j = 0; j < RING_DEPTH; j++) begin
      logic [AGE_W:0] age_sum;
      age_sum = {1'b0, ring_r[j].age} + {1'b0, i_stage.delta};
      age_new[j] = age_sum[AGE_W] ? '1 : age_sum[AGE_W-1:0];
      open[j] = valid_r[j] && (age_new[j] <= AGE_W'(ring_r[j].info.window));
      passing[j] = open[j] && ring_r[j].info.pass[i_stage.info.sector];
      sum[j] = {1'b0, ring_r[j].info.energy} + {1'b0, i_stage.info.energy};
    end
    partner_count = ring_count(open);
  end

  // best partner among the earlier ones, earliest on a tie
  always_comb begin
    best_found = 1'b0;
    best_seq   = '0;
    best_sum   = '0;
    for (int k = 0; k < RING_DEPTH; k++) begin
      logic [RING_W-1:0] j;
      j = head_r + RING_W'(k);
      if (passing[j] && (!best_found || sum[j] > best_sum)) begin
        best_found = 1'b1;
        best_seq   = ring_r[j].info.seq;
        best_sum   = sum[j];
      end
    end
  end

  assign is_single = i_stage_valid && i_stage.single;
  assign keep = partner_count < (RING_W + 1)'(OPEN_MAX);
  assign ring_full = used_r == (RING_W + 1)'(RING_DEPTH);
  assign advance = i_stage_valid && (!out_valid_r || i_out_taken)
      && !(is_single && keep && ring_full);
  assign free_head = valid_r[head_r] && ring_r[head_r].own_done && (ring_r[head_r].refs == '0);
  assign slot = tail_r;

  always_comb begin
    ring_nxt = ring_r;
    valid_nxt = valid_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    used_nxt = used_r;
    out_nxt = out_r;
    out_valid_nxt = out_valid_r && !i_out_taken;
    window_full_nxt = window_full_r;
    o_window_full = 1'b0;

    // release after enumeration
    for (int j = 0; j < RING_DEPTH; j++) begin
      if (i_release[j]) ring_nxt[j].refs = ring_nxt[j].refs - 1'b1;
    end
    if (i_done_valid) ring_nxt[i_done_slot].own_done = 1'b1;

    if (free_head) begin
      valid_nxt[head_r] = 1'b0;
      head_nxt = head_r + 1'b1;
      used_nxt = used_nxt - 1'b1;
    end

    if (advance) begin
      out_nxt = '0;
      out_nxt.item = i_stage.item;
      out_nxt.single = is_single;
      out_nxt.info = i_stage.info;
      out_nxt.decide = i_stage.decide;
      out_valid_nxt = !is_single || keep;
      if (is_single) begin
        for (int j = 0; j < RING_DEPTH; j++) begin
          ring_nxt[j].age = age_new[j];
        end
        if (keep) begin
          for (int j = 0; j < RING_DEPTH; j++) begin
            if (open[j]) begin
              ring_nxt[j].mult = mult_inc(ring_nxt[j].mult);
              ring_nxt[j].refs = ring_nxt[j].refs + 1'b1;
              if (passing[j] && (!ring_r[j].best_valid || sum[j] > ring_r[j].best_sum)) begin
                ring_nxt[j].best_valid = 1'b1;
                ring_nxt[j].best_seq   = i_stage.info.seq;
                ring_nxt[j].best_sum   = sum[j];
              end
            end
          end
          ring_nxt[slot].info = i_stage.info;
          ring_nxt[slot].age = '0;
          ring_nxt[slot].mult = MULT_W'(partner_count);
          ring_nxt[slot].best_valid = best_found;
          ring_nxt[slot].best_seq = best_seq;
          ring_nxt[slot].best_sum = best_sum;
          ring_nxt[slot].refs = '0;
          ring_nxt[slot].own_done = 1'b0;
          valid_nxt[slot] = 1'b1;
          tail_nxt = tail_r + 1'b1;
          used_nxt = used_nxt + 1'b1;
          out_nxt.slot = slot;
          out_nxt.partners = open;
        end else begin
          window_full_nxt = window_full_r + 1'b1;
          o_window_full   = 1'b1;
        end
      end else if (i_stage.item.kind == ITEM_TIME_MARK) begin
        out_nxt.window_full = window_full_r;
        window_full_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      used_r <= '0;
      out_valid_r <= 1'b0;
      window_full_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      used_r <= used_nxt;
      out_valid_r <= out_valid_nxt;
      window_full_r <= window_full_nxt;
    end
  end

  // entry data is qualified by valid_r
  always_ff @(posedge i_clk) begin
    ring_r <= ring_nxt;
    out_r  <= out_nxt;
  end

  assign o_stage_taken = advance;
  assign o_out = out_r;
  assign o_out_valid = out_valid_r;
  assign o_ring = ring_r;
  assign o_ring_valid = valid_r;
  assign o_ring_head = head_r;

`ifndef SYNTHESIS
  // at most OPEN_MAX windows are open after a single
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && is_single && keep |-> partner_count < (RING_W + 1)'(OPEN_MAX));

  // every single is either kept or counted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && is_single |-> (keep && out_valid_nxt) ^ o_window_full);

  // releases only hit referenced entries
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~valid_r) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= (RING_W + 1)'(RING_DEPTH));
`endif

endmodule
