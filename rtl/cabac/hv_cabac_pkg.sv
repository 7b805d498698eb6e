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
    logic     bottom;
  } cabac_nbr_t;

  // state of a neighbour that ctxIdxInc reads, ref_gt0 and abs_mvd along the shared edge
  // The cbp and coded_block_flag bits of an I_PCM macroblock read as coded, so that a left record
  // merged from the two macroblocks of a frame pair keeps the I_PCM state of each row.
  typedef struct packed {
    logic                                ok;
    mb_kind_e                            kind;
    logic                                field;
    logic                                skip;
    logic                                direct_16x16;
    logic [1:0][1:0]                     ref_gt0;
    logic [1:0][1:0]                     ref_gt1;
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

  // coded_block_pattern of a neighbour record
  function automatic logic [5:0] side_cbp(input mb_kind_e kind, input logic [5:0] cbp);
    return (kind == MB_IPCM) ? 6'b10_1111 : cbp;
  endfunction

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

  // macroblock layer parse states
  typedef enum logic [5:0] {
    MB_ST_IDLE,
    MB_ST_SLICE_ALIGN,
    MB_ST_SLICE_INIT,
    MB_ST_MB_WAIT,
    MB_ST_MB_START,
    MB_ST_SKIP,
    MB_ST_PB_TYPE,
    MB_ST_INTER,
    MB_ST_INTER_WAIT,
    MB_ST_TYPE,
    MB_ST_TYPE_PCM,
    MB_ST_TYPE_LUMA,
    MB_ST_TYPE_CHROMA,
    MB_ST_TYPE_CHROMA_TWO,
    MB_ST_TYPE_PRED_HIGH,
    MB_ST_TYPE_PRED_LOW,
    MB_ST_TRANSFORM,
    MB_ST_PREV_MODE,
    MB_ST_REM_MODE,
    MB_ST_CHROMA_MODE,
    MB_ST_CBP_LUMA,
    MB_ST_CBP_CHROMA,
    MB_ST_QP_DELTA,
    MB_ST_RESIDUAL,
    MB_ST_RES_WAIT,
    MB_ST_RES_OUT,
    MB_ST_PCM_ALIGN,
    MB_ST_PCM,
    MB_ST_PCM_OUT,
    MB_ST_PCM_INIT,
    MB_ST_END,
    MB_ST_RECORD,
    MB_ST_FIELD,
    MB_ST_FIELD_SET,
    MB_ST_PAIR_SKIP
  } cabac_mb_state_e;

  typedef struct packed {
    cabac_mb_state_e  state;
    logic [5:0]       index;
    logic [1:0]       sub;
    logic [3:0]       bits;
    logic [4:0]       type_code;
    mb_kind_e         kind;
    logic             transform_8x8;
    logic [1:0]       i16_mode;
    logic [15:0]      prev_flag;
    logic [15:0][2:0] rem_mode;
    logic [1:0]       chroma_mode;
    logic [3:0]       cbp_luma;
    logic [1:0]       cbp_chroma;
    logic             end_of_slice;
    logic             syntax_error;
    logic             field;
    logic             field_seen;
  } cabac_mb_state_t;

  // the I types of P and B slices take their own contexts and no ctxIdxInc
  function automatic logic [CTX_W-1:0] intra_type_ctx(
      input slice_type_e slice_type, input logic [5:0] ctx_i, input logic [5:0] ctx_p,
      input logic [5:0] ctx_b);
    unique case (slice_type)
      SLICE_P: return CTX_W'(ctx_p);
      SLICE_B: return CTX_W'(ctx_b);
      default: return CTX_W'(ctx_i);
    endcase
  endfunction

  // context of mb_type bin index in P and B slices (table 9-39), last is the bin before it
  function automatic logic [CTX_W-1:0] pb_type_ctx(input slice_type_e slice_type,
                                                   input logic [2:0] index, input logic last,
                                                   input logic [1:0] b_inc);
    if (slice_type != SLICE_B) begin
      if (index == 3'd2) return last ? CTX_W'(17) : CTX_W'(16);
      return CTX_W'(14) + CTX_W'(index[0]);
    end
    unique case (index)
      3'd0: return CTX_W'(27) + CTX_W'(b_inc[0]) + CTX_W'(b_inc[1]);
      3'd1: return CTX_W'(30);
      3'd2: return last ? CTX_W'(31) : CTX_W'(32);
      default: return CTX_W'(32);
    endcase
  endfunction

  // end of the mb_type bin string of a P or B slice (table 9-37), bits holds the latest bins
  // before b, and an I type goes on with its suffix
  function automatic logic pb_type_done(input slice_type_e slice_type, input logic [2:0] index,
                                        input logic [3:0] bits, input logic b, output logic intra,
                                        output logic [4:0] code);
    intra = 1'b0;
    code  = '0;
    if (slice_type != SLICE_B) begin
      unique case (index)
        3'd0: begin
          intra = b;
          return b;
        end
        3'd1: return 1'b0;
        default: begin
          code = bits[0] ? (b ? 5'd1 : 5'd2) : (b ? 5'd3 : 5'd0);
          return 1'b1;
        end
      endcase
    end
    unique case (index)
      3'd0: return !b;
      3'd2: begin
        code = 5'd1 + 5'(b);
        return !bits[0];
      end
      3'd5: begin
        intra = ({bits[2:0], b} == 4'b1101);
        unique case ({
          bits[2:0], b
        })
          4'b1110: code = 5'd11;
          4'b1111: code = 5'd22;
          default: code = 5'd3 + {2'b00, bits[1:0], b};
        endcase
        return !bits[2] || (bits[2:0] == 3'b111) || intra;
      end
      3'd6: begin
        code = {bits[3:0], b} - 5'd4;
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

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
