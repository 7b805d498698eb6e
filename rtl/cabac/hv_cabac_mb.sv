module hv_cabac_mb
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         slice_go,
    input cabac_slice_t slice,

    input  logic       mb_valid,
    output logic       mb_ready,
    input  cabac_nbr_t mb_nbr,

    output bin_req_t [1:0] next_req,
    input  logic           step,
    input  logic           bin_valid,
    input  logic           bin,
    input  logic     [7:0] raw,

    output logic                        job_valid,
    output res_job_t                    job,
    input  logic                        res_busy,
    input  bin_req_t [ 1:0]             res_req,
    input  logic                        res_done,
    input  logic                        res_coded,
    input  logic                        res_error,
    input  logic     [63:0][COEF_W-1:0] res_levels,

    output logic      blk_valid,
    input  logic      blk_ready,
    output coef_blk_t blk,

    output logic      rec_valid,
    input  logic      rec_ready,
    output cabac_mb_t rec,

    input  logic overrun,
    output logic mb_error,
    output logic slice_end
);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_SLICE_ALIGN,
    ST_SLICE_INIT,
    ST_MB_WAIT,
    ST_MB_START,
    ST_SKIP,
    ST_PB_TYPE,
    ST_INTER,
    ST_INTER_WAIT,
    ST_TYPE,
    ST_TYPE_PCM,
    ST_TYPE_LUMA,
    ST_TYPE_CHROMA,
    ST_TYPE_CHROMA_TWO,
    ST_TYPE_PRED_HIGH,
    ST_TYPE_PRED_LOW,
    ST_TRANSFORM,
    ST_PREV_MODE,
    ST_REM_MODE,
    ST_CHROMA_MODE,
    ST_CBP_LUMA,
    ST_CBP_CHROMA,
    ST_QP_DELTA,
    ST_RESIDUAL,
    ST_RES_WAIT,
    ST_RES_OUT,
    ST_PCM_ALIGN,
    ST_PCM,
    ST_PCM_OUT,
    ST_PCM_INIT,
    ST_END,
    ST_RECORD
  } state_e;

  typedef struct packed {
    state_e           state;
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
  } mb_state_t;

  localparam int unsigned LIMIT_W = $clog2(PARSE_MB_CYCLE_LIMIT_CABAC + 1);
  // mb_qp_delta codes 51 (+26) and above 52 (-26) are out of range
  localparam logic [5:0] QP_DELTA_HIGH = 6'd51;
  localparam logic [5:0] QP_DELTA_LOW = 6'd52;

  mb_state_t cur;
  cabac_slice_t cfg;
  logic i_slice;
  logic inter_small;

  assign i_slice = (cfg.slice_type == SLICE_I);
  logic [3:0] pcm_row;
  logic [5:0] qp_delta_bins;

  // neighbours, above from the upper-row record and left from the previous macroblock
  cabac_side_t above;
  cabac_side_t left;
  cabac_side_t left_next;
  cabac_side_t above_in;
  logic prev_ok;
  logic prev_qp_nz;

  assign above_in = '{
          ok: mb_nbr.above_ok,
          kind: mb_nbr.above.kind,
          field: mb_nbr.above.field,
          skip: mb_nbr.above.cabac.own.skip,
          direct_16x16: mb_nbr.above.cabac.own.direct_16x16,
          ref_gt0: mb_nbr.above.cabac.own.ref_gt0,
          abs_mvd: mb_nbr.above.cabac.own.abs_mvd,
          transform_8x8: mb_nbr.above.transform_8x8,
          cbp: mb_nbr.above.cbp,
          chroma_mode: mb_nbr.above.chroma_mode,
          luma_dc_cbf: mb_nbr.above.cabac.own.luma_dc_cbf,
          chroma_dc_cbf: mb_nbr.above.cabac.own.chroma_dc_cbf,
          luma_cbf: mb_nbr.above.cabac.own.luma_cbf,
          cb_ac_cbf: mb_nbr.above.cabac.own.cb_ac_cbf,
          cr_ac_cbf: mb_nbr.above.cabac.own.cr_ac_cbf
      };

  // coded_block_flag of the current macroblock, by syntax slot
  logic [NUM_COEF_BLKS-1:0] cbf;
  logic [NUM_COEF_BLKS-1:0] sent;

  // the functions read only some fields of the records they are given
  /* verilator lint_off UNUSEDSIGNAL */

  // condTermFlagN of ctxIdxInc, clause 9.3.3.1.1
  function automatic logic not_nxn(input cabac_side_t n);
    return n.ok && (n.kind != MB_I4X4) && (n.kind != MB_I8X8);
  endfunction

  function automatic logic chroma_nz(input cabac_side_t n);
    return n.ok && (n.kind != MB_IPCM) && (n.chroma_mode != 2'd0);
  endfunction

  function automatic logic luma_zero(input cabac_side_t n, input logic [1:0] b8);
    return n.ok && (n.kind != MB_IPCM) && !n.cbp[{1'b0, b8}];
  endfunction

  function automatic logic chroma_coded(input cabac_side_t n, input logic two);
    return n.ok && ((n.kind == MB_IPCM) || (two ? (n.cbp[5:4] == 2'd2) : (n.cbp[5:4] != 2'd0)));
  endfunction

  // coded_block_flag ctxIdxInc of a syntax slot
  function automatic logic [1:0] cbf_inc(input logic [4:0] slot,
                                         input logic [NUM_COEF_BLKS-1:0] flags, input logic intra);
    logic cond_a;
    logic cond_b;
    logic [3:0] b;
    logic [1:0] x;
    logic [1:0] y;
    logic [1:0] comp_base;
    logic comp;
    cond_a = intra;
    cond_b = intra;
    if (slot == 5'd0) begin
      if (left.ok) cond_a = (left.kind == MB_IPCM) || left.luma_dc_cbf;
      if (above.ok) cond_b = (above.kind == MB_IPCM) || above.luma_dc_cbf;
    end else if (slot <= 5'd16) begin
      b = 4'(slot - 1'b1);
      x = {b[2], b[0]};
      y = {b[3], b[1]};
      if (x != 2'd0) begin
        cond_a = flags[5'd1+5'(luma_blk_at(x-1'b1, y))];
      end else if (left.ok) begin
        cond_a = (left.kind == MB_IPCM) || left.luma_cbf[y];
      end
      if (y != 2'd0) begin
        cond_b = flags[5'd1+5'(luma_blk_at(x, y-1'b1))];
      end else if (above.ok) begin
        cond_b = (above.kind == MB_IPCM) || above.luma_cbf[x];
      end
    end else if (slot <= 5'd18) begin
      comp = (slot == 5'd18);
      if (left.ok) cond_a = (left.kind == MB_IPCM) || left.chroma_dc_cbf[comp];
      if (above.ok) cond_b = (above.kind == MB_IPCM) || above.chroma_dc_cbf[comp];
    end else begin
      comp = (slot >= 5'd23);
      comp_base = 2'(slot - (comp ? 5'd23 : 5'd19));
      x = {1'b0, comp_base[0]};
      y = {1'b0, comp_base[1]};
      if (x[0]) begin
        cond_a = flags[slot-1'b1];
      end else if (left.ok) begin
        cond_a = (left.kind == MB_IPCM) || (comp ? left.cr_ac_cbf[y[0]] : left.cb_ac_cbf[y[0]]);
      end
      if (y[0]) begin
        cond_b = flags[slot-5'd2];
      end else if (above.ok) begin
        cond_b = (above.kind == MB_IPCM) || (comp ? above.cr_ac_cbf[x[0]] : above.cb_ac_cbf[x[0]]);
      end
    end
    return {cond_b, cond_a};
  endfunction

  function automatic logic inter_kind(input mb_kind_e kind);
    return (kind == MB_P) || (kind == MB_B);
  endfunction

  // the I macroblock types of P and B slices take their own contexts and no ctxIdxInc
  function automatic logic [CTX_W-1:0] intra_ctx(input logic [5:0] ctx_i, input logic [5:0] ctx_p,
                                                 input logic [5:0] ctx_b);
    unique case (cfg.slice_type)
      SLICE_P: return CTX_W'(ctx_p);
      SLICE_B: return CTX_W'(ctx_b);
      default: return CTX_W'(ctx_i);
    endcase
  endfunction

  // mb_type bins of P and B slices (table 9-39), bits holds the latest bins
  function automatic logic [CTX_W-1:0] pb_type_ctx(input mb_state_t s);
    if (cfg.slice_type != SLICE_B) begin
      if (s.index == 6'd2) return s.bits[0] ? CTX_W'(17) : CTX_W'(16);
      return CTX_W'(14) + CTX_W'(s.index[0]);
    end
    unique case (s.index)
      6'd0:
      return CTX_W'(27) + CTX_W'(left.ok && !left.direct_16x16)
          + CTX_W'(above.ok && !above.direct_16x16);
      6'd1: return CTX_W'(30);
      6'd2: return s.bits[0] ? CTX_W'(31) : CTX_W'(32);
      default: return CTX_W'(32);
    endcase
  endfunction

  // request of the bin a state decodes (clause 9.3.3.1, table 9-34)
  function automatic bin_req_t request(input mb_state_t s);
    bin_req_t req;
    logic [1:0] b8;
    logic cond_a;
    logic cond_b;
    req = '{kind: BIN_NONE, ctx: '0};
    unique case (s.state)
      ST_SLICE_ALIGN: req.kind = BIN_ALIGN_ONES;
      ST_SLICE_INIT, ST_PCM_INIT: req.kind = BIN_INIT;
      ST_SKIP: begin
        req.kind = BIN_DECISION;
        req.ctx = ((cfg.slice_type == SLICE_B) ? CTX_W'(24) : CTX_W'(11))
            + CTX_W'(left.ok && !left.skip) + CTX_W'(above.ok && !above.skip);
      end
      ST_PB_TYPE: req = '{kind: BIN_DECISION, ctx: pb_type_ctx(s)};
      ST_TYPE: begin
        req.kind = BIN_DECISION;
        req.ctx = intra_ctx(6'd3, 6'd17, 6'd32) + CTX_W'(i_slice && not_nxn(left)) +
            CTX_W'(i_slice && not_nxn(above));
      end
      ST_TYPE_PCM, ST_END: req.kind = BIN_TERMINATE;
      ST_TYPE_LUMA: req = '{kind: BIN_DECISION, ctx: intra_ctx(6'd6, 6'd18, 6'd33)};
      ST_TYPE_CHROMA: req = '{kind: BIN_DECISION, ctx: intra_ctx(6'd7, 6'd19, 6'd34)};
      ST_TYPE_CHROMA_TWO: req = '{kind: BIN_DECISION, ctx: intra_ctx(6'd8, 6'd19, 6'd34)};
      ST_TYPE_PRED_HIGH: req = '{kind: BIN_DECISION, ctx: intra_ctx(6'd9, 6'd20, 6'd35)};
      ST_TYPE_PRED_LOW: req = '{kind: BIN_DECISION, ctx: intra_ctx(6'd10, 6'd20, 6'd35)};
      ST_TRANSFORM: begin
        req.kind = BIN_DECISION;
        req.ctx = CTX_W'(399) + CTX_W'(left.ok && left.transform_8x8)
            + CTX_W'(above.ok && above.transform_8x8);
      end
      ST_PREV_MODE: req = '{kind: BIN_DECISION, ctx: CTX_W'(68)};
      ST_REM_MODE: req = '{kind: BIN_DECISION, ctx: CTX_W'(69)};
      ST_CHROMA_MODE: begin
        req.kind = BIN_DECISION;
        req.ctx = (s.index == '0) ?
            CTX_W'(64) + CTX_W'(chroma_nz(left)) + CTX_W'(chroma_nz(above)) : CTX_W'(67);
      end
      ST_CBP_LUMA: begin
        b8 = s.index[1:0];
        cond_a = b8[0] ? !s.cbp_luma[{b8[1], 1'b0}] : luma_zero(left, {b8[1], 1'b1});
        cond_b = b8[1] ? !s.cbp_luma[{1'b0, b8[0]}] : luma_zero(above, {1'b1, b8[0]});
        req = '{kind: BIN_DECISION, ctx: CTX_W'(73) + CTX_W'({cond_b, cond_a})};
      end
      ST_CBP_CHROMA: begin
        cond_a   = chroma_coded(left, s.index[0]);
        cond_b   = chroma_coded(above, s.index[0]);
        req.kind = BIN_DECISION;
        req.ctx  = CTX_W'(77) + (s.index[0] ? CTX_W'(4) : CTX_W'(0)) + CTX_W'({cond_b, cond_a});
      end
      ST_QP_DELTA: begin
        req.kind = BIN_DECISION;
        if (s.index == '0) begin
          req.ctx = CTX_W'(60) + CTX_W'(prev_ok && prev_qp_nz);
        end else begin
          req.ctx = (s.index == 6'd1) ? CTX_W'(62) : CTX_W'(63);
        end
      end
      ST_PCM_ALIGN: req.kind = BIN_ALIGN;
      ST_PCM: req.kind = BIN_RAW8;
      default: begin
      end
    endcase
    return req;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // mb_type of P and B slices from its bin string (table 9-37), I types go on with the suffix
  function automatic mb_state_t pb_type_step(input mb_state_t s, input logic b);
    mb_state_t n;
    logic [4:0] code;
    logic finished;
    logic intra;
    n = s;
    n.index = s.index + 1'b1;
    n.bits = {s.bits[2:0], b};
    code = '0;
    finished = 1'b0;
    intra = 1'b0;
    if (cfg.slice_type != SLICE_B) begin
      unique case (s.index)
        6'd0: intra = b;
        6'd1: begin
        end
        default: begin
          finished = 1'b1;
          code = s.bits[0] ? (b ? 5'd1 : 5'd2) : (b ? 5'd3 : 5'd0);
        end
      endcase
    end else begin
      unique case (s.index)
        6'd0: finished = !b;
        6'd1, 6'd3, 6'd4: begin
        end
        6'd2: begin
          finished = !s.bits[0];
          code = 5'd1 + 5'(b);
        end
        6'd5: begin
          finished = !s.bits[2] || (s.bits[2:0] == 3'b111);
          intra = ({s.bits[2:0], b} == 4'b1101);
          unique case ({
            s.bits[2:0], b
          })
            4'b1110: code = 5'd11;
            4'b1111: code = 5'd22;
            default: code = 5'd3 + {2'b00, s.bits[1:0], b};
          endcase
        end
        default: begin
          finished = 1'b1;
          code = {s.bits[3:0], b} - 5'd4;
        end
      endcase
    end
    if (intra) begin
      n.index = '0;
      n.state = ST_TYPE;
    end else if (finished) begin
      n.index = '0;
      n.kind = (cfg.slice_type == SLICE_B) ? MB_B : MB_P;
      n.type_code = code;
      n.state = ST_INTER;
    end
    return n;
  endfunction

  // after the prediction modes
  function automatic state_e after_modes();
    return cfg.mono ? ST_CBP_LUMA : ST_CHROMA_MODE;
  endfunction

  // after the macroblock prediction, where a zero pattern skips mb_qp_delta
  function automatic mb_state_t after_cbp(input mb_state_t s);
    mb_state_t n;
    n = s;
    n.index = '0;
    if ({s.cbp_chroma, s.cbp_luma} == '0) begin
      n.state = ST_END;
    end else if (inter_kind(
            s.kind
        ) && s.cbp_luma != '0 && cfg.transform_8x8_mode && !inter_small) begin
      n.state = ST_TRANSFORM;
    end else begin
      n.state = ST_QP_DELTA;
    end
    return n;
  endfunction

  // state after the bin in flight decodes as b
  function automatic mb_state_t advance(input mb_state_t s, input logic decoded, input logic b,
                                        input logic mb_take, input logic res_finish,
                                        input logic out_finish, input logic inter_take,
                                        input logic inter_finish);
    mb_state_t n;
    logic last_mode;
    n = s;
    last_mode = (s.index == (s.transform_8x8 ? 6'd3 : 6'd15));
    unique case (s.state)
      ST_SLICE_ALIGN: begin
        if (decoded) begin
          n.syntax_error = b;
          n.state = ST_SLICE_INIT;
        end
      end
      ST_SLICE_INIT: if (decoded) n.state = ST_MB_WAIT;
      ST_MB_WAIT: if (mb_take) n.state = ST_MB_START;
      ST_MB_START: begin
        n = '0;
        n.state = i_slice ? ST_TYPE : ST_SKIP;
        n.kind = MB_I4X4;
      end
      ST_SKIP: begin
        if (decoded) begin
          if (b) begin
            n.kind  = (cfg.slice_type == SLICE_B) ? MB_B_SKIP : MB_P_SKIP;
            n.state = ST_END;
          end else begin
            n.state = ST_PB_TYPE;
          end
        end
      end
      ST_PB_TYPE: begin
        if (decoded) begin
          n = pb_type_step(s, b);
        end
      end
      ST_INTER: if (inter_take) n.state = ST_INTER_WAIT;
      ST_INTER_WAIT: begin
        if (inter_finish) begin
          n.index = '0;
          n.state = ST_CBP_LUMA;
        end
      end
      ST_TYPE: begin
        if (decoded) begin
          if (b) begin
            n.state = ST_TYPE_PCM;
          end else begin
            n.state = cfg.transform_8x8_mode ? ST_TRANSFORM : ST_PREV_MODE;
          end
        end
      end
      ST_TYPE_PCM: begin
        if (decoded) begin
          if (b) begin
            n.kind  = MB_IPCM;
            n.state = ST_PCM_ALIGN;
          end else begin
            n.kind  = MB_I16X16;
            n.state = ST_TYPE_LUMA;
          end
        end
      end
      ST_TYPE_LUMA: begin
        if (decoded) begin
          n.cbp_luma = {4{b}};
          n.state = ST_TYPE_CHROMA;
        end
      end
      ST_TYPE_CHROMA: begin
        if (decoded) begin
          n.cbp_chroma = {1'b0, b};
          n.state = b ? ST_TYPE_CHROMA_TWO : ST_TYPE_PRED_HIGH;
        end
      end
      ST_TYPE_CHROMA_TWO: begin
        if (decoded) begin
          n.cbp_chroma = b ? 2'd2 : 2'd1;
          n.state = ST_TYPE_PRED_HIGH;
        end
      end
      ST_TYPE_PRED_HIGH: begin
        if (decoded) begin
          n.i16_mode[1] = b;
          n.state = ST_TYPE_PRED_LOW;
        end
      end
      ST_TYPE_PRED_LOW: begin
        if (decoded) begin
          n.i16_mode[0] = b;
          n.index = '0;
          n.state = cfg.mono ? ST_QP_DELTA : ST_CHROMA_MODE;
        end
      end
      ST_TRANSFORM: begin
        if (decoded && inter_kind(s.kind)) begin
          n.transform_8x8 = b;
          n.state = ST_QP_DELTA;
        end else if (decoded) begin
          n.transform_8x8 = b;
          n.kind = b ? MB_I8X8 : MB_I4X4;
          n.state = ST_PREV_MODE;
        end
      end
      ST_PREV_MODE: begin
        if (decoded) begin
          n.prev_flag[s.index[3:0]] = b;
          n.sub = '0;
          if (!b) begin
            n.state = ST_REM_MODE;
          end else if (last_mode) begin
            n.index = '0;
            n.state = after_modes();
          end else begin
            n.index = s.index + 1'b1;
          end
        end
      end
      ST_REM_MODE: begin
        if (decoded) begin
          n.rem_mode[s.index[3:0]][s.sub] = b;
          n.sub = s.sub + 1'b1;
          if (s.sub == 2'd2) begin
            if (last_mode) begin
              n.index = '0;
              n.state = after_modes();
            end else begin
              n.index = s.index + 1'b1;
              n.state = ST_PREV_MODE;
            end
          end
        end
      end
      ST_CHROMA_MODE: begin
        if (decoded) begin
          if (!b || s.index == 6'd2) begin
            n.chroma_mode = 2'(s.index) + 2'(b);
            n.index = '0;
            if (s.kind == MB_I16X16) begin
              n.state = ST_QP_DELTA;
            end else begin
              n.state = ST_CBP_LUMA;
            end
          end else begin
            n.index = s.index + 1'b1;
          end
        end
      end
      ST_CBP_LUMA: begin
        if (decoded) begin
          n.cbp_luma[s.index[1:0]] = b;
          n.index = s.index + 1'b1;
          if (s.index == 6'd3) begin
            n.index = '0;
            n.state = ST_CBP_CHROMA;
            if (cfg.mono) begin
              n = after_cbp(n);
            end
          end
        end
      end
      ST_CBP_CHROMA: begin
        if (decoded) begin
          if (s.index == '0 && !b) begin
            n.cbp_chroma = 2'd0;
            n = after_cbp(n);
          end else if (s.index == '0) begin
            n.index = 6'd1;
          end else begin
            n.cbp_chroma = b ? 2'd2 : 2'd1;
            n = after_cbp(n);
          end
        end
      end
      ST_QP_DELTA: begin
        if (decoded) begin
          n.index = s.index + 1'b1;
          if (!b) begin
            n.state = ST_RESIDUAL;
            n.syntax_error = (s.index == QP_DELTA_HIGH);
          end else if (s.index == QP_DELTA_LOW) begin
            n.syntax_error = 1'b1;
          end
        end
      end
      ST_RESIDUAL: begin
        if (res_finish) n.state = ST_END;
        else if (job_valid) n.state = ST_RES_WAIT;
      end
      ST_RES_WAIT: if (res_finish) n.state = ST_RES_OUT;
      ST_RES_OUT: if (out_finish) n.state = ST_RESIDUAL;
      // libx264 sets one of these bits, so their values are not checked
      ST_PCM_ALIGN: begin
        if (decoded) begin
          n.index = '0;
          n.sub   = '0;
          n.state = ST_PCM;
        end
      end
      ST_PCM: begin
        if (decoded) begin
          n.index = s.index + 1'b1;
          if (pcm_strip_end(s)) begin
            n.index = '0;
            n.state = ST_PCM_OUT;
          end
        end
      end
      ST_PCM_OUT: begin
        if (out_finish) begin
          n.state = ST_PCM;
          if (pcm_row == ((s.sub == 2'd0) ? 4'd12 : 4'd4)) begin
            n.sub = s.sub + 1'b1;
            if (s.sub == (cfg.mono ? 2'd0 : 2'd2)) n.state = ST_PCM_INIT;
          end
        end
      end
      ST_PCM_INIT: if (decoded) n.state = ST_END;
      ST_END: begin
        if (decoded) begin
          n.end_of_slice = b;
          n.state = ST_RECORD;
        end
      end
      ST_RECORD: begin
        if (rec_valid && rec_ready) n.state = s.end_of_slice ? ST_IDLE : ST_MB_WAIT;
      end
      default: begin
      end
    endcase
    return n;
  endfunction

  // PCM samples come in plane raster order, a strip of four rows makes whole 4x4 blocks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pcm_strip_end(input mb_state_t s);
    if (s.sub == 2'd0) begin
      return (s.index == 6'd63);
    end
    return (s.index == 6'd31);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // residual blocks in syntax order, slot 0 luma DC, 1-16 luma, 17-18 chroma DC, 19-26 chroma AC
  logic [NUM_COEF_BLKS-1:0] blocks_left;
  logic [4:0] slot;
  logic [4:0] next_slot;
  logic [NUM_COEF_BLKS-1:0] blocks_coded;

  always_comb begin
    blocks_coded = '0;
    blocks_coded[0] = (cur.kind == MB_I16X16);
    for (int quad = 0; quad < 4; quad++) begin
      if (cur.transform_8x8) begin
        blocks_coded[1+4*quad] = cur.cbp_luma[quad];
      end else begin
        blocks_coded[1+4*quad+:4] = {4{cur.cbp_luma[quad]}};
      end
    end
    if (!cfg.mono) begin
      blocks_coded[17+:2] = {2{cur.cbp_chroma != 2'd0}};
      blocks_coded[19+:8] = {8{cur.cbp_chroma == 2'd2}};
    end
    next_slot = '0;
    for (int s = NUM_COEF_BLKS - 1; s >= 0; s--) begin
      if (blocks_left[s]) next_slot = 5'(s);
    end
  end

  always_comb begin
    job = '0;
    job.field = cfg.field;
    job.cbf_inc = cbf_inc(next_slot, cbf, !inter_kind(cur.kind));
    if (next_slot == 5'd0) begin
      job.cat = CAT_LUMA_DC;
      job.max_coeff = 7'd16;
    end else if (next_slot <= 5'd16) begin
      job.cat = cur.transform_8x8 ? CAT_LUMA_8X8 : (cur.kind == MB_I16X16) ? CAT_LUMA_AC : CAT_LUMA_4X4;
      job.max_coeff = cur.transform_8x8 ? 7'd64 : (cur.kind == MB_I16X16) ? 7'd15 : 7'd16;
    end else if (next_slot <= 5'd18) begin
      job.cat = CAT_CHROMA_DC;
      job.max_coeff = 7'd4;
    end else begin
      job.cat = CAT_CHROMA_AC;
      job.max_coeff = 7'd15;
    end
  end

  // block output, one 4x4 block a cycle
  logic [1:0] out_count;
  logic [1:0] out_last;
  logic out_finish;
  logic [63:0][PIX_W-1:0] strip;
  logic [4:0] pcm_blk;

  always_comb begin
    blk_valid = 1'b0;
    blk = '0;
    out_last = '0;
    if (cur.state == ST_RES_OUT) begin
      blk_valid = res_coded;
      out_last  = cur.transform_8x8 && slot >= 5'd1 && slot <= 5'd16 ? 2'd3 : 2'd0;
      blk.coef  = res_levels[16*out_count+:16];
      if (slot == 5'd0) begin
        blk.blk = BLK_IDX_W'(BLK_LUMA_DC);
      end else if (slot <= 5'd16) begin
        blk.blk = BLK_IDX_W'(slot - 1'b1) + BLK_IDX_W'(out_count);
      end else begin
        blk.blk = BLK_IDX_W'(slot);
      end
    end else if (cur.state == ST_PCM_OUT) begin
      blk_valid = 1'b1;
      out_last  = (cur.sub == 2'd0) ? 2'd3 : 2'd1;
      for (int row = 0; row < 4; row++) begin
        for (int column = 0; column < 4; column++) begin
          blk.coef[4*row+column] = COEF_W'(strip[16*row+4*out_count+column]);
        end
      end
      blk.blk = pcm_blk;
    end
  end

  // block of the PCM strip being sent
  always_comb begin
    if (cur.sub == 2'd0) begin
      pcm_blk = 5'(luma_blk_at(out_count, pcm_row[3:2]));
    end else begin
      pcm_blk = ((cur.sub == 2'd1) ? 5'(BLK_CB_AC) : 5'(BLK_CR_AC)) + {3'b000, pcm_row[2], 1'b0}
          + 5'(out_count);
    end
  end
  assign out_finish = (!blk_valid || blk_ready) && (out_count == out_last);

  // motion syntax after mb_type
  logic inter_take;
  logic inter_busy;
  logic inter_done;
  logic inter_finish;
  logic inter_error;
  bin_req_t [1:0] inter_req;
  mb_inter_syn_t inter_syn;
  logic [1:0][3:0] inter_ref_gt0;
  logic [1:0][15:0][1:0][MVD_SAT_W-1:0] inter_abs_mvd;
  inter_job_t inter_job;

  assign inter_job = '{
          b_slice: cfg.slice_type == SLICE_B,
          type_code: cur.type_code,
          num_ref_minus1: cfg.num_ref_minus1,
          direct_8x8_inference: cfg.direct_8x8_inference
      };
  assign inter_take = (cur.state == ST_INTER) && !inter_busy && step;
  assign inter_finish = (cur.state == ST_INTER_WAIT) && inter_done;

  hv_cabac_inter u_inter (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || mb_error),
      .mb_clear   (cur.state == ST_MB_START),
      .job_valid  (inter_take),
      .job        (inter_job),
      .busy       (inter_busy),
      .left       (left),
      .above      (above),
      .next_req   (inter_req),
      .step       (step),
      .bin_valid  (bin_valid),
      .bin        (bin),
      .done       (inter_done),
      .error      (inter_error),
      .small_parts(inter_small),
      .syn        (inter_syn),
      .ref_gt0    (inter_ref_gt0),
      .abs_mvd    (inter_abs_mvd)
  );

  // the engine is driven by the residual or motion decoder while it owns the bins
  logic mb_take;
  logic res_finish;
  logic decoded;
  mb_state_t [1:0] succ;
  bin_req_t [1:0] mb_req;
  mb_state_t nxt;

  assign mb_ready = (cur.state == ST_MB_WAIT);
  assign mb_take = (cur.state == ST_MB_WAIT) && mb_valid;
  assign res_finish = (cur.state == ST_RESIDUAL && blocks_left == '0) || (cur.state == ST_RES_WAIT && res_done);
  assign job_valid = (cur.state == ST_RESIDUAL) && (blocks_left != '0) && !res_busy && step;
  assign decoded = step && bin_valid && !res_busy && !inter_busy;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      succ[b] =
          advance(cur, decoded, 1'(b), mb_take, res_finish, out_finish, inter_take, inter_finish);
      mb_req[b] = request(succ[b]);
    end
    nxt = bin ? succ[1] : succ[0];
    if (res_busy || job_valid) begin
      next_req = res_req;
    end else if (inter_busy || inter_take) begin
      next_req = inter_req;
    end else begin
      next_req = mb_req;
    end
  end

  // record of the macroblock once its blocks have left
  logic [QP_W-1:0] qp;
  logic [QP_W-1:0] qp_next;
  logic signed [7:0] qp_delta;
  logic signed [7:0] qp_sum;
  logic [LIMIT_W-1:0] mb_cycles;

  assign rec_valid = (cur.state == ST_RECORD) && !blk_valid;
  assign slice_end = rec_valid && rec_ready && cur.end_of_slice;

  // mb_qp_delta from its unary code k, (-1)^(k+1) * Ceil(k / 2)
  assign qp_delta = cur.index[0] ? 8'(({2'b00, cur.index} + 8'd1) >> 1) : -8'({2'b00, cur.index} >> 1);
  assign qp_sum = $signed({2'b00, qp}) + qp_delta;
  always_comb begin
    if (qp_sum < 0) begin
      qp_next = QP_W'(qp_sum + 8'sd52);
    end else if (qp_sum >= 8'sd52) begin
      qp_next = QP_W'(qp_sum - 8'sd52);
    end else begin
      qp_next = QP_W'(qp_sum);
    end
  end

  hv_cabac_rec u_rec (
      .kind         (cur.kind),
      .transform_8x8(cur.transform_8x8),
      .i16_mode     (cur.i16_mode),
      .prev_flag    (cur.prev_flag),
      .rem_mode     (cur.rem_mode),
      .chroma_mode  (cur.chroma_mode),
      .cbp_luma     (cur.cbp_luma),
      .cbp_chroma   (cur.cbp_chroma),
      .end_of_slice (cur.end_of_slice),
      .qp           (qp),
      .cbf          (cbf),
      .sent         (sent),
      .direct_16x16 (cur.kind == MB_B && cur.type_code == '0),
      .inter_syn    (inter_syn),
      .ref_gt0      (inter_ref_gt0),
      .abs_mvd      (inter_abs_mvd),
      .rec          (rec),
      .left_next    (left_next)
  );

  // errors end the slice
  logic res_fail;
  assign res_fail = res_error || inter_error;
  assign mb_error = (cur.state != ST_IDLE) && (cur.syntax_error || overrun || res_fail
      || mb_cycles >= LIMIT_W'(PARSE_MB_CYCLE_LIMIT_CABAC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= '0;
      cfg <= '0;
      above <= '0;
      left <= '0;
      prev_ok <= 1'b0;
      prev_qp_nz <= 1'b0;
      qp <= '0;
      cbf <= '0;
      sent <= '0;
      blocks_left <= '0;
      slot <= '0;
      out_count <= '0;
      mb_cycles <= '0;
      pcm_row <= '0;
    end else if (clear || mb_error) begin
      cur <= '0;
      out_count <= '0;
      mb_cycles <= '0;
    end else begin
      if (slice_go) begin
        cfg <= slice;
        qp <= slice.slice_qp;
        left <= '0;
        cur <= '0;
        cur.state <= ST_SLICE_ALIGN;
      end else if (step) begin
        cur <= nxt;
      end

      if (cur.state == ST_MB_WAIT && mb_valid) begin
        above <= above_in;
        left.ok <= mb_nbr.left_ok;
        prev_ok <= mb_nbr.prev_ok;
        cbf <= '0;
        sent <= '0;
        mb_cycles <= '0;
        pcm_row <= '0;
      end else if (!(cur.state inside {ST_IDLE, ST_SLICE_ALIGN, ST_SLICE_INIT, ST_MB_WAIT, ST_RECORD})
          && mb_cycles < LIMIT_W'(PARSE_MB_CYCLE_LIMIT_CABAC)) begin
        mb_cycles <= mb_cycles + 1'b1;
      end

      // residual blocks
      if (cur.state == ST_QP_DELTA && decoded && !bin) begin
        blocks_left <= blocks_coded;
        qp <= qp_next;
      end
      if (job_valid) begin
        slot <= next_slot;
        blocks_left[next_slot] <= 1'b0;
      end
      if (cur.state == ST_RES_WAIT && res_done) begin
        cbf[slot] <= res_coded;
        if (cur.transform_8x8 && slot >= 5'd1 && slot <= 5'd16) begin
          cbf[slot+:4] <= {4{res_coded}};
        end
      end
      if (blk_valid && blk_ready) begin
        sent[blk.blk] <= 1'b1;
      end
      if ((cur.state == ST_RES_OUT || cur.state == ST_PCM_OUT) && (!blk_valid || blk_ready)) begin
        out_count <= out_finish ? '0 : out_count + 1'b1;
      end

      if (cur.state == ST_PCM_OUT && out_finish) begin
        pcm_row <= (pcm_row == ((cur.sub == 2'd0) ? 4'd12 : 4'd4)) ? '0 : pcm_row + 4'd4;
      end

      // neighbours for the next macroblock
      if (rec_valid && rec_ready) begin
        left <= left_next;
        prev_qp_nz <= (cur.kind != MB_IPCM) && (rec.cbp != '0 || cur.kind == MB_I16X16)
            && (qp_delta_bins != 6'd1);
      end
    end
  end

  // PCM samples
  always_ff @(posedge clk) begin
    if (cur.state == ST_PCM && decoded) begin
      if (cur.sub == 2'd0) begin
        strip[{cur.index[5:4], cur.index[3:0]}] <= raw;
      end else begin
        strip[{cur.index[4:3], 1'b0, cur.index[2:0]}] <= raw;
      end
    end
  end

  // number of mb_qp_delta bins of the current macroblock, one means a delta of zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_delta_bins <= '0;
    end else if (cur.state == ST_MB_START) begin
      qp_delta_bins <= '0;
    end else if (cur.state == ST_QP_DELTA && decoded) begin
      qp_delta_bins <= cur.index + 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{cfg.cabac_init_idc, cfg.slice_qp, cfg.mbaff};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
