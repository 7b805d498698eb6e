module hv_nbr
  import hv_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cmd_pic_start,
    // only the standard, size, structure and scratch address are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_cfg_t    cmd_pic_cfg,
    // only the dpb bases are needed, for the co-located picture
    input  fence_cfg_t  cmd_fence_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        cmd_eng_clear,
    output logic        nbr_cmd_idle,
    // syntax class
    input  logic        vld_nbr_syn_wr_valid,
    output logic        nbr_vld_syn_wr_ready,
    input  nbr_syn_t    vld_nbr_syn_wr,
    output logic        nbr_vld_syn_up_valid,
    input  logic        vld_nbr_syn_up_ready,
    output nbr_syn_up_t nbr_vld_syn_up,
    // unfiltered class
    input  logic        ipred_nbr_unf_wr_valid,
    output logic        nbr_ipred_unf_wr_ready,
    input  nbr_unf_t    ipred_nbr_unf_wr,
    output logic        nbr_ipred_unf_up_valid,
    input  logic        ipred_nbr_unf_up_ready,
    output nbr_unf_up_t nbr_ipred_unf_up,
    // filtered class
    input  logic        dbf_nbr_flt_wr_valid,
    output logic        nbr_dbf_flt_wr_ready,
    input  nbr_flt_t    dbf_nbr_flt_wr,
    output logic        nbr_dbf_flt_up_valid,
    input  logic        dbf_nbr_flt_up_ready,
    output nbr_flt_up_t nbr_dbf_flt_up,
    // motion class
    input  logic        mvp_nbr_mot_wr_valid,
    output logic        nbr_mvp_mot_wr_ready,
    input  nbr_mot_t    mvp_nbr_mot_wr,
    output logic        nbr_mvp_mot_up_valid,
    input  logic        mvp_nbr_mot_up_ready,
    output nbr_mot_up_t nbr_mvp_mot_up,
    // motion store and co-located records
    input  logic        mvp_nbr_store_valid,
    output logic        nbr_mvp_store_ready,
    input  mot_store_t  mvp_nbr_store,
    output logic        nbr_mvp_col_valid,
    input  logic        mvp_nbr_col_ready,
    output mot_store_t  nbr_mvp_col,
    // row scratch reads
    output logic        nbr_mif_rd_req_valid,
    input  logic        mif_nbr_rd_req_ready,
    output mem_req_t    nbr_mif_rd_req,
    input  logic        mif_nbr_rd_rsp_valid,
    // response errors reach hv_cmd from hv_mif, decoding goes on with the data
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t  mif_nbr_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // row scratch writes
    output logic        nbr_mif_wr_req_valid,
    input  logic        mif_nbr_wr_req_ready,
    output mem_req_t    nbr_mif_wr_req,
    output logic        nbr_mif_wr_data_valid,
    input  logic        mif_nbr_wr_data_ready,
    output mem_wdata_t  nbr_mif_wr_data,
    input  logic        mif_nbr_wr_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        mif_nbr_wr_rsp_error,
    /* verilator lint_on UNUSEDSIGNAL */
    // co-located reads
    output logic        nbr_mif_col_rd_req_valid,
    input  logic        mif_nbr_col_rd_req_ready,
    output mem_req_t    nbr_mif_col_rd_req,
    input  logic        mif_nbr_col_rd_rsp_valid,
    input  mem_rdata_t  mif_nbr_col_rd_rsp,
    // motion store writes
    output logic        nbr_mif_mot_wr_req_valid,
    input  logic        mif_nbr_mot_wr_req_ready,
    output mem_req_t    nbr_mif_mot_wr_req,
    output logic        nbr_mif_mot_wr_data_valid,
    input  logic        mif_nbr_mot_wr_data_ready,
    output mem_wdata_t  nbr_mif_mot_wr_data,
    input  logic        mif_nbr_mot_wr_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        mif_nbr_mot_wr_rsp_error
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLS_SYN = 0;
  localparam int unsigned CLS_UNF = 1;
  localparam int unsigned CLS_FLT = 2;
  localparam int unsigned CLS_MOT = 3;
  localparam int unsigned MERGE_W = 3;

  // picture configuration, region bases a cycle after the start
  logic                 start_s1;
  logic                 cfg_valid;
  logic [ MB_DIM_W-1:0] cfg_width;
  logic [ MB_DIM_W-1:0] cfg_rows;
  logic                 cfg_mbaff;
  logic [   ADDR_W-1:0] cfg_scratch;
  logic [   ADDR_W-1:0] base_flt;
  logic [   ADDR_W-1:0] base_unf;
  logic [   ADDR_W-1:0] base_syn;
  logic [   ADDR_W-1:0] base_mot;
  logic                 ctx_clear;
  logic                 start_s2;
  logic                 cfg_store;
  logic                 cfg_col;
  logic [MB_ADDR_W-1:0] cfg_mbs;
  logic [   ADDR_W-1:0] cfg_store_base;
  logic [   ADDR_W-1:0] col_dpb_base;
  logic [   ADDR_W-1:0] motion_offset;
  logic [   ADDR_W-1:0] col_base;
  logic                 cfg_field;
  logic                 cfg_bottom;
  logic                 cfg_col_pair;
  logic                 cfg_col_bottom;
  logic                 cfg_no_row;
  logic                 cfg_mpeg2;
  logic                 no_row_run;
  logic                 ctx_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1   <= 1'b0;
      start_s2   <= 1'b0;
      cfg_valid  <= 1'b0;
      cfg_no_row <= 1'b0;
      cfg_mpeg2  <= 1'b0;
    end else begin
      start_s1 <= cmd_pic_start;
      start_s2 <= start_s1 && !cmd_eng_clear;
      if (cmd_pic_start || cmd_eng_clear) begin
        cfg_valid <= 1'b0;
      end else if (start_s1) begin
        cfg_valid <= 1'b1;
      end
      if (cmd_eng_clear) begin
        cfg_no_row <= 1'b0;
        cfg_mpeg2 <= 1'b0;
      end else if (cmd_pic_start) begin
        cfg_no_row <= (cmd_pic_cfg.standard == STD_JPEG) || (cmd_pic_cfg.standard == STD_MPEG2);
        cfg_mpeg2 <= cmd_pic_cfg.standard == STD_MPEG2;
      end
    end
  end

  // jpeg and mpeg-2 pictures keep no upper row: every request is answered unavailable and every
  // write dropped
  assign no_row_run = cfg_valid && cfg_no_row;
  assign ctx_enable = cfg_valid && !cfg_no_row;

  // empty answers and the context outputs they replace
  logic        [NUM_CLASSES-1:0]                ctx_prod_ready;
  logic        [NUM_CLASSES-1:0]                ctx_up_valid;
  logic        [NUM_CLASSES-1:0]                up_ready;
  logic        [NUM_CLASSES-1:0]                empty_up_valid;
  logic        [NUM_CLASSES-1:0][MB_ADDR_W-1:0] empty_sent;
  nbr_syn_up_t                                  syn_up;
  nbr_unf_up_t                                  unf_up;
  nbr_flt_up_t                                  flt_up;
  nbr_mot_up_t                                  mot_up;

  always_ff @(posedge clk) begin
    if (cmd_pic_start) begin
      cfg_width <= cmd_pic_cfg.width_mbs;
      cfg_rows <= (cmd_pic_cfg.structure != PIC_FRAME) ? (cmd_pic_cfg.height_mbs >> 1) : cmd_pic_cfg.height_mbs;
      cfg_mbaff <= (cmd_pic_cfg.structure == PIC_MBAFF);
      cfg_scratch <= cmd_pic_cfg.target.scratch;
      cfg_mbs <= cmd_pic_cfg.pic_mbs;
      cfg_store <= cmd_pic_cfg.is_reference && (cmd_pic_cfg.standard == STD_H264);
      cfg_col <= cmd_pic_cfg.col_valid && (cmd_pic_cfg.standard == STD_H264);
      cfg_store_base <= cmd_pic_cfg.target.motion;
      col_dpb_base <= cmd_fence_cfg.dpb_base[cmd_pic_cfg.col_dpb];
      motion_offset <= cmd_pic_cfg.target.motion - cmd_pic_cfg.target.luma;
      cfg_field <= (cmd_pic_cfg.structure == PIC_TOP) || (cmd_pic_cfg.structure == PIC_BOTTOM);
      cfg_bottom <= (cmd_pic_cfg.structure == PIC_BOTTOM);
      cfg_col_pair <= cmd_pic_cfg.interlaced && (cmd_pic_cfg.structure != PIC_MBAFF);
      cfg_col_bottom <= cmd_pic_cfg.col_bottom;
    end
    // filtered and motion rows have room for both records of a pair
    if (start_s1) begin
      base_flt <= cfg_scratch;
      base_unf <= cfg_scratch + (ADDR_W'(cfg_width) << 9);
      base_syn <= cfg_scratch + (ADDR_W'(cfg_width) << 9) + (ADDR_W'(cfg_width) << 7);
      base_mot <= cfg_scratch + (ADDR_W'(cfg_width) << 9) + (ADDR_W'(cfg_width) << 7)
          + (ADDR_W'(cfg_width) << 6);
      col_base <= col_dpb_base + motion_offset;
    end
  end

  assign ctx_clear = cmd_pic_start || cmd_eng_clear;

  // mbaff pair records: the top record's fields are held for the bottom one. They are loaded
  // while the record is offered, as it holds until taken, so the wide load stays off ready.
  logic                           syn_wr_take;
  logic                           syn_wr_bottom;
  nbr_syn_top_t                   syn_top_hold;
  nbr_cabac_t                     syn_top_cabac;
  nbr_syn_t                       syn_pair_rec;
  logic                           unf_wr_take;
  logic                           unf_wr_bottom;
  logic         [15:0][PIX_W-1:0] unf_top_luma;
  logic         [15:0][PIX_W-1:0] unf_top_chroma;
  mb_kind_e                       unf_top_kind;
  nbr_unf_t                       unf_pair_rec;

  assign syn_wr_take = vld_nbr_syn_wr_valid && nbr_vld_syn_wr_ready;
  assign unf_wr_take = ipred_nbr_unf_wr_valid && nbr_ipred_unf_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_wr_bottom <= 1'b0;
      unf_wr_bottom <= 1'b0;
    end else if (ctx_clear) begin
      syn_wr_bottom <= 1'b0;
      unf_wr_bottom <= 1'b0;
    end else begin
      if (syn_wr_take && cfg_mbaff) begin
        syn_wr_bottom <= !syn_wr_bottom;
      end
      if (unf_wr_take && cfg_mbaff) begin
        unf_wr_bottom <= !unf_wr_bottom;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vld_nbr_syn_wr_valid && !syn_wr_bottom) begin
      syn_top_hold.kind <= vld_nbr_syn_wr.kind;
      syn_top_hold.transform_8x8 <= vld_nbr_syn_wr.transform_8x8;
      syn_top_hold.cbp <= vld_nbr_syn_wr.cbp;
      syn_top_hold.chroma_mode <= vld_nbr_syn_wr.chroma_mode;
      syn_top_hold.luma_total <= vld_nbr_syn_wr.luma_total;
      syn_top_hold.cb_total <= vld_nbr_syn_wr.cb_total;
      syn_top_hold.cr_total <= vld_nbr_syn_wr.cr_total;
      syn_top_hold.intra_modes <= vld_nbr_syn_wr.intra_modes;
      syn_top_hold.dc_coded <= vld_nbr_syn_wr.dc_coded;
      syn_top_hold.luma_coded <= vld_nbr_syn_wr.luma_coded;
      syn_top_hold.cb_coded <= vld_nbr_syn_wr.cb_coded;
      syn_top_hold.cr_coded <= vld_nbr_syn_wr.cr_coded;
      syn_top_cabac <= vld_nbr_syn_wr.cabac.own;
    end
    if (ipred_nbr_unf_wr_valid && !unf_wr_bottom) begin
      unf_top_luma   <= ipred_nbr_unf_wr.luma_last;
      unf_top_chroma <= ipred_nbr_unf_wr.chroma_last;
      unf_top_kind   <= ipred_nbr_unf_wr.kind;
    end
  end

  always_comb begin
    syn_pair_rec = vld_nbr_syn_wr;
    if (cfg_mbaff && syn_wr_bottom) begin
      syn_pair_rec.cabac.pair_top = syn_top_cabac;
      syn_pair_rec.cabac.pair_top_syn = syn_top_hold;
    end
  end

  // pair rows 30 and 31 in frame order, row 30 of a field pair is the top
  // macroblock's last row
  always_comb begin
    unf_pair_rec = ipred_nbr_unf_wr;
    if (cfg_mbaff && unf_wr_bottom) begin
      unf_pair_rec.kind_prev = ipred_nbr_unf_wr.kind;
      if (ipred_nbr_unf_wr.field) begin
        unf_pair_rec.luma_prev   = unf_top_luma;
        unf_pair_rec.chroma_prev = unf_top_chroma;
        unf_pair_rec.kind_prev   = unf_top_kind;
      end
    end
  end

  // per class
  logic     [ NUM_CLASSES-1:0]              rd_valid;
  logic     [ NUM_CLASSES-1:0]              rd_ready;
  mem_req_t [ NUM_CLASSES-1:0]              rd_req;
  logic     [ NUM_CLASSES-1:0]              rd_beat_valid;
  logic     [ NUM_CLASSES-1:0]              wr_valid;
  logic     [ NUM_CLASSES-1:0]              wr_ready;
  mem_req_t [ NUM_CLASSES-1:0]              wr_req;
  logic     [ NUM_CLASSES-1:0][MERGE_W-1:0] wr_chunks;
  logic     [ NUM_CLASSES-1:0]              wd_valid;
  logic     [ NUM_CLASSES-1:0]              wd_ready;
  logic     [ NUM_CLASSES-1:0][ DATA_W-1:0] wd_data;
  logic     [ NUM_CLASSES-1:0]              done_valid;
  logic     [ NUM_CLASSES-1:0]              ctx_idle;
  logic     [             1:0]              unf_merge;
  logic     [             1:0]              flt_merge;
  // the filtered class has no above-right neighbour, and only the filtered
  // and motion classes keep the top records of the pairs above
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     flt_right_avail;
  logic     [NBR_FLT_BITS-1:0]              flt_right;
  logic     [             2:0]              left_avail;
  logic     [NBR_SYN_BITS-1:0]              syn_left;
  logic     [NBR_UNF_BITS-1:0]              unf_left;
  logic     [NBR_FLT_BITS-1:0]              flt_left;
  logic     [NBR_SYN_BITS-1:0]              syn_above_top;
  logic     [NBR_SYN_BITS-1:0]              syn_right_top;
  logic     [NBR_SYN_BITS-1:0]              syn_left_top;
  logic     [NBR_UNF_BITS-1:0]              unf_above_top;
  logic     [NBR_UNF_BITS-1:0]              unf_right_top;
  logic     [NBR_UNF_BITS-1:0]              unf_left_top;
  logic     [NBR_FLT_BITS-1:0]              flt_right_top;
  logic     [NBR_FLT_BITS-1:0]              flt_left_top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [     MERGE_W-1:0]              done_chunks;

  hv_nbr_ctx #(
      .REC_BITS (NBR_SYN_BITS),
      .HAS_RIGHT(1'b1)
  ) u_syn (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctx_clear),
      .enable        (ctx_enable),
      .cfg_width     (cfg_width),
      .cfg_rows      (cfg_rows),
      .cfg_mbaff     (cfg_mbaff),
      .cfg_base      (base_syn),
      .prod_valid    (vld_nbr_syn_wr_valid && !cfg_no_row),
      .prod_ready    (ctx_prod_ready[CLS_SYN]),
      .prod_rec      (syn_pair_rec),
      .up_valid      (ctx_up_valid[CLS_SYN]),
      .up_ready      (vld_nbr_syn_up_ready && !cfg_no_row),
      .up_above_avail(syn_up.above_avail),
      .up_right_avail(syn_up.above_right_avail),
      .up_above      (syn_up.above),
      .up_right      (syn_up.above_right),
      .up_left_avail (left_avail[CLS_SYN]),
      .up_left       (syn_left),
      .up_above_top  (syn_above_top),
      .up_right_top  (syn_right_top),
      .up_left_top   (syn_left_top),
      .rd_req_valid  (rd_valid[CLS_SYN]),
      .rd_req_ready  (rd_ready[CLS_SYN]),
      .rd_req        (rd_req[CLS_SYN]),
      .rd_beat_valid (rd_beat_valid[CLS_SYN]),
      .rd_beat_data  (mif_nbr_rd_rsp.data),
      .wr_req_valid  (wr_valid[CLS_SYN]),
      .wr_req_ready  (wr_ready[CLS_SYN]),
      .wr_req        (wr_req[CLS_SYN]),
      .wr_req_chunks (wr_chunks[CLS_SYN]),
      .wr_data_valid (wd_valid[CLS_SYN]),
      .wr_data_ready (wd_ready[CLS_SYN]),
      .wr_data       (wd_data[CLS_SYN]),
      .wr_done_valid (done_valid[CLS_SYN]),
      .wr_done_chunks(done_chunks),
      .idle          (ctx_idle[CLS_SYN])
  );

  hv_nbr_ctx #(
      .REC_BITS (NBR_UNF_BITS),
      .HAS_RIGHT(1'b1)
  ) u_unf (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctx_clear),
      .enable        (ctx_enable),
      .cfg_width     (cfg_width),
      .cfg_rows      (cfg_rows),
      .cfg_mbaff     (cfg_mbaff),
      .cfg_base      (base_unf),
      .prod_valid    (ipred_nbr_unf_wr_valid && !cfg_no_row),
      .prod_ready    (ctx_prod_ready[CLS_UNF]),
      .prod_rec      (unf_pair_rec),
      .up_valid      (ctx_up_valid[CLS_UNF]),
      .up_ready      (ipred_nbr_unf_up_ready && !cfg_no_row),
      .up_above_avail(unf_up.above_avail),
      .up_right_avail(unf_up.above_right_avail),
      .up_above      (unf_up.above),
      .up_right      (unf_up.above_right),
      .up_left_avail (left_avail[CLS_UNF]),
      .up_left       (unf_left),
      .up_above_top  (unf_above_top),
      .up_right_top  (unf_right_top),
      .up_left_top   (unf_left_top),
      .rd_req_valid  (rd_valid[CLS_UNF]),
      .rd_req_ready  (rd_ready[CLS_UNF]),
      .rd_req        (rd_req[CLS_UNF]),
      .rd_beat_valid (rd_beat_valid[CLS_UNF]),
      .rd_beat_data  (mif_nbr_rd_rsp.data),
      .wr_req_valid  (wr_valid[CLS_UNF]),
      .wr_req_ready  (wr_ready[CLS_UNF]),
      .wr_req        (wr_req[CLS_UNF]),
      .wr_req_chunks (unf_merge),
      .wr_data_valid (wd_valid[CLS_UNF]),
      .wr_data_ready (wd_ready[CLS_UNF]),
      .wr_data       (wd_data[CLS_UNF]),
      .wr_done_valid (done_valid[CLS_UNF]),
      .wr_done_chunks(done_chunks[1:0]),
      .idle          (ctx_idle[CLS_UNF])
  );

  hv_nbr_ctx #(
      .REC_BITS (NBR_FLT_BITS),
      .HAS_RIGHT(1'b0),
      .HAS_PAIR (1'b1)
  ) u_flt (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctx_clear),
      .enable        (ctx_enable),
      .cfg_width     (cfg_width),
      .cfg_rows      (cfg_rows),
      .cfg_mbaff     (cfg_mbaff),
      .cfg_base      (base_flt),
      .prod_valid    (dbf_nbr_flt_wr_valid && !cfg_no_row),
      .prod_ready    (ctx_prod_ready[CLS_FLT]),
      .prod_rec      (dbf_nbr_flt_wr),
      .up_valid      (ctx_up_valid[CLS_FLT]),
      .up_ready      (dbf_nbr_flt_up_ready && !cfg_no_row),
      .up_above_avail(flt_up.above_avail),
      .up_right_avail(flt_right_avail),
      .up_above      (flt_up.above),
      .up_right      (flt_right),
      .up_left_avail (left_avail[CLS_FLT]),
      .up_left       (flt_left),
      .up_above_top  (flt_up.above_top),
      .up_right_top  (flt_right_top),
      .up_left_top   (flt_left_top),
      .rd_req_valid  (rd_valid[CLS_FLT]),
      .rd_req_ready  (rd_ready[CLS_FLT]),
      .rd_req        (rd_req[CLS_FLT]),
      .rd_beat_valid (rd_beat_valid[CLS_FLT]),
      .rd_beat_data  (mif_nbr_rd_rsp.data),
      .wr_req_valid  (wr_valid[CLS_FLT]),
      .wr_req_ready  (wr_ready[CLS_FLT]),
      .wr_req        (wr_req[CLS_FLT]),
      .wr_req_chunks (flt_merge),
      .wr_data_valid (wd_valid[CLS_FLT]),
      .wr_data_ready (wd_ready[CLS_FLT]),
      .wr_data       (wd_data[CLS_FLT]),
      .wr_done_valid (done_valid[CLS_FLT]),
      .wr_done_chunks(done_chunks[1:0]),
      .idle          (ctx_idle[CLS_FLT])
  );

  hv_nbr_ctx #(
      .REC_BITS (NBR_MOT_BITS),
      .HAS_RIGHT(1'b1),
      .HAS_LEFT (1'b1),
      .HAS_PAIR (1'b1)
  ) u_mot (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctx_clear),
      .enable        (ctx_enable),
      .cfg_width     (cfg_width),
      .cfg_rows      (cfg_rows),
      .cfg_mbaff     (cfg_mbaff),
      .cfg_base      (base_mot),
      .prod_valid    (mvp_nbr_mot_wr_valid && !cfg_no_row),
      .prod_ready    (ctx_prod_ready[CLS_MOT]),
      .prod_rec      (mvp_nbr_mot_wr),
      .up_valid      (ctx_up_valid[CLS_MOT]),
      .up_ready      (mvp_nbr_mot_up_ready && !cfg_no_row),
      .up_above_avail(mot_up.above_avail),
      .up_right_avail(mot_up.above_right_avail),
      .up_above      (mot_up.above),
      .up_right      (mot_up.above_right),
      .up_left_avail (mot_up.above_left_avail),
      .up_left       (mot_up.above_left),
      .up_above_top  (mot_up.above_top),
      .up_right_top  (mot_up.above_right_top),
      .up_left_top   (mot_up.above_left_top),
      .rd_req_valid  (rd_valid[CLS_MOT]),
      .rd_req_ready  (rd_ready[CLS_MOT]),
      .rd_req        (rd_req[CLS_MOT]),
      .rd_beat_valid (rd_beat_valid[CLS_MOT]),
      .rd_beat_data  (mif_nbr_rd_rsp.data),
      .wr_req_valid  (wr_valid[CLS_MOT]),
      .wr_req_ready  (wr_ready[CLS_MOT]),
      .wr_req        (wr_req[CLS_MOT]),
      .wr_req_chunks (wr_chunks[CLS_MOT]),
      .wr_data_valid (wd_valid[CLS_MOT]),
      .wr_data_ready (wd_ready[CLS_MOT]),
      .wr_data       (wd_data[CLS_MOT]),
      .wr_done_valid (done_valid[CLS_MOT]),
      .wr_done_chunks(done_chunks),
      .idle          (ctx_idle[CLS_MOT])
  );

  assign wr_chunks[CLS_UNF] = MERGE_W'(unf_merge);
  assign wr_chunks[CLS_FLT] = MERGE_W'(flt_merge);

  // empty answers, one bundle per macroblock of the picture and class. hv_mvp takes no motion
  // bundle in mpeg-2 pictures, so none is offered there.
  assign up_ready = {
    mvp_nbr_mot_up_ready, dbf_nbr_flt_up_ready, ipred_nbr_unf_up_ready, vld_nbr_syn_up_ready
  };

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      empty_up_valid[c] = no_row_run && (empty_sent[c] != cfg_mbs);
    end
    if (cfg_mpeg2) begin
      empty_up_valid[CLS_MOT] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_sent <= '0;
    end else if (ctx_clear) begin
      empty_sent <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (empty_up_valid[c] && up_ready[c]) empty_sent[c] <= empty_sent[c] + 1'b1;
      end
    end
  end

  assign nbr_vld_syn_up_valid = ctx_up_valid[CLS_SYN] || empty_up_valid[CLS_SYN];
  assign nbr_ipred_unf_up_valid = ctx_up_valid[CLS_UNF] || empty_up_valid[CLS_UNF];
  assign nbr_dbf_flt_up_valid = ctx_up_valid[CLS_FLT] || empty_up_valid[CLS_FLT];
  assign nbr_mvp_mot_up_valid = ctx_up_valid[CLS_MOT] || empty_up_valid[CLS_MOT];
  assign nbr_vld_syn_up = cfg_no_row ? '0 : syn_up;
  assign nbr_ipred_unf_up = cfg_no_row ? '0 : unf_up;
  assign nbr_dbf_flt_up = cfg_no_row ? '0 : flt_up;
  assign nbr_mvp_mot_up = cfg_no_row ? '0 : mot_up;
  assign nbr_vld_syn_wr_ready = ctx_prod_ready[CLS_SYN] || no_row_run;
  assign nbr_ipred_unf_wr_ready = ctx_prod_ready[CLS_UNF] || no_row_run;
  assign nbr_dbf_flt_wr_ready = ctx_prod_ready[CLS_FLT] || no_row_run;
  assign nbr_mvp_mot_wr_ready = ctx_prod_ready[CLS_MOT] || no_row_run;

  // memory port, one read and one write request register shared by the classes
  logic port_idle;

  hv_nbr_port #(
      .NUM_CLASSES(NUM_CLASSES),
      .MERGE_W    (MERGE_W)
  ) u_port (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (ctx_clear),
      .rd_valid             (rd_valid),
      .rd_ready             (rd_ready),
      .rd_req               (rd_req),
      .rd_beat_valid        (rd_beat_valid),
      .wr_valid             (wr_valid),
      .wr_ready             (wr_ready),
      .wr_req               (wr_req),
      .wr_chunks            (wr_chunks),
      .wd_valid             (wd_valid),
      .wd_ready             (wd_ready),
      .wd_data              (wd_data),
      .done_valid           (done_valid),
      .done_chunks          (done_chunks),
      .nbr_mif_rd_req_valid (nbr_mif_rd_req_valid),
      .mif_nbr_rd_req_ready (mif_nbr_rd_req_ready),
      .nbr_mif_rd_req       (nbr_mif_rd_req),
      .mif_nbr_rd_rsp_valid (mif_nbr_rd_rsp_valid),
      .mif_nbr_rd_rsp_last  (mif_nbr_rd_rsp.last),
      .nbr_mif_wr_req_valid (nbr_mif_wr_req_valid),
      .mif_nbr_wr_req_ready (mif_nbr_wr_req_ready),
      .nbr_mif_wr_req       (nbr_mif_wr_req),
      .nbr_mif_wr_data_valid(nbr_mif_wr_data_valid),
      .mif_nbr_wr_data_ready(mif_nbr_wr_data_ready),
      .nbr_mif_wr_data      (nbr_mif_wr_data),
      .mif_nbr_wr_rsp_valid (mif_nbr_wr_rsp_valid),
      .idle                 (port_idle)
  );

  // motion store and co-located motion
  logic store_idle;
  logic col_idle;

  hv_nbr_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctx_clear),
      .start        (start_s1),
      .enable       (cfg_valid),
      .cfg_write    (cfg_store),
      .cfg_base     (cfg_store_base),
      .cfg_width    (cfg_width),
      .cfg_mbaff    (cfg_mbaff),
      .cfg_field    (cfg_field),
      .cfg_bottom   (cfg_bottom),
      .rec_valid    (mvp_nbr_store_valid),
      .rec_ready    (nbr_mvp_store_ready),
      .rec          (mvp_nbr_store),
      .wr_req_valid (nbr_mif_mot_wr_req_valid),
      .wr_req_ready (mif_nbr_mot_wr_req_ready),
      .wr_req       (nbr_mif_mot_wr_req),
      .wr_data_valid(nbr_mif_mot_wr_data_valid),
      .wr_data_ready(mif_nbr_mot_wr_data_ready),
      .wr_data      (nbr_mif_mot_wr_data),
      .wr_rsp_valid (mif_nbr_mot_wr_rsp_valid),
      .idle         (store_idle)
  );

  hv_nbr_col u_col (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctx_clear),
      .start         (start_s2),
      .cfg_read      (cfg_col),
      .cfg_base      (col_base),
      .cfg_width     (cfg_width),
      .cfg_mbaff     (cfg_mbaff),
      .cfg_pair      (cfg_col_pair),
      .cfg_field     (cfg_field),
      .cfg_bottom    (cfg_bottom),
      .cfg_col_bottom(cfg_col_bottom),
      .cfg_mbs       (cfg_mbs),
      .col_valid     (nbr_mvp_col_valid),
      .col_ready     (mvp_nbr_col_ready),
      .col           (nbr_mvp_col),
      .rd_req_valid  (nbr_mif_col_rd_req_valid),
      .rd_req_ready  (mif_nbr_col_rd_req_ready),
      .rd_req        (nbr_mif_col_rd_req),
      .rd_rsp_valid  (mif_nbr_col_rd_rsp_valid),
      .rd_rsp        (mif_nbr_col_rd_rsp),
      .idle          (col_idle)
  );

  assign nbr_cmd_idle = (ctx_idle == '1) && port_idle && store_idle && col_idle;

endmodule
