module hv_vld_ctx
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // macroblock start, above record and availability
    input logic     mb_begin,
    input nbr_syn_t above,
    input logic     above_ok,
    input logic     left_ok,
    input logic     corner_ok,
    input logic     constrained,

    // MBAFF pair position, and the field flag at the start or once it is read
    input  logic mbaff,
    input  logic mb_bottom,
    input  logic field_load,
    input  logic field_value,
    output logic infer_field,

    // total coefficients of the block just read
    input logic       tc_write,
    input logic [4:0] tc_slot,
    input logic [4:0] tc_value,

    // prediction modes of four blocks
    input logic            mode_write,
    input logic [1:0]      mode_group,
    input logic            mode_8x8,
    input logic [3:0]      mode_flag,
    input logic [3:0][2:0] mode_rem,

    // macroblock end, the left context for the next one
    input logic     mb_finish,
    input mb_kind_e mb_kind,

    // neighbour total for the block of a syntax slot
    input  logic [4:0] job_slot,
    output logic [2:0] job_nc_class,

    output logic             mode_bad,
    output logic             mb_left_avail,
    output logic             mb_above_avail,
    output logic             mb_corner_avail,
    output logic [15:0][3:0] cur_modes,
    output logic [15:0][4:0] cur_luma_tc,
    output logic [ 3:0][4:0] cur_cb_tc,
    output logic [ 3:0][4:0] cur_cr_tc,
    output logic             luma_dc_coded,
    output logic [ 1:0]      chroma_dc_coded
);

  localparam logic [3:0] MODE_DC = 4'd2;
  localparam logic [4:0] PCM_TOTAL = 5'd16;
  localparam logic [2:0] NC_CHROMA_DC = 3'd4;

  // left neighbour, right column of the previous macroblock
  logic [3:0] left_intra;
  logic [3:0] left_inter;
  logic [3:0][3:0] left_modes;
  logic [3:0][4:0] left_luma_tc;
  logic [1:0][4:0] left_cb_tc;
  logic [1:0][4:0] left_cr_tc;

  // above neighbour, bottom row of the upper record
  logic above_avail;
  logic left_avail;
  logic corner_avail;
  logic above_intra;
  logic [3:0][3:0] above_modes;
  logic [3:0][4:0] above_luma_tc;
  logic [1:0][4:0] above_cb_tc;
  logic [1:0][4:0] above_cr_tc;

  function automatic logic [3:0] blk_of(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // with constrained_pred an inter neighbour predicts as if it were missing
  logic above_mode_avail;
  logic above_inter;
  assign above_mode_avail = above_avail && !(constrained && above_inter);

  function automatic logic inter_kind(input mb_kind_e kind);
    return kind inside {MB_P, MB_B, MB_P_SKIP, MB_B_SKIP};
  endfunction

  function automatic logic intra_nxn(input mb_kind_e kind);
    return (kind == MB_I4X4) || (kind == MB_I8X8);
  endfunction

  // intra prediction mode of the neighbour left of or above a 4x4 position
  function automatic logic [4:0] left_mode(input logic [1:0] x, input logic [1:0] y,
                                           input logic [15:0][3:0] modes);
    if (x != 2'd0) begin
      return {1'b1, modes[blk_of(x-1'b1, y)]};
    end
    return {left_avail && !(constrained && left_inter[y]), left_intra[y] ? left_modes[y] : MODE_DC};
  endfunction

  function automatic logic [4:0] above_mode(input logic [1:0] x, input logic [1:0] y,
                                            input logic [15:0][3:0] modes);
    if (y != 2'd0) begin
      return {1'b1, modes[blk_of(x, y-1'b1)]};
    end
    return {above_mode_avail, above_intra ? above_modes[x] : MODE_DC};
  endfunction

  // Intra4x4PredMode and Intra8x8PredMode derivation (ITU-T H.264, 8.3.1.1 and 8.3.2.1)
  function automatic logic [3:0] derive_mode(input logic [4:0] a, input logic [4:0] b,
                                             input logic flag, input logic [2:0] rem);
    logic [3:0] predicted;
    if (!a[4] || !b[4]) begin
      predicted = MODE_DC;
    end else begin
      predicted = (a[3:0] < b[3:0]) ? a[3:0] : b[3:0];
    end
    if (flag) begin
      return predicted;
    end
    return ({1'b0, rem} < predicted) ? {1'b0, rem} : {1'b0, rem} + 4'd1;
  endfunction

  // a group is the 2x2 blocks of one 8x8 quadrant, or the four 8x8 blocks, so only the first
  // block looks outside the group and the others take their neighbours from it
  logic [3:0][1:0] group_x;
  logic [3:0][1:0] group_y;
  logic [3:0][3:0] group_mode;

  always_comb begin
    for (int member = 0; member < 4; member++) begin
      if (mode_8x8) begin
        group_x[member] = {1'(member % 2), 1'b0};
        group_y[member] = {1'(member / 2), 1'b0};
      end else begin
        group_x[member] = {mode_group[0], 1'(member % 2)};
        group_y[member] = {mode_group[1], 1'(member / 2)};
      end
    end
    group_mode[0] = derive_mode(
      left_mode(
        group_x[0], group_y[0], cur_modes
      ),
      above_mode(
        group_x[0], group_y[0], cur_modes
      ),
      mode_flag[0],
      mode_rem[0]
    );
    group_mode[1] = derive_mode(
      {
        1'b1, group_mode[0]
      },
      above_mode(
        group_x[1], group_y[1], cur_modes
      ),
      mode_flag[1],
      mode_rem[1]
    );
    group_mode[2] = derive_mode(left_mode(group_x[2], group_y[2], cur_modes), {1'b1, group_mode[0]},
                                mode_flag[2], mode_rem[2]);
    group_mode[3] =
        derive_mode({1'b1, group_mode[2]}, {1'b1, group_mode[1]}, mode_flag[3], mode_rem[3]);
  end

  // a mode whose reference samples are not available (ITU-T H.264, 8.3.1.2 and 8.3.2.2)
  function automatic logic sample_missing(input logic [1:0] x, input logic [1:0] y,
                                          input logic [3:0] mode);
    logic need_above;
    logic need_left;
    logic need_corner;
    logic have_above;
    logic have_left;
    logic have_corner;
    need_above  = mode inside {4'd0, 4'd3, 4'd4, 4'd5, 4'd6, 4'd7};
    need_left   = mode inside {4'd1, 4'd4, 4'd5, 4'd6, 4'd8};
    need_corner = mode inside {4'd4, 4'd5, 4'd6};
    have_above  = (y != 2'd0) || above_avail;
    have_left   = (x != 2'd0) || left_avail;
    if (x != 2'd0 && y != 2'd0) begin
      have_corner = 1'b1;
    end else if (y != 2'd0) begin
      have_corner = left_avail;
    end else if (x != 2'd0) begin
      have_corner = above_avail;
    end else begin
      have_corner = corner_avail;
    end
    return (need_above && !have_above) || (need_left && !have_left) || (need_corner && !have_corner);
  endfunction

  always_comb begin
    mode_bad = 1'b0;
    for (int member = 0; member < 4; member++) begin
      mode_bad = mode_bad || sample_missing(group_x[member], group_y[member], group_mode[member]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_modes <= '0;
    end else if (mb_begin) begin
      cur_modes <= {16{MODE_DC}};
    end else if (mode_write) begin
      for (int member = 0; member < 4; member++) begin
        cur_modes[blk_of(group_x[member], group_y[member])] <= group_mode[member];
        if (mode_8x8) begin
          cur_modes[blk_of(group_x[member]+2'd1, group_y[member])] <= group_mode[member];
          cur_modes[blk_of(group_x[member], group_y[member]+2'd1)] <= group_mode[member];
          cur_modes[blk_of(group_x[member]+2'd1, group_y[member]+2'd1)] <= group_mode[member];
        end
      end
    end
  end

  // total coefficients, slots in syntax order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_luma_tc <= '0;
      cur_cb_tc <= '0;
      cur_cr_tc <= '0;
      luma_dc_coded <= 1'b0;
      chroma_dc_coded <= '0;
    end else if (mb_begin) begin
      cur_luma_tc <= '0;
      cur_cb_tc <= '0;
      cur_cr_tc <= '0;
      luma_dc_coded <= 1'b0;
      chroma_dc_coded <= '0;
    end else if (tc_write) begin
      if (tc_slot == 5'd0) begin
        luma_dc_coded <= (tc_value != '0);
      end else if (tc_slot <= 5'd16) begin
        cur_luma_tc[4'(tc_slot-5'd1)] <= tc_value;
      end else if (tc_slot <= 5'd18) begin
        chroma_dc_coded[tc_slot[0]?0 : 1] <= (tc_value != '0);
      end else if (tc_slot <= 5'd22) begin
        cur_cb_tc[2'(tc_slot-5'd19)] <= tc_value;
      end else begin
        cur_cr_tc[2'(tc_slot-5'd23)] <= tc_value;
      end
    end
  end

  // nC from blocks A and B (ITU-T H.264, 9.2.1)
  logic [4:0] count_a;
  logic [4:0] count_b;
  logic avail_a;
  logic avail_b;
  logic [5:0] count_sum;
  logic [4:0] nc;

  always_comb begin
    logic [3:0] blk;
    logic [1:0] x;
    logic [1:0] y;
    logic [1:0] chroma_blk;
    logic cr;
    blk = (job_slot == 5'd0) ? 4'd0 : 4'(job_slot - 5'd1);
    x = {blk[2], blk[0]};
    y = {blk[3], blk[1]};
    cr = (job_slot >= 5'd23);
    chroma_blk = cr ? 2'(job_slot - 5'd23) : 2'(job_slot - 5'd19);
    if (job_slot <= 5'd16) begin
      avail_a = (x != 2'd0) || left_avail;
      count_a = (x != 2'd0) ? cur_luma_tc[blk_of(x-1'b1, y)] : left_luma_tc[y];
      avail_b = (y != 2'd0) || above_avail;
      count_b = (y != 2'd0) ? cur_luma_tc[blk_of(x, y-1'b1)] : above_luma_tc[x];
    end else begin
      avail_a = chroma_blk[0] || left_avail;
      avail_b = chroma_blk[1] || above_avail;
      if (cr) begin
        count_a = chroma_blk[0] ? cur_cr_tc[chroma_blk-1'b1] : left_cr_tc[chroma_blk[1]];
        count_b = chroma_blk[1] ? cur_cr_tc[chroma_blk-2'd2] : above_cr_tc[chroma_blk[0]];
      end else begin
        count_a = chroma_blk[0] ? cur_cb_tc[chroma_blk-1'b1] : left_cb_tc[chroma_blk[1]];
        count_b = chroma_blk[1] ? cur_cb_tc[chroma_blk-2'd2] : above_cb_tc[chroma_blk[0]];
      end
    end
    count_sum = {1'b0, count_a} + {1'b0, count_b} + 6'd1;
    if (avail_a && avail_b) begin
      nc = 5'(count_sum >> 1);
    end else if (avail_a) begin
      nc = count_a;
    end else if (avail_b) begin
      nc = count_b;
    end else begin
      nc = '0;
    end
    if (job_slot == 5'd17 || job_slot == 5'd18) begin
      job_nc_class = NC_CHROMA_DC;
    end else if (nc < 5'd2) begin
      job_nc_class = 3'd0;
    end else if (nc < 5'd4) begin
      job_nc_class = 3'd1;
    end else if (nc < 5'd8) begin
      job_nc_class = 3'd2;
    end else begin
      job_nc_class = 3'd3;
    end
  end

  // MBAFF pairs keep both macroblocks of the left pair, and the top macroblock of the current pair
  typedef struct packed {
    mb_kind_e        kind;
    logic [3:0][3:0] modes;
    logic [3:0][4:0] luma_tc;
    logic [1:0][4:0] cb_tc;
    logic [1:0][4:0] cr_tc;
  } edge_t;

  edge_t cur_column;
  edge_t cur_row;
  edge_t [1:0] left_pair;
  logic left_pair_field;
  edge_t top_row;
  logic cur_field;

  always_comb begin
    cur_column.kind = mb_kind;
    cur_row.kind = mb_kind;
    for (int k = 0; k < 4; k++) begin
      cur_column.modes[k] = cur_modes[blk_of(2'd3, 2'(k))];
      cur_column.luma_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_luma_tc[blk_of(2'd3, 2'(k))];
      cur_row.modes[k] = cur_modes[blk_of(2'(k), 2'd3)];
      cur_row.luma_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_luma_tc[blk_of(2'(k), 2'd3)];
    end
    for (int k = 0; k < 2; k++) begin
      cur_column.cb_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_cb_tc[2*k+1];
      cur_column.cr_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_cr_tc[2*k+1];
      cur_row.cb_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_cb_tc[2+k];
      cur_row.cr_tc[k] = (mb_kind == MB_IPCM) ? PCM_TOTAL : cur_cr_tc[2+k];
    end
  end

  // the top macroblock parks its column until the bottom one has read the left pair
  edge_t top_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_pair <= '0;
      left_pair_field <= 1'b0;
      top_row <= '0;
      top_column <= '0;
    end else if (mb_finish && mbaff) begin
      if (mb_bottom) begin
        left_pair[0] <= top_column;
        left_pair[1] <= cur_column;
        left_pair_field <= cur_field;
      end else begin
        top_column <= cur_column;
        top_row <= cur_row;
      end
    end
  end

  // the bundle is taken at the macroblock start, and a field flag read later reloads from these copies
  edge_t above_bottom_hold;
  edge_t above_top_hold;
  logic  above_field_hold;
  logic  above_ok_hold;
  logic  left_ok_hold;
  logic  corner_ok_hold;

  edge_t above_bottom_in;
  edge_t above_top_in;
  assign above_bottom_in = '{
          kind: above.kind,
          modes: above.intra_modes,
          luma_tc: above.luma_total,
          cb_tc: above.cb_total,
          cr_tc: above.cr_total
      };
  assign above_top_in = '{
          kind: above.cabac.pair_top_syn.kind,
          modes: above.cabac.pair_top_syn.intra_modes,
          luma_tc: above.cabac.pair_top_syn.luma_total,
          cb_tc: above.cabac.pair_top_syn.cb_total,
          cr_tc: above.cabac.pair_top_syn.cr_total
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_bottom_hold <= '0;
      above_top_hold <= '0;
      above_field_hold <= 1'b0;
      above_ok_hold <= 1'b0;
      left_ok_hold <= 1'b0;
      corner_ok_hold <= 1'b0;
    end else if (mb_begin) begin
      above_bottom_hold <= above_bottom_in;
      above_top_hold <= above_top_in;
      above_field_hold <= above.field;
      above_ok_hold <= above_ok;
      left_ok_hold <= left_ok;
      corner_ok_hold <= corner_ok;
    end
  end

  // skipped pairs take the field flag of the left pair, else of the pair above, else frame
  assign infer_field = left_ok ? left_pair_field : (above_ok && above.field);

  // neighbour sources of the macroblock (ITU-T H.264, 6.4.12.2)
  logic load;
  edge_t src_above_bottom;
  edge_t src_above_top;
  logic src_above_field;
  logic src_above_ok;
  logic src_left_ok;
  logic src_corner_ok;
  edge_t pick_above;
  logic pick_above_ok;
  logic pick_corner_ok;
  logic [3:0] left_src;
  logic [3:0][1:0] left_row;
  logic [1:0] chroma_src;
  logic [1:0] chroma_row;

  assign load = mb_begin || field_load;
  assign src_above_bottom = mb_begin ? above_bottom_in : above_bottom_hold;
  assign src_above_top = mb_begin ? above_top_in : above_top_hold;
  assign src_above_field = mb_begin ? above.field : above_field_hold;
  assign src_above_ok = mb_begin ? above_ok : above_ok_hold;
  assign src_left_ok = mb_begin ? left_ok : left_ok_hold;
  assign src_corner_ok = mb_begin ? corner_ok : corner_ok_hold;

  always_comb begin
    pick_above = src_above_bottom;
    pick_above_ok = src_above_ok;
    pick_corner_ok = src_corner_ok;
    if (mbaff && !field_value && mb_bottom) begin
      pick_above = top_row;
      pick_above_ok = 1'b1;
      pick_corner_ok = src_left_ok;
    end else if (mbaff && field_value && !mb_bottom && src_above_field) begin
      pick_above = src_above_top;
    end
    for (int row = 0; row < 4; row++) begin
      if (field_value == left_pair_field) begin
        left_src[row] = mb_bottom;
        left_row[row] = 2'(row);
      end else if (!field_value) begin
        left_src[row] = 1'b0;
        left_row[row] = {mb_bottom, 1'(row / 2)};
      end else begin
        left_src[row] = (row >= 2);
        left_row[row] = {1'(row % 2), 1'b0};
      end
    end
    for (int row = 0; row < 2; row++) begin
      if (field_value == left_pair_field) begin
        chroma_src[row] = mb_bottom;
        chroma_row[row] = 1'(row);
      end else if (!field_value) begin
        chroma_src[row] = 1'b0;
        chroma_row[row] = mb_bottom;
      end else begin
        chroma_src[row] = 1'(row);
        chroma_row[row] = 1'b0;
      end
    end
  end

  // neighbour state, an unavailable or concealed neighbour was resolved by the caller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_avail <= 1'b0;
      above_intra <= 1'b0;
      above_inter <= 1'b0;
      above_modes <= '0;
      above_luma_tc <= '0;
      above_cb_tc <= '0;
      above_cr_tc <= '0;
      left_avail <= 1'b0;
      corner_avail <= 1'b0;
      cur_field <= 1'b0;
    end else if (load) begin
      above_avail <= pick_above_ok;
      above_intra <= intra_nxn(pick_above.kind);
      above_inter <= inter_kind(pick_above.kind);
      above_modes <= pick_above.modes;
      above_luma_tc <= pick_above.luma_tc;
      above_cb_tc <= pick_above.cb_tc;
      above_cr_tc <= pick_above.cr_tc;
      left_avail <= src_left_ok;
      corner_avail <= pick_corner_ok;
      cur_field <= field_value;
    end
  end

  assign mb_left_avail   = left_avail;
  assign mb_above_avail  = above_avail;
  assign mb_corner_avail = corner_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_intra   <= '0;
      left_inter   <= '0;
      left_modes   <= '0;
      left_luma_tc <= '0;
      left_cb_tc   <= '0;
      left_cr_tc   <= '0;
    end else if (mbaff && load) begin
      for (int row = 0; row < 4; row++) begin
        left_intra[row]   <= intra_nxn(left_pair[left_src[row]].kind);
        left_inter[row]   <= inter_kind(left_pair[left_src[row]].kind);
        left_modes[row]   <= left_pair[left_src[row]].modes[left_row[row]];
        left_luma_tc[row] <= left_pair[left_src[row]].luma_tc[left_row[row]];
      end
      for (int row = 0; row < 2; row++) begin
        left_cb_tc[row] <= left_pair[chroma_src[row]].cb_tc[chroma_row[row]];
        left_cr_tc[row] <= left_pair[chroma_src[row]].cr_tc[chroma_row[row]];
      end
    end else if (mb_finish && !mbaff) begin
      left_intra   <= {4{intra_nxn(mb_kind)}};
      left_inter   <= {4{inter_kind(mb_kind)}};
      left_modes   <= cur_column.modes;
      left_luma_tc <= cur_column.luma_tc;
      left_cb_tc   <= cur_column.cb_tc;
      left_cr_tc   <= cur_column.cr_tc;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_above;
  assign unused_above = ^{above.cabac, above.slice_num, above.field, above.transform_8x8, above.cbp,
                          above.chroma_mode, above.dc_coded, above.luma_coded, above.cb_coded,
                          above.cr_coded, above.reserved};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
