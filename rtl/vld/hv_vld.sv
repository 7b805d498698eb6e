module hv_vld
  import hv_pkg::*;
  import hv_vld_pkg::*;
  import hv_bsf_pkg::*;
#(
    // with MPEG2_EN low the MPEG-2 parse path is left out
    parameter bit MPEG2_EN = 1'b1
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     cmd_pic_start,
    input  pic_cfg_t cmd_pic_cfg,
    input  logic     cmd_eng_clear,
    output logic     vld_cmd_idle,

    input  logic       cmd_vld_slice_valid,
    output logic       vld_cmd_slice_ready,
    input  slice_cmd_t cmd_vld_slice,

    input logic        cfg_vld_inter_enable = 1'b0,
    input logic        cmd_vld_ref_wr_valid = 1'b0,
    input ref_tbl_wr_t cmd_vld_ref_wr = '0,
    input logic        cmd_tbl_wr_valid = 1'b0,
    input tbl_wr_t     cmd_tbl_wr = '0,

    output logic                       vld_cmd_slot_free_valid,
    output logic          [SLOT_W-1:0] vld_cmd_slot_free,
    output logic                       vld_cmd_result_valid,
    output parse_result_t              vld_cmd_result,

    output logic                           vld_bsf_start_valid,
    input  logic                           bsf_vld_start_ready,
    output bsf_start_t                     vld_bsf_start,
    input  bsf_win_t                       bsf_vld_win,
    output logic        [WIN_OFFSET_W-1:0] vld_bsf_offset,
    output logic                           vld_bsf_search_valid,
    output bsf_search_t                    vld_bsf_search,
    input  logic                           bsf_vld_found_valid = 1'b0,
    input  bsf_found_t                     bsf_vld_found = '0,

    output logic      vld_itq_coef_valid,
    input  logic      itq_vld_coef_ready,
    output coef_blk_t vld_itq_coef,
    output logic      vld_itq_mb_valid,
    input  logic      itq_vld_mb_ready,
    output mb_syn_t   vld_itq_mb,

    output logic        vld_nbr_syn_wr_valid,
    input  logic        nbr_vld_syn_wr_ready,
    output nbr_syn_t    vld_nbr_syn_wr,
    input  logic        nbr_vld_syn_up_valid,
    output logic        vld_nbr_syn_up_ready,
    input  nbr_syn_up_t nbr_vld_syn_up
);

  localparam int unsigned BLK_W = 16 * COEF_W;

  // entropy coding and structure of the picture
  logic cabac_pic;
  logic field_pic;
  logic mbaff_pic;
  logic constrained_pic;

  // one-hot standard of the picture, which selects the stage outputs
  logic h264_pic;
  logic jpeg_pic;
  logic mpeg2_pic;
  logic jpeg_start;
  logic mpeg2_start;

  assign jpeg_start  = cmd_pic_start && (cmd_pic_cfg.standard == STD_JPEG);
  assign mpeg2_start = cmd_pic_start && MPEG2_EN && (cmd_pic_cfg.standard == STD_MPEG2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h264_pic  <= 1'b1;
      jpeg_pic  <= 1'b0;
      mpeg2_pic <= 1'b0;
    end else if (cmd_pic_start) begin
      h264_pic  <= !jpeg_start && !mpeg2_start;
      jpeg_pic  <= jpeg_start;
      mpeg2_pic <= mpeg2_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cabac_pic <= 1'b0;
      field_pic <= 1'b0;
      mbaff_pic <= 1'b0;
      constrained_pic <= 1'b0;
    end else if (cmd_pic_start) begin
      mbaff_pic <= (cmd_pic_cfg.structure == PIC_MBAFF);
      cabac_pic <= cmd_pic_cfg.cabac;
      field_pic <= (cmd_pic_cfg.structure == PIC_TOP) || (cmd_pic_cfg.structure == PIC_BOTTOM);
      constrained_pic <= cmd_pic_cfg.constrained_intra_pred;
    end
  end

  // bit offset into the window of hv_bsf
  logic bsf_vld_view_valid;
  bsf_view_t bsf_vld_view;
  logic vld_bsf_consume_valid;
  logic [5:0] vld_bsf_consume_bits;

  hv_vld_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .win          (bsf_vld_win),
      .offset       (vld_bsf_offset),
      .view_valid   (bsf_vld_view_valid),
      .view         (bsf_vld_view),
      .consume_valid(vld_bsf_consume_valid),
      .consume_bits (vld_bsf_consume_bits)
  );

  // residual decoder
  logic job_valid;
  res_job_t job;
  logic [4:0] job_slot;
  logic [2:0] job_nc_class;
  logic job_done;
  logic tc_valid;
  logic [4:0] tc;
  logic res_error;
  logic res_consume_valid;
  logic [5:0] res_consume_bits;
  logic parse_abort;
  logic cavlc_error;
  logic cabac_error;
  logic op_valid;
  place_op_t op;
  logic [15:0][COEF_W-1:0] levels;

  hv_vld_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (parse_abort || cmd_eng_clear || cmd_pic_start),
      .job_valid    (job_valid),
      .job          (job),
      .job_nc_class (job_nc_class),
      .job_done     (job_done),
      .tc_valid     (tc_valid),
      .tc           (tc),
      .res_error    (res_error),
      .view_valid   (bsf_vld_view_valid),
      .view         (bsf_vld_view),
      .consume_valid(res_consume_valid),
      .consume_bits (res_consume_bits),
      .op_valid     (op_valid),
      .op           (op),
      .levels       (levels)
  );

  // neighbour context
  logic ctx_mb_begin;
  logic ctx_above_ok;
  logic ctx_left_ok;
  logic ctx_corner_ok;
  logic mode_bad;
  logic mb_left_avail;
  logic mb_above_avail;
  logic mb_corner_avail;
  logic ctx_mode_write;
  logic [1:0] ctx_mode_group;
  logic ctx_mode_8x8;
  logic [3:0] ctx_mode_flag;
  logic [3:0][2:0] ctx_mode_rem;
  logic ctx_mb_finish;
  mb_kind_e ctx_mb_kind;
  logic [15:0][3:0] cur_modes;
  logic [15:0][4:0] cur_luma_tc;
  logic [3:0][4:0] cur_cb_tc;
  logic [3:0][4:0] cur_cr_tc;
  logic luma_dc_coded;
  logic [1:0] chroma_dc_coded;
  logic mode_8x8;
  logic [3:0] mode_flag;
  logic [3:0][2:0] mode_rem;
  logic rec_bottom;
  logic infer_field;
  logic field_load;
  logic field_value;
  logic mb_field;
  logic cavlc_field_load;
  logic cavlc_field_value;
  logic cavlc_field;
  logic cabac_field_load;
  logic cabac_field_value;
  logic cabac_field;

  assign field_load = cavlc_field_load || cabac_field_load;
  assign field_value = cabac_pic ? cabac_field_value : cavlc_field_value;
  assign mb_field = cabac_pic ? cabac_field : cavlc_field;
  logic [1:0] bank_field;

  hv_vld_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .mb_begin       (ctx_mb_begin),
      .above          (nbr_vld_syn_up.above),
      .above_ok       (ctx_above_ok),
      .left_ok        (ctx_left_ok),
      .corner_ok      (ctx_corner_ok),
      .constrained    (constrained_pic),
      .mbaff          (mbaff_pic),
      .mb_bottom      (rec_bottom),
      .field_load     (field_load),
      .field_value    (field_value),
      .infer_field    (infer_field),
      .mode_bad       (mode_bad),
      .mb_left_avail  (mb_left_avail),
      .mb_above_avail (mb_above_avail),
      .mb_corner_avail(mb_corner_avail),
      .tc_write       (tc_valid),
      .tc_slot        (job_slot),
      .tc_value       (tc),
      .mode_write     (ctx_mode_write),
      .mode_group     (ctx_mode_group),
      .mode_8x8       (ctx_mode_8x8),
      .mode_flag      (ctx_mode_flag),
      .mode_rem       (ctx_mode_rem),
      .mb_finish      (ctx_mb_finish),
      .mb_kind        (ctx_mb_kind),
      .job_slot       (job_slot),
      .job_nc_class   (job_nc_class),
      .cur_modes      (cur_modes),
      .cur_luma_tc    (cur_luma_tc),
      .cur_cb_tc      (cur_cb_tc),
      .cur_cr_tc      (cur_cr_tc),
      .luma_dc_coded  (luma_dc_coded),
      .chroma_dc_coded(chroma_dc_coded)
  );

  // coefficient store
  logic pcm_valid;
  logic [31:0] pcm_word;
  logic [1:0] pcm_plane;
  logic [5:0] pcm_index;
  logic bank;
  logic bank_free;
  logic bank_clear;
  logic cabac_blk_valid;
  coef_blk_t cabac_blk;
  logic [1:0][NUM_COEF_BLKS-1:0] coef_sent;
  logic coef_idle;
  logic rd_en;
  logic rd_bank;
  logic [BLK_IDX_W-1:0] rd_blk;
  logic [BLK_W-1:0] rd_data;

  hv_vld_coef u_coef (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (parse_abort || cmd_eng_clear || cmd_pic_start),
      .field_scan    (field_pic ? 2'b11 : bank_field),
      .op_valid      (op_valid),
      .op            (op),
      .levels        (levels),
      .pcm_valid     (pcm_valid),
      .pcm_word      (pcm_word),
      .pcm_plane     (pcm_plane),
      .pcm_index     (pcm_index),
      .pcm_bank      (bank),
      .blk_valid     (cabac_blk_valid),
      .blk           (cabac_blk),
      .blk_bank      (bank),
      .bank_clear    (bank_clear),
      .bank_clear_sel(bank),
      .coef_sent     (coef_sent),
      .coef_idle     (coef_idle),
      .rd_en         (rd_en),
      .rd_bank       (rd_bank),
      .rd_blk        (rd_blk),
      .rd_data       (rd_data)
  );

  // output stage
  logic push_valid;
  logic push_ready;
  out_entry_t push_entry;
  logic [1:0] bank_release;
  logic pic_done;
  logic out_idle;
  logic h264_coef_valid;
  coef_blk_t h264_coef;
  logic h264_mb_valid;
  mb_syn_t h264_mb;

  hv_vld_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (cmd_eng_clear),
      .push_valid        (push_valid),
      .push_ready        (push_ready),
      .push_entry        (push_entry),
      .bank_release      (bank_release),
      .rd_en             (rd_en),
      .rd_bank           (rd_bank),
      .rd_blk            (rd_blk),
      .rd_data           (rd_data),
      .vld_itq_coef_valid(h264_coef_valid),
      .itq_vld_coef_ready(itq_vld_coef_ready),
      .vld_itq_coef      (h264_coef),
      .vld_itq_mb_valid  (h264_mb_valid),
      .itq_vld_mb_ready  (itq_vld_mb_ready),
      .vld_itq_mb        (h264_mb),
      .pic_done          (pic_done),
      .out_idle          (out_idle)
  );

  // slices, concealment and the picture position
  logic h264_slice_ready;
  logic h264_result_valid;
  parse_result_t h264_result;
  bsf_start_t h264_start;
  logic h264_nbr_wr_valid;
  logic h264_idle;
  logic slice_start_valid;
  logic parse_go;
  logic start_ok;
  logic [QP_W-1:0] slice_qp;
  slice_type_e slice_type;
  logic [1:0] cabac_init_idc;
  logic [1:0][4:0] num_ref_minus1;
  logic [MB_ADDR_W-1:0] mbs_left;
  logic up_held;
  logic data_end;
  logic cabac_slice_end;
  logic cabac_unclean;
  logic last_mb;
  logic mb_begin;
  logic mb_complete;
  logic cavlc_begin;
  logic cavlc_complete;
  logic cabac_begin;
  logic cabac_complete;
  logic finish_done;
  logic concealing;
  logic conceal_begin;
  logic conceal_up_ready;
  logic mb_up_ready;
  logic cabac_up_ready;
  logic ctx_prev_ok;
  logic [MB_X_W-1:0] rec_mb_x;
  logic [MB_Y_W-1:0] rec_mb_y;
  logic [SLOT_W-1:0] rec_slot;
  logic [SLICE_NUM_W-1:0] rec_slice_num;
  logic [QP_W-1:0] rec_qp;
  deblock_ctrl_t rec_deblock;
  logic slot_used;

  hv_vld_slice u_slice (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_pic_start          (cmd_pic_start && !jpeg_start && !mpeg2_start),
      .cmd_pic_cfg            (cmd_pic_cfg),
      .cmd_eng_clear          (cmd_eng_clear),
      .cmd_vld_slice_valid    (cmd_vld_slice_valid),
      .vld_cmd_slice_ready    (h264_slice_ready),
      .cmd_vld_slice          (cmd_vld_slice),
      .inter_enable           (cfg_vld_inter_enable),
      .vld_cmd_slot_free_valid(vld_cmd_slot_free_valid),
      .vld_cmd_slot_free      (vld_cmd_slot_free),
      .vld_cmd_result_valid   (h264_result_valid),
      .vld_cmd_result         (h264_result),
      .vld_bsf_start_valid    (slice_start_valid),
      .bsf_vld_start_ready    (bsf_vld_start_ready && start_ok),
      .vld_bsf_start          (h264_start),
      .view_trailing          (cabac_pic ? cabac_slice_end : data_end),
      .data_error             (cabac_unclean),
      .push_valid             (push_valid),
      .push_ready             (push_ready),
      .vld_nbr_syn_wr_valid   (h264_nbr_wr_valid),
      .nbr_vld_syn_wr_ready   (nbr_vld_syn_wr_ready),
      .nbr_vld_syn_up_valid   (nbr_vld_syn_up_valid),
      .up_above_avail         (nbr_vld_syn_up.above_avail),
      .up_above_kind          (nbr_vld_syn_up.above.kind),
      .conceal_up_ready       (conceal_up_ready),
      .parse_go               (parse_go),
      .slice_qp               (slice_qp),
      .slice_type             (slice_type),
      .cabac_init_idc         (cabac_init_idc),
      .num_ref_minus1         (num_ref_minus1),
      .mbs_left               (mbs_left),
      .up_held                (up_held),
      .last_mb                (last_mb),
      .mb_complete            (mb_complete),
      .mb_error               (parse_abort),
      .finish_done            (finish_done),
      .concealing             (concealing),
      .conceal_begin          (conceal_begin),
      .ctx_above_ok           (ctx_above_ok),
      .ctx_left_ok            (ctx_left_ok),
      .ctx_corner_ok          (ctx_corner_ok),
      .ctx_prev_ok            (ctx_prev_ok),
      .rec_mb_x               (rec_mb_x),
      .rec_mb_y               (rec_mb_y),
      .rec_bottom             (rec_bottom),
      .mbaff_pic              (mbaff_pic),
      .rec_slot               (rec_slot),
      .rec_slice_num          (rec_slice_num),
      .rec_qp                 (rec_qp),
      .rec_deblock            (rec_deblock),
      .slot_used              (slot_used),
      .pic_done               (pic_done),
      .out_idle               (out_idle),
      .vld_cmd_idle           (h264_idle)
  );

  // CAVLC macroblock layer
  logic cavlc_consume_valid;
  logic [5:0] cavlc_consume_bits;
  logic cavlc_mode_write;
  logic [1:0] cavlc_mode_group;
  mb_kind_e cavlc_kind;
  logic cavlc_transform_8x8;
  logic [1:0] cavlc_i16_mode;
  logic [1:0] cavlc_chroma_mode;
  logic [3:0] cavlc_cbp_luma;
  logic [1:0] cavlc_cbp_chroma;
  logic [QP_W-1:0] cavlc_qp;
  mb_inter_syn_t inter_syn;
  logic [1:0][31:0] slot_ref_valid;

  hv_vld_mb u_mb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_pic_start        (cmd_pic_start),
      .cmd_pic_cfg          (cmd_pic_cfg),
      .cmd_eng_clear        (cmd_eng_clear),
      .bsf_vld_view_valid   (bsf_vld_view_valid),
      .bsf_vld_view         (bsf_vld_view),
      .vld_bsf_consume_valid(cavlc_consume_valid),
      .vld_bsf_consume_bits (cavlc_consume_bits),
      .nbr_vld_syn_up_valid (nbr_vld_syn_up_valid),
      .mb_up_ready          (mb_up_ready),
      .parse_go             (parse_go && !cabac_pic),
      .slice_qp             (slice_qp),
      .slice_type           (slice_type),
      .num_ref_minus1       (num_ref_minus1),
      .mbs_left             (mbs_left),
      .cur_slot             (rec_slot),
      .ref_wr_valid         (cmd_vld_ref_wr_valid),
      .ref_wr               (cmd_vld_ref_wr),
      .up_held              (up_held),
      .last_mb              (last_mb),
      .finish_done          (finish_done),
      .concealing           (concealing),
      .push_valid           (push_valid),
      .push_ready           (push_ready),
      .mb_begin             (cavlc_begin),
      .mb_bottom            (rec_bottom),
      .mbaff_pic            (mbaff_pic),
      .infer_field          (infer_field),
      .field_load           (cavlc_field_load),
      .field_value          (cavlc_field_value),
      .mb_field             (cavlc_field),
      .bank_field           (bank_field),
      .mb_complete          (cavlc_complete),
      .mb_error             (cavlc_error),
      .data_end             (data_end),
      .job_valid            (job_valid),
      .job                  (job),
      .job_slot             (job_slot),
      .job_done             (job_done),
      .res_error            (res_error),
      .res_consume_valid    (res_consume_valid),
      .res_consume_bits     (res_consume_bits),
      .mode_bad             (mode_bad),
      .mb_left_avail        (mb_left_avail),
      .mb_above_avail       (mb_above_avail),
      .mb_corner_avail      (mb_corner_avail),
      .ctx_mode_write       (cavlc_mode_write),
      .ctx_mode_group       (cavlc_mode_group),
      .mode_8x8             (mode_8x8),
      .mode_flag            (mode_flag),
      .mode_rem             (mode_rem),
      .pcm_valid            (pcm_valid),
      .pcm_word             (pcm_word),
      .pcm_plane            (pcm_plane),
      .pcm_index            (pcm_index),
      .bank                 (bank),
      .bank_free            (bank_free),
      .bank_clear           (bank_clear),
      .coef_idle            (coef_idle),
      .bank_release         (bank_release),
      .kind                 (cavlc_kind),
      .transform_8x8        (cavlc_transform_8x8),
      .i16_mode             (cavlc_i16_mode),
      .chroma_mode          (cavlc_chroma_mode),
      .cbp_luma             (cavlc_cbp_luma),
      .cbp_chroma           (cavlc_cbp_chroma),
      .qp                   (cavlc_qp),
      .inter_syn            (inter_syn),
      .slot_ref_valid       (slot_ref_valid)
  );

  // CABAC macroblock layer
  logic cabac_consume_valid;
  logic [5:0] cabac_consume_bits;
  logic cabac_mode_write;
  logic [1:0] cabac_mode_group;
  logic cabac_mode_8x8;
  logic [3:0] cabac_mode_flag;
  logic [3:0][2:0] cabac_mode_rem;
  mb_kind_e cabac_kind;
  logic cabac_transform_8x8;
  logic [1:0] cabac_i16_mode;
  logic [1:0] cabac_chroma_mode;
  logic [3:0] cabac_cbp_luma;
  logic [1:0] cabac_cbp_chroma;
  logic [QP_W-1:0] cabac_qp;
  logic [NUM_COEF_BLKS-1:0] cabac_sent;
  logic [NUM_COEF_BLKS-1:0] cabac_cbf;
  nbr_cabac_t cabac_nbr;
  mb_inter_syn_t cabac_inter_syn;

  hv_vld_cabac u_cabac (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_pic_start          (cmd_pic_start),
      .cmd_pic_cfg            (cmd_pic_cfg),
      .cmd_eng_clear          (cmd_eng_clear),
      .cabac_pic              (cabac_pic),
      .parse_go               (parse_go),
      .start_ok               (start_ok),
      .slice_type             (slice_type),
      .cabac_init_idc         (cabac_init_idc),
      .slice_qp               (slice_qp),
      .num_ref_minus1         (num_ref_minus1),
      .slot_ref_valid         (slot_ref_valid),
      .bsf_vld_view_valid     (bsf_vld_view_valid),
      .bsf_vld_view           (bsf_vld_view),
      .cabac_bsf_consume_valid(cabac_consume_valid),
      .cabac_bsf_consume_bits (cabac_consume_bits),
      .nbr_vld_syn_up_valid   (nbr_vld_syn_up_valid),
      .up_above               (nbr_vld_syn_up.above),
      .mb_up_ready            (cabac_up_ready),
      .up_held                (up_held),
      .ctx_above_ok           (ctx_above_ok),
      .ctx_left_ok            (ctx_left_ok),
      .ctx_prev_ok            (ctx_prev_ok),
      .mb_bottom              (rec_bottom),
      .mbaff_pic              (mbaff_pic),
      .field_load             (cabac_field_load),
      .field_value            (cabac_field_value),
      .mb_field               (cabac_field),
      .bank_free              (bank_free),
      .last_mb                (last_mb),
      .finish_done            (finish_done),
      .mb_begin               (cabac_begin),
      .mb_complete            (cabac_complete),
      .mb_error               (cabac_error),
      .slice_end              (cabac_slice_end),
      .slice_unclean          (cabac_unclean),
      .mode_bad               (mode_bad),
      .mb_left_avail          (mb_left_avail),
      .mb_above_avail         (mb_above_avail),
      .mb_corner_avail        (mb_corner_avail),
      .mode_write             (cabac_mode_write),
      .mode_group             (cabac_mode_group),
      .mode_8x8               (cabac_mode_8x8),
      .mode_flag              (cabac_mode_flag),
      .mode_rem               (cabac_mode_rem),
      .blk_valid              (cabac_blk_valid),
      .blk                    (cabac_blk),
      .kind                   (cabac_kind),
      .transform_8x8          (cabac_transform_8x8),
      .i16_mode               (cabac_i16_mode),
      .chroma_mode            (cabac_chroma_mode),
      .cbp_luma               (cabac_cbp_luma),
      .cbp_chroma             (cabac_cbp_chroma),
      .qp                     (cabac_qp),
      .coef_sent              (cabac_sent),
      .cbf                    (cabac_cbf),
      .nbr                    (cabac_nbr),
      .inter_syn              (cabac_inter_syn)
  );

  // JPEG MCUs, the H.264 layers stay idle in JPEG and MPEG-2 pictures
  logic mcu_idle;
  logic mcu_slice_ready;
  logic mcu_result_valid;
  parse_result_t mcu_result;
  logic mcu_start_valid;
  bsf_start_t mcu_start;
  logic mcu_consume_valid;
  logic [5:0] mcu_consume_bits;
  logic mcu_coef_valid;
  coef_blk_t mcu_coef;
  logic mcu_mb_valid;
  mb_syn_t mcu_mb;

  hv_vld_mcu u_mcu (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_pic_start      (cmd_pic_start),
      .cmd_pic_cfg        (cmd_pic_cfg),
      .cmd_eng_clear      (cmd_eng_clear),
      .mcu_idle           (mcu_idle),
      .cmd_vld_slice_valid(cmd_vld_slice_valid),
      .mcu_slice_ready    (mcu_slice_ready),
      .cmd_vld_slice      (cmd_vld_slice),
      .cmd_tbl_wr_valid   (cmd_tbl_wr_valid),
      .cmd_tbl_wr         (cmd_tbl_wr),
      .mcu_result_valid   (mcu_result_valid),
      .mcu_result         (mcu_result),
      .mcu_start_valid    (mcu_start_valid),
      .bsf_vld_start_ready(bsf_vld_start_ready),
      .mcu_start          (mcu_start),
      .mcu_search_valid   (vld_bsf_search_valid),
      .mcu_search         (vld_bsf_search),
      .bsf_vld_found_valid(bsf_vld_found_valid),
      .bsf_vld_found      (bsf_vld_found),
      .view_valid         (bsf_vld_view_valid),
      .view               (bsf_vld_view),
      .mcu_consume_valid  (mcu_consume_valid),
      .mcu_consume_bits   (mcu_consume_bits),
      .mcu_itq_coef_valid (mcu_coef_valid),
      .itq_vld_coef_ready (itq_vld_coef_ready),
      .mcu_itq_coef       (mcu_coef),
      .mcu_itq_mb_valid   (mcu_mb_valid),
      .itq_vld_mb_ready   (itq_vld_mb_ready),
      .mcu_itq_mb         (mcu_mb)
  );

  // MPEG-2 slices and macroblocks
  logic m2_idle;
  logic m2_slice_ready;
  logic m2_result_valid;
  parse_result_t m2_result;
  logic m2_start_valid;
  bsf_start_t m2_start;
  logic m2_consume_valid;
  logic [5:0] m2_consume_bits;
  logic m2_coef_valid;
  coef_blk_t m2_coef;
  logic m2_mb_valid;
  mb_syn_t m2_mb;

  if (MPEG2_EN) begin : g_mpeg2
    hv_vld_m2 u_m2 (
        .clk                (clk),
        .rst_n              (rst_n),
        .cmd_pic_start      (cmd_pic_start),
        .cmd_pic_cfg        (cmd_pic_cfg),
        .cmd_eng_clear      (cmd_eng_clear),
        .m2_idle            (m2_idle),
        .cmd_vld_slice_valid(cmd_vld_slice_valid),
        .m2_slice_ready     (m2_slice_ready),
        .cmd_vld_slice      (cmd_vld_slice),
        .m2_result_valid    (m2_result_valid),
        .m2_result          (m2_result),
        .m2_start_valid     (m2_start_valid),
        .bsf_vld_start_ready(bsf_vld_start_ready),
        .m2_start           (m2_start),
        .view_valid         (bsf_vld_view_valid),
        .view               (bsf_vld_view),
        .m2_consume_valid   (m2_consume_valid),
        .m2_consume_bits    (m2_consume_bits),
        .m2_itq_coef_valid  (m2_coef_valid),
        .itq_vld_coef_ready (itq_vld_coef_ready),
        .m2_itq_coef        (m2_coef),
        .m2_itq_mb_valid    (m2_mb_valid),
        .itq_vld_mb_ready   (itq_vld_mb_ready),
        .m2_itq_mb          (m2_mb)
    );
  end else begin : g_no_mpeg2
    assign m2_idle = 1'b1;
    assign m2_slice_ready = 1'b0;
    assign m2_result_valid = 1'b0;
    assign m2_result = '0;
    assign m2_start_valid = 1'b0;
    assign m2_start = '0;
    assign m2_consume_valid = 1'b0;
    assign m2_consume_bits = '0;
    assign m2_coef_valid = 1'b0;
    assign m2_coef = '0;
    assign m2_mb_valid = 1'b0;
    assign m2_mb = '0;
  end

  // mode mux of the stage outputs
  // The selects are one-hot registers, so each output is a single and-or level. Results and
  // starts come only from the decoder of the current picture and are merged without a select.
  assign vld_cmd_idle = h264_idle && mcu_idle && m2_idle;
  assign vld_cmd_slice_ready = (h264_pic && h264_slice_ready) || (jpeg_pic && mcu_slice_ready)
      || (mpeg2_pic && m2_slice_ready);
  assign vld_cmd_result_valid = h264_result_valid || mcu_result_valid || m2_result_valid;
  assign vld_cmd_result = ({$bits(parse_result_t){h264_pic}} & h264_result)
      | ({$bits(parse_result_t){jpeg_pic}} & mcu_result) | ({$bits(parse_result_t){mpeg2_pic}} & m2_result);
  assign vld_bsf_start = ({$bits(bsf_start_t){h264_pic}} & h264_start)
      | ({$bits(bsf_start_t){jpeg_pic}} & mcu_start) | ({$bits(bsf_start_t){mpeg2_pic}} & m2_start);
  assign vld_itq_coef_valid = (h264_pic && h264_coef_valid) || (jpeg_pic && mcu_coef_valid)
      || (mpeg2_pic && m2_coef_valid);
  assign vld_itq_coef = ({$bits(coef_blk_t){h264_pic}} & h264_coef)
      | ({$bits(coef_blk_t){jpeg_pic}} & mcu_coef) | ({$bits(coef_blk_t){mpeg2_pic}} & m2_coef);
  assign vld_itq_mb_valid = (h264_pic && h264_mb_valid) || (jpeg_pic && mcu_mb_valid)
      || (mpeg2_pic && m2_mb_valid);
  assign vld_itq_mb = ({$bits(mb_syn_t){h264_pic}} & h264_mb)
      | ({$bits(mb_syn_t){jpeg_pic}} & mcu_mb) | ({$bits(mb_syn_t){mpeg2_pic}} & m2_mb);
  assign vld_nbr_syn_wr_valid = h264_nbr_wr_valid && h264_pic;

  // idle decoders consume nothing, so the consumes are merged without a select to keep the CAVLC
  // offset loop short
  assign vld_bsf_consume_valid = cavlc_consume_valid || cabac_consume_valid || mcu_consume_valid
      || m2_consume_valid;
  assign vld_bsf_consume_bits = cavlc_consume_bits | cabac_consume_bits | mcu_consume_bits | m2_consume_bits;
  assign vld_bsf_start_valid = (slice_start_valid && start_ok) || mcu_start_valid || m2_start_valid;

  // one of the two macroblock layers drives the stage
  mb_kind_e kind;
  logic transform_8x8;
  logic [1:0] i16_mode;
  logic [1:0] chroma_mode;
  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;
  logic [QP_W-1:0] qp;
  logic [1:0][NUM_COEF_BLKS-1:0] rec_sent;

  assign kind = cabac_pic ? cabac_kind : cavlc_kind;
  assign transform_8x8 = cabac_pic ? cabac_transform_8x8 : cavlc_transform_8x8;
  assign i16_mode = cabac_pic ? cabac_i16_mode : cavlc_i16_mode;
  assign chroma_mode = cabac_pic ? cabac_chroma_mode : cavlc_chroma_mode;
  assign cbp_luma = cabac_pic ? cabac_cbp_luma : cavlc_cbp_luma;
  assign cbp_chroma = cabac_pic ? cabac_cbp_chroma : cavlc_cbp_chroma;
  assign qp = cabac_pic ? cabac_qp : cavlc_qp;
  assign rec_sent = cabac_pic ? {2{cabac_sent}} : coef_sent;

  assign mb_begin = cavlc_begin || cabac_begin;
  assign mb_complete = cavlc_complete || cabac_complete;
  assign parse_abort = cavlc_error || cabac_error;
  assign ctx_mode_write = cavlc_mode_write || cabac_mode_write;
  assign ctx_mode_group = cabac_pic ? cabac_mode_group : cavlc_mode_group;
  assign ctx_mode_8x8 = cabac_pic ? cabac_mode_8x8 : mode_8x8;
  assign ctx_mode_flag = cabac_pic ? cabac_mode_flag : mode_flag;
  assign ctx_mode_rem = cabac_pic ? cabac_mode_rem : mode_rem;

  // upper-row bundles are taken by a macroblock start or by concealment
  assign vld_nbr_syn_up_ready = mb_up_ready || cabac_up_ready || conceal_up_ready || !h264_pic;
  assign ctx_mb_begin = mb_begin || conceal_begin;
  assign ctx_mb_finish = finish_done;
  assign ctx_mb_kind = concealing ? MB_CONCEAL : kind;

  // records of the current macroblock
  hv_vld_rec u_rec (
      .concealing     (concealing),
      .mb_x           (rec_mb_x),
      .mb_y           (rec_mb_y),
      .mb_bottom      (rec_bottom),
      .mb_field       (field_pic || mb_field),
      .rec_slot       (rec_slot),
      .rec_slice_num  (rec_slice_num),
      .rec_qp         (rec_qp),
      .rec_deblock    (rec_deblock),
      .slot_used      (slot_used),
      .last_mb        (last_mb),
      .kind           (kind),
      .transform_8x8  (transform_8x8),
      .i16_mode       (i16_mode),
      .chroma_mode    (chroma_mode),
      .cbp_luma       (cbp_luma),
      .cbp_chroma     (cbp_chroma),
      .qp             (qp),
      .cur_modes      (cur_modes),
      .cur_luma_tc    (cur_luma_tc),
      .cur_cb_tc      (cur_cb_tc),
      .cur_cr_tc      (cur_cr_tc),
      .luma_dc_coded  (luma_dc_coded),
      .chroma_dc_coded(chroma_dc_coded),
      .bank           (bank),
      .coef_sent      (rec_sent),
      .inter_syn      (cabac_pic ? cabac_inter_syn : inter_syn),
      .cabac          (cabac_pic),
      .cabac_cbf      (cabac_cbf),
      .cabac_nbr      (cabac_nbr),
      .push_entry     (push_entry),
      .nbr_entry      (vld_nbr_syn_wr)
  );

  // the upper-right neighbour is only needed by intra prediction
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_up;
  assign unused_up = ^{nbr_vld_syn_up.above_right_avail, nbr_vld_syn_up.above_right};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
