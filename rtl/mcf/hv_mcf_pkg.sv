// each submodule uses a part of these constants
/* verilator lint_off UNUSEDPARAM */
package hv_mcf_pkg;
  import hv_pkg::*;

  // cache geometry
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned SET_ROW_W = 4;
  localparam int unsigned SET_W = SET_ROW_W + BANK_W;
  localparam int unsigned NUM_SETS = 1 << SET_W;
  localparam int unsigned ROWS_PER_LINE = 4;
  localparam int unsigned BANK_DEPTH = (1 << SET_ROW_W) * NUM_WAYS * ROWS_PER_LINE;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned NUM_RAMS = 2 * NUM_BANKS;
  localparam int unsigned RAM_DEPTH = BANK_DEPTH / 2;
  localparam int unsigned LINE_ROW_W = 10;
  localparam int unsigned TAG_W = DPB_IDX_W + 1 + (LINE_ROW_W - SET_ROW_W) + (MB_X_W - BANK_W);

  // a command spans at most three line columns and four macroblock rows
  localparam int unsigned MAX_COLS = 3;
  localparam int unsigned MAX_MB_ROWS = 4;
  localparam int unsigned LINES_PER_MB = 4;
  localparam int unsigned WINDOW_BYTES = MAX_COLS * BEAT_BYTES;

  // queues
  localparam int unsigned CMD_DEPTH = 16;
  localparam int unsigned CMD_SEQ_W = $clog2(CMD_DEPTH) + 1;
  localparam int unsigned FILL_DEPTH = 32;
  localparam int unsigned FILL_PTR_W = 9;
  localparam int unsigned OUT_DEPTH = 8;

  // a step holds up to two lines of one column, looked up together, and closes up to three bursts
  localparam int unsigned STEP_LINES = 2;
  localparam int unsigned FILL_PUSH_MAX = STEP_LINES + 1;
  localparam int unsigned FILL_PUSH_W = $clog2(FILL_PUSH_MAX + 1);

  localparam int unsigned ROW_BYTES = REF_ROW_SAMPLES;
  localparam int unsigned WIN_IDX_W = $clog2(WINDOW_BYTES);

  // access rows to stored rows, MAP_WEAVE being a field access to frame-ordered macroblocks
  typedef enum logic [1:0] {
    MAP_FRAME = 2'd0,
    MAP_FIELD = 2'd1,
    MAP_SPLIT = 2'd2,
    MAP_WEAVE = 2'd3
  } map_e;

  // rows of a buffer that is not assigned are gray
  localparam logic [PIX_W-1:0] GRAY_SAMPLE = PIX_W'(128);

  // everything the row side needs about one command
  typedef struct packed {
    logic                          gray;
    logic                          chroma;
    map_e                          map;
    logic                          bottom;
    logic [3:0]                    hash;
    logic [MB_Y_W-1:0]             m0;
    logic [BANK_W-1:0]             c0_bank;
    logic [1:0]                    ncol_m1;
    logic signed [REF_COORD_W-1:0] y;
    logic [4:0]                    height;
    logic [PIX_DIM_W-1:0]          y_max;
    logic signed [7:0]             x_pos;
    logic [5:0]                    x_max;
    logic [4:0]                    width;
  } row_cmd_t;

  // a command after clamping, as the tag side walks it
  typedef struct packed {
    logic [DPB_IDX_W-1:0] dpb;
    logic [MB_Y_W-1:0]    m1;
    logic [1:0]           k_first;
    logic [1:0]           k_last;
    logic [1:0]           k_min;
    logic [1:0]           k_max;
    logic [MB_X_W-1:0]    c0;
    logic [PIX_DIM_W-1:0] y_lo;
    logic [PIX_DIM_W-1:0] y_hi;
    logic [ADDR_W-1:0]    mb_addr;
    row_cmd_t             row;
  } walk_cmd_t;

  // one line of a step after its tag lookup
  typedef struct packed {
    logic [1:0]           m_off;
    logic [1:0]           k;
    logic [WAY_W-1:0]     way;
    logic                 used;
    logic                 miss;
    logic [1:0]           miss_first;
    logic [1:0]           miss_last;
    logic [ADDR_W-1:0]    mb_addr;
    logic [SET_ROW_W-1:0] base_row;
  } step_line_t;

  // lines of one column of a command in walk order, the second one unused at the column end
  typedef struct packed {
    logic [CMD_SEQ_W-1:0]        seq;
    logic [1:0]                  col;
    logic [3:0]                  hash;
    logic [BANK_W-1:0]           bank;
    logic                        last_in_col;
    logic                        last_in_cmd;
    step_line_t [STEP_LINES-1:0] line;
  } step_t;

  // one burst of missing rows inside a macroblock
  typedef struct packed {
    logic [ADDR_W-1:0]                  addr;
    logic [3:0]                         beats_m1;
    logic [3:0]                         slot;
    logic [BANK_W-1:0]                  bank;
    logic [SET_ROW_W-1:0]               base_row;
    logic [3:0]                         hash;
    logic [LINES_PER_MB-1:0][WAY_W-1:0] ways;
  } fill_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
