module tb_axi_mem (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [                   63:0] i_edge,
    input  logic [  pcp_pkg::AXI_ID_W-1:0] i_awid,
    input  logic [pcp_pkg::AXI_ADDR_W-1:0] i_awaddr,
    input  logic [                    7:0] i_awlen,
    input  logic [                    2:0] i_awsize,
    input  logic [                    1:0] i_awburst,
    input  logic                           i_awlock,
    input  logic [                    3:0] i_awcache,
    input  logic [                    2:0] i_awprot,
    input  logic [                    3:0] i_awqos,
    input  logic                           i_awvalid,
    output logic                           o_awready,
    input  logic [pcp_pkg::AXI_DATA_W-1:0] i_wdata,
    input  logic [pcp_pkg::AXI_STRB_W-1:0] i_wstrb,
    input  logic                           i_wlast,
    input  logic                           i_wvalid,
    output logic                           o_wready,
    output logic [  pcp_pkg::AXI_ID_W-1:0] o_bid,
    output logic [                    1:0] o_bresp,
    output logic                           o_bvalid,
    input  logic                           i_bready
);

  import pcp_pkg::*;
  import tb_top_pkg::*;


  typedef struct packed {
    logic [63:0] addr;
    logic [7:0]  len;
    logic [31:0] index;
  } burst_t;

  typedef struct packed {
    logic [63:0] due;
    logic [1:0]  resp;
  } response_t;

  // controls set by the test
  int mode = AXI_ALWAYS;
  int ready_percent = 70;
  int response_delay_min = 0;
  int response_delay_max = 4;
  longint error_burst = -1;
  logic [63:0] ring_base = 0;
  logic [63:0] ring_size = 0;

  // memory and bookkeeping
  logic [63:0] memory[logic [63:0]];
  longint written_edge[logic [63:0]];
  burst_t address_queue[$];
  response_t response_queue[$];
  longint cycle;
  longint bursts;
  longint beats;
  int outstanding;
  int max_outstanding;
  int beat_in_burst;
  int violations;
  longint errors_sent;
  bit phase;
  bit running;

  // burst log and error responses aimed at DMA loss markers
  bit log_bursts = 0;
  logic [63:0] log_word[$];
  logic [63:0] log_addr[$];
  int log_first[$];
  logic [1:0] log_resp[$];
  longint log_index[$];
  bit marker_error_armed = 0;
  int marker_error_percent = 0;
  logic aw_held;
  logic [AXI_ADDR_W+8-1:0] aw_held_payload;
  logic w_held;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held_payload;

  initial begin
    violations = 0;
    max_outstanding = 0;
    reset_state();
  end

  function automatic void reset_state();
    address_queue.delete();
    response_queue.delete();
    outstanding = 0;
    beat_in_burst = 0;
    bursts = 0;
    beats = 0;
    errors_sent = 0;
    aw_held = 0;
    w_held = 0;
  endfunction

  function automatic void violation(string text);
    violations++;
    $error("AXI rule: %s", text);
  endfunction

  function automatic logic [63:0] read_word(logic [63:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return 64'hDEAD_DEAD_DEAD_DEAD;
  endfunction

  function automatic longint write_edge(logic [63:0] addr);
    if (written_edge.exists(addr)) return written_edge[addr];
    return -1;
  endfunction

  // a burst that starts inside a loss marker always fails, one that holds a whole
  // marker fails at marker_error_percent
  function automatic bit aimed_at_marker(logic [63:0] addr, int words);
    logic [63:0] first;
    bit holds;
    first = read_word(addr);
    if (first[63:56] == {WORD_LOSS, LOSS_DMA_DELAYED} || first[63:56] == {WORD_LOSS, LOSS_DMA_OTHER})
      return 1;
    holds = 0;
    for (int i = 0; i < words; i++) begin
      logic [63:0] word;
      word = read_word(addr + 64'(8 * i));
      if (word[63:56] == {WORD_LOSS, LOSS_DMA_PROMPT}) holds = 1;
    end
    return holds && $urandom_range(99) < marker_error_percent;
  endfunction

  function automatic void log_burst(burst_t burst, logic [1:0] resp);
    log_first.push_back(log_word.size());
    log_resp.push_back(resp);
    log_index.push_back(longint'(burst.index));
    for (int i = 0; i < 2 * (int'(burst.len) + 1); i++) begin
      log_addr.push_back(burst.addr + 64'(8 * i));
      log_word.push_back(read_word(burst.addr + 64'(8 * i)));
    end
  endfunction

  function automatic bit ready_now();
    case (mode)
      AXI_ALWAYS: return 1;
      AXI_RANDOM: return $urandom_range(99) < ready_percent;
      AXI_ALTERNATE: return phase;
      default: return 0;
    endcase
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      phase   = 0;
      running = 0;
    end else begin
      bit b_ready_slot;
      // registers hold their reset values in the cycle that ends at edge 0
      if (running && i_bready !== 1'b1) violation("BREADY low outside reset");
      running = 1;

      // payloads stay stable while valid waits
      if (aw_held && (!i_awvalid || {i_awaddr, i_awlen} != aw_held_payload))
        violation("AW changed before its handshake");
      if (w_held && (!i_wvalid || {i_wdata, i_wstrb, i_wlast} != w_held_payload))
        violation("W changed before its handshake");

      // address channel
      if (i_awvalid && o_awready) begin
        burst_t burst;
        if (i_awaddr[3:0] != 0) violation($sformatf("AWADDR %h not a multiple of 16", i_awaddr));
        if (i_awlen > 15) violation($sformatf("AWLEN %0d", i_awlen));
        if (i_awsize != 3'd4 || i_awburst != 2'd1 || i_awid != 0 || i_awlock != 0 ||
            i_awcache != 4'b0011 || i_awprot != 0 || i_awqos != 0)
          violation("fixed AW field");
        if ({56'd0, i_awaddr[7:0]} + (64'(i_awlen) + 1) * 16 > 256)
          violation($sformatf("burst at %h of %0d beats crosses 256 bytes", i_awaddr, i_awlen + 1));
        if (ring_size != 0 && (i_awaddr < ring_base ||
                               i_awaddr + (64'(i_awlen) + 1) * 16 > ring_base + ring_size))
          violation($sformatf("burst at %h outside the ring", i_awaddr));
        burst.addr  = i_awaddr;
        burst.len   = i_awlen;
        burst.index = bursts[31:0];
        address_queue.push_back(burst);
        bursts++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > MAX_OUTSTANDING)
          violation($sformatf("%0d bursts outstanding", outstanding));
      end

      // data channel
      if (i_wvalid && address_queue.size() == 0 && !i_awvalid)
        violation("write data before its address");
      if (i_wvalid && o_wready) begin
        if (address_queue.size() == 0) begin
          violation("write beat without an address");
        end else begin
          burst_t burst;
          logic [63:0] addr;
          burst = address_queue[0];
          addr  = burst.addr + 64'(beat_in_burst) * 16;
          if (i_wstrb != '1) violation("WSTRB not all ones");
          if (i_wlast != (beat_in_burst == int'(burst.len)))
            violation($sformatf(
                      "WLAST %0d on beat %0d of %0d", i_wlast, beat_in_burst, burst.len + 1));
          memory[addr] = i_wdata[63:0];
          memory[addr+8] = i_wdata[127:64];
          written_edge[addr] = longint'(i_edge);
          written_edge[addr+8] = longint'(i_edge);
          beats++;
          if (beat_in_burst == int'(burst.len)) begin
            response_t response;
            response.due  = cycle + $urandom_range(response_delay_max, response_delay_min);
            response.resp = (longint'(burst.index) == error_burst) ? 2'd2 : 2'd0;
            if (marker_error_armed && aimed_at_marker(burst.addr, 2 * (int'(burst.len) + 1))) begin
              response.resp = 2'd2;
              marker_error_armed = 0;
            end
            if (log_bursts) log_burst(burst, response.resp);
            response_queue.push_back(response);
            void'(address_queue.pop_front());
            beat_in_burst = 0;
          end else begin
            beat_in_burst++;
          end
        end
      end

      // response channel
      if (o_bvalid && i_bready) begin
        void'(response_queue.pop_front());
        outstanding--;
      end
      aw_held = i_awvalid && !o_awready;
      aw_held_payload = {i_awaddr, i_awlen};
      w_held = i_wvalid && !o_wready;
      w_held_payload = {i_wdata, i_wstrb, i_wlast};

      phase = !phase;
      o_awready <= ready_now();
      o_wready  <= ready_now();
      b_ready_slot = (mode == AXI_ALTERNATE) ?
          phase : (mode == AXI_RANDOM ? $urandom_range(99) < ready_percent : 1);
      if (o_bvalid && !i_bready) begin
        o_bvalid <= 1'b1;
      end else if (response_queue.size() > 0 && $signed(
              response_queue[0].due
          ) <= cycle && b_ready_slot && mode != AXI_STOP) begin
        o_bvalid <= 1'b1;
        o_bresp  <= response_queue[0].resp;
        if (response_queue[0].resp != 0) errors_sent++;
      end else begin
        o_bvalid <= 1'b0;
      end
    end
  end

endmodule
