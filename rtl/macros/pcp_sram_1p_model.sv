module pcp_sram_1p_model #(
    parameter int unsigned AW = 9,
    parameter int unsigned DW = 64
) (
    input  logic          A_CLK,
    input  logic          A_MEN,
    input  logic          A_WEN,
    input  logic          A_REN,
    input  logic [AW-1:0] A_ADDR,
    input  logic [DW-1:0] A_DIN,
    input  logic          A_DLY,
    output logic [DW-1:0] A_DOUT,
    input  logic [DW-1:0] A_BM,
    input  logic          A_BIST_CLK,
    input  logic          A_BIST_EN,
    input  logic          A_BIST_MEN,
    input  logic          A_BIST_WEN,
    input  logic          A_BIST_REN,
    input  logic [AW-1:0] A_BIST_ADDR,
    input  logic [DW-1:0] A_BIST_DIN,
    input  logic [DW-1:0] A_BIST_BM
);

  logic [DW-1:0] mem_q  [2**AW];
  logic [DW-1:0] dout_q;
  logic [DW-1:0] merged;

  assign merged = (mem_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  always_ff @(posedge A_CLK) begin
    if (A_MEN) begin
      if (A_WEN) begin
        mem_q[A_ADDR] <= merged;
        if (A_REN) begin
          dout_q <= merged;
        end
      end else if (A_REN) begin
        dout_q <= mem_q[A_ADDR];
      end
    end
  end

  assign A_DOUT = dout_q;

  // assertions
  a_bist_off :
  assert property (@(posedge A_CLK) A_BIST_EN === 1'b0)
  else $error("%m: A_BIST_EN is not tied low");

  a_ctrl_known :
  assert property (@(posedge A_CLK) !$isunknown(A_MEN) && (!A_MEN || !$isunknown({A_WEN, A_REN})))
  else $error("%m: unknown memory, write or read enable");

  a_addr_known :
  assert property (@(posedge A_CLK) A_MEN && (A_WEN || A_REN) |-> !$isunknown(A_ADDR))
  else $error("%m: unknown address on an access");

  a_dly_set :
  assert property (@(posedge A_CLK) A_DLY === 1'b1)
  else $error("%m: A_DLY is not tied high");

  // read the unmodelled bist pins to keep lint quiet
  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule
