module hv_mvp_pred
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             gather_en,
    input  logic                                             select_en,
    input  logic                                             median_en,
    input  op_e                                              act_kind,
    input  logic        [ 1:0]                               act_x,
    input  logic        [ 1:0]                               act_y,
    input  logic        [ 2:0]                               act_w,
    input  logic        [ 1:0]                               act_shape,
    input  logic        [ 1:0]                               act_quad,
    input  logic        [ 3:0][REF_IDX_W-1:0]                syn_ref_l0,
    input  logic        [ 3:0][REF_IDX_W-1:0]                syn_ref_l1,
    // the reserved bits and flags of the records are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbr_mot_up_t                                      up,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             avail_above,
    input  logic                                             avail_right,
    input  logic                                             avail_left_up,
    input  logic                                             avail_left,
    input  logic        [ 1:0][          3:0]                left_used,
    input  logic        [ 1:0][          3:0][REF_IDX_W-1:0] left_ref,
    input  mv_t         [ 1:0][          3:0]                left_mv,
    input  logic        [15:0]                               done,
    input  logic        [ 1:0][          3:0]                cur_used,
    input  logic        [ 1:0][          3:0][REF_IDX_W-1:0] cur_ref,
    input  mv_t         [ 1:0][         15:0]                cur_mv,
    output logic        [ 1:0][  REF_IDX_W:0]                sel_target,
    output logic                                             sel_skip_zero,
    output mv_t         [ 1:0]                               mvp
);

  function automatic logic [3:0] blk_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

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
    if (gather_en) begin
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
        target[list] = {1'b0, syn_ref_l1[act_quad] & {REF_IDX_W{list[0]}}} |
            {1'b0, syn_ref_l0[act_quad] & {REF_IDX_W{!list[0]}}};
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

  logic [1:0][1:0] sel_pick;
  logic [1:0]      sel_one;
  mv_t  [1:0]      sel_a;
  mv_t  [1:0]      sel_b;
  mv_t  [1:0]      sel_c;

  always_ff @(posedge clk) begin
    if (select_en) begin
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


  always_ff @(posedge clk) begin
    if (median_en) begin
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

endmodule
