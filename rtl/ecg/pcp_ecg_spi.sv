module pcp_ecg_spi
  import pcp_ecg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic           [    SPI_DIV_W-1:0] i_spi_div,
    input  frame_request_e                     i_frame_request,
    input  logic           [SPI_COMMAND_W-1:0] i_command,
    output logic                               o_idle,
    output logic                               o_frame_done,
    output logic                               o_data_done,
    output logic           [  SPI_FRAME_W-1:0] o_rx,
    output logic                               o_sclk,
    output logic                               o_cs_n,
    output logic                               o_mosi,
    input  logic                               i_miso
);

  localparam int BIT_COUNT_W = $clog2(SPI_FRAME_W + 1);

  typedef enum logic [2:0] {
    SPI_IDLE,
    SPI_LEAD,
    SPI_HIGH,
    SPI_LOW,
    SPI_TRAIL,
    SPI_GAP
  } spi_state_e;

  spi_state_e spi_state_r;
  logic [SPI_DIV_W-1:0] div_r;
  logic [SPI_DIV_W-1:0] half_r;
  logic [BIT_COUNT_W-1:0] bits_r;
  logic [SPI_FRAME_W-1:0] tx_r;
  logic [SPI_FRAME_W-1:0] rx_r;
  logic data_frame_r;
  logic cs_n_r;
  logic sclk_r;
  logic mosi_r;
  logic half_end;
  logic frame_done;

  assign half_end   = (half_r == SPI_DIV_W'(1));
  assign frame_done = (spi_state_r == SPI_TRAIL) && half_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spi_state_r  <= SPI_IDLE;
      div_r        <= SPI_DIV_W'(1);
      half_r       <= '0;
      bits_r       <= '0;
      tx_r         <= '0;
      rx_r         <= '0;
      data_frame_r <= 1'b0;
      cs_n_r       <= 1'b1;
      sclk_r       <= 1'b0;
      mosi_r       <= 1'b0;
    end else begin
      if (spi_state_r != SPI_IDLE) begin
        half_r <= half_end ? div_r : half_r - 1'b1;
      end
      case (spi_state_r)
        SPI_IDLE: begin
          if (i_frame_request != FRAME_NONE) begin
            div_r        <= i_spi_div;
            half_r       <= i_spi_div;
            data_frame_r <= (i_frame_request == FRAME_DATA);
            cs_n_r       <= 1'b0;
            if (i_frame_request == FRAME_DATA) begin
              bits_r <= BIT_COUNT_W'(SPI_FRAME_W);
              tx_r   <= '0;
              mosi_r <= 1'b0;
            end else begin
              bits_r <= BIT_COUNT_W'(SPI_COMMAND_W);
              tx_r   <= {i_command, (SPI_FRAME_W - SPI_COMMAND_W)'(0)};
              mosi_r <= i_command[SPI_COMMAND_W-1];
            end
            spi_state_r <= SPI_LEAD;
          end
        end
        SPI_LEAD, SPI_LOW: begin
          if (half_end) begin
            sclk_r      <= 1'b1;
            rx_r        <= {rx_r[SPI_FRAME_W-2:0], i_miso};
            spi_state_r <= SPI_HIGH;
          end
        end
        SPI_HIGH: begin
          if (half_end) begin
            sclk_r <= 1'b0;
            bits_r <= bits_r - 1'b1;
            if (bits_r == BIT_COUNT_W'(1)) begin
              mosi_r      <= 1'b0;
              spi_state_r <= SPI_TRAIL;
            end else begin
              tx_r        <= {tx_r[SPI_FRAME_W-2:0], 1'b0};
              mosi_r      <= tx_r[SPI_FRAME_W-2];
              spi_state_r <= SPI_LOW;
            end
          end
        end
        SPI_TRAIL: begin
          if (half_end) begin
            cs_n_r      <= 1'b1;
            spi_state_r <= SPI_GAP;
          end
        end
        SPI_GAP: begin
          if (half_end) begin
            spi_state_r <= SPI_IDLE;
          end
        end
        default: spi_state_r <= SPI_IDLE;
      endcase
    end
  end

  assign o_idle       = (spi_state_r == SPI_IDLE);
  assign o_frame_done = frame_done;
  assign o_data_done  = frame_done && data_frame_r;
  assign o_rx         = rx_r;
  assign o_sclk       = sclk_r;
  assign o_cs_n       = cs_n_r;
  assign o_mosi       = mosi_r;

  // assertions
`ifndef SYNTHESIS
  a_sclk_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sclk_r |-> !cs_n_r)
  else $error("pcp_ecg_spi: SCLK high outside a frame");

  a_div_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spi_state_r == SPI_IDLE && i_frame_request != FRAME_NONE |-> i_spi_div != '0)
  else $error("pcp_ecg_spi: frame started with SPI_DIV zero");
`endif

endmodule
