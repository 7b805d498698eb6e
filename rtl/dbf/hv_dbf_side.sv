module hv_dbf_side
  import hv_pkg::*;
(
    input  logic                               clk,
    input  logic                               mbaff,
    input  logic                               field_mode,
    input  logic                               second,
    input  logic                               left_permute,
    input  mb_rec_t                            rec,
    // neighbour records
    input  logic                               load_above,
    // only the block fields of the records are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbr_flt_up_t                        up,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               take_top,
    input  logic                               take_left,
    output logic                               above_avail,
    output logic        [SLICE_NUM_W-1:0]      above_slice,
    output logic                               left_field,
    output logic        [SLICE_NUM_W-1:0]      left_slice,
    output nbr_flt_t                           top_record,
    // bS operands of one cycle of the derivation
    input  logic        [            3:0]      bs_cycle,
    output logic                               bs_mb_edge,
    output logic                               bs_vertical,
    output logic        [            1:0]      bs_edge,
    output logic        [            3:0]      bs_p_field,
    output logic        [            3:0]      bs_p_intra,
    output logic        [            3:0]      bs_p_nz,
    output logic        [            3:0]      bs_q_nz,
    output logic        [            3:0][1:0] bs_p_mv_valid,
    output logic        [            3:0][1:0] bs_q_mv_valid,
    output blk_motion_t [            3:0][1:0] bs_p_motion,
    output blk_motion_t [            3:0][1:0] bs_q_motion,
    // p macroblock of a parameter set
    input  logic        [            2:0]      param_side,
    output mb_kind_e                           param_p_kind,
    output logic        [       QP_W-1:0]      param_p_qp
);

  localparam logic [2:0] SIDE_LEFT_TOP = 3'd0;
  localparam logic [2:0] SIDE_LEFT_BOTTOM = 3'd1;
  localparam logic [2:0] SIDE_TOP0 = 3'd2;
  localparam logic [2:0] SIDE_TOP1 = 3'd3;

  // one side of a macroblock edge, four 4x4 blocks along it
  typedef struct packed {
    mb_kind_e               kind;
    logic [QP_W-1:0]        qp;
    logic [3:0]             nz;
    logic [3:0][1:0]        mv_valid;
    blk_motion_t [3:0][1:0] motion;
  } side_t;

  function automatic logic [3:0] blk_index(input logic [1:0] bx, input logic [1:0] by);
    return {by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic logic is_intra(input mb_kind_e kind);
    return (kind == MB_I4X4) || (kind == MB_I8X8) || (kind == MB_I16X16) || (kind == MB_IPCM) ||
        (kind == MB_CONCEAL);
  endfunction

  // the rows of the record are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic side_t record_side(input nbr_flt_t record);
    side_t side;
    side.kind = record.kind;
    side.qp   = record.qp_y;
    side.nz   = record.luma_nz;
    for (int col = 0; col < 4; col++) begin
      side.mv_valid[col]  = {record.valid_l1[col], record.valid_l0[col]};
      side.motion[col][0] = record.motion[col][0];
      side.motion[col][1] = record.motion[col][1];
    end
    return side;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // blocks of the right column, top to bottom
  function automatic side_t right_side(input mb_rec_t record);
    side_t side;
    side.kind = record.info.kind;
    side.qp   = record.info.qp_y;
    for (int row = 0; row < 4; row++) begin
      logic [3:0] blk;
      blk = blk_index(2'd3, 2'(row));
      side.nz[row] = record.info.luma_nz[blk];
      side.mv_valid[row] = {record.motion.valid_l1[blk], record.motion.valid_l0[blk]};
      side.motion[row][0] = record.motion.motion[blk][0];
      side.motion[row][1] = record.motion.motion[blk][1];
    end
    return side;
  endfunction

  logic  above_field;
  side_t above_side;
  side_t above_top_side;
  side_t left_top_side;
  side_t left_bottom_side;
  side_t top_right_side;
  side_t pair_top_side;
  side_t top_side_0;
  side_t top_side_1;
  logic  internal_top;

  // MBAFF line y of the left edge lies in the bottom macroblock of the left pair at row local
  function automatic logic left_holder(input logic mbaff_frame, input logic field_mb,
                                       input logic bottom_mb, input logic field_left,
                                       input logic [3:0] y, output logic [3:0] local_row);
    logic [4:0] pair_row;
    pair_row = field_mb ? {y, bottom_mb} : {bottom_mb, y};
    if (!mbaff_frame) begin
      local_row = y;
      return 1'b0;
    end else if (field_left) begin
      local_row = pair_row[4:1];
      return pair_row[0];
    end
    local_row = pair_row[3:0];
    return pair_row[4];
  endfunction

  // line y of left edge segment seg, even and odd rows apart beside a field pair
  function automatic logic [3:0] left_line(input logic permute, input logic [1:0] seg,
                                           input logic [1:0] line);
    return permute ? {seg[1], line, seg[0]} : {seg, line};
  endfunction

  // neighbour records
  always_ff @(posedge clk) begin
    if (load_above) begin
      above_avail <= up.above_avail;
      above_field <= up.above.field;
      above_slice <= up.above.slice_num;
      above_side <= record_side(up.above);
      above_top_side <= record_side(up.above_top);
    end
    if (take_top) begin
      top_right_side <= right_side(rec);
      top_record <= '0;
      top_record.kind <= rec.info.kind;
      top_record.slice_num <= rec.info.slice_num;
      top_record.field <= rec.info.field;
      top_record.transform_8x8 <= rec.info.transform_8x8;
      top_record.qp_y <= rec.info.qp_y;
      for (int col = 0; col < 4; col++) begin
        logic [3:0] blk;
        blk = blk_index(2'(col), 2'd3);
        top_record.luma_nz[col]   <= rec.info.luma_nz[blk];
        top_record.valid_l0[col]  <= rec.motion.valid_l0[blk];
        top_record.valid_l1[col]  <= rec.motion.valid_l1[blk];
        top_record.motion[col][0] <= rec.motion.motion[blk][0];
        top_record.motion[col][1] <= rec.motion.motion[blk][1];
      end
    end
    if (take_left) begin
      left_slice <= rec.info.slice_num;
      left_field <= mbaff && rec.info.field;
      left_top_side <= mbaff ? top_right_side : right_side(rec);
      left_bottom_side <= right_side(rec);
    end
  end

  assign pair_top_side = record_side(top_record);

  // p macroblock of the top edge per pass: the top macroblock of the pair, or the macroblock
  // of the pair above that holds p0, which is the top one only for an even p0 row of a field pair
  assign internal_top  = mbaff && !rec.info.field && second;
  always_comb begin
    if (internal_top) begin
      top_side_0 = pair_top_side;
      top_side_1 = pair_top_side;
    end else if (mbaff && above_field) begin
      top_side_0 = (rec.info.field && second) ? above_side : above_top_side;
      top_side_1 = above_side;
    end else begin
      top_side_0 = above_side;
      top_side_1 = above_side;
    end
  end

  // bS cycles: 0 to 3 left edge by segment, 4 to 6 internal vertical, 7 and 8 top edge per
  // pass, 9 to 11 internal horizontal
  always_comb begin
    logic left_cycle;
    logic top_cycle;
    logic pass;
    left_cycle = (bs_cycle < 4'd4);
    top_cycle = (bs_cycle == 4'd7) || (bs_cycle == 4'd8);
    pass = (bs_cycle == 4'd8);
    bs_mb_edge = left_cycle || top_cycle;
    bs_vertical = (bs_cycle < 4'd7);
    if (left_cycle || top_cycle) begin
      bs_edge = 2'd0;
    end else if (bs_vertical) begin
      bs_edge = 2'(bs_cycle - 4'd3);
    end else begin
      bs_edge = 2'(bs_cycle - 4'd8);
    end
    for (int pos = 0; pos < 4; pos++) begin
      // a left line takes its block row from the local row, and QP goes to the parameters
      /* verilator lint_off UNUSEDSIGNAL */
      logic [3:0] local_row;
      side_t p_side;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [3:0] q_blk;
      logic [3:0] p_blk;
      logic [3:0] y;
      logic bottom_left;
      y = left_line(left_permute, bs_cycle[1:0], 2'(pos));
      bottom_left = left_holder(mbaff, rec.info.field, second, left_field, y, local_row);
      p_side = pass ? top_side_1 : top_side_0;
      if (left_cycle) begin
        q_blk  = blk_index(2'd0, y[3:2]);
        p_blk  = '0;
        p_side = bottom_left ? left_bottom_side : left_top_side;
      end else if (bs_vertical) begin
        q_blk = blk_index(bs_edge, 2'(pos));
        p_blk = blk_index(bs_edge - 2'd1, 2'(pos));
      end else if (top_cycle) begin
        q_blk = blk_index(2'(pos), 2'd0);
        p_blk = '0;
      end else begin
        q_blk = blk_index(2'(pos), bs_edge);
        p_blk = blk_index(2'(pos), bs_edge - 2'd1);
      end
      bs_q_nz[pos] = rec.info.luma_nz[q_blk];
      bs_q_mv_valid[pos] = {rec.motion.valid_l1[q_blk], rec.motion.valid_l0[q_blk]};
      bs_q_motion[pos][0] = rec.motion.motion[q_blk][0];
      bs_q_motion[pos][1] = rec.motion.motion[q_blk][1];
      if (left_cycle) begin
        bs_p_field[pos] = mbaff ? left_field : field_mode;
        bs_p_intra[pos] = is_intra(p_side.kind);
        bs_p_nz[pos] = p_side.nz[local_row[3:2]];
        bs_p_mv_valid[pos] = p_side.mv_valid[local_row[3:2]];
        bs_p_motion[pos] = p_side.motion[local_row[3:2]];
      end else if (top_cycle) begin
        bs_p_field[pos] = internal_top ? 1'b0 : (mbaff ? above_field : field_mode);
        bs_p_intra[pos] = is_intra(p_side.kind);
        bs_p_nz[pos] = p_side.nz[pos];
        bs_p_mv_valid[pos] = p_side.mv_valid[pos];
        bs_p_motion[pos] = p_side.motion[pos];
      end else begin
        bs_p_field[pos] = field_mode;
        bs_p_intra[pos] = is_intra(rec.info.kind);
        bs_p_nz[pos] = rec.info.luma_nz[p_blk];
        bs_p_mv_valid[pos] = {rec.motion.valid_l1[p_blk], rec.motion.valid_l0[p_blk]};
        bs_p_motion[pos][0] = rec.motion.motion[p_blk][0];
        bs_p_motion[pos][1] = rec.motion.motion[p_blk][1];
      end
    end
  end

  // p macroblock of each parameter set, the current one for internal edges
  always_comb begin
    unique case (param_side)
      SIDE_LEFT_TOP: begin
        param_p_kind = left_top_side.kind;
        param_p_qp   = left_top_side.qp;
      end
      SIDE_LEFT_BOTTOM: begin
        param_p_kind = left_bottom_side.kind;
        param_p_qp   = left_bottom_side.qp;
      end
      SIDE_TOP0: begin
        param_p_kind = top_side_0.kind;
        param_p_qp   = top_side_0.qp;
      end
      SIDE_TOP1: begin
        param_p_kind = top_side_1.kind;
        param_p_qp   = top_side_1.qp;
      end
      default: begin
        param_p_kind = rec.info.kind;
        param_p_qp   = rec.info.qp_y;
      end
    endcase
  end

endmodule
