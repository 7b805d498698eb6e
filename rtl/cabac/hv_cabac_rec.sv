module hv_cabac_rec
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input mb_kind_e                                                    kind,
    input logic                                                        transform_8x8,
    input logic          [              1:0]                           i16_mode,
    input logic          [             15:0]                           prev_flag,
    input logic          [             15:0][ 2:0]                     rem_mode,
    input logic          [              1:0]                           chroma_mode,
    input logic          [              3:0]                           cbp_luma,
    input logic          [              1:0]                           cbp_chroma,
    input logic                                                        end_of_slice,
    input logic          [         QP_W-1:0]                           qp,
    input logic          [NUM_COEF_BLKS-1:0]                           cbf,
    input logic          [NUM_COEF_BLKS-1:0]                           sent,
    input logic                                                        direct_16x16,
    input logic                                                        field,
    input mb_inter_syn_t                                               inter_syn,
    input logic          [              1:0][ 3:0]                     ref_gt0,
    input logic          [              1:0][ 3:0]                     ref_gt1,
    input logic          [              1:0][15:0][1:0][MVD_SAT_W-1:0] abs_mvd,

    output cabac_mb_t   rec,
    output cabac_side_t left_next
);

  logic skip;
  assign skip = (kind == MB_P_SKIP) || (kind == MB_B_SKIP);

  // block index of a syntax slot
  function automatic logic [BLK_IDX_W-1:0] slot_blk(input logic [4:0] s);
    if (s == 5'd0) return BLK_IDX_W'(BLK_LUMA_DC);
    if (s <= 5'd16) return BLK_IDX_W'(s - 1'b1);
    return BLK_IDX_W'(s);
  endfunction

  // record with cbf by block index and the fields of the upper-row record
  always_comb begin
    rec = '0;
    rec.kind = kind;
    rec.field = field;
    rec.transform_8x8 = transform_8x8;
    rec.i16_mode = i16_mode;
    rec.prev_flag = prev_flag;
    rec.rem_mode = rem_mode;
    rec.chroma_mode = chroma_mode;
    rec.cbp = (kind == MB_IPCM) ? '0 : {cbp_chroma, cbp_luma};
    rec.qp_y = qp;
    rec.coef_sent = sent;
    for (int s = 0; s < NUM_COEF_BLKS; s++) begin
      rec.cbf[slot_blk(5'(s))] = cbf[s];
    end
    rec.end_of_slice = end_of_slice;
    rec.inter = inter_syn;
    if (skip) rec.inter.partition = 2'd3;
    rec.nbr.skip = skip;
    rec.nbr.direct_16x16 = direct_16x16 || (kind == MB_B_SKIP);
    for (int list = 0; list < 2; list++) begin
      for (int x = 0; x < 2; x++) begin
        rec.nbr.ref_gt0[list][x] = ref_gt0[list][2+x];
        rec.nbr.ref_gt1[list][x] = ref_gt1[list][2+x];
      end
      for (int x = 0; x < 4; x++) begin
        rec.nbr.abs_mvd[list][x] = abs_mvd[list][luma_blk_at(2'(x), 2'd3)];
      end
    end
    rec.nbr.chroma_pred_nz = (kind != MB_IPCM) && (chroma_mode != 2'd0);
    rec.nbr.luma_dc_cbf = (kind == MB_IPCM) || cbf[0];
    rec.nbr.chroma_dc_cbf = (kind == MB_IPCM) ? 2'b11 : cbf[18:17];
    for (int x = 0; x < 4; x++) begin
      rec.nbr.luma_cbf[x] = (kind == MB_IPCM) || cbf[1+luma_blk_at(2'(x), 2'd3)];
    end
    for (int x = 0; x < 2; x++) begin
      rec.nbr.cb_ac_cbf[x] = (kind == MB_IPCM) || cbf[21+x];
      rec.nbr.cr_ac_cbf[x] = (kind == MB_IPCM) || cbf[25+x];
    end
  end

  // the finished macroblock as the left neighbour of the next
  always_comb begin
    left_next = '0;
    left_next.ok = 1'b1;
    left_next.kind = kind;
    left_next.field = field;
    left_next.skip = skip;
    left_next.direct_16x16 = direct_16x16 || (kind == MB_B_SKIP);
    for (int list = 0; list < 2; list++) begin
      for (int y = 0; y < 2; y++) begin
        left_next.ref_gt0[list][y] = ref_gt0[list][2*y+1];
        left_next.ref_gt1[list][y] = ref_gt1[list][2*y+1];
      end
      for (int y = 0; y < 4; y++) begin
        left_next.abs_mvd[list][y] = abs_mvd[list][luma_blk_at(2'd3, 2'(y))];
      end
    end
    left_next.transform_8x8 = transform_8x8;
    left_next.cbp = side_cbp(kind, {cbp_chroma, cbp_luma});
    left_next.chroma_mode = chroma_mode;
    left_next.luma_dc_cbf = (kind == MB_IPCM) || cbf[0];
    left_next.chroma_dc_cbf = (kind == MB_IPCM) ? 2'b11 : cbf[18:17];
    for (int y = 0; y < 4; y++) begin
      left_next.luma_cbf[y] = (kind == MB_IPCM) || cbf[1+luma_blk_at(2'd3, 2'(y))];
    end
    for (int y = 0; y < 2; y++) begin
      left_next.cb_ac_cbf[y] = (kind == MB_IPCM) || cbf[20+2*y];
      left_next.cr_ac_cbf[y] = (kind == MB_IPCM) || cbf[24+2*y];
    end
  end

endmodule
