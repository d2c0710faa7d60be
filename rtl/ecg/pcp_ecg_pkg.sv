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

  // clock-fit adds wider than 32 bits, made a quarter per clock
  localparam int FIT_CHUNKS = 4;
  localparam int CHUNK_INDEX_W = $clog2(FIT_CHUNKS);
  localparam logic [CHUNK_INDEX_W-1:0] LAST_CHUNK = CHUNK_INDEX_W'(FIT_CHUNKS - 1);
  localparam int SUM_CHUNK_W = SUM_W / FIT_CHUNKS;
  localparam int SUU_CHUNKS = 3;
  localparam int SUU_CHUNK_W = SUU_W / SUU_CHUNKS;
  localparam int TIME_CHUNK_W = TIME_W / FIT_CHUNKS;
  localparam int DXX_CHUNK_W = DXX_W / FIT_CHUNKS;
  localparam int FIX_CHUNK_W = FIX_W / FIT_CHUNKS;

  // one quarter of a wide add, a + b + carry
  function automatic logic [SUM_CHUNK_W:0] sum_chunk(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*SUM_CHUNK_W+:SUM_CHUNK_W]} +
        {1'b0, b[chunk*SUM_CHUNK_W+:SUM_CHUNK_W]} + (SUM_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [SUU_CHUNK_W:0] suu_chunk(logic [SUU_W-1:0] a, logic [SUU_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*SUU_CHUNK_W+:SUU_CHUNK_W]} +
        {1'b0, b[chunk*SUU_CHUNK_W+:SUU_CHUNK_W]} + (SUU_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [TIME_CHUNK_W:0] time_chunk(
      time_t a, time_t b, logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*TIME_CHUNK_W+:TIME_CHUNK_W]} +
        {1'b0, b[chunk*TIME_CHUNK_W+:TIME_CHUNK_W]} + (TIME_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [DXX_CHUNK_W:0] dxx_chunk(logic [DXX_W-1:0] a, logic [DXX_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*DXX_CHUNK_W+:DXX_CHUNK_W]} +
        {1'b0, b[chunk*DXX_CHUNK_W+:DXX_CHUNK_W]} + (DXX_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [FIX_CHUNK_W:0] fix_chunk(logic [FIX_W-1:0] a, logic [FIX_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*FIX_CHUNK_W+:FIX_CHUNK_W]} +
        {1'b0, b[chunk*FIX_CHUNK_W+:FIX_CHUNK_W]} + (FIX_CHUNK_W + 1)'(carry);
  endfunction

  // frame the front end asks of the adc link
  typedef enum logic [1:0] {
    FRAME_NONE,
    FRAME_COMMAND,
    FRAME_DATA
  } frame_request_e;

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
