module tb_hv_dbf
  import hv_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 pic_start,
    input  logic                                                 eng_clear,
    output logic                                                 idle,
    input  logic                                                 cfg_jpeg,
    input  logic                                                 cfg_mpeg2,
    input  logic        [             1:0]                       cfg_structure,
    input  logic        [             1:0]                       cfg_chroma,
    input  logic                                                 cfg_interlaced,
    input  logic                                                 cfg_is_reference,
    input  logic signed [             4:0]                       cfg_cb_qp_offset,
    input  logic signed [             4:0]                       cfg_cr_qp_offset,
    input  logic        [    MB_DIM_W-1:0]                       cfg_width_mbs,
    input  logic        [    MB_DIM_W-1:0]                       cfg_height_mbs,
    input  logic        [   MB_ADDR_W-1:0]                       cfg_pic_mbs,
    input  logic        [      ADDR_W-1:0]                       cfg_target_luma,
    input  logic        [      ADDR_W-1:0]                       cfg_target_chroma,
    input  logic                                                 cfg_out_nv12,
    input  logic        [      ADDR_W-1:0]                       cfg_out_luma,
    input  logic        [      ADDR_W-1:0]                       cfg_out_chroma,
    input  logic        [            15:0]                       cfg_out_pitch,
    input  logic        [   PIX_DIM_W-1:0]                       cfg_crop_x,
    input  logic        [   PIX_DIM_W-1:0]                       cfg_crop_y,
    input  logic        [   PIX_DIM_W-1:0]                       cfg_crop_width,
    input  logic        [   PIX_DIM_W-1:0]                       cfg_crop_height,
    input  logic                                                 pix_valid,
    output logic                                                 pix_ready,
    input  logic        [   BLK_IDX_W-1:0]                       pix_blk,
    input  logic        [            15:0][PIX_W-1:0]            pix_data,
    input  logic                                                 mb_valid,
    output logic                                                 mb_ready,
    input  logic        [      MB_X_W-1:0]                       mb_x,
    input  logic        [      MB_Y_W-1:0]                       mb_y,
    input  logic        [      SLOT_W-1:0]                       mb_slot,
    input  logic        [ SLICE_NUM_W-1:0]                       mb_slice_num,
    input  logic                                                 mb_last_in_slice,
    input  logic                                                 mb_last_in_pic,
    input  logic        [             3:0]                       mb_kind,
    input  logic                                                 mb_field,
    input  logic                                                 mb_bottom,
    input  logic                                                 mb_transform_8x8,
    input  logic        [        QP_W-1:0]                       mb_qp_y,
    input  logic        [            15:0]                       mb_luma_nz,
    input  logic        [             1:0]                       mb_deblock_idc,
    input  logic signed [             3:0]                       mb_alpha_offset_div2,
    input  logic signed [             3:0]                       mb_beta_offset_div2,
    input  logic        [            15:0]                       mb_valid_l0,
    input  logic        [            15:0]                       mb_valid_l1,
    input  logic        [            15:0][      1:0][BLK_MOTION_BITS-1:0] mb_motion,
    output logic                                                 flt_wr_valid,
    input  logic                                                 flt_wr_ready,
    output logic        [NBR_FLT_BITS-1:0]                       flt_wr_raw,
    output logic        [             7:0][     15:0][PIX_W-1:0] flt_wr_luma,
    output logic        [             3:0][     15:0][PIX_W-1:0] flt_wr_chroma,
    output logic        [             3:0]                       flt_wr_kind,
    output logic        [ SLICE_NUM_W-1:0]                       flt_wr_slice_num,
    output logic        [        QP_W-1:0]                       flt_wr_qp_y,
    output logic        [             3:0]                       flt_wr_luma_nz,
    output logic                                                 flt_wr_transform_8x8,
    output logic        [             3:0]                       flt_wr_valid_l0,
    output logic        [             3:0]                       flt_wr_valid_l1,
    output logic        [             3:0][      1:0][BLK_MOTION_BITS-1:0] flt_wr_motion,
    output logic                                                 flt_wr_spare_nonzero,
    input  logic                                                 flt_up_valid,
    output logic                                                 flt_up_ready,
    input  logic                                                 flt_up_avail,
    input  logic        [NBR_FLT_BITS-1:0]                       flt_up_raw,
    input  logic        [NBR_FLT_BITS-1:0]                       flt_up_top_raw,
    output logic                                                 slot_free_valid,
    output logic        [      SLOT_W-1:0]                       slot_free,
    output logic                                                 pic_done,
    output logic                                                 req_valid,
    input  logic                                                 req_ready,
    output logic        [      ADDR_W-1:0]                       req_addr,
    output logic        [       LEN_W-1:0]                       req_len,
    output logic                                                 data_valid,
    input  logic                                                 data_ready,
    output logic        [      DATA_W-1:0]                       data,
    output logic        [      STRB_W-1:0]                       data_strb,
    output logic                                                 data_last,
    input  logic                                                 rsp_valid,
    input  logic                                                 rsp_error
);

  pic_cfg_t cfg;
  pix_blk_t pix;
  mb_rec_t rec;
  nbr_flt_t flt_wr;
  nbr_flt_up_t flt_up;
  mem_req_t req;
  mem_wdata_t wdata;

  always_comb begin
    cfg = '0;
    cfg.standard = cfg_jpeg ? STD_JPEG : (cfg_mpeg2 ? STD_MPEG2 : STD_H264);
    cfg.structure = pic_struct_e'(cfg_structure);
    cfg.chroma = chroma_fmt_e'(cfg_chroma);
    cfg.interlaced = cfg_interlaced;
    cfg.is_reference = cfg_is_reference;
    cfg.cb_qp_offset = cfg_cb_qp_offset;
    cfg.cr_qp_offset = cfg_cr_qp_offset;
    cfg.width_mbs = cfg_width_mbs;
    cfg.height_mbs = cfg_height_mbs;
    cfg.pic_mbs = cfg_pic_mbs;
    cfg.target.luma = cfg_target_luma;
    cfg.target.chroma = cfg_target_chroma;
    cfg.out_fmt = cfg_out_nv12 ? OUT_NV12 : OUT_TILED;
    cfg.out_luma = cfg_out_luma;
    cfg.out_chroma = cfg_out_chroma;
    cfg.out_pitch = cfg_out_pitch;
    cfg.crop_x = cfg_crop_x;
    cfg.crop_y = cfg_crop_y;
    cfg.crop_width = cfg_crop_width;
    cfg.crop_height = cfg_crop_height;

    pix.blk = pix_blk;
    pix.pix = pix_data;

    rec = '0;
    rec.info.mb_x = mb_x;
    rec.info.mb_y = mb_y;
    rec.info.slot = mb_slot;
    rec.info.slice_num = mb_slice_num;
    rec.info.last_in_slice = mb_last_in_slice;
    rec.info.last_in_pic = mb_last_in_pic;
    rec.info.kind = mb_kind_e'(mb_kind);
    rec.info.field = mb_field;
    rec.info.bottom = mb_bottom;
    rec.info.transform_8x8 = mb_transform_8x8;
    rec.info.qp_y = mb_qp_y;
    rec.info.luma_nz = mb_luma_nz;
    rec.info.deblock.deblock_idc = mb_deblock_idc;
    rec.info.deblock.alpha_offset_div2 = mb_alpha_offset_div2;
    rec.info.deblock.beta_offset_div2 = mb_beta_offset_div2;
    rec.motion.valid_l0 = mb_valid_l0;
    rec.motion.valid_l1 = mb_valid_l1;
    rec.motion.motion = mb_motion;

    flt_wr_raw = flt_wr;
    flt_wr_luma = flt_wr.luma;
    flt_wr_chroma = flt_wr.chroma;
    flt_wr_kind = flt_wr.kind;
    flt_wr_slice_num = flt_wr.slice_num;
    flt_wr_qp_y = flt_wr.qp_y;
    flt_wr_luma_nz = flt_wr.luma_nz;
    flt_wr_transform_8x8 = flt_wr.transform_8x8;
    flt_wr_valid_l0 = flt_wr.valid_l0;
    flt_wr_valid_l1 = flt_wr.valid_l1;
    flt_wr_motion = flt_wr.motion;
    flt_wr_spare_nonzero = (flt_wr.spare != '0) || (flt_wr.reserved != '0);

    flt_up.above_avail = flt_up_avail;
    flt_up.above = flt_up_raw;
    flt_up.above_top = flt_up_top_raw;

    req_addr = req.addr;
    req_len = req.len;
    data = wdata.data;
    data_strb = wdata.strb;
    data_last = wdata.last;
  end

  hv_dbf u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_pic_start          (pic_start),
      .cmd_pic_cfg            (cfg),
      .cmd_eng_clear          (eng_clear),
      .dbf_cmd_idle           (idle),
      .ipred_dbf_pix_valid    (pix_valid),
      .dbf_ipred_pix_ready    (pix_ready),
      .ipred_dbf_pix          (pix),
      .ipred_dbf_mb_valid     (mb_valid),
      .dbf_ipred_mb_ready     (mb_ready),
      .ipred_dbf_mb           (rec),
      .dbf_nbr_flt_wr_valid   (flt_wr_valid),
      .nbr_dbf_flt_wr_ready   (flt_wr_ready),
      .dbf_nbr_flt_wr         (flt_wr),
      .nbr_dbf_flt_up_valid   (flt_up_valid),
      .dbf_nbr_flt_up_ready   (flt_up_ready),
      .nbr_dbf_flt_up         (flt_up),
      .dbf_cmd_slot_free_valid(slot_free_valid),
      .dbf_cmd_slot_free      (slot_free),
      .dbf_cmd_pic_done       (pic_done),
      .dbf_mif_wr_req_valid   (req_valid),
      .mif_dbf_wr_req_ready   (req_ready),
      .dbf_mif_wr_req         (req),
      .dbf_mif_wr_data_valid  (data_valid),
      .mif_dbf_wr_data_ready  (data_ready),
      .dbf_mif_wr_data        (wdata),
      .mif_dbf_wr_rsp_valid   (rsp_valid),
      .mif_dbf_wr_rsp_error   (rsp_error)
  );

endmodule
