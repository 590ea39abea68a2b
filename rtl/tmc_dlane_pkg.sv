package tmc_dlane_pkg;

  import tmc_pkg::*;

  // copy engine
  localparam int unsigned COPY_BYTES = 16;
  localparam int unsigned COPY_IDX_W = 4;
  localparam int unsigned COPY_COUNT_W = 5;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned FAR_COPIES = 2;
  // Far read ports of the history. A 4 KB job also reads two more macro
  // rows of copy A, which hold its page again.
  localparam int unsigned FAR_READS = 4;
  localparam int unsigned FAR_READS_BIG = 2;
  localparam int unsigned FAR_READ_W = 2;
  localparam int unsigned READ_A = 0;
  localparam int unsigned READ_B = 1;
  localparam int unsigned READ_A1 = 2;
  localparam int unsigned READ_A2 = 3;
  localparam int unsigned REPLICA_ROWS = 2;
  localparam int unsigned WINDOW_BYTES = 128;
  localparam int unsigned WINDOW_IDX_W = 7;

  // segments from the parser
  localparam int unsigned LIT_BYTES = 16;
  localparam int unsigned LIT_COUNT_W = 5;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned SEGQ_DEPTH = 16;
  localparam int unsigned SEGQ_COUNT_W = 5;
  localparam int unsigned PUSH_COUNT_W = 3;

  // Output history, 64-byte lines in an even and an odd bank. Copy A holds
  // the whole page and copy B only the lines below 16 KB.
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned LINE_IDX_W = 10;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 8;
  localparam int unsigned COPY_A = 0;
  localparam int unsigned COPY_B = 1;
  localparam int unsigned BANK_DEPTH = PAGE_MAX / LINE_BYTES / 2;
  localparam int unsigned BANK_ADDR_W = 9;
  localparam int unsigned BANK_B_DEPTH = PAGE_16K / LINE_BYTES / 2;
  localparam int unsigned BANK_B_ADDR_W = 7;
  localparam int unsigned BANK_W = LINE_WORDS * ECC_CODE_W;
  localparam int unsigned PAIR_W = 2 * LINE_W;
  localparam int unsigned PAIR_WORDS = 2 * LINE_WORDS;

  // write side holds two bursts of lines
  localparam int unsigned WLINES = 8;
  localparam int unsigned WLINES_COUNT_W = 4;
  localparam int unsigned LINES_PER_BURST = BURST_BYTES / LINE_BYTES;

  // input buffer, 2 KB of beats
  localparam int unsigned IBUF_BEATS = 64;
  localparam int unsigned IBUF_IDX_W = 6;
  localparam int unsigned IBUF_COUNT_W = 7;
  localparam int unsigned RD_BEATS_W = 12;
  localparam int unsigned MAX_RD_BURSTS = 8;

  // parser window of two beats
  localparam int unsigned WIN_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned WIN_IDX_W = 6;
  localparam int unsigned PEEK_BYTES = 36;

  // saturating run-length accumulators
  localparam int unsigned RUN_W = 17;

  // cycles beyond input length plus page size that a job may take
  localparam int unsigned LANE_DEPTH = 96;

  // A dictionary of D bytes ends at the last byte of copy A. Its load adds
  // D / 32 beats and at most this many cycles to a job.
  localparam int unsigned DICT_DEPTH = 16;

  typedef enum logic [2:0] {
    SRC_LANE = 3'd0,
    SRC_WIN  = 3'd1,
    SRC_FAR0 = 3'd4,
    SRC_FAR1 = 3'd5,
    SRC_FAR2 = 3'd6,
    SRC_FAR3 = 3'd7
  } src_e;

  // A segment is up to 16 literals followed by a match, or literals alone.
  // len counts both, and lits the literals ahead of the match.
  typedef struct packed {
    logic                   is_match;
    logic                   far_match;
    logic                   before_page;
    logic [LIT_COUNT_W-1:0] lits;
    logic [SIZE_W-1:0]      len;
    logic [OFFSET_W-1:0]    offset;
    logic [8*LIT_BYTES-1:0] data;
  } dseg_t;

  typedef struct packed {
    src_e                    src;
    logic [WINDOW_IDX_W-1:0] idx;
  } dsrc_t;

endpackage
