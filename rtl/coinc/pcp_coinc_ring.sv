module pcp_coinc_ring
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 32,
    localparam int unsigned SLOT_W = $clog2(SLOT_DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  seq_t                  i_alloc_seq,
    input  logic     [       1:0] i_alloc,
    input  time_t                 i_alloc_stamp  [         2],
    input  crystal_t              i_alloc_crystal[         2],
    input  logic     [       1:0] i_alloc_tag,
    input  logic     [PROMPT_N:0] i_close,
    input  seq_t     [PROMPT_N:0] i_close_seq,
    input  score_t   [PROMPT_N:0] i_close_score,
    input  seq_t                  i_release,
    input  seq_t                  i_done,
    output logic                  o_room,
    output logic     [ TOF_W-1:0] o_start        [SLOT_DEPTH],
    output crystal_t              o_crystal      [SLOT_DEPTH],
    output logic                  o_tag          [SLOT_DEPTH],
    output narrow_t               o_state        [SLOT_DEPTH]
);

  logic [TOF_W-1:0] start_r[SLOT_DEPTH];
  crystal_t crystal_r[SLOT_DEPTH];
  logic tag_r[SLOT_DEPTH];
  narrow_t state_r[SLOT_DEPTH];
  seq_t release_r[SLOT_DEPTH];
  seq_t tail_r, tail_nxt;
  seq_t used;

  // slot data, written when the single takes its slot; a pair needs only the low
  // bits of the time for its TOF
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      if (i_alloc[i]) begin
        start_r[SLOT_W'(i_alloc_seq+seq_t'(i))] <= i_alloc_stamp[i][TOF_W-1:0];
        crystal_r[SLOT_W'(i_alloc_seq+seq_t'(i))] <= i_alloc_crystal[i];
        tag_r[SLOT_W'(i_alloc_seq+seq_t'(i))] <= i_alloc_tag[i];
      end
    end
  end

  // narrow state, final once the prompt window has closed
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOT_DEPTH; s++) begin
      logic take_alloc;
      take_alloc = 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (i_alloc[i] && SLOT_W'(i_alloc_seq + seq_t'(i)) == SLOT_W'(s)) take_alloc = 1'b1;
      end
      if (!i_rst_n) state_r[s].final_bit <= 1'b0;
      else if (take_alloc) state_r[s].final_bit <= 1'b0;
      for (int j = 0; j <= PROMPT_N; j++) begin
        if (i_close[j] && SLOT_W'(i_close_seq[j]) == SLOT_W'(s)) begin
          state_r[s].final_bit <= 1'b1;
          state_r[s].mult <= i_close_score[j].mult;
          state_r[s].best_valid <= i_close_score[j].best_valid;
          state_r[s].best <= i_close_score[j].best;
          release_r[s] <= i_release;
        end
      end
    end
  end

  // slots leave in order, once closed and every anchor before their release is decided
  always_comb begin
    logic [1:0] step;
    step = '0;
    if (tail_r != i_alloc_seq && state_r[SLOT_W'(tail_r)].final_bit && seq_at_or_before(
            release_r[SLOT_W'(tail_r)], i_done
        )) begin
      step = 2'd1;
      if (tail_r + 1'b1 != i_alloc_seq && state_r[SLOT_W'(tail_r+1'b1)].final_bit &&
          seq_at_or_before(
              release_r[SLOT_W'(tail_r+1'b1)], i_done
          ))
        step = 2'd2;
    end
    tail_nxt = tail_r + seq_t'(step);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tail_r <= '0;
    else tail_r <= tail_nxt;
  end

  assign used = i_alloc_seq - tail_r;
  assign o_room = used <= seq_t'(SLOT_DEPTH - 2);

  assign o_start = start_r;
  assign o_crystal = crystal_r;
  assign o_tag = tag_r;
  assign o_state = state_r;

`ifndef SYNTHESIS
  initial begin
    assert (SLOT_DEPTH == (1 << SLOT_W) && SLOT_DEPTH >= 4 && SLOT_DEPTH <= 64)
    else $fatal(1, "pcp_coinc_ring: SLOT_DEPTH %0d", SLOT_DEPTH);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= seq_t'(SLOT_DEPTH));

  // a slot is taken only once freed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc[0] |-> used < seq_t'(SLOT_DEPTH));
`endif

endmodule
