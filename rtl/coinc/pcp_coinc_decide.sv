module pcp_coinc_decide
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned SLOT_DEPTH = 32,
    parameter int unsigned LINE_SLOTS = 80,
    localparam int unsigned SLOT_W = $clog2(SLOT_DEPTH),
    localparam int unsigned QUEUE_CW = $clog2(QUEUE_DEPTH + 1)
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

  logic [1:0] queue_push;
  logic [RECORD_W-1:0] queue_in[2];
  logic [1:0] queue_pop;
  logic [RECORD_W-1:0] queue_out[2];
  logic [QUEUE_CW-1:0] queue_count;
  record_t head[2];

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
  // room for two records and the two in the enumeration
  assign o_room  = queue_count <= QUEUE_CW'(QUEUE_DEPTH - 4);
  assign o_busy  = queue_count != '0;
  assign o_head  = head[0].anchor;

  // a record is decided once the narrow state of both singles is final
  function automatic logic [1:0] decide(record_t record, pairing_t settings[2],
                                        narrow_t slot_state[SLOT_DEPTH],
                                        narrow_t line_state[LINE_SLOTS]);
    logic ready;
    logic emit;
    policy_e policy;
    narrow_t opener;
    narrow_t later;
    policy = settings[record.item.tag].policy;
    ready  = 1'b1;
    emit   = 1'b1;
    if (record.item.kind == ITEM_PROMPT) begin
      opener = slot_state[SLOT_W'(record.opener)];
      later  = slot_state[SLOT_W'(record.anchor)];
      if (!record.pass) emit = 1'b0;
      else if (policy == POLICY_DISCARD) begin
        ready = opener.final_bit && later.final_bit;
        emit  = opener.mult == MULT_W'(1) && later.mult == MULT_W'(1);
      end else if (policy == POLICY_BEST) begin
        ready = opener.final_bit && later.final_bit;
        emit  = opener.best_valid && opener.best == record.anchor && later.best_valid
            && later.best == record.opener;
      end
    end else if (record.item.kind == ITEM_DELAYED) begin
      opener = line_state[record.line];
      if (!record.pass) emit = 1'b0;
      else if (policy == POLICY_DISCARD) begin
        ready = opener.final_bit;
        emit  = opener.mult == MULT_W'(1) && record.live_mult == MULT_W'(1);
      end else if (policy == POLICY_BEST) begin
        ready = opener.final_bit;
        emit  = opener.best_valid && opener.best == record.anchor && record.live_best_valid
            && record.live_best == record.line;
      end
    end
    return {ready, emit};
  endfunction

  always_comb begin
    logic [1:0] verdict[2];
    logic [1:0] take;
    logic [1:0] emit;
    verdict[0] = decide(head[0], i_settings, i_slot_state, i_line_state);
    verdict[1] = decide(head[1], i_settings, i_slot_state, i_line_state);
    take[0] = i_ready && queue_count != '0 && verdict[0][1];
    take[1] = take[0] && queue_count >= QUEUE_CW'(2) && verdict[1][1];
    emit = {take[1] && verdict[1][0], take[0] && verdict[0][0]};
    queue_pop = {1'b0, take[0]} + {1'b0, take[1]};
    o_items[0] = emit[0] ? head[0].item : head[1].item;
    o_items[1] = head[1].item;
    o_valid = {emit[0] && emit[1], emit[0] || emit[1]};
  end

`ifndef SYNTHESIS
  initial begin
    assert (QUEUE_DEPTH == (1 << $clog2(QUEUE_DEPTH)) && QUEUE_DEPTH >= 4)
    else $fatal(1, "pcp_coinc_decide: QUEUE_DEPTH %0d", QUEUE_DEPTH);
  end

  // records reach the queue only while it has room
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid[0] |-> queue_count <= QUEUE_CW'(QUEUE_DEPTH - 2));
`endif

endmodule
