package hv_itq_pkg;

  import hv_pkg::*;

  // datapath widths
  localparam int unsigned LANES = 8;
  localparam int unsigned LEVEL_W = COEF_W;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned NORM_W = 6;
  localparam int unsigned SCALE_W = WEIGHT_W + NORM_W;
  localparam int unsigned PROD_W = LEVEL_W + SCALE_W;
  localparam int unsigned DEQ_W = 16;
  localparam int unsigned DC_W = 16;
  localparam int unsigned ROW_W = DEQ_W + 3;
  localparam int unsigned COL_W = ROW_W + 3;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned QDIV_W = 4;
  localparam int unsigned QMOD_W = 3;

  // storage
  localparam int unsigned BANK_BLKS = 16;
  localparam int unsigned BANK_DEPTH = 2 * BANK_BLKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BLK_BITS = 16 * COEF_W;
  localparam int unsigned SCL_WORDS = 56;
  localparam int unsigned SCL_DEPTH = SCL_WORDS / 2;
  localparam int unsigned SCL_ADDR_W = $clog2(SCL_DEPTH);
  localparam int unsigned SCL_LIST8_BASE = 12;
  localparam int unsigned NUM_DC = 24;
  localparam int unsigned DC_IDX_W = 5;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [3:0] {
    OP_T4           = 4'd0,
    OP_T8           = 4'd1,
    OP_PCM          = 4'd2,
    OP_LUMA_HAD     = 4'd3,
    OP_CHROMA_HAD   = 4'd4,
    OP_LUMA_SCALE   = 4'd5,
    OP_CHROMA_SCALE = 4'd6,
    OP_RECORD       = 4'd7
  } op_e;

  typedef enum logic [2:0] {
    TR_IDCT4  = 3'd0,
    TR_IDCT8  = 3'd1,
    TR_HAD4   = 3'd2,
    TR_BYPASS = 3'd3
  } tr_mode_e;

  // one beat is eight lanes: two rows of a 4x4 block or one row of an 8x8 block
  typedef struct packed {
    op_e                       op;
    logic [2:0]                row;
    logic [BLK_IDX_W-1:0]      blk;
    logic                      last;
    logic                      quad;
    logic                      odd;
    logic [1:0]                sent;
    logic [QMOD_W-1:0]         qp_mod;
    logic signed [SHIFT_W-1:0] shift;
    logic                      round;
    logic                      dc_insert;
    logic [DC_IDX_W-1:0]       dc_index;
  } beat_t;

  function automatic logic [QDIV_W-1:0] qp_div6(input logic [QP_W-1:0] qp);
    if (qp >= 6'd48) return 4'd8;
    if (qp >= 6'd42) return 4'd7;
    if (qp >= 6'd36) return 4'd6;
    if (qp >= 6'd30) return 4'd5;
    if (qp >= 6'd24) return 4'd4;
    if (qp >= 6'd18) return 4'd3;
    if (qp >= 6'd12) return 4'd2;
    if (qp >= 6'd6) return 4'd1;
    return 4'd0;
  endfunction

  function automatic logic [QMOD_W-1:0] qp_mod6(input logic [QP_W-1:0] qp);
    if (qp >= 6'd48) return QMOD_W'(qp - 6'd48);
    if (qp >= 6'd42) return QMOD_W'(qp - 6'd42);
    if (qp >= 6'd36) return QMOD_W'(qp - 6'd36);
    if (qp >= 6'd30) return QMOD_W'(qp - 6'd30);
    if (qp >= 6'd24) return QMOD_W'(qp - 6'd24);
    if (qp >= 6'd18) return QMOD_W'(qp - 6'd18);
    if (qp >= 6'd12) return QMOD_W'(qp - 6'd12);
    if (qp >= 6'd6) return QMOD_W'(qp - 6'd6);
    return QMOD_W'(qp);
  endfunction

  // QPc as a function of qPI, ITU-T H.264 Table 8-15
  function automatic logic [QP_W-1:0] chroma_qp(input logic [QP_W-1:0] qpi);
    case (qpi)
      6'd30:   return 6'd29;
      6'd31:   return 6'd30;
      6'd32:   return 6'd31;
      6'd33:   return 6'd32;
      6'd34:   return 6'd32;
      6'd35:   return 6'd33;
      6'd36:   return 6'd34;
      6'd37:   return 6'd34;
      6'd38:   return 6'd35;
      6'd39:   return 6'd35;
      6'd40:   return 6'd36;
      6'd41:   return 6'd36;
      6'd42:   return 6'd37;
      6'd43:   return 6'd37;
      6'd44:   return 6'd37;
      6'd45:   return 6'd38;
      6'd46:   return 6'd38;
      6'd47:   return 6'd38;
      6'd48:   return 6'd39;
      6'd49:   return 6'd39;
      6'd50:   return 6'd39;
      6'd51:   return 6'd39;
      default: return qpi;
    endcase
  endfunction

  // normAdjust4x4, by position class 0 (even, even), 1 (odd, odd), 2 (mixed)
  function automatic logic [NORM_W-1:0] norm_adjust4(input logic [QMOD_W-1:0] m,
                                                     input logic [1:0] cls);
    logic [2:0][NORM_W-1:0] v;
    case (m)
      3'd0: v = {6'd13, 6'd16, 6'd10};
      3'd1: v = {6'd14, 6'd18, 6'd11};
      3'd2: v = {6'd16, 6'd20, 6'd13};
      3'd3: v = {6'd18, 6'd23, 6'd14};
      3'd4: v = {6'd20, 6'd25, 6'd16};
      default: v = {6'd23, 6'd29, 6'd18};
    endcase
    return (cls > 2'd2) ? v[2] : v[cls];
  endfunction

  // normAdjust8x8 position class, ITU-T H.264 clause 8.5.9
  function automatic logic [2:0] norm_class8(input logic [1:0] i, input logic [1:0] j);
    if (i == 2'd0 && j == 2'd0) return 3'd0;
    if (i[0] && j[0]) return 3'd1;
    if (i == 2'd2 && j == 2'd2) return 3'd2;
    if ((i == 2'd0 && j[0]) || (i[0] && j == 2'd0)) return 3'd3;
    if ((i == 2'd0 && j == 2'd2) || (i == 2'd2 && j == 2'd0)) return 3'd4;
    return 3'd5;
  endfunction

  function automatic logic [NORM_W-1:0] norm_adjust8(input logic [QMOD_W-1:0] m,
                                                     input logic [2:0] cls);
    logic [5:0][NORM_W-1:0] v;
    case (m)
      3'd0: v = {6'd24, 6'd25, 6'd19, 6'd32, 6'd18, 6'd20};
      3'd1: v = {6'd26, 6'd28, 6'd21, 6'd35, 6'd19, 6'd22};
      3'd2: v = {6'd31, 6'd33, 6'd24, 6'd42, 6'd23, 6'd26};
      3'd3: v = {6'd33, 6'd35, 6'd26, 6'd45, 6'd25, 6'd28};
      3'd4: v = {6'd38, 6'd40, 6'd30, 6'd51, 6'd28, 6'd32};
      default: v = {6'd43, 6'd46, 6'd34, 6'd58, 6'd32, 6'd36};
    endcase
    return (cls > 3'd5) ? v[5] : v[cls];
  endfunction

  // raster index in the 4x4 luma DC array of a luma4x4BlkIdx
  function automatic logic [3:0] luma_dc_pos(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

endpackage
