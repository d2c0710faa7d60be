module pcp_top
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int N_SECTORS    = pcp_netlist_build_pkg::N_SECTORS,
    parameter int N_CRYSTALS   = pcp_netlist_build_pkg::N_CRYSTALS,
    parameter int MAX_GATES    = pcp_netlist_build_pkg::MAX_GATES,
    parameter int SORTER_DEPTH = pcp_netlist_build_pkg::SORTER_DEPTH
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    output logic                              o_irq,
    input  logic [ N_SECTORS-1:0]             i_sector_tvalid,
    output logic [ N_SECTORS-1:0]             o_sector_tready,
    input  logic [ N_SECTORS-1:0][BEAT_W-1:0] i_sector_tdata,
    output logic [  AXI_ID_W-1:0]             o_axi_awid,
    output logic [AXI_ADDR_W-1:0]             o_axi_awaddr,
    output logic [           7:0]             o_axi_awlen,
    output logic [           2:0]             o_axi_awsize,
    output logic [           1:0]             o_axi_awburst,
    output logic                              o_axi_awlock,
    output logic [           3:0]             o_axi_awcache,
    output logic [           2:0]             o_axi_awprot,
    output logic [           3:0]             o_axi_awqos,
    output logic                              o_axi_awvalid,
    input  logic                              i_axi_awready,
    output logic [AXI_DATA_W-1:0]             o_axi_wdata,
    output logic [AXI_STRB_W-1:0]             o_axi_wstrb,
    output logic                              o_axi_wlast,
    output logic                              o_axi_wvalid,
    input  logic                              i_axi_wready,
    input  logic [  AXI_ID_W-1:0]             i_axi_bid,
    input  logic [           1:0]             i_axi_bresp,
    input  logic                              i_axi_bvalid,
    output logic                              o_axi_bready,
    input  logic                              i_apb_psel,
    input  logic                              i_apb_penable,
    input  logic                              i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0]             i_apb_paddr,
    input  logic [APB_DATA_W-1:0]             i_apb_pwdata,
    input  logic [           3:0]             i_apb_pstrb,
    input  logic [           2:0]             i_apb_pprot,
    output logic [APB_DATA_W-1:0]             o_apb_prdata,
    output logic                              o_apb_pready,
    output logic                              o_apb_pslverr,
    output logic                              o_ecg_sclk,
    output logic                              o_ecg_cs_n,
    output logic                              o_ecg_mosi,
    input  logic                              i_ecg_miso,
    input  logic                              i_ecg_drdy_n,
    input  logic                              i_rtrig
);

  pcp_top_gates u_gates (.*);

  // The testbench reads nets inside pcp_top that the netlist has renamed or
  // removed, so the RTL runs beside it on the same inputs and gives those reads
  // under their RTL names. Its outputs are left open, and every output that the
  // testbench checks is the netlist's.
  pcp_top_reference #(
      .N_SECTORS   (N_SECTORS),
      .N_CRYSTALS  (N_CRYSTALS),
      .MAX_GATES   (MAX_GATES),
      .SORTER_DEPTH(SORTER_DEPTH)
  ) u_reference (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_irq          (),
      .i_sector_tvalid(i_sector_tvalid),
      .o_sector_tready(),
      .i_sector_tdata (i_sector_tdata),
      .o_axi_awid     (),
      .o_axi_awaddr   (),
      .o_axi_awlen    (),
      .o_axi_awsize   (),
      .o_axi_awburst  (),
      .o_axi_awlock   (),
      .o_axi_awcache  (),
      .o_axi_awprot   (),
      .o_axi_awqos    (),
      .o_axi_awvalid  (),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (),
      .o_axi_wstrb    (),
      .o_axi_wlast    (),
      .o_axi_wvalid   (),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_prdata   (),
      .o_apb_pready   (),
      .o_apb_pslverr  (),
      .o_ecg_sclk     (),
      .o_ecg_cs_n     (),
      .o_ecg_mosi     (),
      .i_ecg_miso     (i_ecg_miso),
      .i_ecg_drdy_n   (i_ecg_drdy_n),
      .i_rtrig        (i_rtrig)
  );

  // nets read by the testbench
  logic [N_SECTORS-1:0] marker_busy;
  time_t local_time;
  tm_settings_t tm_settings[2];
  logic tm_cur_tag;
  logic [LANES-1:0] merge_valid;
  item_t coinc_in[LANES];
  logic coinc_ready;
  item_t coinc_items[LANES];
  logic [LANES-1:0] coinc_valid;
  logic tagger_ready;
  logic [LANES-1:0][WORD_W-1:0] words;
  logic [LANES-1:0] word_valid;
  logic word_ready;
  beat_event_t beat_event;
  logic beat_event_valid;
  logic [31:0] wr_ptr;
  logic dma_error_event;
  logic watermark_hit;

  assign marker_busy = u_reference.marker_busy;
  assign local_time = u_reference.local_time;
  assign tm_settings = u_reference.tm_settings;
  assign tm_cur_tag = u_reference.tm_cur_tag;
  assign merge_valid = u_reference.merge_valid;
  assign coinc_in = u_reference.coinc_in;
  assign coinc_ready = u_reference.coinc_ready;
  assign coinc_items = u_reference.coinc_items;
  assign coinc_valid = u_reference.coinc_valid;
  assign tagger_ready = u_reference.tagger_ready;
  assign words = u_reference.words;
  assign word_valid = u_reference.word_valid;
  assign word_ready = u_reference.word_ready;
  assign beat_event = u_reference.beat_event;
  assign beat_event_valid = u_reference.beat_event_valid;
  assign wr_ptr = u_reference.wr_ptr;
  assign dma_error_event = u_reference.dma_error_event;
  assign watermark_hit = u_reference.watermark_hit;

  if (1) begin : u_gate_tagger
    logic  take_a;
    logic  take_b;
    item_t a_item;
    item_t b_item;
    assign take_a = u_reference.u_gate_tagger.take_a;
    assign take_b = u_reference.u_gate_tagger.take_b;
    assign a_item = u_reference.u_gate_tagger.a_item;
    assign b_item = u_reference.u_gate_tagger.b_item;
  end

  if (1) begin : u_coinc
    pairing_t settings_r[2];
    match_t match_lanes[LANES];
    logic [LANES-1:0] match_valid;
    logic [1:0] line_empty;
    assign settings_r  = u_reference.u_coinc.settings_r;
    assign match_lanes = u_reference.u_coinc.match_lanes;
    assign match_valid = u_reference.u_coinc.match_valid;
    assign line_empty  = u_reference.u_coinc.line_empty;
    if (1) begin : u_prompt
      logic [OPEN_MAX-1:0] list_valid_r;
      assign list_valid_r = u_reference.u_coinc.u_prompt.list_valid_r;
    end
  end

  // the netlist holds one build
  initial begin
    if (N_SECTORS != pcp_netlist_build_pkg::N_SECTORS || N_CRYSTALS != pcp_netlist_build_pkg::N_CRYSTALS ||
        MAX_GATES != pcp_netlist_build_pkg::MAX_GATES ||
        SORTER_DEPTH != pcp_netlist_build_pkg::SORTER_DEPTH)
      $fatal(
          1,
          "pcp_top: parameters %0d/%0d/%0d/%0d differ from the synthesized build %0d/%0d/%0d/%0d",
          N_SECTORS,
          N_CRYSTALS,
          MAX_GATES,
          SORTER_DEPTH,
          pcp_netlist_build_pkg::N_SECTORS,
          pcp_netlist_build_pkg::N_CRYSTALS,
          pcp_netlist_build_pkg::MAX_GATES,
          pcp_netlist_build_pkg::SORTER_DEPTH
      );
  end

endmodule
