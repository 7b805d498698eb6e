module tb_m2_top
  import hv_pkg::*;
  import hv_bsf_pkg::*;
#(
    // STAGE 1 runs the streams through hv_vld, connected as hv_top connects it
    parameter bit STAGE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic pic_start,
    input logic eng_clear,

    input logic [ 9:0] cfg_width_mbs,
    input logic [ 9:0] cfg_height_mbs,
    input logic [17:0] cfg_pic_mbs,
    input logic [ 1:0] cfg_structure,
    input logic [ 1:0] cfg_coding_type,
    input logic [ 1:0] cfg_dc_precision,
    input logic [ 5:0] cfg_flags,
    input logic [15:0] cfg_f_code,

    input  logic        slice_valid,
    output logic        slice_ready,
    input  logic [ 1:0] slice_slot,
    input  logic        slice_entry_error,
    input  logic [ 4:0] slice_quant,
    input  logic [39:0] slice_addr,
    input  logic [39:0] slice_end,

    output logic         rd_req_valid,
    input  logic         rd_req_ready,
    output logic [ 39:0] rd_req_addr,
    output logic [  7:0] rd_req_len,
    input  logic         rd_rsp_valid,
    input  logic [127:0] rd_rsp_data,
    input  logic         rd_rsp_last,

    output logic         coef_valid,
    input  logic         coef_ready,
    output logic [  4:0] coef_blk,
    output logic [255:0] coef_data,
    output logic         mb_valid,
    input  logic         mb_ready,
    output logic [  3:0] mb_kind,
    output logic [  8:0] mb_x,
    output logic [  8:0] mb_y,
    output logic [ 16:0] mb_slice_num,
    output logic [  1:0] mb_slot,
    output logic [  2:0] mb_flags,
    output logic [ 26:0] mb_coef_sent,
    output logic [  5:0] mb_cbp,
    output logic [  5:0] mb_qp,
    output logic         mb_dct_field,
    output logic [  1:0] mb_partition,
    output logic [  3:0] mb_sub_type,
    output logic [  3:0] mb_field_select,
    output logic [ 95:0] mb_mvd_l0,
    output logic [ 63:0] mb_mvd_l1,
    output logic         mb_rest_zero,

    output logic        result_valid,
    output logic [17:0] result_mbs,
    output logic [17:0] result_concealed,
    output logic        result_error,
    output logic        vld_idle,
    output logic        bsf_idle
);

  pic_cfg_t cfg;
  slice_cmd_t slice;

  always_comb begin
    cfg = '0;
    cfg.standard = STD_MPEG2;
    cfg.structure = pic_struct_e'(cfg_structure);
    cfg.chroma = CHROMA_420;
    cfg.width_mbs = cfg_width_mbs;
    cfg.height_mbs = cfg_height_mbs;
    cfg.pic_mbs = cfg_pic_mbs;
    cfg.mpeg2.coding_type = slice_type_e'(cfg_coding_type);
    cfg.mpeg2.intra_dc_precision = cfg_dc_precision;
    {cfg.mpeg2.q_scale_type, cfg.mpeg2.alternate_scan, cfg.mpeg2.intra_vlc_format,
     cfg.mpeg2.frame_pred_frame_dct, cfg.mpeg2.concealment_motion_vectors,
     cfg.mpeg2.top_field_first} = cfg_flags;
    cfg.mpeg2.f_code = cfg_f_code;
    slice = '0;
    slice.slot = slice_slot;
    slice.cfg.last = 1'b1;
    slice.cfg.entry_error = slice_entry_error;
    slice.cfg.slice_qp = QP_W'(slice_quant);
    slice.cfg.data_addr = slice_addr;
    slice.cfg.end_addr = slice_end;
  end

  logic start_valid;
  logic start_ready;
  bsf_start_t start;
  bsf_win_t win;
  logic [WIN_OFFSET_W-1:0] offset;
  logic found_valid;
  bsf_found_t found;
  mem_req_t rd_req;
  mem_rdata_t rd_rsp;

  assign rd_req_addr  = rd_req.addr;
  assign rd_req_len   = rd_req.len;
  assign rd_rsp.data  = rd_rsp_data;
  assign rd_rsp.last  = rd_rsp_last;
  assign rd_rsp.error = 1'b0;

  hv_bsf u_bsf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_pic_start       (pic_start),
      .cmd_pic_cfg         (cfg),
      .cmd_eng_clear       (eng_clear),
      .bsf_cmd_idle        (bsf_idle),
      .vld_bsf_start_valid (start_valid),
      .bsf_vld_start_ready (start_ready),
      .vld_bsf_start       (start),
      .bsf_vld_win         (win),
      .vld_bsf_offset      (offset),
      .vld_bsf_search_valid(search_valid),
      .vld_bsf_search      (search),
      .bsf_vld_found_valid (found_valid),
      .bsf_vld_found       (found),
      .bsf_mif_rd_req_valid(rd_req_valid),
      .mif_bsf_rd_req_ready(rd_req_ready),
      .bsf_mif_rd_req      (rd_req),
      .mif_bsf_rd_rsp_valid(rd_rsp_valid),
      .mif_bsf_rd_rsp      (rd_rsp)
  );

  coef_blk_t coef;
  mb_syn_t mb;
  parse_result_t result;
  logic search_valid;
  bsf_search_t search;

  if (STAGE) begin : g_stage
    logic slot_free_valid;
    logic [SLOT_W-1:0] slot_free;
    logic nbr_wr_valid;
    nbr_syn_t nbr_wr;
    logic nbr_up_ready;
    logic started;

    hv_vld u_vld (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .cmd_pic_start          (pic_start),
        .cmd_pic_cfg            (cfg),
        .cmd_eng_clear          (eng_clear),
        .vld_cmd_idle           (vld_idle),
        .cmd_vld_slice_valid    (slice_valid),
        .vld_cmd_slice_ready    (slice_ready),
        .cmd_vld_slice          (slice),
        .cfg_vld_inter_enable   (1'b1),
        .cmd_vld_ref_wr_valid   (1'b0),
        .cmd_vld_ref_wr         ('0),
        .cmd_tbl_wr_valid       (1'b0),
        .cmd_tbl_wr             ('0),
        .vld_cmd_slot_free_valid(slot_free_valid),
        .vld_cmd_slot_free      (slot_free),
        .vld_cmd_result_valid   (result_valid),
        .vld_cmd_result         (result),
        .vld_bsf_start_valid    (start_valid),
        .bsf_vld_start_ready    (start_ready),
        .vld_bsf_start          (start),
        .bsf_vld_win            (win),
        .vld_bsf_offset         (offset),
        .vld_bsf_search_valid   (search_valid),
        .vld_bsf_search         (search),
        .bsf_vld_found_valid    (found_valid),
        .bsf_vld_found          (found),
        .vld_itq_coef_valid     (coef_valid),
        .itq_vld_coef_ready     (coef_ready),
        .vld_itq_coef           (coef),
        .vld_itq_mb_valid       (mb_valid),
        .itq_vld_mb_ready       (mb_ready),
        .vld_itq_mb             (mb),
        .vld_nbr_syn_wr_valid   (nbr_wr_valid),
        .nbr_vld_syn_wr_ready   (1'b1),
        .vld_nbr_syn_wr         (nbr_wr),
        .nbr_vld_syn_up_valid   (started),
        .vld_nbr_syn_up_ready   (nbr_up_ready),
        .nbr_vld_syn_up         ('0)
    );

    // hv_nbr offers a bundle in every cycle of an MPEG-2 picture here, and each must be taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started <= 1'b0;
      end else if (pic_start) begin
        started <= 1'b1;
      end
    end

    a_no_upper_row :
    assert property (@(posedge clk) disable iff (!rst_n) !nbr_wr_valid);
    a_bundle_taken :
    assert property (@(posedge clk) disable iff (!rst_n) started |-> nbr_up_ready);
    a_no_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_free_valid);
    a_no_search :
    assert property (@(posedge clk) disable iff (!rst_n) !search_valid);

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_stage;
    assign unused_stage = ^{slot_free, nbr_wr};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_unit
    logic view_valid;
    bsf_view_t view;
    logic consume_valid;
    logic [5:0] consume_bits;

    hv_vld_bits u_bits (
        .clk          (clk),
        .rst_n        (rst_n),
        .win          (win),
        .offset       (offset),
        .view_valid   (view_valid),
        .view         (view),
        .consume_valid(consume_valid),
        .consume_bits (consume_bits)
    );

    hv_vld_m2 u_m2 (
        .clk                (clk),
        .rst_n              (rst_n),
        .cmd_pic_start      (pic_start),
        .cmd_pic_cfg        (cfg),
        .cmd_eng_clear      (eng_clear),
        .m2_idle            (vld_idle),
        .cmd_vld_slice_valid(slice_valid),
        .m2_slice_ready     (slice_ready),
        .cmd_vld_slice      (slice),
        .m2_result_valid    (result_valid),
        .m2_result          (result),
        .m2_start_valid     (start_valid),
        .bsf_vld_start_ready(start_ready),
        .m2_start           (start),
        .view_valid         (view_valid),
        .view               (view),
        .m2_consume_valid   (consume_valid),
        .m2_consume_bits    (consume_bits),
        .m2_itq_coef_valid  (coef_valid),
        .itq_vld_coef_ready (coef_ready),
        .m2_itq_coef        (coef),
        .m2_itq_mb_valid    (mb_valid),
        .itq_vld_mb_ready   (mb_ready),
        .m2_itq_mb          (mb)
    );

    assign search_valid = 1'b0;
    assign search = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_found;
    assign unused_found = ^{found_valid, found};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // every field the MPEG-2 records do not name must be zero
  mb_syn_t rest;

  always_comb begin
    rest = mb;
    rest.info.mb_x = '0;
    rest.info.mb_y = '0;
    rest.info.slot = '0;
    rest.info.slice_num = '0;
    rest.info.first_in_slice = 1'b0;
    rest.info.last_in_slice = 1'b0;
    rest.info.last_in_pic = 1'b0;
    rest.info.kind = MB_I4X4;
    rest.info.dct_field = 1'b0;
    rest.info.cbp = '0;
    rest.info.qp_y = '0;
    rest.coef_sent = '0;
    rest.inter.partition = '0;
    rest.inter.sub_type[0] = '0;
    for (int r = 0; r < 2; r++) begin
      rest.inter.ref_idx_l0[r] = '0;
      rest.inter.ref_idx_l1[r] = '0;
      rest.inter.mvd_l1[r] = '0;
    end
    for (int r = 0; r < 3; r++) rest.inter.mvd_l0[r] = '0;
  end

  assign mb_rest_zero = (rest == '0);

  assign coef_blk = coef.blk;
  assign coef_data = coef.coef;
  assign mb_kind = mb.info.kind;
  assign mb_x = mb.info.mb_x;
  assign mb_y = mb.info.mb_y;
  assign mb_slice_num = mb.info.slice_num;
  assign mb_slot = mb.info.slot;
  assign mb_flags = {mb.info.first_in_slice, mb.info.last_in_slice, mb.info.last_in_pic};
  assign mb_coef_sent = mb.coef_sent;
  assign mb_cbp = mb.info.cbp;
  assign mb_qp = mb.info.qp_y;
  assign mb_dct_field = mb.info.dct_field;
  assign mb_partition = mb.inter.partition;
  assign mb_sub_type = mb.inter.sub_type[0];
  assign mb_field_select = {mb.inter.ref_idx_l1[1][0], mb.inter.ref_idx_l0[1][0],
                            mb.inter.ref_idx_l1[0][0], mb.inter.ref_idx_l0[0][0]};
  assign mb_mvd_l0 = {mb.inter.mvd_l0[2], mb.inter.mvd_l0[1], mb.inter.mvd_l0[0]};
  assign mb_mvd_l1 = {mb.inter.mvd_l1[1], mb.inter.mvd_l1[0]};
  assign result_mbs = result.mbs;
  assign result_concealed = result.concealed;
  assign result_error = result.parse_error;

endmodule
