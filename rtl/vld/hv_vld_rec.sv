module hv_vld_rec
  import hv_pkg::*;
  import hv_vld_pkg::*;
(
    input logic                                               concealing,
    input logic          [     MB_X_W-1:0]                    mb_x,
    input logic          [     MB_Y_W-1:0]                    mb_y,
    input logic                                               mb_bottom,
    input logic                                               mb_field,
    input logic          [     SLOT_W-1:0]                    rec_slot,
    input logic          [SLICE_NUM_W-1:0]                    rec_slice_num,
    input logic          [       QP_W-1:0]                    rec_qp,
    input deblock_ctrl_t                                      rec_deblock,
    input logic                                               slot_used,
    input logic                                               last_mb,
    input mb_kind_e                                           kind,
    input logic                                               transform_8x8,
    input logic          [            1:0]                    i16_mode,
    input logic          [            1:0]                    chroma_mode,
    input logic          [            3:0]                    cbp_luma,
    input logic          [            1:0]                    cbp_chroma,
    input logic          [       QP_W-1:0]                    qp,
    input logic          [           15:0][              3:0] cur_modes,
    input logic          [           15:0][              4:0] cur_luma_tc,
    input logic          [            3:0][              4:0] cur_cb_tc,
    input logic          [            3:0][              4:0] cur_cr_tc,
    input logic                                               luma_dc_coded,
    input logic          [            1:0]                    chroma_dc_coded,
    input logic                                               bank,
    input logic          [            1:0][NUM_COEF_BLKS-1:0] coef_sent,

    input mb_inter_syn_t inter_syn,

    input logic                           cabac,
    input logic       [NUM_COEF_BLKS-1:0] cabac_cbf,
    input nbr_cabac_t                     cabac_nbr,

    output out_entry_t push_entry,
    output nbr_syn_t   nbr_entry
);

  localparam logic [3:0] MODE_DC = 4'd2;

  logic [15:0] luma_nz;
  logic [15:0] luma_coded;
  logic luma_dc_nz;
  logic [1:0] chroma_dc_nz;
  logic [3:0] cb_ac_nz;
  logic [3:0] cr_ac_nz;
  mb_info_t info;
  nbr_syn_t nbr_rec;
  mb_inter_syn_t inter;

  // skipped macroblocks are described as 8x8 partitions
  always_comb begin
    inter = inter_syn;
    if (kind == MB_P_SKIP || kind == MB_B_SKIP) begin
      inter.partition = 2'd3;
    end
  end

  // coded blocks from the CAVLC totals or the CABAC coded_block_flag
  always_comb begin
    for (int blk = 0; blk < 16; blk++) begin
      luma_coded[blk] = cabac ? cabac_cbf[blk] : (cur_luma_tc[blk] != '0);
    end
    luma_dc_nz   = cabac ? cabac_cbf[BLK_LUMA_DC] : luma_dc_coded;
    chroma_dc_nz = cabac ? {cabac_cbf[BLK_CR_DC], cabac_cbf[BLK_CB_DC]} : chroma_dc_coded;
    for (int blk = 0; blk < 4; blk++) begin
      cb_ac_nz[blk] = cabac ? cabac_cbf[BLK_CB_AC+blk] : (cur_cb_tc[blk] != '0);
      cr_ac_nz[blk] = cabac ? cabac_cbf[BLK_CR_AC+blk] : (cur_cr_tc[blk] != '0);
    end
  end

  always_comb begin
    for (int blk = 0; blk < 16; blk++) begin
      if (kind == MB_IPCM) begin
        luma_nz[blk] = 1'b1;
      end else if (transform_8x8) begin
        luma_nz[blk] = |luma_coded[4*(blk/4)+:4];
      end else begin
        luma_nz[blk] = luma_coded[blk] || ((kind == MB_I16X16) && luma_dc_nz);
      end
    end
  end

  always_comb begin
    info = '0;
    info.mb_x = mb_x;
    info.mb_y = mb_y;
    info.bottom = mb_bottom;
    info.field = mb_field;
    info.slot = rec_slot;
    info.slice_num = rec_slice_num;
    info.first_in_slice = !slot_used;
    info.last_in_pic = last_mb;
    info.deblock = rec_deblock;
    if (concealing) begin
      info.kind = MB_CONCEAL;
      info.i16_mode = 2'(MODE_DC);
      info.intra_modes = {16{MODE_DC}};
      info.qp_y = rec_qp;
    end else begin
      info.kind = kind;
      info.transform_8x8 = transform_8x8;
      info.i16_mode = i16_mode;
      info.intra_modes = cur_modes;
      info.chroma_mode = chroma_mode;
      info.cbp = (kind == MB_IPCM) ? '0 : {cbp_chroma, cbp_luma};
      info.qp_y = qp;
      info.luma_nz = luma_nz;
      info.luma_dc_nz = (kind == MB_I16X16) && luma_dc_nz;
      info.chroma_dc_nz = (kind == MB_IPCM) ? 2'b11 : chroma_dc_nz;
      info.cb_ac_nz = (kind == MB_IPCM) ? 4'hf : cb_ac_nz;
      info.cr_ac_nz = (kind == MB_IPCM) ? 4'hf : cr_ac_nz;
    end
  end

  // bottom row of the macroblock for the row below, I_PCM counts as 16 coefficients
  always_comb begin
    nbr_rec = '0;
    nbr_rec.slice_num = rec_slice_num;
    nbr_rec.field = mb_field;
    if (concealing) begin
      nbr_rec.kind = MB_CONCEAL;
      nbr_rec.intra_modes = {4{MODE_DC}};
    end else begin
      nbr_rec.kind = kind;
      nbr_rec.cabac.own = cabac_nbr;
      nbr_rec.transform_8x8 = transform_8x8;
      nbr_rec.cbp = info.cbp;
      nbr_rec.chroma_mode = chroma_mode;
      for (int col = 0; col < 4; col++) begin
        nbr_rec.intra_modes[col] = cur_modes[{1'b1, 1'(col/2), 1'b1, 1'(col%2)}];
        nbr_rec.luma_total[col] = (kind == MB_IPCM) ? 5'd16
            : cur_luma_tc[{1'b1, 1'(col / 2), 1'b1, 1'(col % 2)}];
      end
      for (int col = 0; col < 2; col++) begin
        nbr_rec.cb_total[col] = (kind == MB_IPCM) ? 5'd16 : cur_cb_tc[2+col];
        nbr_rec.cr_total[col] = (kind == MB_IPCM) ? 5'd16 : cur_cr_tc[2+col];
      end
    end
  end

  assign nbr_entry = nbr_rec;
  assign push_entry = '{
          info: info,
          has_bank: !concealing,
          bank: bank,
          coef_sent: concealing ? '0 : coef_sent[bank],
          inter: concealing ? '0 : inter
      };

endmodule
