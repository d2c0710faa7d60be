// AXI4 write slave with a sparse 64-bit word memory. Ready and response
// timing are set through the variables below, by hierarchical assignment.
module pcp_axi_mem #(
    parameter int unsigned MAX_OUTSTANDING = 8,
    parameter bit CHECK_256 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  3:0] i_awid,
    input  logic [ 63:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic         i_awlock,
    input  logic [  3:0] i_awcache,
    input  logic [  2:0] i_awprot,
    input  logic [  3:0] i_awqos,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_wvalid,
    output logic         o_wready,
    output logic [  3:0] o_bid,
    output logic [  1:0] o_bresp,
    output logic         o_bvalid,
    input  logic         i_bready
);

  // settings: percent of clocks with ready (or a response offered), or alternate clocks
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_valid_pct = 100;
  bit aw_alternate = 1'b0;
  bit w_alternate = 1'b0;
  bit b_alternate = 1'b0;
  int unsigned b_delay_min = 1;
  int unsigned b_delay_max = 4;
  // burst number (from 0 after reset) that gets error_resp, -1 for none
  int error_burst = -1;
  logic [1:0] error_resp = 2'd2;
  // no response is given before this many bursts have been accepted
  int unsigned b_hold_bursts = 0;
  // While armed, a burst that starts inside a DMA loss marker gets error_resp,
  // and so does one that holds a whole marker, at the given percentage. The
  // first error disarms.
  bit marker_error_armed = 1'b0;
  int unsigned marker_error_pct = 0;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     number;
    longint unsigned aw_cycle;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } response_t;

  logic [63:0] mem[longint unsigned];
  burst_t accepted[$];
  burst_t w_pending[$];
  burst_t history[$];
  response_t responses[$];

  int unsigned n_bursts = 0;
  int unsigned n_beats = 0;
  int unsigned n_responses = 0;
  int unsigned n_errors_given = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding_seen = 0;
  int unsigned protocol_errors = 0;
  longint unsigned cycle = 0;
  int unsigned w_beat = 0;
  bit toggle = 1'b0;
  bit reset_seen = 1'b0;
  bit b_presenting = 1'b0;

  logic [63:0] aw_addr_prev;
  logic [7:0] aw_len_prev;
  logic aw_wait_prev = 1'b0;
  logic [127:0] w_data_prev;
  logic w_last_prev;
  logic w_wait_prev = 1'b0;

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("pcp_axi_mem: %s", what);
  endfunction

  function automatic bit ready_draw(int unsigned pct, bit alternate);
    if (alternate) return toggle;
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic bit is_marker_word(logic [63:0] word, int cause);
    return word[63:60] == 4'd10 && word[59:56] == 4'(cause);
  endfunction

  // the burst's words are in memory by its last beat
  function automatic bit marker_error(burst_t burst);
    logic [63:0] first;
    bit has_marker;
    if (!marker_error_armed) return 1'b0;
    first = mem[burst.addr>>3];
    if (is_marker_word(first, 9) || is_marker_word(first, 10)) return 1'b1;
    has_marker = 1'b0;
    for (int unsigned i = 0; i < 2 * burst.beats; i++) begin
      if (is_marker_word(mem[(burst.addr>>3)+i], 8)) has_marker = 1'b1;
    end
    return has_marker && $urandom_range(0, 99) < marker_error_pct;
  endfunction

  function automatic logic [63:0] read_word(longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return 64'hDEAD_BEEF_DEAD_BEEF;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      if (reset_seen && (i_awvalid !== 1'b0 || i_wvalid !== 1'b0 || i_bready !== 1'b0)) begin
        protocol_error("AWVALID, WVALID or BREADY not low in reset");
      end
      reset_seen = 1'b1;
      accepted.delete();
      w_pending.delete();
      responses.delete();
      n_bursts = 0;
      outstanding = 0;
      w_beat = 0;
      aw_wait_prev = 1'b0;
      w_wait_prev = 1'b0;
      b_presenting = 1'b0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bresp <= 2'd0;
      o_bid <= 4'd0;
    end else begin
      reset_seen = 1'b0;

      // stability while waiting
      if (aw_wait_prev && (i_awvalid !== 1'b1 || i_awaddr !== aw_addr_prev ||
                           i_awlen !== aw_len_prev)) begin
        protocol_error("AW dropped or changed before AWREADY");
      end
      if (w_wait_prev && (i_wvalid !== 1'b1 || i_wdata !== w_data_prev ||
                          i_wlast !== w_last_prev)) begin
        protocol_error("W dropped or changed before WREADY");
      end
      aw_wait_prev = i_awvalid && !o_awready;
      aw_addr_prev = i_awaddr;
      aw_len_prev  = i_awlen;
      w_wait_prev  = i_wvalid && !o_wready;
      w_data_prev  = i_wdata;
      w_last_prev  = i_wlast;

      // write data is never offered before its address was taken
      if (i_wvalid === 1'b1 && w_pending.size() == 0) begin
        protocol_error("WVALID before its burst address was accepted");
      end

      // address
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.addr = i_awaddr;
        burst.beats = i_awlen + 1;
        burst.number = n_bursts;
        burst.aw_cycle = cycle;
        if (i_awid !== 4'd0) protocol_error("AWID not 0");
        if (i_awsize !== 3'd4) protocol_error("AWSIZE not 16 bytes");
        if (i_awburst !== 2'd1) protocol_error("AWBURST not INCR");
        if (i_awlock !== 1'b0 || i_awcache !== 4'b0011 || i_awprot !== 3'd0 || i_awqos !== 4'd0)
          protocol_error("AWLOCK, AWCACHE, AWPROT or AWQOS not as specified");
        if (i_awaddr[3:0] !== 4'd0) protocol_error("AWADDR not a multiple of 16");
        if (i_awlen > 8'd15) protocol_error("burst longer than 16 beats");
        if ((i_awaddr >> 12) != ((i_awaddr + 64'(burst.beats * 16) - 1) >> 12))
          protocol_error($sformatf("burst at %h crosses 4 KB", i_awaddr));
        if (CHECK_256 && ((i_awaddr >> 8) != ((i_awaddr + 64'(burst.beats * 16) - 1) >> 8)))
          protocol_error($sformatf(
                         "burst at %h, %0d beats, crosses 256 bytes", i_awaddr, burst.beats));
        n_bursts++;
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (outstanding > MAX_OUTSTANDING)
          protocol_error($sformatf("%0d bursts outstanding", outstanding));
        accepted.push_back(burst);
        w_pending.push_back(burst);
        history.push_back(burst);
      end

      // data
      if (i_wvalid && o_wready && w_pending.size() != 0) begin
        burst_t burst;
        burst = w_pending[0];
        if (i_wstrb !== 16'hFFFF) protocol_error("WSTRB not all ones");
        if (i_wlast !== (w_beat == burst.beats - 1))
          protocol_error($sformatf("WLAST %0b on beat %0d of %0d", i_wlast, w_beat, burst.beats));
        mem[(burst.addr>>3)+2*w_beat]   = i_wdata[63:0];
        mem[(burst.addr>>3)+2*w_beat+1] = i_wdata[127:64];
        n_beats++;
        w_beat++;
        if (w_beat == burst.beats) begin
          response_t response;
          longint unsigned due;
          w_beat = 0;
          void'(w_pending.pop_front());
          due = cycle + $urandom_range(b_delay_min, b_delay_max);
          if (responses.size() != 0 && responses[$].due > due) due = responses[$].due;
          response.due  = due;
          response.resp = (int'(burst.number) == error_burst) ? error_resp : 2'd0;
          if (marker_error(burst)) begin
            response.resp = error_resp;
            marker_error_armed = 1'b0;
          end
          responses.push_back(response);
        end
      end

      // response
      if (b_presenting && i_bready) begin
        b_presenting = 1'b0;
        o_bvalid <= 1'b0;
        outstanding--;
        n_responses++;
        void'(responses.pop_front());
        void'(accepted.pop_front());
      end
      if (!b_presenting && responses.size() != 0 && responses[0].due <= cycle &&
          n_bursts >= b_hold_bursts && ready_draw(
              b_valid_pct, b_alternate
          )) begin
        b_presenting = 1'b1;
        o_bvalid <= 1'b1;
        o_bresp  <= responses[0].resp;
        if (responses[0].resp != 2'd0) n_errors_given++;
      end

      toggle = !toggle;
      o_awready <= ready_draw(aw_ready_pct, aw_alternate);
      o_wready <= ready_draw(w_ready_pct, w_alternate);
      o_bid <= 4'd0;
    end
  end

endmodule
