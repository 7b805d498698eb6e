module hv_dbf_filt
  import hv_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    // only some fields of the shared configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_cfg_t                                  pic_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      pix_valid,
    output logic                                      pix_ready,
    input  pix_blk_t                                  pix,
    input  logic                                      mb_valid,
    output logic                                      mb_ready,
    input  mb_rec_t                                   mb,
    input  logic                                      up_valid,
    output logic                                      up_ready,
    input  nbr_flt_up_t                               up,
    output logic                                      slot_free_valid,
    output logic        [SLOT_W-1:0]                  slot_free,
    output logic                                      snap_valid,
    input  logic                                      snap_ready,
    output logic        [      19:0][15:0][PIX_W-1:0] snap_luma,
    output logic        [      11:0][ 7:0][PIX_W-1:0] snap_cb,
    output logic        [      11:0][ 7:0][PIX_W-1:0] snap_cr,
    output nbr_flt_t                                  snap_record,
    output logic        [MB_X_W-1:0]                  snap_mb_x,
    output logic        [MB_Y_W-1:0]                  snap_mb_y,
    output logic                                      snap_above,
    output logic                                      snap_row_end,
    output logic                                      snap_last_in_pic,
    output logic                                      patch_valid,
    output logic        [      15:0][ 3:0][PIX_W-1:0] patch_luma,
    output logic        [       7:0][ 3:0][PIX_W-1:0] patch_cb,
    output logic        [       7:0][ 3:0][PIX_W-1:0] patch_cr,
    output logic                                      idle
);

  localparam int unsigned NUM_BLKS = NUM_PIX_BLKS;
  localparam int unsigned LOAD_CYCLES = NUM_BLKS + 1;
  localparam int unsigned NUM_SEGS = 48;
  localparam int unsigned EDGE_LATENCY = 3;
  localparam int unsigned LAST_SLOT = NUM_SEGS + EDGE_LATENCY - 1;
  // the left edge segments are issued in slots 0 to 7 and written back by slot 10
  localparam int unsigned PATCH_SLOT = 12;
  localparam int unsigned PARAM_CYCLES = 12;
  localparam int unsigned BS_CYCLES = 8;

  localparam logic [1:0] COMP_LUMA = 2'd0;
  localparam logic [1:0] COMP_CB = 2'd1;
  localparam logic [1:0] COMP_CR = 2'd2;
  localparam logic [1:0] SIDE_LEFT = 2'd0;
  localparam logic [1:0] SIDE_TOP = 2'd1;
  localparam logic [1:0] SIDE_INTERNAL = 2'd2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_FILTER,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic [1:0] comp;
    logic       horizontal;
    logic [1:0] edge_idx;
    logic [1:0] seg;
  } seg_t;

  typedef struct packed {
    logic [7:0]      alpha;
    logic [4:0]      beta;
    logic [2:0][4:0] tc0;
  } param_t;

  function automatic seg_t schedule(input logic [5:0] slot);
    seg_t seg;
    logic [4:0] pos;
    seg.horizontal = (slot >= 6'd24);
    pos = seg.horizontal ? 5'(slot - 6'd24) : slot[4:0];
    // per direction the order is luma edge 0, Cb 0, Cr 0, luma 1, Cb 1, Cr 1, luma 2, luma 3
    if (pos < 5'd4) begin
      seg.comp = COMP_LUMA;
      seg.edge_idx = 2'd0;
      seg.seg = pos[1:0];
    end else if (pos < 5'd6) begin
      seg.comp = COMP_CB;
      seg.edge_idx = 2'd0;
      seg.seg = {1'b0, pos[0]};
    end else if (pos < 5'd8) begin
      seg.comp = COMP_CR;
      seg.edge_idx = 2'd0;
      seg.seg = {1'b0, pos[0]};
    end else if (pos < 5'd12) begin
      seg.comp = COMP_LUMA;
      seg.edge_idx = 2'd1;
      seg.seg = pos[1:0];
    end else if (pos < 5'd14) begin
      seg.comp = COMP_CB;
      seg.edge_idx = 2'd1;
      seg.seg = {1'b0, pos[0]};
    end else if (pos < 5'd16) begin
      seg.comp = COMP_CR;
      seg.edge_idx = 2'd1;
      seg.seg = {1'b0, pos[0]};
    end else begin
      seg.comp = COMP_LUMA;
      seg.edge_idx = (pos < 5'd20) ? 2'd2 : 2'd3;
      seg.seg = pos[1:0];
    end
    return seg;
  endfunction

  function automatic logic [3:0] blk_index(input logic [1:0] bx, input logic [1:0] by);
    return {by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic logic is_intra(input mb_kind_e kind);
    return (kind == MB_I4X4) || (kind == MB_I8X8) || (kind == MB_I16X16) || (kind == MB_IPCM) ||
        (kind == MB_CONCEAL);
  endfunction

  function automatic logic [QP_W-1:0] filter_qp(input mb_kind_e kind, input logic [QP_W-1:0] qp);
    return (kind == MB_IPCM) ? '0 : qp;
  endfunction

  state_e state;
  logic [5:0] count;
  logic in_partial;

  logic rec_valid;
  logic rec_pop;
  mb_rec_t rec;
  // the record also carries fields for the stages before this one
  /* verilator lint_off UNUSEDSIGNAL */
  mb_info_t info;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [15:0][PIX_W-1:0] blk_rd_data;
  logic blk_rd_en;
  logic [BLK_IDX_W-1:0] blk_rd_idx;
  logic [4:0] load_blk;
  logic load_write;

  // neighbour state
  logic above_avail;
  mb_kind_e above_kind;
  logic [QP_W-1:0] above_qp;
  logic [SLICE_NUM_W-1:0] above_slice;
  logic [3:0] above_nz;
  logic [3:0][1:0] above_mv_valid;
  blk_motion_t [3:0][1:0] above_motion;
  mb_kind_e left_kind;
  logic [QP_W-1:0] left_qp;
  logic [SLICE_NUM_W-1:0] left_slice;
  logic [3:0] left_nz;
  logic [3:0][1:0] left_mv_valid;
  blk_motion_t [3:0][1:0] left_motion;

  logic left_enable;
  logic top_enable;
  logic internal_enable;
  logic field_mode;
  logic mono;

  // strengths [horizontal][edge][position along the edge]
  logic [1:0][3:0][3:0][2:0] bs_store;
  param_t [2:0][2:0] param_store;

  logic param_in_valid;
  logic [1:0] param_in_comp;
  logic [1:0] param_in_side;
  logic param_out_valid;
  logic [3:0] param_out_tag;
  param_t param_out;

  logic bs_in_valid;
  logic bs_in_horizontal;
  logic [1:0] bs_in_edge;
  logic bs_in_enable;
  logic bs_p_intra;
  logic [3:0] bs_p_nz;
  logic [3:0] bs_q_nz;
  logic [3:0][1:0] bs_p_mv_valid;
  logic [3:0][1:0] bs_q_mv_valid;
  blk_motion_t [3:0][1:0] bs_p_motion;
  blk_motion_t [3:0][1:0] bs_q_motion;
  logic bs_out_valid;
  logic [2:0] bs_out_tag;
  logic [3:0][2:0] bs_out;

  seg_t issue_seg;
  logic issue_valid;
  logic rd_valid;
  seg_t rd_seg;
  logic [3:0][2:0] rd_bs;
  param_t rd_param;
  logic [3:0][7:0][PIX_W-1:0] rd_pix;
  logic [3:0][2:0] issue_bs;
  logic [3:0][7:0][PIX_W-1:0] issue_pix;
  logic edge_out_valid;
  seg_t edge_out_seg;
  logic [3:0][7:0][PIX_W-1:0] edge_out_pix;

  logic start;
  logic snap_take;

  assign info = rec.info;
  assign mono = (pic_cfg.chroma == CHROMA_MONO);
  assign field_mode = info.field || (pic_cfg.structure == PIC_TOP) || (pic_cfg.structure == PIC_BOTTOM);

  // input banks
  hv_dbf_in u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .pix_valid  (pix_valid),
      .pix_ready  (pix_ready),
      .pix        (pix),
      .mb_valid   (mb_valid),
      .mb_ready   (mb_ready),
      .mb         (mb),
      .rec_valid  (rec_valid),
      .rec_pop    (rec_pop),
      .rec        (rec),
      .blk_rd_en  (blk_rd_en),
      .blk_rd_idx (blk_rd_idx),
      .blk_rd_data(blk_rd_data),
      .partial    (in_partial)
  );

  // sequencing
  assign start = (state == ST_IDLE) && rec_valid && up_valid;
  assign up_ready = start;
  assign snap_take = (state == ST_DONE) && snap_ready;
  assign snap_valid = (state == ST_DONE);
  assign rec_pop = snap_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count <= '0;
    end else if (clear) begin
      state <= ST_IDLE;
      count <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_LOAD;
            count <= '0;
          end
        end
        ST_LOAD: begin
          if (count == 6'(LOAD_CYCLES - 1)) begin
            state <= ST_FILTER;
            count <= '0;
          end else begin
            count <= count + 6'd1;
          end
        end
        ST_FILTER: begin
          if (count == 6'(LAST_SLOT)) begin
            state <= ST_DONE;
            count <= '0;
          end else begin
            count <= count + 6'd1;
          end
        end
        ST_DONE: begin
          if (snap_ready) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign blk_rd_en  = (state == ST_LOAD) && (count < 6'(NUM_BLKS));
  assign blk_rd_idx = count[4:0];
  assign load_write = (state == ST_LOAD) && (count != 6'd0);
  assign load_blk   = 5'(count - 6'd1);

  // neighbour records
  always_ff @(posedge clk) begin
    if (start) begin
      above_avail <= up.above_avail;
      above_kind <= up.above.kind;
      above_qp <= up.above.qp_y;
      above_slice <= up.above.slice_num;
      above_nz <= up.above.luma_nz;
      for (int col = 0; col < 4; col++) begin
        above_mv_valid[col]  <= {up.above.valid_l1[col], up.above.valid_l0[col]};
        above_motion[col][0] <= up.above.motion[col][0];
        above_motion[col][1] <= up.above.motion[col][1];
      end
    end
    if (snap_take) begin
      left_kind <= info.kind;
      left_qp <= info.qp_y;
      left_slice <= info.slice_num;
      for (int row = 0; row < 4; row++) begin
        logic [3:0] blk;
        blk = blk_index(2'd3, 2'(row));
        left_nz[row] <= info.luma_nz[blk];
        left_mv_valid[row] <= {rec.motion.valid_l1[blk], rec.motion.valid_l0[blk]};
        left_motion[row][0] <= rec.motion.motion[blk][0];
        left_motion[row][1] <= rec.motion.motion[blk][1];
      end
    end
  end

  // edge flags, ITU-T H.264 clause 8.7
  assign left_enable = (info.mb_x != '0) && (info.deblock.deblock_idc != 2'd1) &&
      !((info.deblock.deblock_idc == 2'd2) && (left_slice != info.slice_num));
  assign top_enable = above_avail && (info.deblock.deblock_idc != 2'd1) &&
      !((info.deblock.deblock_idc == 2'd2) && (above_slice != info.slice_num));
  assign internal_enable = (info.deblock.deblock_idc != 2'd1);

  // filter parameters, one set per component and edge side
  assign param_in_valid = (state == ST_LOAD) && (count < 6'(PARAM_CYCLES)) && (count[1:0] != 2'd3);
  assign param_in_comp = count[3:2];
  assign param_in_side = count[1:0];

  hv_dbf_param #(
      .TAG_W(4)
  ) u_param (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(param_in_valid),
      .in_tag({param_in_comp, param_in_side}),
      .in_chroma(param_in_comp != COMP_LUMA),
      .in_qp_p((param_in_side == SIDE_LEFT) ? filter_qp(
          left_kind, left_qp
      ) : (param_in_side == SIDE_TOP) ? filter_qp(
          above_kind, above_qp
      ) : filter_qp(
          info.kind, info.qp_y
      )),
      .in_qp_q(filter_qp(info.kind, info.qp_y)),
      .in_chroma_qp_offset ((param_in_comp == COMP_CR) ? pic_cfg.cr_qp_offset : pic_cfg.cb_qp_offset),
      .in_alpha_offset_div2(info.deblock.alpha_offset_div2),
      .in_beta_offset_div2(info.deblock.beta_offset_div2),
      .out_valid(param_out_valid),
      .out_tag(param_out_tag),
      .out_alpha(param_out.alpha),
      .out_beta(param_out.beta),
      .out_tc0(param_out.tc0)
  );

  always_ff @(posedge clk) begin
    if (param_out_valid) begin
      param_store[param_out_tag[3:2]][param_out_tag[1:0]] <= param_out;
    end
  end

  // boundary strengths, one edge of four block pairs per cycle
  assign bs_in_valid = (state == ST_LOAD) && (count < 6'(BS_CYCLES));
  assign bs_in_horizontal = count[2];
  assign bs_in_edge = count[1:0];
  assign bs_in_enable = (bs_in_edge == 2'd0) ? (bs_in_horizontal ? top_enable : left_enable) :
      (internal_enable && !(info.transform_8x8 && bs_in_edge[0]));
  assign bs_p_intra = (bs_in_edge != 2'd0) ? is_intra(
      info.kind
  ) : bs_in_horizontal ? is_intra(
      above_kind
  ) : is_intra(
      left_kind
  );

  always_comb begin
    for (int pos = 0; pos < 4; pos++) begin
      logic [3:0] q_blk;
      logic [3:0] p_blk;
      q_blk = bs_in_horizontal ? blk_index(2'(pos), bs_in_edge) : blk_index(bs_in_edge, 2'(pos));
      p_blk = bs_in_horizontal ? blk_index(2'(pos), bs_in_edge - 2'd1) :
          blk_index(bs_in_edge - 2'd1, 2'(pos));
      bs_q_nz[pos] = info.luma_nz[q_blk];
      bs_q_mv_valid[pos] = {rec.motion.valid_l1[q_blk], rec.motion.valid_l0[q_blk]};
      bs_q_motion[pos][0] = rec.motion.motion[q_blk][0];
      bs_q_motion[pos][1] = rec.motion.motion[q_blk][1];
      if (bs_in_edge != 2'd0) begin
        bs_p_nz[pos] = info.luma_nz[p_blk];
        bs_p_mv_valid[pos] = {rec.motion.valid_l1[p_blk], rec.motion.valid_l0[p_blk]};
        bs_p_motion[pos][0] = rec.motion.motion[p_blk][0];
        bs_p_motion[pos][1] = rec.motion.motion[p_blk][1];
      end else if (bs_in_horizontal) begin
        bs_p_nz[pos] = above_nz[pos];
        bs_p_mv_valid[pos] = above_mv_valid[pos];
        bs_p_motion[pos] = above_motion[pos];
      end else begin
        bs_p_nz[pos] = left_nz[pos];
        bs_p_mv_valid[pos] = left_mv_valid[pos];
        bs_p_motion[pos] = left_motion[pos];
      end
    end
  end

  hv_dbf_bs #(
      .TAG_W(3),
      .PAIRS(4)
  ) u_bs (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .in_valid     (bs_in_valid),
      .in_tag       ({bs_in_horizontal, bs_in_edge}),
      .in_enable    (bs_in_enable),
      .in_mb_edge   (bs_in_edge == 2'd0),
      .in_vertical  (!bs_in_horizontal),
      .in_p_field   ({4{field_mode}}),
      .in_q_field   (field_mode),
      .in_p_intra   ({4{bs_p_intra}}),
      .in_q_intra   (is_intra(info.kind)),
      .in_p_nz      (bs_p_nz),
      .in_q_nz      (bs_q_nz),
      .in_p_mv_valid(bs_p_mv_valid),
      .in_q_mv_valid(bs_q_mv_valid),
      .in_p_motion  (bs_p_motion),
      .in_q_motion  (bs_q_motion),
      .out_valid    (bs_out_valid),
      .out_tag      (bs_out_tag),
      .out_bs       (bs_out)
  );

  always_ff @(posedge clk) begin
    if (bs_out_valid) begin
      bs_store[bs_out_tag[2]][bs_out_tag[1:0]] <= bs_out;
    end
  end

  // segment issue and sample read
  assign issue_valid = (state == ST_FILTER) && (count < 6'(NUM_SEGS));
  assign issue_seg   = schedule(count);

  always_comb begin
    for (int line = 0; line < 4; line++) begin
      logic [1:0] pos;
      pos = {issue_seg.seg[0], 1'(line >> 1)};
      if (issue_seg.comp == COMP_LUMA) begin
        issue_bs[line] = bs_store[issue_seg.horizontal][issue_seg.edge_idx][issue_seg.seg];
      end else begin
        // chroma edge e follows luma edge 2e, chroma line l follows luma block row l/2
        issue_bs[line] = mono ? 3'd0 : bs_store[issue_seg.horizontal][{issue_seg.edge_idx[0], 1'b0}][pos];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else if (clear) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      rd_seg <= issue_seg;
      rd_bs <= issue_bs;
      rd_pix <= issue_pix;
      rd_param <= param_store[issue_seg.comp][(issue_seg.edge_idx != 2'd0) ? SIDE_INTERNAL :
          (issue_seg.horizontal ? SIDE_TOP : SIDE_LEFT)];
    end
  end

  hv_dbf_edge #(
      .TAG_W($bits(seg_t)),
      .LINES(4)
  ) u_edge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rd_valid),
      .in_tag   (rd_seg),
      .in_chroma(rd_seg.comp != COMP_LUMA),
      .in_bs    (rd_bs),
      .in_alpha (rd_param.alpha),
      .in_beta  (rd_param.beta),
      .in_tc0   (rd_param.tc0),
      .in_pix   (rd_pix),
      .out_valid(edge_out_valid),
      .out_tag  (edge_out_seg),
      .out_pix  (edge_out_pix)
  );

  // work areas
  hv_dbf_work u_work (
      .clk          (clk),
      .load_above   (start),
      .above_luma   (up.above.luma[7:4]),
      .above_chroma (up.above.chroma),
      .load_write   (load_write),
      .load_blk     (load_blk),
      .load_data    (blk_rd_data),
      .rd_comp      (issue_seg.comp),
      .rd_horizontal(issue_seg.horizontal),
      .rd_edge      (issue_seg.edge_idx),
      .rd_seg       (issue_seg.seg),
      .rd_pix       (issue_pix),
      .wb_valid     (edge_out_valid),
      .wb_comp      (edge_out_seg.comp),
      .wb_horizontal(edge_out_seg.horizontal),
      .wb_edge      (edge_out_seg.edge_idx),
      .wb_seg       (edge_out_seg.seg),
      .wb_pix       (edge_out_pix),
      .shift        (snap_take),
      .snap_luma    (snap_luma),
      .snap_cb      (snap_cb),
      .snap_cr      (snap_cr),
      .patch_luma   (patch_luma),
      .patch_cb     (patch_cb),
      .patch_cr     (patch_cr)
  );

  always_comb begin
    snap_record = '0;
    snap_record.kind = info.kind;
    snap_record.slice_num = info.slice_num;
    snap_record.field = info.field;
    snap_record.transform_8x8 = info.transform_8x8;
    snap_record.qp_y = info.qp_y;
    for (int col = 0; col < 4; col++) begin
      logic [3:0] blk;
      blk = blk_index(2'(col), 2'd3);
      snap_record.luma_nz[col] = info.luma_nz[blk];
      snap_record.valid_l0[col] = rec.motion.valid_l0[blk];
      snap_record.valid_l1[col] = rec.motion.valid_l1[blk];
      snap_record.motion[col][0] = rec.motion.motion[blk][0];
      snap_record.motion[col][1] = rec.motion.motion[blk][1];
    end
  end

  assign snap_mb_x = info.mb_x;
  assign snap_mb_y = info.mb_y;
  assign snap_above = above_avail;
  assign snap_row_end = (MB_DIM_W'(info.mb_x) == pic_cfg.width_mbs - MB_DIM_W'(1));
  assign snap_last_in_pic = info.last_in_pic;

  assign patch_valid = (state == ST_FILTER) && (count == 6'(PATCH_SLOT)) && (info.mb_x != '0);

  // slot release after the last record of a slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      slot_free <= '0;
    end else if (clear) begin
      slot_free_valid <= 1'b0;
      slot_free <= '0;
    end else begin
      slot_free_valid <= snap_take && info.last_in_slice;
      if (snap_take) begin
        slot_free <= info.slot;
      end
    end
  end

  assign idle = (state == ST_IDLE) && !rec_valid && !in_partial;

endmodule
