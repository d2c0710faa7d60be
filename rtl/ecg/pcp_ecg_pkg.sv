package pcp_ecg_pkg;

  import pcp_pkg::*;

  // spi frames
  localparam int SPI_DIV_W = 8;
  localparam int SPI_FRAME_W = 24;
  localparam int SPI_COMMAND_W = 8;
  localparam logic [SPI_COMMAND_W-1:0] SPI_START = 8'h08;
  localparam logic [SPI_COMMAND_W-1:0] SPI_STOP = 8'h0A;

  // front end
  localparam int ARRIVAL_DELAY = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int RUN_W = 16;
  localparam int CATCH_UP_W = 4;
  localparam int FRONTEND_COUNTS = pcp_reg_pkg::ECG_COUNT_LEADOFF + 1;

  // clock fit
  localparam int FIT_WINDOW = 4096;
  localparam int OUTPUT_SPACING = 128;
  localparam int FIT_SPAN = 8192;
  localparam int SLOT_W = $clog2(FIT_WINDOW);
  localparam int COUNT_W = SLOT_W + 1;
  localparam int DIST_W = $clog2(FIT_SPAN);
  localparam int SLOT_INDEX_W = 16;
  localparam int SLOT_WIDTH = SLOT_INDEX_W + TIME_W;
  localparam int SUM_W = 80;
  localparam int SU_W = COUNT_W + DIST_W;
  localparam int SUU_W = COUNT_W + 2 * DIST_W;
  localparam int DXX_W = 2 * COUNT_W + 2 * DIST_W;
  localparam int FIX_W = TIME_W + ECG_PERIOD_FRAC_W;
  localparam int MUL_B_W = SU_W;
  localparam int MUL_STEPS_W = $clog2(MUL_B_W + 1);

  // slope: round(2^16 Dxy / Dxx) as floor((2^17 Dxy + Dxx) / (2 Dxx))
  localparam int DXY_LIMIT_W = 77;
  localparam int SLOPE_NUM_W = DXY_LIMIT_W + ECG_PERIOD_FRAC_W + 1;
  localparam int SLOPE_DEN_W = 50;

  // intercept: round(A / N) as floor((2|A| + N - neg) / (2N))
  localparam int OFFSET_LIMIT_W = 70;
  localparam int OFFSET_NUM_W = OFFSET_LIMIT_W + 2;
  localparam int OFFSET_DEN_W = COUNT_W + 1;

  typedef enum logic [1:0] {
    KIND_TIMED   = 2'd0,
    KIND_OVERRUN = 2'd1,
    KIND_MISSING = 2'd2,
    KIND_RSVD    = 2'd3
  } sample_kind_e;

  // an index taken by the timeline, waiting for its value
  typedef struct packed {
    sample_kind_e           kind;
    logic [ECG_INDEX_W-1:0] index;
    time_t                  arrival;
  } slot_entry_t;

  // the fit line as fed back to the front end
  typedef struct packed {
    logic                    valid;
    logic [ECG_INDEX_W-1:0]  index;
    logic [FIX_W-1:0]        time_fixed;
    logic [ECG_PERIOD_W-1:0] period;
  } fit_line_t;

endpackage
