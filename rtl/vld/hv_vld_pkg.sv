package hv_vld_pkg;

  import hv_pkg::*;

  typedef enum logic [1:0] {
    SCAN_4X4 = 2'd0,
    SCAN_2X2 = 2'd1,
    SCAN_8X8 = 2'd2
  } scan_e;

  // one residual block for the decoder
  typedef struct packed {
    logic                 bank;
    logic [BLK_IDX_W-1:0] blk;
    scan_e                scan;
    logic [1:0]           sub;
    logic [4:0]           max_coeff;
    logic                 start;
  } res_job_t;

  // levels at consecutive scan positions going down, position p takes level base - p
  typedef struct packed {
    logic       valid;
    logic [4:0] base;
    logic [4:0] low;
    logic [4:0] high;
  } place_range_t;

  // placement of levels into the block being collected, two runs of positions at most
  typedef struct packed {
    logic                 bank;
    logic [BLK_IDX_W-1:0] blk;
    scan_e                scan;
    logic [1:0]           sub;
    logic                 last;
    logic                 coded;
    place_range_t         upper;
    place_range_t         lower;
  } place_op_t;

  // macroblock handed to the output stage
  typedef struct packed {
    mb_info_t                 info;
    logic                     has_bank;
    logic                     bank;
    logic [NUM_COEF_BLKS-1:0] coef_sent;
    mb_inter_syn_t            inter;
  } out_entry_t;

endpackage
