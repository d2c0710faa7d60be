module tb_sector_links #(
    parameter int N_SECTORS = 16
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic [         63:0]                            i_edge,
    output logic [N_SECTORS-1:0]                            o_tvalid,
    input  logic [N_SECTORS-1:0]                            i_tready,
    output logic [N_SECTORS-1:0][tb_top_pkg::BEAT_BITS-1:0] o_tdata
);

  import pcp_pkg::*;
  import pcp_model_pkg::*;
  import tb_top_pkg::*;

  // controls set by the test
  bit enable = 0;
  int idle_percent = 30;
  int gap_percent = 0;
  longint silence_from[N_SECTORS];
  longint silence_until[N_SECTORS];
  longint stale_timeout = 65536;
  bit prime = 0;
  bit table_access = 0;
  int sorter_depth = 32;
  int early_backpressure;
  int marker_wait_clocks;
  longint first_early_edge;

  // what was seen
  longint accepted[N_SECTORS];
  longint accepted_singles[N_SECTORS];
  longint silent[N_SECTORS];
  bit stale[N_SECTORS];
  int stale_episodes[N_SECTORS];
  longint stale_edge[N_SECTORS][$];
  longint rejoin_edge[N_SECTORS][$];
  int ambiguous_silences;
  longint backpressure_clocks;
  longint offered_clocks;
  longint first_accept_edge;

  initial begin
    for (int s = 0; s < N_SECTORS; s++) begin
      silence_from[s]  = -1;
      silence_until[s] = -1;
    end
    clear_counts();
  end

  function automatic void clear_counts();
    for (int s = 0; s < N_SECTORS; s++) begin
      accepted[s] = 0;
      accepted_singles[s] = 0;
      silent[s] = 0;
      stale[s] = 0;
      stale_episodes[s] = 0;
      stale_edge[s].delete();
      rejoin_edge[s].delete();
    end
    ambiguous_silences = 0;
    backpressure_clocks = 0;
    offered_clocks = 0;
    first_accept_edge = -1;
    early_backpressure = 0;
    marker_wait_clocks = 0;
    first_early_edge = -1;
  endfunction

  function automatic bit silenced(int sector, longint edge_n);
    return edge_n >= silence_from[sector] && edge_n < silence_until[sector];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        silent[s] = 0;
        stale[s]  = 0;

        // a beat offered before reset ends, for the first cycle after it
        if (prime && !o_tvalid[s] && traffic.pending[s].size() > 0) begin
          o_tvalid[s] <= 1'b1;
          o_tdata[s]  <= traffic.pending[s][0].data;
          void'(traffic.pending[s].pop_front());
        end else if (!prime) begin
          o_tvalid[s] <= 1'b0;
        end
      end
    end else begin
      longint edge_n;
      longint now;
      edge_n = longint'(i_edge);
      now = model.local_time(edge_n + 1);
      if (traffic.generating()) traffic.generate_until(now + 2 * DISORDER_BOUND);
      for (int s = 0; s < N_SECTORS; s++) begin
        bit free;

        // silence and stale tracking on TVALID
        if (o_tvalid[s]) begin
          offered_clocks++;
          if (stale[s]) begin
            model.add_rejoin_beat(s, int'(accepted[s]));
            rejoin_edge[s].push_back(edge_n);
            stale[s] = 0;
          end
          if (silent[s] > stale_timeout - 8 && silent[s] < stale_timeout + 8) ambiguous_silences++;
          silent[s] = 0;
        end else begin
          silent[s]++;
          if (silent[s] == stale_timeout) begin
            stale[s] = 1;
            stale_episodes[s]++;
            stale_edge[s].push_back(edge_n);
            if ($test$plusargs("trace_stale")) $display("sector %0d stale at edge %0d", s, edge_n);
          end
        end

        // TREADY may be low for a full sorter, so never before SORTER_DEPTH singles came in,
        // and for a rejoin that waits on the sector's pending marker
        if (edge_n >= 1 && i_tready[s] !== 1'b1 && tb_top.dut.marker_busy[s] === 1'b1)
          marker_wait_clocks++;
        if (edge_n >= 1 && i_tready[s] !== 1'b1 && !table_access && accepted_singles[s] < sorter_depth &&
            tb_top.dut.marker_busy[s] !== 1'b1)
        begin
          early_backpressure++;
          if (first_early_edge < 0) begin
            first_early_edge = edge_n;
            $display("sector %0d: TREADY low at edge %0d after %0d singles", s, edge_n,
                     accepted_singles[s]);
          end
        end

        free = !o_tvalid[s];
        if (o_tvalid[s] && i_tready[s]) begin
          model.add_beat(s, edge_n, o_tdata[s]);
          if (first_accept_edge < 0) first_accept_edge = edge_n;
          accepted[s]++;
          if (o_tdata[s][127:126] == BEAT_SINGLE) accepted_singles[s]++;
          free = 1;
        end else if (o_tvalid[s]) begin
          backpressure_clocks++;
        end

        // the next beat
        if (free) begin
          o_tvalid[s] <= 1'b0;
          if (enable && !silenced(s, edge_n + 1) && $urandom_range(99) >= gap_percent) begin
            if (traffic.pending[s].size() > 0 && $signed(traffic.pending[s][0].send) <= now) begin
              o_tvalid[s] <= 1'b1;
              o_tdata[s]  <= traffic.pending[s][0].data;
              void'(traffic.pending[s].pop_front());
            end else if ($urandom_range(99) < idle_percent) begin
              o_tvalid[s] <= 1'b1;
              o_tdata[s]  <= idle_beat(traffic.watermark(s, now));
            end
          end
        end
      end
    end
  end

endmodule
