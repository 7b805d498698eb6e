// flat ports and internal events of hv_cmd for the c++ testbench
module hv_cmd_tb
  import hv_pkg::*;
#(
    parameter bit AVC_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    output logic         rd_req_valid,
    input  logic         rd_req_ready,
    output logic [ 39:0] rd_req_addr,
    output logic [  7:0] rd_req_len,
    input  logic         rd_rsp_valid,
    input  logic [127:0] rd_rsp_data,
    input  logic         rd_rsp_last,
    input  logic         rd_rsp_error,

    output logic        pic_start,
    output logic        eng_clear,
    output logic        mif_drain,
    output logic        mcf_invalidate,
    output logic        tbl_wr_valid,
    output logic [ 3:0] tbl_wr_id,
    output logic [ 9:0] tbl_wr_addr,
    output logic [31:0] tbl_wr_data,

    // picture configuration
    output logic [ 3:0] cfg_stream,
    output logic [31:0] cfg_seq,
    output logic [ 1:0] cfg_standard,
    output logic [ 1:0] cfg_structure,
    output logic [ 1:0] cfg_chroma,
    output logic [11:0] cfg_flags,
    output logic [ 4:0] cfg_cb_qp_offset,
    output logic [ 4:0] cfg_cr_qp_offset,
    output logic [ 9:0] cfg_width_mbs,
    output logic [ 9:0] cfg_height_mbs,
    output logic [17:0] cfg_pic_mbs,
    output logic [ 4:0] cfg_target_dpb,
    output logic [39:0] cfg_target_luma,
    output logic [39:0] cfg_target_chroma,
    output logic [39:0] cfg_target_motion,
    output logic [39:0] cfg_target_scratch,
    output logic [ 4:0] cfg_conceal_ref_dpb,
    output logic [39:0] cfg_out_luma,
    output logic [39:0] cfg_out_chroma,
    output logic [15:0] cfg_out_pitch,
    output logic [12:0] cfg_crop_x,
    output logic [12:0] cfg_crop_y,
    output logic [12:0] cfg_crop_width,
    output logic [12:0] cfg_crop_height,
    output logic [31:0] cfg_poc,
    output logic        cfg_col_valid,
    output logic [ 4:0] cfg_col_dpb,
    output logic [29:0] cfg_jpeg,
    output logic [ 1:0] cfg_m2_coding_type,
    output logic [ 8:0] cfg_m2_flags,
    output logic [15:0] cfg_m2_f_code,
    output logic [ 4:0] cfg_m2_forward_dpb,
    output logic [ 4:0] cfg_m2_backward_dpb,

    // write fence, one dpb base selected at a time
    input  logic [ 4:0] fence_sel,
    output logic [16:0] fence_dpb_valid,
    output logic [39:0] fence_dpb_base,
    output logic [39:0] fence_dpb_size,
    output logic        fence_out_valid,
    output logic [39:0] fence_out_luma_base,
    output logic [39:0] fence_out_luma_end,
    output logic [39:0] fence_out_chroma_base,
    output logic [39:0] fence_out_chroma_end,

    // slices
    output logic        slice_valid,
    input  logic        slice_ready,
    output logic [ 1:0] slice_slot,
    output logic [16:0] slice_num,
    output logic        slice_last,
    output logic        slice_entry_error,
    output logic [17:0] slice_first_mb,
    output logic [39:0] slice_data_addr,
    output logic [ 2:0] slice_data_bit,
    output logic [39:0] slice_end_addr,
    output logic [30:0] slice_word,
    output logic [39:0] slice_ref_table,
    output logic        mvp_slice_valid,
    output logic [ 1:0] mvp_slice_slot,
    output logic [30:0] mvp_slice_word,
    output logic        ref_wr_valid,
    output logic [ 1:0] ref_wr_slot,
    output logic [ 8:0] ref_wr_addr,
    output logic [31:0] ref_wr_data,
    input  logic        vld_slot_free_valid,
    input  logic [ 1:0] vld_slot_free,
    input  logic        dbf_slot_free_valid,
    input  logic [ 1:0] dbf_slot_free,

    input logic        result_valid,
    input logic [17:0] result_mbs,
    input logic [17:0] result_concealed,
    input logic        result_parse_error,
    input logic        pic_done,
    input logic [ 9:0] idles,
    input logic        mvp_error,
    input logic [ 4:0] rd_error,
    input logic        wr_error,
    input logic        fence_error,

    // internal events for coverage and ordering checks
    output logic        probe_push_valid,
    output logic [ 3:0] probe_push_stream,
    output logic        probe_pop_valid,
    output logic [ 3:0] probe_pop_stream,
    output logic [ 3:0] probe_pop_count,
    output logic        probe_next_ready,
    output logic [16:0] probe_irq_clear,
    output logic [16:0] probe_irq_status
);

  mem_req_t rd_req;
  mem_rdata_t rd_rsp;
  // the stream and sequence number are checked, the rest of the record is flattened below
  /* verilator lint_off UNUSEDSIGNAL */
  pic_cfg_t pic_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  fence_cfg_t fence_cfg;
  tbl_wr_t tbl_wr;
  slice_cmd_t slice;
  slice_cmd_t mvp_slice;
  ref_tbl_wr_t ref_wr;
  logic signed [31:0] mvp_poc;
  parse_result_t result;

  assign rd_rsp = '{data: rd_rsp_data, last: rd_rsp_last, error: rd_rsp_error};
  assign result = '{mbs: result_mbs, concealed: result_concealed, parse_error: result_parse_error};

  hv_cmd #(
      .AVC_BUILD(AVC_BUILD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cmd_mif_rd_req_valid(rd_req_valid),
      .mif_cmd_rd_req_ready(rd_req_ready),
      .cmd_mif_rd_req(rd_req),
      .mif_cmd_rd_rsp_valid(rd_rsp_valid),
      .mif_cmd_rd_rsp(rd_rsp),
      .cmd_pic_start(pic_start),
      .cmd_pic_cfg(pic_cfg),
      .cmd_fence_cfg(fence_cfg),
      .cmd_eng_clear(eng_clear),
      .cmd_mif_drain(mif_drain),
      .cmd_mcf_invalidate(mcf_invalidate),
      .cmd_mvp_poc(mvp_poc),
      .cmd_tbl_wr_valid(tbl_wr_valid),
      .cmd_tbl_wr(tbl_wr),
      .cmd_vld_slice_valid(slice_valid),
      .vld_cmd_slice_ready(slice_ready),
      .cmd_vld_slice(slice),
      .cmd_mvp_slice_valid(mvp_slice_valid),
      .cmd_mvp_slice(mvp_slice),
      .cmd_ref_wr_valid(ref_wr_valid),
      .cmd_ref_wr(ref_wr),
      .vld_cmd_slot_free_valid(vld_slot_free_valid),
      .vld_cmd_slot_free(vld_slot_free),
      .dbf_cmd_slot_free_valid(dbf_slot_free_valid),
      .dbf_cmd_slot_free(dbf_slot_free),
      .vld_cmd_result_valid(result_valid),
      .vld_cmd_result(result),
      .dbf_cmd_pic_done(pic_done),
      .bsf_cmd_idle(idles[0]),
      .vld_cmd_idle(idles[1]),
      .itq_cmd_idle(idles[2]),
      .ipred_cmd_idle(idles[3]),
      .dbf_cmd_idle(idles[4]),
      .nbr_cmd_idle(idles[5]),
      .mvp_cmd_idle(idles[7]),
      .mcf_cmd_idle(idles[8]),
      .interp_cmd_idle(idles[9]),
      .mif_cmd_idle(idles[6]),
      .mif_cmd_rd_error(rd_error),
      .mif_cmd_wr_error(wr_error),
      .mif_cmd_fence_error(fence_error),
      .mvp_cmd_error(mvp_error)
  );

  assign rd_req_addr = rd_req.addr;
  assign rd_req_len = rd_req.len;
  assign tbl_wr_id = tbl_wr.table_id;
  assign tbl_wr_addr = tbl_wr.addr;
  assign tbl_wr_data = tbl_wr.data;

  assign cfg_stream = pic_cfg.stream;
  assign cfg_seq = pic_cfg.seq;
  assign cfg_standard = pic_cfg.standard;
  assign cfg_structure = pic_cfg.structure;
  assign cfg_chroma = pic_cfg.chroma;
  assign cfg_flags = {
    pic_cfg.out_fmt,
    pic_cfg.conceal_ref_valid,
    pic_cfg.direct_8x8_inference,
    pic_cfg.weighted_bipred_idc,
    pic_cfg.weighted_pred,
    pic_cfg.constrained_intra_pred,
    pic_cfg.transform_8x8_mode,
    pic_cfg.cabac,
    pic_cfg.is_reference,
    pic_cfg.interlaced,
    1'b0
  };
  assign cfg_cb_qp_offset = pic_cfg.cb_qp_offset;
  assign cfg_cr_qp_offset = pic_cfg.cr_qp_offset;
  assign cfg_width_mbs = pic_cfg.width_mbs;
  assign cfg_height_mbs = pic_cfg.height_mbs;
  assign cfg_pic_mbs = pic_cfg.pic_mbs;
  assign cfg_target_dpb = pic_cfg.target_dpb;
  assign cfg_target_luma = pic_cfg.target.luma;
  assign cfg_target_chroma = pic_cfg.target.chroma;
  assign cfg_target_motion = pic_cfg.target.motion;
  assign cfg_target_scratch = pic_cfg.target.scratch;
  assign cfg_conceal_ref_dpb = pic_cfg.conceal_ref_dpb;
  assign cfg_out_luma = pic_cfg.out_luma;
  assign cfg_out_chroma = pic_cfg.out_chroma;
  assign cfg_out_pitch = pic_cfg.out_pitch;
  assign cfg_crop_x = pic_cfg.crop_x;
  assign cfg_crop_y = pic_cfg.crop_y;
  assign cfg_crop_width = pic_cfg.crop_width;
  assign cfg_crop_height = pic_cfg.crop_height;
  assign cfg_poc = mvp_poc;
  assign cfg_col_valid = pic_cfg.col_valid;
  assign cfg_col_dpb = pic_cfg.col_dpb;
  assign cfg_jpeg = pic_cfg.jpeg;
  assign cfg_m2_coding_type = pic_cfg.mpeg2.coding_type;
  assign cfg_m2_flags = {
    pic_cfg.mpeg2.intra_dc_precision,
    pic_cfg.mpeg2.q_scale_type,
    pic_cfg.mpeg2.alternate_scan,
    pic_cfg.mpeg2.intra_vlc_format,
    pic_cfg.mpeg2.frame_pred_frame_dct,
    pic_cfg.mpeg2.concealment_motion_vectors,
    pic_cfg.mpeg2.top_field_first,
    pic_cfg.mpeg2.second_field
  };
  assign cfg_m2_f_code = pic_cfg.mpeg2.f_code;
  assign cfg_m2_forward_dpb = pic_cfg.mpeg2.forward_dpb;
  assign cfg_m2_backward_dpb = pic_cfg.mpeg2.backward_dpb;

  assign fence_dpb_valid = fence_cfg.dpb_valid;
  assign fence_dpb_base = (fence_sel < 5'd17) ? fence_cfg.dpb_base[fence_sel] : '0;
  assign fence_dpb_size = fence_cfg.dpb_size;
  assign fence_out_valid = fence_cfg.out_valid;
  assign fence_out_luma_base = fence_cfg.out_luma_base;
  assign fence_out_luma_end = fence_cfg.out_luma_end;
  assign fence_out_chroma_base = fence_cfg.out_chroma_base;
  assign fence_out_chroma_end = fence_cfg.out_chroma_end;

  assign slice_slot = slice.slot;
  assign slice_num = slice.cfg.slice_num;
  assign slice_last = slice.cfg.last;
  assign slice_entry_error = slice.cfg.entry_error;
  assign slice_first_mb = slice.cfg.first_mb;
  assign slice_data_addr = slice.cfg.data_addr;
  assign slice_data_bit = slice.cfg.data_bit;
  assign slice_end_addr = slice.cfg.end_addr;
  assign slice_word = {
    slice.cfg.beta_offset_div2,
    slice.cfg.alpha_offset_div2,
    slice.cfg.deblock_idc,
    slice.cfg.direct_spatial,
    slice.cfg.num_ref_l1_minus1,
    slice.cfg.num_ref_l0_minus1,
    slice.cfg.cabac_init_idc,
    slice.cfg.slice_qp,
    slice.cfg.slice_type
  };
  assign slice_ref_table = slice.cfg.ref_table;

  assign mvp_slice_slot = mvp_slice.slot;
  assign mvp_slice_word = {
    mvp_slice.cfg.beta_offset_div2,
    mvp_slice.cfg.alpha_offset_div2,
    mvp_slice.cfg.deblock_idc,
    mvp_slice.cfg.direct_spatial,
    mvp_slice.cfg.num_ref_l1_minus1,
    mvp_slice.cfg.num_ref_l0_minus1,
    mvp_slice.cfg.cabac_init_idc,
    mvp_slice.cfg.slice_qp,
    mvp_slice.cfg.slice_type
  };
  assign ref_wr_slot = ref_wr.slot;
  assign ref_wr_addr = ref_wr.addr;
  assign ref_wr_data = ref_wr.data;

  assign probe_push_valid = u_dut.u_ctx.push_valid;
  assign probe_push_stream = u_dut.u_ctx.push_stream;
  assign probe_pop_valid = u_dut.regs_ctx_pop_valid;
  assign probe_pop_stream = u_dut.regs_ctx_stream;
  assign probe_pop_count = u_dut.u_ctx.ctx_cpl_count[u_dut.regs_ctx_stream];
  assign probe_next_ready = u_dut.fetch_pic_next_valid;
  assign probe_irq_clear = u_dut.u_regs.irq_clear;
  assign probe_irq_status = u_dut.u_regs.irq_status_q;

endmodule
