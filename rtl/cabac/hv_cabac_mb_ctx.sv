module hv_cabac_mb_ctx
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input slice_type_e       slice_type,
    input cabac_side_t       left,
    input cabac_side_t       above,
    input logic              prev_ok,
    input logic              prev_qp_nz,
    input logic        [1:0] field_inc,
    input logic        [1:0] bottom_skip_inc,
    input logic              pair_top,

    input  cabac_mb_state_t [1:0] succ,
    output bin_req_t        [1:0] next_req
);

  logic i_slice;

  assign i_slice = (slice_type == SLICE_I);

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
    return n.ok && !n.cbp[{1'b0, b8}];
  endfunction

  function automatic logic chroma_coded(input cabac_side_t n, input logic two);
    return n.ok && (two ? (n.cbp[5:4] == 2'd2) : (n.cbp[5:4] != 2'd0));
  endfunction

  // request of the bin a state decodes (clause 9.3.3.1, table 9-34)
  function automatic bin_req_t request(input cabac_mb_state_t s);
    bin_req_t req;
    logic [1:0] b8;
    logic cond_a;
    logic cond_b;
    req = '{kind: BIN_NONE, ctx: '0};
    unique case (s.state)
      MB_ST_SLICE_ALIGN: req.kind = BIN_ALIGN_ONES;
      MB_ST_SLICE_INIT, MB_ST_PCM_INIT: req.kind = BIN_INIT;
      MB_ST_SKIP: begin
        req.kind = BIN_DECISION;
        req.ctx = ((slice_type == SLICE_B) ? CTX_W'(24) : CTX_W'(11))
            + CTX_W'(left.ok && !left.skip) + CTX_W'(above.ok && !above.skip);
      end
      MB_ST_PAIR_SKIP: begin
        req.kind = BIN_DECISION;
        req.ctx = ((slice_type == SLICE_B) ? CTX_W'(24) : CTX_W'(11)) + CTX_W'(bottom_skip_inc[0])
            + CTX_W'(bottom_skip_inc[1]);
      end
      MB_ST_PB_TYPE: begin
        req.kind = BIN_DECISION;
        req.ctx = pb_type_ctx(
            slice_type,
            s.index[2:0],
            s.bits[0],
            {
              above.ok && !above.direct_16x16, left.ok && !left.direct_16x16
            }
        );
      end
      MB_ST_TYPE: begin
        req.kind = BIN_DECISION;
        req.ctx = intra_type_ctx(slice_type, 6'd3, 6'd17, 6'd32) +
            CTX_W'(i_slice && not_nxn(left)) + CTX_W'(i_slice && not_nxn(above));
      end
      MB_ST_FIELD:
      req = '{kind: BIN_DECISION, ctx: CTX_W'(70) + CTX_W'(field_inc[0]) + CTX_W'(field_inc[1])};
      MB_ST_TYPE_PCM: req.kind = BIN_TERMINATE;
      MB_ST_END: req.kind = pair_top ? BIN_NONE : BIN_TERMINATE;
      MB_ST_TYPE_LUMA:
      req = '{kind: BIN_DECISION, ctx: intra_type_ctx(slice_type, 6'd6, 6'd18, 6'd33)};
      MB_ST_TYPE_CHROMA:
      req = '{kind: BIN_DECISION, ctx: intra_type_ctx(slice_type, 6'd7, 6'd19, 6'd34)};
      MB_ST_TYPE_CHROMA_TWO:
      req = '{kind: BIN_DECISION, ctx: intra_type_ctx(slice_type, 6'd8, 6'd19, 6'd34)};
      MB_ST_TYPE_PRED_HIGH:
      req = '{kind: BIN_DECISION, ctx: intra_type_ctx(slice_type, 6'd9, 6'd20, 6'd35)};
      MB_ST_TYPE_PRED_LOW:
      req = '{kind: BIN_DECISION, ctx: intra_type_ctx(slice_type, 6'd10, 6'd20, 6'd35)};
      MB_ST_TRANSFORM: begin
        req.kind = BIN_DECISION;
        req.ctx = CTX_W'(399) + CTX_W'(left.ok && left.transform_8x8)
            + CTX_W'(above.ok && above.transform_8x8);
      end
      MB_ST_PREV_MODE: req = '{kind: BIN_DECISION, ctx: CTX_W'(68)};
      MB_ST_REM_MODE: req = '{kind: BIN_DECISION, ctx: CTX_W'(69)};
      MB_ST_CHROMA_MODE: begin
        req.kind = BIN_DECISION;
        req.ctx = (s.index == '0) ?
            CTX_W'(64) + CTX_W'(chroma_nz(left)) + CTX_W'(chroma_nz(above)) : CTX_W'(67);
      end
      MB_ST_CBP_LUMA: begin
        b8 = s.index[1:0];
        cond_a = b8[0] ? !s.cbp_luma[{b8[1], 1'b0}] : luma_zero(left, {b8[1], 1'b1});
        cond_b = b8[1] ? !s.cbp_luma[{1'b0, b8[0]}] : luma_zero(above, {1'b1, b8[0]});
        req = '{kind: BIN_DECISION, ctx: CTX_W'(73) + CTX_W'({cond_b, cond_a})};
      end
      MB_ST_CBP_CHROMA: begin
        cond_a   = chroma_coded(left, s.index[0]);
        cond_b   = chroma_coded(above, s.index[0]);
        req.kind = BIN_DECISION;
        req.ctx  = CTX_W'(77) + (s.index[0] ? CTX_W'(4) : CTX_W'(0)) + CTX_W'({cond_b, cond_a});
      end
      MB_ST_QP_DELTA: begin
        req.kind = BIN_DECISION;
        if (s.index == '0) begin
          req.ctx = CTX_W'(60) + CTX_W'(prev_ok && prev_qp_nz);
        end else begin
          req.ctx = (s.index == 6'd1) ? CTX_W'(62) : CTX_W'(63);
        end
      end
      MB_ST_PCM_ALIGN: req.kind = BIN_ALIGN;
      MB_ST_PCM: req.kind = BIN_RAW8;
      default: begin
      end
    endcase
    return req;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // requests of both successors
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      next_req[b] = request(succ[b]);
    end
  end

endmodule
