package pcp_dma_pkg;

  import pcp_pkg::*;

  localparam int IN_FIFO_DEPTH = 2;
  localparam int BEAT_FIFO_DEPTH = 32;
  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int BURST_LEN_W = $clog2(BURST_BEATS);
  localparam int BURST_WORDS_W = $clog2(2 * BURST_BEATS + 1);
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int RING_W = 32;
  localparam int LOST_W = BURST_WORDS_W + 1;

  // room limits below RING_SIZE for the first word of a clock
  localparam int ROOM_MARGIN = 2 * WORD_BYTES;
  localparam int LIMIT_OTHER = ROOM_MARGIN + WORD_BYTES;
  localparam int LIMIT_COINC = LIMIT_OTHER + RING_RESERVE_BYTES;

  localparam logic [1:0] AXI_RESP_OKAY = 2'd0;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef enum logic [1:0] {
    CLASS_NULL    = 2'd0,
    CLASS_PROMPT  = 2'd1,
    CLASS_DELAYED = 2'd2,
    CLASS_OTHER   = 2'd3
  } word_class_e;

  typedef enum logic [1:0] {
    LOSS_COUNT_PROMPT  = 2'd0,
    LOSS_COUNT_DELAYED = 2'd1,
    LOSS_COUNT_OTHER   = 2'd2
  } loss_count_e;

  localparam int LOSS_COUNTS = 3;

  typedef struct packed {
    logic              valid1;
    logic [WORD_W-1:0] word1;
    logic [WORD_W-1:0] word0;
  } word_pair_t;

  typedef word_class_e [1:0] beat_classes_t;

  typedef struct packed {
    beat_classes_t         classes;
    logic [AXI_DATA_W-1:0] data;
  } ring_beat_t;

  typedef struct packed {
    logic [BURST_LEN_W-1:0]   len;
    logic [BURST_WORDS_W-1:0] prompts;
    logic [BURST_WORDS_W-1:0] delayeds;
    logic [BURST_WORDS_W-1:0] others;
  } burst_info_t;

  // plain ring arithmetic, the reference for the assertions
  function automatic logic [RING_W-1:0] ring_add(logic [RING_W-1:0] offset,
                                                 logic [RING_W-1:0] delta, logic [RING_W-1:0] size);
    logic [RING_W:0] sum;
    sum = {1'b0, offset} + {1'b0, delta};
    return (sum >= {1'b0, size}) ? RING_W'(sum - {1'b0, size}) : sum[RING_W-1:0];
  endfunction

  function automatic logic [RING_W-1:0] ring_distance(
      logic [RING_W-1:0] to, logic [RING_W-1:0] from, logic [RING_W-1:0] size);
    return (to >= from) ? to - from : to - from + size;
  endfunction

  function automatic word_class_e word_class(word_type_e word_type);
    case (word_type)
      WORD_PROMPT:  return CLASS_PROMPT;
      WORD_DELAYED: return CLASS_DELAYED;
      default:      return CLASS_OTHER;
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] dma_loss_word(loss_cause_e cause, logic [31:0] count);
    loss_word_t word;
    word = '0;
    word.word_type = WORD_LOSS;
    word.cause = cause;
    word.count = count;
    return word;
  endfunction

  // the count of a DMA loss marker word of the given class, zero for any other word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] marker_count(logic [WORD_W-1:0] word, logic [1:0] count_class);
    /* verilator lint_on UNUSEDSIGNAL */
    logic is_marker;
    is_marker = (word[WORD_W-1-:4] == 4'(WORD_LOSS)) &&
        (word[WORD_W-5-:4] == 4'(LOSS_DMA_PROMPT) + 4'(count_class));
    return is_marker ? word[31:0] : '0;
  endfunction

endpackage
