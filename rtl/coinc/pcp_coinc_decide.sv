module pcp_coinc_decide
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned SLOT_DEPTH = 32,
    parameter int unsigned LINE_SLOTS = 80,
    localparam int unsigned SLOT_W = $clog2(SLOT_DEPTH),
    localparam int unsigned QUEUE_CW = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned BANKS = (LINE_SLOTS + BANK_SLOTS - 1) / BANK_SLOTS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  pairing_t             i_settings    [         2],
    input  record_t              i_records     [     LANES],
    input  logic     [LANES-1:0] i_record_valid,
    output logic                 o_room,
    output logic                 o_busy,
    output seq_t                 o_head,
    input  narrow_t              i_slot_state  [SLOT_DEPTH],
    input  narrow_t              i_line_state  [LINE_SLOTS],
    output out_t                 o_items       [     LANES],
    output logic     [LANES-1:0] o_valid,
    input  logic                 i_ready
);

  localparam int RECORD_W = $bits(record_t);
  localparam int BANK_SHIFT = $clog2(BANK_SLOTS);

  logic [1:0] queue_push;
  logic [RECORD_W-1:0] queue_in[2];
  logic [1:0] queue_pop;
  logic [RECORD_W-1:0] queue_out[2];
  logic [QUEUE_CW-1:0] queue_count;
  record_t head[2];

  // decided records, whose slots are read in the next clock
  logic [1:0] read_valid_r, read_valid_nxt;
  record_t read_record_r[2], read_record_nxt[2];
  narrow_t read_opener[2];
  narrow_t read_later[2];

  // verdicts
  logic [1:0] out_valid_r, out_valid_nxt;
  logic [1:0] out_emit_r, out_emit_nxt;
  out_t out_item_r[2], out_item_nxt[2];
  seq_t out_anchor_r[2], out_anchor_nxt[2];

  always_comb begin
    queue_in[0] = i_records[0];
    queue_in[1] = i_records[1];
    queue_push  = i_record_valid;
  end

  pcp_coinc_fifo2 #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_push     (queue_push),
      .i_data     (queue_in),
      .i_pop_count(queue_pop),
      .o_data     (queue_out),
      .o_count    (queue_count)
  );

  assign head[0] = record_t'(queue_out[0]);
  assign head[1] = record_t'(queue_out[1]);
  // room for two records and the four in the enumeration
  assign o_room  = queue_count <= QUEUE_CW'(QUEUE_DEPTH - 6);

  // oldest record not yet out
  always_comb begin
    o_busy = (out_valid_r != '0) || (read_valid_r != '0) || (queue_count != '0);
    if (out_valid_r[0]) o_head = out_anchor_r[0];
    else if (read_valid_r[0]) o_head = read_record_r[0].anchor;
    else o_head = head[0].anchor;
  end

  function automatic logic needs_state(item_kind_e kind, logic pass, policy_e policy);
    return is_pair(kind) && pass && policy != POLICY_ALL;
  endfunction

  // A record is decided once the slots that its verdict reads are final: the
  // ring slots of both singles of a prompt pair, or the delay-line slot of a
  // delayed opener, whose live single carries its own state. Only the final bits
  // are read here, one bit out of each bank.
  always_comb begin
    logic [1:0] proven;
    logic [1:0] take;
    for (int k = 0; k < 2; k++) begin
      logic [BANKS-1:0] bank_final;
      logic opener_final;
      for (int b = 0; b < BANKS; b++) begin
        int s;
        s = b * BANK_SLOTS + int'(head[k].line[BANK_SHIFT-1:0]);
        bank_final[b] = (s < int'(LINE_SLOTS)) ? i_line_state[s].final_bit : 1'b0;
      end
      if (head[k].item.kind == ITEM_DELAYED)
        opener_final = (int'(head[k].line[LINE_ID_W-1:BANK_SHIFT]) < int'(BANKS)) ?
            bank_final[head[k].line[LINE_ID_W-1:BANK_SHIFT]] : 1'b0;
      else opener_final = i_slot_state[SLOT_W'(head[k].opener)].final_bit;
      proven[k] = opener_final &&
          (head[k].item.kind == ITEM_DELAYED || i_slot_state[SLOT_W'(head[k].anchor)].final_bit);
    end
    take[0] = i_ready && queue_count != '0 &&
        (proven[0] ||
         !needs_state(head[0].item.kind, head[0].pass, i_settings[head[0].item.tag].policy));
    take[1] = take[0] && queue_count >= QUEUE_CW'(2) &&
        (proven[1] ||
         !needs_state(head[1].item.kind, head[1].pass, i_settings[head[1].item.tag].policy));
    queue_pop = {1'b0, take[0]} + {1'b0, take[1]};
    read_valid_nxt = i_ready ? take : read_valid_r;
    for (int k = 0; k < 2; k++) read_record_nxt[k] = i_ready ? head[k] : read_record_r[k];
  end

  // The slot numbers are registered and the slots are read in the clock after
  // the decision, beside the verdict. The read therefore returns the writes of
  // the decision's own clock, as a registered read with a bypass of same-clock
  // writes would, and needs no write port of the match stages.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      narrow_t bank[BANKS];
      read_later[k] = i_slot_state[SLOT_W'(read_record_r[k].anchor)];
      for (int b = 0; b < BANKS; b++) begin
        int s;
        s = b * BANK_SLOTS + int'(read_record_r[k].line[BANK_SHIFT-1:0]);
        bank[b] = (s < int'(LINE_SLOTS)) ? i_line_state[s] : '0;
      end
      if (read_record_r[k].item.kind == ITEM_DELAYED)
        read_opener[k] = (int'(read_record_r[k].line[LINE_ID_W-1:BANK_SHIFT]) < int'(BANKS)) ?
            bank[read_record_r[k].line[LINE_ID_W-1:BANK_SHIFT]] : '0;
      else read_opener[k] = i_slot_state[SLOT_W'(read_record_r[k].opener)];
    end
  end

  // verdicts
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      record_t record;
      // the final bits are read only by the assertions
      // verilator lint_off UNUSEDSIGNAL
      narrow_t opener;
      narrow_t later;
      // verilator lint_on UNUSEDSIGNAL
      policy_e policy;
      logic emit;
      record = read_record_r[k];
      policy = i_settings[record.item.tag].policy;
      later  = read_later[k];
      opener = read_opener[k];
      emit = 1'b1;
      if (record.item.kind == ITEM_PROMPT) begin
        if (!record.pass) emit = 1'b0;
        else if (policy == POLICY_DISCARD) begin
          emit = opener.mult == MULT_W'(1) && later.mult == MULT_W'(1);
        end else if (policy == POLICY_BEST) begin
          emit = opener.best_valid && opener.best == record.anchor && later.best_valid
              && later.best == record.opener;
        end
      end else if (record.item.kind == ITEM_DELAYED) begin
        if (!record.pass) emit = 1'b0;
        else if (policy == POLICY_DISCARD) begin
          emit = opener.mult == MULT_W'(1) && record.live_mult == MULT_W'(1);
        end else if (policy == POLICY_BEST) begin
          emit = opener.best_valid && opener.best == record.anchor && record.live_best_valid
              && record.live_best == record.line;
        end
      end
      out_item_nxt[k]   = i_ready ? record.item : out_item_r[k];
      out_anchor_nxt[k] = i_ready ? record.anchor : out_anchor_r[k];
      out_emit_nxt[k]   = i_ready ? emit : out_emit_r[k];
    end
    out_valid_nxt = i_ready ? read_valid_r : out_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      read_valid_r <= read_valid_nxt;
      out_valid_r  <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_record_r <= read_record_nxt;
    out_item_r <= out_item_nxt;
    out_anchor_r <= out_anchor_nxt;
    out_emit_r <= out_emit_nxt;
  end

  // the stages move only while the epoch order takes items
  always_comb begin
    logic [1:0] emit;
    emit = out_valid_r & out_emit_r;
    o_items[0] = emit[0] ? out_item_r[0] : out_item_r[1];
    o_items[1] = out_item_r[1];
    o_valid = i_ready ? {emit[0] && emit[1], emit[0] || emit[1]} : 2'b00;
  end

`ifndef SYNTHESIS
  initial begin
    assert (QUEUE_DEPTH == (1 << $clog2(QUEUE_DEPTH)) && QUEUE_DEPTH >= 8)
    else $fatal(1, "pcp_coinc_decide: QUEUE_DEPTH %0d", QUEUE_DEPTH);
  end

  // records reach the queue only while it has room
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid[0] |-> queue_count <= QUEUE_CW'(QUEUE_DEPTH - 2));

  // a record that needs state reads both singles final, in every clock that it
  // waits for its verdict
  for (genvar k = 0; k < 2; k++) begin : g_final
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r[k] && needs_state(
        read_record_r[k].item.kind,
        read_record_r[k].pass,
        i_settings[read_record_r[k].item.tag].policy
    ) |-> read_opener[k].final_bit &&
        (read_record_r[k].item.kind == ITEM_DELAYED || read_later[k].final_bit));
  end
`endif

endmodule
