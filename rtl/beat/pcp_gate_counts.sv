module pcp_gate_counts
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
  import pcp_reg_pkg::*;
#(
    // named as in the tagger, with the package value as default
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_GATES = pcp_pkg::MAX_GATES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  gate_event_t                                        i_events[LANES],
    input  gate_flush_t                                        i_flush,
    output logic        [MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] o_counts
);

  localparam int HALF_COUNT_W = 16;

  typedef logic [31:0] count_t;
  typedef logic [HALF_COUNT_W-1:0] half_count_t;

  // open counts of the current beat, by gate and type (0 prompts, 1 delayeds)
  count_t open_r[MAX_GATES][2];
  count_t total_r[MAX_GATES][GATE_COUNTS];

  function automatic logic [1:0] pair_sum(logic [LANES-1:0] bits);
    return {bits[0] && bits[1], bits[0] ^ bits[1]};
  endfunction

  // a + b + carry as two halves, the carry between them from a tree
  // Synthesis builds a lone 32-bit sum as one ripple chain, which does not
  // fit behind the choice of the addend.
  function automatic count_t add_carry(count_t a, count_t b, logic carry);
    half_count_t low_a;
    half_count_t low_b;
    logic [HALF_COUNT_W-1:0] generate_bits;
    logic [HALF_COUNT_W-1:0] propagate_bits;
    logic middle;
    low_a = a[HALF_COUNT_W-1:0];
    low_b = b[HALF_COUNT_W-1:0];
    generate_bits = low_a & low_b;
    propagate_bits = low_a ^ low_b;
    for (int width = HALF_COUNT_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        generate_bits[i]  = generate_bits[2*i+1] || (propagate_bits[2*i+1] && generate_bits[2*i]);
        propagate_bits[i] = propagate_bits[2*i+1] && propagate_bits[2*i];
      end
    end
    middle = generate_bits[0] || (propagate_bits[0] && carry);
    return {
      a[31:HALF_COUNT_W] + b[31:HALF_COUNT_W] + half_count_t'(middle),
      low_a + low_b + half_count_t'(carry)
    };
  endfunction

  // the event vectors are as wide as the package limit
  logic unused_bits;
  assign unused_bits = ^{i_events[0].open_hit, i_events[0].closed_hit, i_events[1].open_hit,
                         i_events[1].closed_hit};

  // A flush in a lane takes effect after the counts of the lanes before it and
  // before the lane's own count, which starts the new open count. It moves the
  // open count into the total of its verdict, and the one coincidence that can
  // join it in that clock goes in as the carry of the same sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < MAX_GATES; g++) begin
        open_r[g][0] <= '0;
        open_r[g][1] <= '0;
        for (int c = 0; c < GATE_COUNTS; c++) begin
          total_r[g][c] <= '0;
        end
      end
    end else begin
      for (int g = 0; g < MAX_GATES; g++) begin
        for (int t = 0; t < 2; t++) begin
          logic [LANES-1:0] open_hit;
          logic [LANES-1:0] closed_hit;
          for (int lane = 0; lane < LANES; lane++) begin
            open_hit[lane]   = i_events[lane].open_hit[g] && (i_events[lane].delayed == t[0]);
            closed_hit[lane] = i_events[lane].closed_hit[g] && (i_events[lane].delayed == t[0]);
          end

          if (i_flush.lane[0]) begin
            open_r[g][t] <= count_t'(pair_sum(open_hit));
          end else if (i_flush.lane[1]) begin
            open_r[g][t] <= count_t'(open_hit[1]);
          end else begin
            open_r[g][t] <= open_r[g][t] + count_t'(pair_sum(open_hit));
          end

          for (int v = 0; v < 2; v++) begin
            logic [LANES-1:0] direct;
            logic flush_here;
            count_t addend;
            logic carry;
            for (int lane = 0; lane < LANES; lane++) begin
              direct[lane] = closed_hit[lane] && (i_events[lane].accepted == (v == 0));
            end
            flush_here = i_flush.verdict[v];
            if (flush_here) begin
              addend = open_r[g][t];
              carry  = (|direct) || (i_flush.lane[1] && open_hit[0]);
            end else begin
              addend = count_t'(pair_sum(direct));
              carry  = 1'b0;
            end
            total_r[g][2*v+t] <= add_carry(total_r[g][2*v+t], addend, carry);
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int c = 0; c < GATE_COUNTS; c++) begin
        o_counts[g][c] = total_r[g][c];
      end
    end
  end

`ifndef SYNTHESIS
  a_one_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_flush.lane
  ) && $onehot0(
      i_flush.verdict
  ) && ((i_flush.lane != '0) == (i_flush.verdict != '0)))
  else $error("pcp_gate_counts: flush of two records or of no verdict");

  // a lane that flushes counts open or is a record, so at most one count joins
  logic [LANES-1:0] closed_lanes;
  logic first_open;
  assign closed_lanes = {|i_events[1].closed_hit, |i_events[0].closed_hit};
  assign first_open   = |i_events[0].open_hit;

  a_one_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flush.lane != '0) |-> $onehot0(
      {closed_lanes, i_flush.lane[1] && first_open}
  ))
  else $error("pcp_gate_counts: more than one count joins a flush");
`endif

endmodule
