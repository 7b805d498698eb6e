module hv_mvp_derive
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         cfg_direct_8x8_inference,
    input  logic signed [          31:0] cfg_poc,
    input  slot_cfg_t   [ NUM_SLOTS-1:0] slot_cfg,
    input  ref_ent_t    [ NUM_SLOTS-1:0] first_l1,
    // one macroblock with its upper-row bundle and, in B slices, its co-located motion
    input  logic                         vld_mvp_mb_valid,
    output logic                         mvp_vld_mb_ready,
    input  mb_syn_t                      vld_mvp_mb,
    input  logic                         nbr_mvp_mot_up_valid,
    output logic                         mvp_nbr_mot_up_ready,
    input  nbr_mot_up_t                  nbr_mvp_mot_up,
    input  logic                         nbr_mvp_col_valid,
    output logic                         mvp_nbr_col_ready,
    input  mot_store_t                   nbr_mvp_col,
    // temporal direct table reads
    output logic                         col_rd_en,
    output logic        [COL_ADDR_W-1:0] col_rd_addr,
    input  logic        [          31:0] col_rd_data,
    output logic                         ent_rd_en,
    output logic        [ENT_ADDR_W-1:0] ent_rd_addr,
    // the flags of the entry other than long-term are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ref_ent_t                     ent_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // results
    output logic                         der_valid,
    input  logic                         der_ready,
    output mb_der_t                      der,
    output logic                         mot_wr_valid,
    input  logic                         mot_wr_ready,
    output nbr_mot_t                     mot_wr,
    output logic                         busy
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_NEXT,
    ST_GATHER,
    ST_SELECT,
    ST_MEDIAN,
    ST_WRITE,
    ST_COLZERO,
    ST_DIRECT,
    ST_COL_READ,
    ST_MAP,
    ST_ENT_READ,
    ST_SCALE_WAIT,
    ST_SCALE,
    ST_TEMPORAL,
    ST_DONE
  } state_e;

  typedef enum logic [2:0] {
    OP_PART,
    OP_SKIP,
    OP_SETUP,
    OP_SPATIAL,
    OP_TEMPORAL
  } op_e;

  typedef struct packed {
    logic                 avail;
    logic                 used;
    logic [REF_IDX_W-1:0] ref_idx;
    mv_t                  mv;
  } nb_t;

  localparam logic [3:0] SUB_COUNT[4] = '{4'd1, 4'd2, 4'd2, 4'd4};

  function automatic logic [3:0] blk_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  state_e                                                      state;

  // captured macroblock, of which the residual fields and reserved bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  mb_syn_t                                                     mb;
  nbr_mot_up_t                                                 up;
  mot_store_t                                                  col;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_cfg_t                                                   mb_cfg;
  logic                                                        avail_above;
  logic                                                        avail_right;
  logic                                                        avail_left_up;

  // left neighbour, kept from the previous macroblock
  logic                                                        left_present;
  logic        [SLICE_NUM_W-1:0]                               left_slice;
  logic                                                        left_conceal;
  logic        [            1:0][          3:0]                left_used;
  logic        [            1:0][          3:0][REF_IDX_W-1:0] left_ref;
  mv_t         [            1:0][          3:0]                left_mv;
  logic                                                        avail_left;

  // macroblock being derived
  logic        [           15:0]                               done;
  logic        [            1:0][          3:0]                cur_used;
  logic        [            1:0][          3:0][REF_IDX_W-1:0] cur_ref;
  mv_t         [            1:0][         15:0]                cur_mv;

  // spatial direct predictors
  logic        [            1:0]                               spatial_used;
  logic        [            1:0][REF_IDX_W-1:0]                spatial_ref;
  mv_t         [            1:0]                               spatial_mv;

  // operation sequencer
  logic                                                        seq_setup;
  logic        [            1:0]                               seq_part;
  logic        [            1:0]                               seq_sub;
  logic                                                        op_valid;
  op_e                                                         op_kind;
  logic        [            1:0]                               op_x;
  logic        [            1:0]                               op_y;
  logic        [            2:0]                               op_w;
  logic        [            2:0]                               op_h;
  logic        [            1:0]                               op_shape;
  logic        [            1:0]                               op_pred;
  logic                                                        op_last;

  logic                                                        is_inter;
  logic                                                        is_direct_mb;
  logic        [            3:0]                               quad_direct;
  logic        [            1:0]                               part_count;
  logic        [            3:0]                               sub_shape_code;

  assign is_inter = (mb.info.kind == MB_P) || (mb.info.kind == MB_B) ||
      (mb.info.kind == MB_P_SKIP) || (mb.info.kind == MB_B_SKIP);
  assign is_direct_mb = (mb.info.kind == MB_B_SKIP);

  for (genvar q = 0; q < 4; q++) begin : g_quad_direct
    assign quad_direct[q] = is_direct_mb ||
        ((mb.info.kind == MB_B) && (mb.inter.partition == 2'd3) && (mb.inter.sub_type[q] == 4'd0));
  end

  assign part_count = (mb.inter.partition == 2'd0) ? 2'd0 : (mb.inter.partition == 2'd3) ? 2'd3 : 2'd1;

  // sub-macroblock shape 0 8x8, 1 8x4, 2 4x8, 3 4x4 and its lists
  logic [1:0] sub_shape;
  logic [1:0] sub_pred;

  always_comb begin
    sub_shape = 2'd0;
    sub_pred = 2'b01;
    sub_shape_code = mb.inter.sub_type[seq_part];
    if (mb.info.kind == MB_B) begin
      unique case (sub_shape_code)
        4'd1: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b01;
        end
        4'd2: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b10;
        end
        4'd3: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b11;
        end
        4'd4: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b01;
        end
        4'd5: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b01;
        end
        4'd6: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b10;
        end
        4'd7: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b10;
        end
        4'd8: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b11;
        end
        4'd9: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b11;
        end
        4'd10: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b01;
        end
        4'd11: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b10;
        end
        4'd12: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b11;
        end
        default: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b01;
        end
      endcase
    end else begin
      sub_shape = sub_shape_code[1:0];
    end
  end

  // current operation from the sequencer position
  logic [1:0] part_pred;

  always_comb begin
    part_pred = 2'b01;
    if (mb.info.kind == MB_B) begin
      unique case (mb.inter.sub_type[seq_part])
        4'd2: part_pred = 2'b10;
        4'd3: part_pred = 2'b11;
        default: part_pred = 2'b01;
      endcase
    end
  end

  always_comb begin
    op_kind = OP_PART;
    op_x = 2'd0;
    op_y = 2'd0;
    op_w = 3'd4;
    op_h = 3'd4;
    op_shape = 2'd0;
    op_pred = 2'b01;
    op_last = 1'b0;
    if (seq_setup) begin
      op_kind = OP_SETUP;
      op_pred = 2'b11;
    end else if (mb.info.kind == MB_P_SKIP) begin
      op_kind = OP_SKIP;
      op_last = 1'b1;
    end else if (quad_direct[seq_part]) begin
      op_kind = mb_cfg.direct_spatial ? OP_SPATIAL : OP_TEMPORAL;
      op_x = {seq_part[0], seq_sub[0]};
      op_y = {seq_part[1], seq_sub[1]};
      op_w = 3'd1;
      op_h = 3'd1;
      op_last = (seq_part == 2'd3) &&
          (mb_cfg.direct_spatial || cfg_direct_8x8_inference || (seq_sub == 2'd3));
    end else if (mb.inter.partition == 2'd3) begin
      op_x = {seq_part[0], (sub_shape == 2'd2 || sub_shape == 2'd3) ? seq_sub[0] : 1'b0};
      op_y = {
        seq_part[1], (sub_shape == 2'd1) ? seq_sub[0] : (sub_shape == 2'd3) ? seq_sub[1] : 1'b0
      };
      op_w = (sub_shape[1]) ? 3'd1 : 3'd2;
      op_h = (sub_shape == 2'd1 || sub_shape == 2'd3) ? 3'd1 : 3'd2;
      op_pred = sub_pred;
      op_last = (seq_part == 2'd3) && ({2'b0, seq_sub} == SUB_COUNT[sub_shape] - 4'd1);
    end else begin
      op_x = (mb.inter.partition == 2'd2) ? {seq_part[0], 1'b0} : 2'd0;
      op_y = (mb.inter.partition == 2'd1) ? {seq_part[0], 1'b0} : 2'd0;
      op_w = (mb.inter.partition == 2'd2) ? 3'd2 : 3'd4;
      op_h = (mb.inter.partition == 2'd1) ? 3'd2 : 3'd4;
      op_shape = mb.inter.partition;
      op_pred = part_pred;
      op_last = (seq_part == part_count);
    end
    op_valid = is_inter;
  end

  // quadrant of the operation
  logic [1:0] op_quad;

  assign op_quad = {op_y[1], op_x[1]};

  // registered operation
  op_e        act_kind;
  logic [1:0] act_x;
  logic [1:0] act_y;
  logic [2:0] act_w;
  logic [2:0] act_h;
  logic [1:0] act_shape;
  logic [1:0] act_pred;
  logic       act_last;
  logic [1:0] act_quad;

  // neighbour lookup in 4x4 units relative to the macroblock
  function automatic nb_t lookup(input logic list, input logic signed [3:0] x,
                                 input logic signed [3:0] y);
    nb_t n;
    n = '0;
    if (y < 0) begin
      if (x < 0) begin
        n.avail = avail_left_up;
        n.used = up.above_left.blk[3][list].used;
        n.ref_idx = up.above_left.blk[3][list].ref_idx;
        n.mv = '{mv_x: up.above_left.blk[3][list].mv_x, mv_y: up.above_left.blk[3][list].mv_y};
      end else if (x < 4) begin
        n.avail = avail_above;
        n.used = up.above.blk[x[1:0]][list].used;
        n.ref_idx = up.above.blk[x[1:0]][list].ref_idx;
        n.mv = '{mv_x: up.above.blk[x[1:0]][list].mv_x, mv_y: up.above.blk[x[1:0]][list].mv_y};
      end else begin
        n.avail = avail_right;
        n.used = up.above_right.blk[0][list].used;
        n.ref_idx = up.above_right.blk[0][list].ref_idx;
        n.mv = '{mv_x: up.above_right.blk[0][list].mv_x, mv_y: up.above_right.blk[0][list].mv_y};
      end
    end else if (x < 0) begin
      n.avail = avail_left;
      n.used = left_used[list][y[1:0]];
      n.ref_idx = left_ref[list][y[1:0]];
      n.mv = left_mv[list][y[1:0]];
    end else if (x < 4) begin
      n.avail = done[blk_index(x[1:0], y[1:0])];
      n.used = cur_used[list][{y[1], x[1]}];
      n.ref_idx = cur_ref[list][{y[1], x[1]}];
      n.mv = cur_mv[list][blk_index(x[1:0], y[1:0])];
    end
    if (!n.avail) begin
      n.used = 1'b0;
      n.mv   = '0;
    end
    if (!n.used) begin
      n.mv = '0;
    end
    return n;
  endfunction

  // neighbours A, B, C and D of both lists
  nb_t [1:0] nb_a;
  nb_t [1:0] nb_b;
  nb_t [1:0] nb_c;
  nb_t [1:0] nb_d;

  logic signed [3:0] act_left;
  logic signed [3:0] act_top;
  logic signed [3:0] act_right;
  logic signed [3:0] act_col;
  logic signed [3:0] act_row;

  assign act_col   = 4'(act_x);
  assign act_row   = 4'(act_y);
  assign act_left  = act_col - 4'sd1;
  assign act_top   = act_row - 4'sd1;
  assign act_right = act_col + 4'(act_w);

  always_ff @(posedge clk) begin
    if (state == ST_GATHER) begin
      for (int list = 0; list < 2; list++) begin
        nb_a[list] <= lookup(list[0], act_left, act_row);
        nb_b[list] <= lookup(list[0], act_col, act_top);
        nb_c[list] <= lookup(list[0], act_right, act_top);
        nb_d[list] <= lookup(list[0], act_left, act_top);
      end
    end
  end

  // target reference, directional and single-match selection
  function automatic logic [REF_IDX_W:0] min_positive(input logic [REF_IDX_W:0] a,
                                                      input logic [REF_IDX_W:0] b);
    // bit REF_IDX_W marks an unused reference
    if (a[REF_IDX_W]) begin
      return b;
    end
    if (b[REF_IDX_W]) begin
      return a;
    end
    return (a < b) ? a : b;
  endfunction

  logic [1:0][REF_IDX_W:0] target;
  logic [1:0][        1:0] pick;
  logic [1:0]              pick_one;
  nb_t  [1:0]              cand_a;
  nb_t  [1:0]              cand_b;
  nb_t  [1:0]              cand_c;
  logic                    skip_zero;

  always_comb begin
    skip_zero = !nb_a[0].avail || !nb_b[0].avail ||
        (nb_a[0].used && (nb_a[0].ref_idx == '0) && (nb_a[0].mv == '0)) ||
        (nb_b[0].used && (nb_b[0].ref_idx == '0) && (nb_b[0].mv == '0));
    for (int list = 0; list < 2; list++) begin
      logic [REF_IDX_W:0] ref_a;
      logic [REF_IDX_W:0] ref_b;
      logic [REF_IDX_W:0] ref_c;
      logic               match_a;
      logic               match_b;
      logic               match_c;
      nb_t                c;

      match_a = 1'b0;
      match_b = 1'b0;
      match_c = 1'b0;

      c = nb_c[list].avail ? nb_c[list] : nb_d[list];
      ref_a = {!nb_a[list].used, nb_a[list].ref_idx};
      ref_b = {!nb_b[list].used, nb_b[list].ref_idx};
      ref_c = {!c.used, c.ref_idx};

      if (act_kind == OP_SETUP) begin
        target[list] = min_positive(ref_a, min_positive(ref_b, ref_c));
      end else if (act_kind == OP_SKIP) begin
        target[list] = '0;
      end else begin
        target[list] = {1'b0, mb.inter.ref_idx_l1[act_quad] & {REF_IDX_W{list[0]}}} |
            {1'b0, mb.inter.ref_idx_l0[act_quad] & {REF_IDX_W{!list[0]}}};
      end

      cand_a[list] = nb_a[list];
      cand_b[list] = nb_b[list];
      cand_c[list] = c;
      pick[list] = 2'd0;
      pick_one[list] = 1'b0;

      if ((act_shape == 2'd1) && (act_y == 2'd0) && (ref_b == target[list])) begin
        pick_one[list] = 1'b1;
        pick[list] = 2'd1;
      end else if ((act_shape == 2'd1) && (act_y != 2'd0) && (ref_a == target[list])) begin
        pick_one[list] = 1'b1;
        pick[list] = 2'd0;
      end else if ((act_shape == 2'd2) && (act_x == 2'd0) && (ref_a == target[list])) begin
        pick_one[list] = 1'b1;
        pick[list] = 2'd0;
      end else if ((act_shape == 2'd2) && (act_x != 2'd0) && (ref_c == target[list])) begin
        pick_one[list] = 1'b1;
        pick[list] = 2'd2;
      end else begin
        if (!nb_b[list].avail && !c.avail && nb_a[list].avail) begin
          cand_b[list] = nb_a[list];
          cand_c[list] = nb_a[list];
          ref_b = ref_a;
          ref_c = ref_a;
        end
        match_a = (ref_a == target[list]);
        match_b = (ref_b == target[list]);
        match_c = (ref_c == target[list]);
        if (match_a && !match_b && !match_c) begin
          pick_one[list] = 1'b1;
          pick[list] = 2'd0;
        end else if (!match_a && match_b && !match_c) begin
          pick_one[list] = 1'b1;
          pick[list] = 2'd1;
        end else if (!match_a && !match_b && match_c) begin
          pick_one[list] = 1'b1;
          pick[list] = 2'd2;
        end
      end
    end
  end

  logic [1:0][REF_IDX_W:0] sel_target;
  logic [1:0][        1:0] sel_pick;
  logic [1:0]              sel_one;
  mv_t  [1:0]              sel_a;
  mv_t  [1:0]              sel_b;
  mv_t  [1:0]              sel_c;
  logic                    sel_skip_zero;

  always_ff @(posedge clk) begin
    if (state == ST_SELECT) begin
      sel_target <= target;
      sel_pick <= pick;
      sel_one <= pick_one;
      sel_skip_zero <= skip_zero;
      for (int list = 0; list < 2; list++) begin
        sel_a[list] <= cand_a[list].mv;
        sel_b[list] <= cand_b[list].mv;
        sel_c[list] <= cand_c[list].mv;
      end
    end
  end

  // median or the single match
  function automatic logic signed [MV_W-1:0] median(input logic signed [MV_W-1:0] a,
                                                    input logic signed [MV_W-1:0] b,
                                                    input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    logic signed [MV_W-1:0] mid;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    mid  = (high < c) ? high : c;
    return (low > mid) ? low : mid;
  endfunction

  mv_t [1:0] mvp;

  always_ff @(posedge clk) begin
    if (state == ST_MEDIAN) begin
      for (int list = 0; list < 2; list++) begin
        if (sel_one[list]) begin
          mvp[list] <= (sel_pick[list] == 2'd0) ? sel_a[list] :
              (sel_pick[list] == 2'd1) ? sel_b[list] : sel_c[list];
        end else begin
          mvp[list].mv_x <= median(sel_a[list].mv_x, sel_b[list].mv_x, sel_c[list].mv_x);
          mvp[list].mv_y <= median(sel_a[list].mv_y, sel_b[list].mv_y, sel_c[list].mv_y);
        end
      end
    end
  end

  // co-located block of each 4x4 block of the quadrant
  logic [3:0] col_zero;
  logic [1:0] act_sub;
  logic       col_intra;

  assign col_intra = col.flags[0];

  function automatic logic [3:0] col_block(input logic [1:0] quad, input logic [1:0] sub);
    logic [1:0] corner;
    corner = {quad[1], quad[0]};
    if (cfg_direct_8x8_inference) begin
      return {corner[1], corner[0], corner[1], corner[0]};
    end
    return {quad[1], quad[0], sub[1], sub[0]};
  endfunction

  // list whose vector the co-located block gives, list 1 when list 0 is unused
  logic       col_list;
  logic [3:0] col_blk;
  mv_t        col_mv_cur;
  logic       col_used_cur;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] col_ref_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] col_idx_cur;

  assign col_list = (col.ref_idx[0][act_quad] == 8'hff);
  assign col_blk = col_block(act_quad, act_sub);
  assign col_mv_cur = '{mv_x: col.mv[col_list][col_blk][0], mv_y: col.mv[col_list][col_blk][1]};
  assign col_idx_cur = col.ref_idx[col_list][act_quad];
  assign col_used_cur = !col_intra && (col_idx_cur != 8'hff);
  assign col_ref_cur = col.ref_pic[col_list][act_quad];

  always_ff @(posedge clk) begin
    if (state == ST_COLZERO) begin
      for (int sub = 0; sub < 4; sub++) begin
        logic [3:0] cb;
        logic       cl;
        mv_t        cm;
        cb = col_block(act_quad, sub[1:0]);
        cl = (col.ref_idx[0][act_quad] == 8'hff);
        cm = '{mv_x: col.mv[cl][cb][0], mv_y: col.mv[cl][cb][1]};
        col_zero[sub] <= !col_intra && !first_l1[mb.info.slot].long_term &&
            (col.ref_idx[cl][act_quad] == 8'd0) &&
            (cm.mv_x >= -16'sd1) && (cm.mv_x <= 16'sd1) && (cm.mv_y >= -16'sd1) && (cm.mv_y <= 16'sd1);
      end
    end
  end

  // temporal direct
  mv_t                         tmp_col_mv;
  logic                        tmp_col_used;
  logic        [          1:0] tmp_lane;
  logic        [REF_IDX_W-1:0] tmp_ref0;
  logic                        tmp_unscaled;
  logic signed [         10:0] tmp_dsf;
  // a scaled vector keeps its low bits, as the standard's clipped operands never reach the others
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    MV_W+11:0] tmp_prod_x;
  logic signed [    MV_W+11:0] tmp_prod_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          2:0] wait_count;
  logic                        dsf_in_valid;
  logic                        dsf_out_valid;
  logic                        dsf_unscaled;
  logic signed [         10:0] dsf_value;
  logic        [          7:0] col_map_byte;

  assign col_rd_en = (state == ST_COL_READ);
  assign col_rd_addr = {mb.info.slot, col_ref_cur[4:1]};
  assign col_map_byte = col_rd_data[8*tmp_lane+:8];
  assign ent_rd_en = (state == ST_ENT_READ);
  assign ent_rd_addr = {mb.info.slot, tmp_ref0};
  assign dsf_in_valid = (state == ST_SCALE_WAIT) && (wait_count == 3'd0);

  hv_mvp_dsf u_dsf (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(dsf_in_valid),
      .in_poc_cur(cfg_poc),
      .in_poc_l0(ent_rd_data.poc),
      .in_poc_l1(first_l1[mb.info.slot].poc),
      .in_long_term(ent_rd_data.long_term),
      .out_valid(dsf_out_valid),
      .out_unscaled(dsf_unscaled),
      .out_dsf(dsf_value)
  );

  always_ff @(posedge clk) begin
    if (state == ST_COL_READ) begin
      tmp_col_mv <= col_used_cur ? col_mv_cur : '0;
      tmp_col_used <= col_used_cur;
      tmp_lane <= {col_ref_cur[0], col_ref_cur[5]};
    end
    // a co-located reference missing from the map falls back to index 0
    if (state == ST_MAP) begin
      tmp_ref0 <= (!tmp_col_used || (col_map_byte == 8'hff)) ? REF_IDX_W'(0) : col_map_byte[4:0];
    end
    if (dsf_out_valid) begin
      tmp_unscaled <= dsf_unscaled;
      tmp_dsf <= dsf_value;
    end
    if (state == ST_SCALE) begin
      tmp_prod_x <= (28'(tmp_dsf) * 28'(tmp_col_mv.mv_x) + 28'sd128) >>> 8;
      tmp_prod_y <= (28'(tmp_dsf) * 28'(tmp_col_mv.mv_y) + 28'sd128) >>> 8;
    end
  end

  mv_t tmp_mv0;
  mv_t tmp_mv1;

  assign tmp_mv0 = tmp_unscaled ? tmp_col_mv : '{
          mv_x: tmp_prod_x[MV_W-1:0],
          mv_y: tmp_prod_y[MV_W-1:0]
      };
  assign tmp_mv1 = tmp_unscaled ? '0 : '{
          mv_x: tmp_mv0.mv_x - tmp_col_mv.mv_x,
          mv_y: tmp_mv0.mv_y - tmp_col_mv.mv_y
      };

  // handshakes
  logic need_col;
  logic start;

  assign need_col = slot_cfg[vld_mvp_mb.info.slot].b_slice;
  assign start = (state == ST_IDLE) && vld_mvp_mb_valid && nbr_mvp_mot_up_valid &&
      (nbr_mvp_col_valid || !need_col);
  assign mvp_vld_mb_ready = start;
  assign mvp_nbr_mot_up_ready = start;
  assign mvp_nbr_col_ready = start && need_col;
  assign busy = (state != ST_IDLE);

  // sequencer advance
  logic       seq_step;
  logic [1:0] next_sub_limit;

  always_comb begin
    next_sub_limit = 2'd0;
    if (quad_direct[seq_part]) begin
      next_sub_limit = (!mb_cfg.direct_spatial && !cfg_direct_8x8_inference) ? 2'd3 : 2'd0;
    end else if (mb.inter.partition == 2'd3) begin
      next_sub_limit = 2'(SUB_COUNT[sub_shape] - 4'd1);
    end
  end

  // state machine
  logic out_free;

  assign out_free = (!der_valid || der_ready) && (!mot_wr_valid || mot_wr_ready);
  assign seq_step = (state == ST_NEXT) && op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      seq_setup <= 1'b0;
      seq_part <= '0;
      seq_sub <= '0;
      wait_count <= '0;
      act_last <= 1'b0;
    end else if (clear) begin
      state <= ST_IDLE;
      seq_setup <= 1'b0;
      seq_part <= '0;
      seq_sub <= '0;
      wait_count <= '0;
      act_last <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_NEXT;
            seq_part <= '0;
            seq_sub <= '0;
            seq_setup <= start_setup;
          end
        end
        ST_NEXT: begin
          if (!op_valid) begin
            state <= ST_DONE;
          end else begin
            act_last <= op_last;
            if (seq_setup) begin
              seq_setup <= 1'b0;
            end else if (seq_sub != next_sub_limit) begin
              seq_sub <= seq_sub + 1'b1;
            end else begin
              seq_sub  <= '0;
              seq_part <= seq_part + 1'b1;
            end
            unique case (op_kind)
              OP_SPATIAL: state <= ST_COLZERO;
              OP_TEMPORAL: state <= ST_COL_READ;
              default: state <= ST_GATHER;
            endcase
          end
        end
        ST_GATHER: state <= ST_SELECT;
        ST_SELECT: state <= ST_MEDIAN;
        ST_MEDIAN: state <= ST_WRITE;
        ST_COLZERO: state <= ST_DIRECT;
        ST_COL_READ: state <= ST_MAP;
        ST_MAP: state <= ST_ENT_READ;
        ST_ENT_READ: begin
          state <= ST_SCALE_WAIT;
          wait_count <= '0;
        end
        ST_SCALE_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (dsf_out_valid) begin
            state <= ST_SCALE;
          end
        end
        ST_SCALE: state <= ST_TEMPORAL;
        ST_WRITE, ST_DIRECT, ST_TEMPORAL: begin
          state <= act_last ? ST_DONE : ST_NEXT;
        end
        ST_DONE: begin
          if (out_free) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // the spatial setup is queued ahead of the first direct quadrant
  logic start_setup;
  logic start_direct;

  assign start_direct = (vld_mvp_mb.info.kind == MB_B_SKIP) ||
      ((vld_mvp_mb.info.kind == MB_B) && (vld_mvp_mb.inter.partition == 2'd3) &&
       ((vld_mvp_mb.inter.sub_type[0] == 4'd0) || (vld_mvp_mb.inter.sub_type[1] == 4'd0) ||
        (vld_mvp_mb.inter.sub_type[2] == 4'd0) || (vld_mvp_mb.inter.sub_type[3] == 4'd0)));
  assign start_setup = start_direct && slot_cfg[vld_mvp_mb.info.slot].direct_spatial;

  // captured inputs
  always_ff @(posedge clk) begin
    if (start) begin
      mb <= vld_mvp_mb;
      up <= nbr_mvp_mot_up;
      col <= need_col ? nbr_mvp_col : '0;
      mb_cfg <= slot_cfg[vld_mvp_mb.info.slot];
      avail_above <= nbr_mvp_mot_up.above_avail &&
          (nbr_mvp_mot_up.above.slice_num == vld_mvp_mb.info.slice_num) &&
          (nbr_mvp_mot_up.above.kind != MB_CONCEAL);
      avail_right <= nbr_mvp_mot_up.above_right_avail &&
          (nbr_mvp_mot_up.above_right.slice_num == vld_mvp_mb.info.slice_num) &&
          (nbr_mvp_mot_up.above_right.kind != MB_CONCEAL);
      avail_left_up <= nbr_mvp_mot_up.above_left_avail &&
          (nbr_mvp_mot_up.above_left.slice_num == vld_mvp_mb.info.slice_num) &&
          (nbr_mvp_mot_up.above_left.kind != MB_CONCEAL);
      avail_left <= left_present && (vld_mvp_mb.info.mb_x != '0) &&
          (left_slice == vld_mvp_mb.info.slice_num) && !left_conceal;
    end
  end

  // operation registers
  always_ff @(posedge clk) begin
    if (seq_step) begin
      act_kind <= op_kind;
      act_x <= op_x;
      act_y <= op_y;
      act_w <= op_w;
      act_h <= op_h;
      act_shape <= op_shape;
      act_pred <= op_pred;
      act_quad <= op_quad;
      act_sub <= seq_sub;
    end
  end

  // quadrants that the partition covers
  logic [3:0] covers;

  always_comb begin
    for (int quad = 0; quad < 4; quad++) begin
      logic [1:0] corner_x;
      logic [1:0] corner_y;
      corner_x = {quad[0], 1'b0};
      corner_y = {quad[1], 1'b0};
      covers[quad] = (corner_x + 2'd1 >= act_x) && (3'(corner_x) < 3'(act_x) + act_w) &&
          (corner_y + 2'd1 >= act_y) && (3'(corner_y) < 3'(act_y) + act_h);
    end
  end

  // macroblock state updates
  mv_t [1:0] part_mv;

  always_comb begin
    for (int list = 0; list < 2; list++) begin
      logic [3:0] first;
      first = blk_index(act_x, act_y);
      if (list == 0) begin
        part_mv[list].mv_x = mvp[list].mv_x + mb.inter.mvd_l0[first][0];
        part_mv[list].mv_y = mvp[list].mv_y + mb.inter.mvd_l0[first][1];
      end else begin
        part_mv[list].mv_x = mvp[list].mv_x + mb.inter.mvd_l1[first][0];
        part_mv[list].mv_y = mvp[list].mv_y + mb.inter.mvd_l1[first][1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= '0;
      cur_used <= '0;
      spatial_used <= '0;
    end else if (clear) begin
      done <= '0;
      cur_used <= '0;
      spatial_used <= '0;
    end else if (start) begin
      done <= '0;
      cur_used <= '0;
      spatial_used <= '0;
    end else if (state == ST_WRITE) begin
      if (act_kind == OP_SETUP) begin
        if (sel_target[0][REF_IDX_W] && sel_target[1][REF_IDX_W]) begin
          spatial_used <= 2'b11;
        end else begin
          spatial_used <= {!sel_target[1][REF_IDX_W], !sel_target[0][REF_IDX_W]};
        end
      end else begin
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if ((2'(x) >= act_x) && (3'(x) < 3'(act_x) + act_w) &&
                (2'(y) >= act_y) && (3'(y) < 3'(act_y) + act_h)) begin
              done[blk_index(2'(x), 2'(y))] <= 1'b1;
            end
          end
        end
        for (int quad = 0; quad < 4; quad++) begin
          if (covers[quad]) begin
            cur_used[0][quad] <= act_pred[0];
            cur_used[1][quad] <= act_pred[1];
          end
        end
      end
    end else if (state == ST_DIRECT) begin
      for (int sub = 0; sub < 4; sub++) begin
        done[{act_quad, 2'(sub)}] <= 1'b1;
      end
      cur_used[0][act_quad] <= spatial_used[0];
      cur_used[1][act_quad] <= spatial_used[1];
    end else if (state == ST_TEMPORAL) begin
      for (int sub = 0; sub < 4; sub++) begin
        if (cfg_direct_8x8_inference || (2'(sub) == act_sub)) begin
          done[{act_quad, 2'(sub)}] <= 1'b1;
        end
      end
      cur_used[0][act_quad] <= 1'b1;
      cur_used[1][act_quad] <= 1'b1;
    end
  end

  // vectors and references
  always_ff @(posedge clk) begin
    if (state == ST_WRITE) begin
      if (act_kind == OP_SETUP) begin
        for (int list = 0; list < 2; list++) begin
          spatial_ref[list] <= sel_target[list][REF_IDX_W] ? '0 : sel_target[list][REF_IDX_W-1:0];
          spatial_mv[list] <= (sel_target[0][REF_IDX_W] && sel_target[1][REF_IDX_W]) ? '0 : mvp[list];
        end
      end else begin
        for (int quad = 0; quad < 4; quad++) begin
          for (int list = 0; list < 2; list++) begin
            if (covers[quad]) begin
              cur_ref[list][quad] <= act_pred[list] ? sel_target[list][REF_IDX_W-1:0] : '0;
            end
          end
        end
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if ((2'(x) >= act_x) && (3'(x) < 3'(act_x) + act_w) &&
                (2'(y) >= act_y) && (3'(y) < 3'(act_y) + act_h)) begin
              for (int list = 0; list < 2; list++) begin
                if (!act_pred[list]) begin
                  cur_mv[list][blk_index(2'(x), 2'(y))] <= '0;
                end else if (act_kind == OP_SKIP) begin
                  cur_mv[list][blk_index(2'(x), 2'(y))] <= sel_skip_zero ? '0 : mvp[list];
                end else begin
                  cur_mv[list][blk_index(2'(x), 2'(y))] <= part_mv[list];
                end
              end
            end
          end
        end
      end
    end
    if (state == ST_DIRECT) begin
      for (int list = 0; list < 2; list++) begin
        cur_ref[list][act_quad] <= spatial_ref[list];
        for (int sub = 0; sub < 4; sub++) begin
          if (!spatial_used[list] || (col_zero[sub] && (spatial_ref[list] == '0))) begin
            cur_mv[list][{act_quad, 2'(sub)}] <= '0;
          end else begin
            cur_mv[list][{act_quad, 2'(sub)}] <= spatial_mv[list];
          end
        end
      end
    end
    if (state == ST_TEMPORAL) begin
      cur_ref[0][act_quad] <= tmp_ref0;
      cur_ref[1][act_quad] <= '0;
      for (int sub = 0; sub < 4; sub++) begin
        if (cfg_direct_8x8_inference || (2'(sub) == act_sub)) begin
          cur_mv[0][{act_quad, 2'(sub)}] <= tmp_mv0;
          cur_mv[1][{act_quad, 2'(sub)}] <= tmp_mv1;
        end
      end
    end
    if (start) begin
      cur_mv  <= '0;
      cur_ref <= '0;
    end
  end

  // left context for the next macroblock
  logic finish;

  assign finish = (state == ST_DONE) && out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_present <= 1'b0;
      left_slice <= '0;
      left_conceal <= 1'b0;
      left_used <= '0;
    end else if (clear) begin
      left_present <= 1'b0;
      left_slice <= '0;
      left_conceal <= 1'b0;
      left_used <= '0;
    end else if (finish) begin
      left_present <= 1'b1;
      left_slice   <= mb.info.slice_num;
      left_conceal <= (mb.info.kind == MB_CONCEAL);
      for (int list = 0; list < 2; list++) begin
        left_used[list] <= {
          cur_used[list][3], cur_used[list][3], cur_used[list][1], cur_used[list][1]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      for (int list = 0; list < 2; list++) begin
        left_ref[list] <= {cur_ref[list][3], cur_ref[list][3], cur_ref[list][1], cur_ref[list][1]};
        left_mv[list]  <= {cur_mv[list][15], cur_mv[list][13], cur_mv[list][7], cur_mv[list][5]};
      end
    end
  end

  // derived macroblock and upper-row record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      der_valid <= 1'b0;
      mot_wr_valid <= 1'b0;
    end else if (clear) begin
      der_valid <= 1'b0;
      mot_wr_valid <= 1'b0;
    end else begin
      if (der_ready) begin
        der_valid <= 1'b0;
      end
      if (mot_wr_ready) begin
        mot_wr_valid <= 1'b0;
      end
      if (finish) begin
        der_valid <= 1'b1;
        mot_wr_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      der.mb_x <= mb.info.mb_x;
      der.mb_y <= mb.info.mb_y;
      der.slot <= mb.info.slot;
      der.inter <= is_inter;
      der.conceal <= (mb.info.kind == MB_CONCEAL);
      der.b_slice <= mb_cfg.b_slice;
      der.field <= mb.info.field;
      der.used <= cur_used;
      der.ref_idx <= cur_ref;
      der.mv <= cur_mv;
      mot_wr <= '0;
      mot_wr.kind <= mb.info.kind;
      mot_wr.slice_num <= mb.info.slice_num;
      mot_wr.field <= mb.info.field;
      mot_wr.bottom <= mb.info.bottom;
      for (int list = 0; list < 2; list++) begin
        for (int column = 0; column < 4; column++) begin
          mot_wr.blk[column][list].used <= cur_used[list][{1'b1, column[1]}];
          mot_wr.blk[column][list].ref_idx <= cur_ref[list][{1'b1, column[1]}];
          mot_wr.blk[column][list].mv_x <= cur_mv[list][blk_index(column[1:0], 2'd3)].mv_x;
          mot_wr.blk[column][list].mv_y <= cur_mv[list][blk_index(column[1:0], 2'd3)].mv_y;
        end
      end
    end
  end

endmodule
