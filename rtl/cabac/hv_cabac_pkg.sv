/* verilator lint_off UNUSEDPARAM */
package hv_cabac_pkg;

  import hv_pkg::*;
  import hv_cabac_tbl_pkg::*;

  localparam int unsigned CTX_W = 9;
  localparam int unsigned RANGE_W = 9;
  localparam int unsigned HEAD_W = 16;
  localparam int unsigned USED_W = 4;

  // work of the engine in one cycle
  typedef enum logic [2:0] {
    BIN_NONE,
    BIN_DECISION,
    BIN_BYPASS,
    BIN_TERMINATE,
    BIN_INIT,
    BIN_ALIGN,
    BIN_RAW8,
    BIN_ALIGN_ONES
  } bin_kind_e;

  typedef struct packed {
    bin_kind_e        kind;
    logic [CTX_W-1:0] ctx;
  } bin_req_t;

  typedef struct packed {
    logic [5:0] state;
    logic       mps;
  } ctx_state_t;

  // a context with its rangeTabLPS row and both successor states looked up
  typedef struct packed {
    ctx_state_t      ctx;
    logic [3:0][7:0] range_lps;
    logic [3:0][2:0] lps_shift;
    ctx_state_t      after_mps;
    ctx_state_t      after_lps;
  } ctx_info_t;

  // ctxBlockCat of 4:2:0 residual blocks
  localparam logic [2:0] CAT_LUMA_DC = 3'd0;
  localparam logic [2:0] CAT_LUMA_AC = 3'd1;
  localparam logic [2:0] CAT_LUMA_4X4 = 3'd2;
  localparam logic [2:0] CAT_CHROMA_DC = 3'd3;
  localparam logic [2:0] CAT_CHROMA_AC = 3'd4;
  localparam logic [2:0] CAT_LUMA_8X8 = 3'd5;

  // one residual block for the decoder
  typedef struct packed {
    logic [2:0] cat;
    logic       field;
    logic [1:0] cbf_inc;
    logic [6:0] max_coeff;
  } res_job_t;

  // slice parameters the syntax machine needs
  typedef struct packed {
    slice_type_e     slice_type;
    logic [1:0]      cabac_init_idc;
    logic [QP_W-1:0] slice_qp;
    logic            transform_8x8_mode;
    logic            mono;
    logic            field;
    logic            mbaff;
    logic [1:0][4:0] num_ref_minus1;
    logic            direct_8x8_inference;
  } cabac_slice_t;

  // inter prediction syntax of one macroblock after its mb_type
  typedef struct packed {
    logic            b_slice;
    logic [4:0]      type_code;
    logic [1:0][4:0] num_ref_minus1;
    logic            direct_8x8_inference;
  } inter_job_t;

  // neighbours of the next macroblock, the left one is kept by the syntax machine
  typedef struct packed {
    logic     above_ok;
    logic     left_ok;
    logic     prev_ok;
    nbr_syn_t above;
  } cabac_nbr_t;

  // state of a neighbour that ctxIdxInc reads, ref_gt0 and abs_mvd along the shared edge
  typedef struct packed {
    logic                                ok;
    mb_kind_e                            kind;
    logic                                field;
    logic                                skip;
    logic                                direct_16x16;
    logic [1:0][1:0]                     ref_gt0;
    logic [1:0][3:0][1:0][MVD_SAT_W-1:0] abs_mvd;
    logic                                transform_8x8;
    logic [5:0]                          cbp;
    logic [1:0]                          chroma_mode;
    logic                                luma_dc_cbf;
    logic [1:0]                          chroma_dc_cbf;
    logic [3:0]                          luma_cbf;
    logic [1:0]                          cb_ac_cbf;
    logic [1:0]                          cr_ac_cbf;
  } cabac_side_t;

  // luma4x4BlkIdx from block coordinates
  function automatic logic [3:0] luma_blk_at(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // syntax of one macroblock, its coded blocks go out ahead of it
  typedef struct packed {
    mb_kind_e                 kind;
    logic                     field;
    logic                     transform_8x8;
    logic [1:0]               i16_mode;
    logic [15:0]              prev_flag;
    logic [15:0][2:0]         rem_mode;
    logic [1:0]               chroma_mode;
    logic [5:0]               cbp;
    logic [QP_W-1:0]          qp_y;
    logic [NUM_COEF_BLKS-1:0] coef_sent;
    logic [NUM_COEF_BLKS-1:0] cbf;
    logic                     end_of_slice;
    mb_inter_syn_t            inter;
    nbr_cabac_t               nbr;
  } cabac_mb_t;

  function automatic ctx_info_t ctx_lookup(input ctx_state_t ctx);
    ctx_info_t info;
    info.ctx = ctx;
    info.range_lps = RANGE_LPS[ctx.state];
    info.lps_shift = RANGE_LPS_SHIFT[ctx.state];
    info.after_mps.state = (ctx.state < 6'd62) ? ctx.state + 1'b1 : ctx.state;
    info.after_mps.mps = ctx.mps;
    info.after_lps.state = TRANS_LPS[ctx.state];
    info.after_lps.mps = (ctx.state == '0) ? !ctx.mps : ctx.mps;
    return info;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
