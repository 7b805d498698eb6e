module hv_mvp_cmd
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              cfg_mono,
    input  logic                              cfg_conceal_copy,
    input  logic        [DPB_IDX_W-1:0]       cfg_conceal_dpb,
    input  logic                              cfg_weighted_pred,
    input  logic        [          1:0]       cfg_bipred_idc,
    input  logic signed [         31:0]       cfg_poc,
    input  logic        [          1:0][31:0] cfg_field_poc,
    input  logic                              cfg_field_pic,
    input  logic                              cfg_bottom,
    input  denom_t      [NUM_SLOTS-1:0]       denom,
    input  logic                              der_valid,
    output logic                              der_ready,
    input  mb_der_t                           der,
    // table reads
    output logic                              tbl_rd_en,
    output logic        [   SLOT_W-1:0]       tbl_rd_slot,
    output logic        [REF_IDX_W-1:0]       tbl_rd_idx_l0,
    output logic        [REF_IDX_W-1:0]       tbl_rd_idx_l1,
    input  ref_ent_t                          tbl_ent_l0,
    input  ref_ent_t                          tbl_ent_l1,
    input  ref_wgt_t                          tbl_wgt_l0,
    input  ref_wgt_t                          tbl_wgt_l1,
    // command and record queues
    output logic                              pred_push,
    input  logic                              pred_space,
    output pred_cmd_t                         pred,
    output logic                              fetch_push,
    input  logic                              fetch_space,
    output fetch_cmd_t                        fetch,
    output logic                              rec_push,
    input  logic                              rec_space,
    output mb_motion_t                        motion,
    output mot_store_t                        store,
    output logic                              error,
    output logic                              busy
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_DATA,
    ST_POC,
    ST_IMPLICIT,
    ST_PRED,
    ST_FETCH,
    ST_RECORD
  } state_e;

  state_e  state;
  /* verilator lint_off UNUSEDSIGNAL */
  mb_der_t mb;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [3:0] blk_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // blocks with the same references and vectors are predicted by one command
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_motion(input mb_der_t d, input logic [3:0] a, input logic [3:0] b);
    logic same;
    same = 1'b1;
    for (int list = 0; list < 2; list++) begin
      if (d.used[list][a[3:2]] != d.used[list][b[3:2]]) begin
        same = 1'b0;
      end
      if (d.used[list][a[3:2]] && (d.ref_idx[list][a[3:2]] != d.ref_idx[list][b[3:2]])) begin
        same = 1'b0;
      end
      if (d.mv[list][a] != d.mv[list][b]) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // merge decision, registered with the macroblock
  logic [3:0] quad_same;
  logic       whole_same;
  logic       mv_range_error;

  always_comb begin
    for (int quad = 0; quad < 4; quad++) begin
      quad_same[quad] = same_motion(der, 4'(4 * quad), 4'(4 * quad + 1)) && same_motion(
          der, 4'(4 * quad), 4'(4 * quad + 2)) && same_motion(der, 4'(4 * quad), 4'(4 * quad + 3));
    end
    whole_same = (&quad_same) && same_motion(der, 4'd0, 4'd4) && same_motion(der, 4'd0, 4'd8) &&
        same_motion(der, 4'd0, 4'd12);
    mv_range_error = 1'b0;
    for (int list = 0; list < 2; list++) begin
      for (int blk = 0; blk < 16; blk++) begin
        if ((der.mv[list][blk].mv_x < -16'sd8192) || (der.mv[list][blk].mv_x > 16'sd8191) ||
            (der.mv[list][blk].mv_y < -16'sd8192) || (der.mv[list][blk].mv_y > 16'sd8191)) begin
          mv_range_error = 1'b1;
        end
      end
    end
  end

  logic [3:0] mb_quad_same;
  logic       mb_whole;
  logic       mb_error;
  logic       mb_copy;

  // command position
  logic [1:0] cmd_quad;
  logic [1:0] cmd_sub;
  logic [1:0] cmd_size;
  logic       cmd_last;
  logic [1:0] cmd_x;
  logic [1:0] cmd_y;
  logic [3:0] cmd_blk;

  always_comb begin
    if (mb_whole) begin
      cmd_size = 2'd2;
      cmd_x = 2'd0;
      cmd_y = 2'd0;
      cmd_last = 1'b1;
    end else if (mb_quad_same[cmd_quad]) begin
      cmd_size = 2'd1;
      cmd_x = {cmd_quad[0], 1'b0};
      cmd_y = {cmd_quad[1], 1'b0};
      cmd_last = (cmd_quad == 2'd3);
    end else begin
      cmd_size = 2'd0;
      cmd_x = {cmd_quad[0], cmd_sub[0]};
      cmd_y = {cmd_quad[1], cmd_sub[1]};
      cmd_last = (cmd_quad == 2'd3) && (cmd_sub == 2'd3);
    end
    cmd_blk = blk_index(cmd_x, cmd_y);
  end

  logic [1:0] cmd_used;
  logic       field_mb;

  assign cmd_used = mb_copy ? 2'b01 : {mb.used[1][cmd_quad], mb.used[0][cmd_quad]};

  // a field macroblock of an MBAFF frame names fields, index / 2 the frame and index % 2 the
  // parity relative to its own, and a copy-concealed macroblock is copied as a frame macroblock
  assign field_mb = mb.mbaff_field && !mb_copy;

  // reference entries and weights of the command
  assign tbl_rd_en = (state == ST_READ);
  assign tbl_rd_slot = mb.slot;
  assign tbl_rd_idx_l0 = field_mb ? {1'b0, mb.ref_idx[0][cmd_quad][REF_IDX_W-1:1]} :
      mb.ref_idx[0][cmd_quad];
  assign tbl_rd_idx_l1 = field_mb ? {1'b0, mb.ref_idx[1][cmd_quad][REF_IDX_W-1:1]} :
      mb.ref_idx[1][cmd_quad];

  logic explicit_mode;
  logic implicit_mode;

  assign explicit_mode = !mb_copy && (mb.b_slice ? (cfg_bipred_idc == 2'd1) : cfg_weighted_pred);
  assign implicit_mode = !mb_copy && mb.b_slice && (cfg_bipred_idc == 2'd2) && (&cmd_used);

  ref_ent_t [1:0] ent;
  ref_wgt_t [1:0] wgt;
  logic     [1:0] ent_bottom;
  logic     [1:0] data_bottom;

  assign data_bottom[0] = field_mb ? (mb.ref_idx[0][cmd_quad][0] ^ mb.bottom) : tbl_ent_l0.bottom;
  assign data_bottom[1] = field_mb ? (mb.ref_idx[1][cmd_quad][0] ^ mb.bottom) : tbl_ent_l1.bottom;

  // a copy-concealed macroblock reads the concealment reference without a table entry
  always_ff @(posedge clk) begin
    if ((state == ST_IDLE) && der_valid) begin
      ent[0] <= '{
          valid: 1'b1,
          long_term: 1'b0,
          bottom: cfg_bottom,
          dpb: cfg_conceal_dpb,
          field_delta: '0,
          poc: '0
      };
      ent_bottom[0] <= cfg_bottom;
    end
    if (state == ST_DATA) begin
      ent[0] <= tbl_ent_l0;
      ent[1] <= tbl_ent_l1;
      wgt[0] <= tbl_wgt_l0;
      wgt[1] <= tbl_wgt_l1;
      ent_bottom <= data_bottom;
    end
  end

  // order count of one field of a frame entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [31:0] field_poc(input ref_ent_t entry, input logic bottom);
    logic signed [31:0] delta;
    delta = 32'(entry.field_delta);
    if (bottom) begin
      return entry.field_delta[23] ? entry.poc : entry.poc + delta;
    end
    return entry.field_delta[23] ? entry.poc - delta : entry.poc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // implicit weights of a field macroblock come from the order counts of the fields
  logic signed [31:0] poc_cur;
  logic signed [31:0] poc_l0;
  logic signed [31:0] poc_l1;
  logic               poc_long_term;

  always_ff @(posedge clk) begin
    if (state == ST_DATA) begin
      poc_long_term <= tbl_ent_l0.long_term || tbl_ent_l1.long_term;
      if (field_mb) begin
        poc_cur <= cfg_field_poc[mb.bottom];
        poc_l0  <= field_poc(tbl_ent_l0, data_bottom[0]);
        poc_l1  <= field_poc(tbl_ent_l1, data_bottom[1]);
      end else begin
        poc_cur <= cfg_poc;
        poc_l0  <= tbl_ent_l0.poc;
        poc_l1  <= tbl_ent_l1.poc;
      end
    end
  end

  // implicit weights from the distance of the two references
  logic               dsf_out_valid;
  logic               dsf_unscaled;
  logic signed [10:0] dsf_value;
  logic signed [ 8:0] implicit_l1;
  logic               implicit_default;

  hv_mvp_dsf u_dsf (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(state == ST_POC),
      .in_poc_cur(poc_cur),
      .in_poc_l0(poc_l0),
      .in_poc_l1(poc_l1),
      .in_long_term(poc_long_term),
      .out_valid(dsf_out_valid),
      .out_unscaled(dsf_unscaled),
      .out_dsf(dsf_value)
  );

  assign implicit_l1 = 9'(dsf_value >>> 2);
  assign implicit_default = dsf_unscaled || (implicit_l1 < -9'sd64) || (implicit_l1 > 9'sd128);

  logic signed [PRED_WEIGHT_W-1:0] weight_l0_implicit;
  logic signed [PRED_WEIGHT_W-1:0] weight_l1_implicit;

  always_ff @(posedge clk) begin
    if (dsf_out_valid) begin
      weight_l1_implicit <= implicit_default ? 9'sd32 : implicit_l1;
      weight_l0_implicit <= implicit_default ? 9'sd32 : 9'sd64 - implicit_l1;
    end
  end

  // prediction command
  mv_t [1:0] cmd_mv;

  assign cmd_mv[0] = mb.mv[0][cmd_blk];
  assign cmd_mv[1] = mb.mv[1][cmd_blk];

  // a field of the other parity sits a quarter chroma sample away, so the chroma vector moves
  // down by 2 when a bottom field refers to a top field and up by 2 the other way
  logic signed [1:0][MV_W-1:0] chroma_mv_y;
  logic                        field_ref;
  logic                        cur_bottom;

  assign field_ref  = cfg_field_pic || field_mb;
  assign cur_bottom = field_mb ? mb.bottom : cfg_bottom;

  function automatic logic signed [MV_W-1:0] chroma_offset(input logic ref_bottom);
    if (!field_ref || (ref_bottom == cur_bottom)) begin
      return '0;
    end
    return cur_bottom ? MV_W'(2) : -MV_W'(2);
  endfunction

  always_ff @(posedge clk) begin
    if ((state == ST_IDLE) && der_valid) begin
      chroma_mv_y <= '0;
    end
    if (state == ST_DATA) begin
      chroma_mv_y[0] <= cmd_mv[0].mv_y + chroma_offset(data_bottom[0]);
      chroma_mv_y[1] <= cmd_mv[1].mv_y + chroma_offset(data_bottom[1]);
    end
  end

  function automatic pred_weight_t plane_weights(input plane_wgt_t l0, input plane_wgt_t l1,
                                                 input logic [1:0] used);
    pred_weight_t w;
    w = '0;
    if (used[0]) begin
      w.weight_l0 = l0.weight;
      w.offset_l0 = l0.offset;
    end
    if (used[1]) begin
      w.weight_l1 = l1.weight;
      w.offset_l1 = l1.offset;
    end
    return w;
  endfunction

  always_comb begin
    pred = '0;
    pred.blk_x = cmd_x;
    pred.blk_y = cmd_y;
    pred.width = 5'd4 << cmd_size;
    pred.height = 5'd4 << cmd_size;
    for (int list = 0; list < 2; list++) begin
      if (cmd_used[list]) begin
        pred.frac_x[list] = cmd_mv[list].mv_x[1:0];
        pred.frac_y[list] = cmd_mv[list].mv_y[1:0];
        pred.chroma_frac_x[list] = cmd_mv[list].mv_x[2:0];
        pred.chroma_frac_y[list] = chroma_mv_y[list][2:0];
      end
    end
    pred.use_l0 = cmd_used[0];
    pred.use_l1 = cmd_used[1];
    pred.last_in_mb = cmd_last;
    if (explicit_mode) begin
      pred.weighted = 1'b1;
      pred.luma_log_wd = denom[mb.slot].luma;
      pred.chroma_log_wd = denom[mb.slot].chroma;
      pred.luma = plane_weights(wgt[0].luma, wgt[1].luma, cmd_used);
      pred.cb = plane_weights(wgt[0].cb, wgt[1].cb, cmd_used);
      pred.cr = plane_weights(wgt[0].cr, wgt[1].cr, cmd_used);
    end else if (implicit_mode) begin
      pred.weighted = 1'b1;
      pred.luma_log_wd = 3'd5;
      pred.chroma_log_wd = 3'd5;
      pred.luma.weight_l0 = weight_l0_implicit;
      pred.luma.weight_l1 = weight_l1_implicit;
      pred.cb.weight_l0 = weight_l0_implicit;
      pred.cb.weight_l1 = weight_l1_implicit;
      pred.cr.weight_l0 = weight_l0_implicit;
      pred.cr.weight_l1 = weight_l1_implicit;
    end
  end

  // fetch commands, list 0 luma, list 0 chroma, list 1 luma, list 1 chroma
  logic        [            1:0] fetch_step;
  logic                          fetch_list;
  logic                          fetch_chroma;
  logic        [            3:0] fetch_wanted;
  logic        [            3:0] fetch_remaining;
  logic                          fetch_final;
  mv_t                           fetch_mv;
  logic signed [       MV_W-1:0] fetch_chroma_mv_y;
  logic signed [REF_COORD_W-1:0] block_x;
  logic signed [REF_COORD_W-1:0] block_y;
  logic        [            4:0] block_size;

  assign fetch_wanted = {
    cmd_used[1] && !cfg_mono, cmd_used[1], cmd_used[0] && !cfg_mono, cmd_used[0]
  };
  assign fetch_list = fetch_step[1];
  assign fetch_chroma = fetch_step[0];
  assign fetch_mv = cmd_mv[fetch_list];
  assign fetch_chroma_mv_y = chroma_mv_y[fetch_list];
  assign block_x = REF_COORD_W'({mb.mb_x, cmd_x, 2'b00});
  assign block_y = field_mb ? REF_COORD_W'({mb.mb_y[MB_Y_W-1:1], cmd_y, 2'b00}) :
      REF_COORD_W'({mb.mb_y, cmd_y, 2'b00});
  assign block_size = 5'd4 << cmd_size;

  always_comb begin
    fetch_remaining = '0;
    for (int step = 0; step < 4; step++) begin
      fetch_remaining[step] = fetch_wanted[step] && (2'(step) > fetch_step);
    end
    fetch_final = cmd_last && (fetch_remaining == '0);
  end

  always_comb begin
    fetch = '0;
    fetch.dpb = ent[fetch_list].dpb;
    fetch.field = field_ref;
    fetch.bottom_field = field_ref && ent_bottom[fetch_list];
    fetch.last_in_mb = fetch_final;
    if (!fetch_chroma) begin
      fetch.plane = FETCH_LUMA;
      fetch.x = block_x + (fetch_mv.mv_x >>> 2) - ((fetch_mv.mv_x[1:0] != 2'd0) ? 16'sd2 : 16'sd0);
      fetch.y = block_y + (fetch_mv.mv_y >>> 2) - ((fetch_mv.mv_y[1:0] != 2'd0) ? 16'sd2 : 16'sd0);
      fetch.width = block_size + ((fetch_mv.mv_x[1:0] != 2'd0) ? 5'd5 : 5'd0);
      fetch.height = block_size + ((fetch_mv.mv_y[1:0] != 2'd0) ? 5'd5 : 5'd0);
    end else begin
      fetch.plane = FETCH_CHROMA;
      fetch.x = (block_x >>> 1) + (fetch_mv.mv_x >>> 3);
      fetch.y = (block_y >>> 1) + (fetch_chroma_mv_y >>> 3);
      fetch.width = (block_size >> 1) + ((fetch_mv.mv_x[2:0] != 3'd0) ? 5'd1 : 5'd0);
      fetch.height = (block_size >> 1) + ((fetch_chroma_mv_y[2:0] != 3'd0) ? 5'd1 : 5'd0);
    end
  end

  // first wanted step from a position
  function automatic logic [1:0] first_step(input logic [3:0] wanted, input logic [1:0] from);
    logic [1:0] step;
    step = from;
    for (int index = 3; index >= 0; index--) begin
      if (wanted[index] && (2'(index) >= from)) begin
        step = 2'(index);
      end
    end
    return step;
  endfunction

  logic [1:0] next_step;

  always_comb begin
    next_step = fetch_step;
    for (int index = 3; index >= 0; index--) begin
      if (fetch_remaining[index]) begin
        next_step = 2'(index);
      end
    end
  end

  assign pred_push = (state == ST_PRED) && pred_space;
  assign fetch_push = (state == ST_FETCH) && fetch_space;
  assign rec_push = (state == ST_RECORD) && rec_space;
  assign der_ready = (state == ST_IDLE);
  assign busy = (state != ST_IDLE);

  // state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      cmd_quad <= '0;
      cmd_sub <= '0;
      fetch_step <= '0;
      mb_error <= 1'b0;
      mb_whole <= 1'b0;
      mb_quad_same <= '0;
      mb_copy <= 1'b0;
    end else if (clear) begin
      state <= ST_IDLE;
      cmd_quad <= '0;
      cmd_sub <= '0;
      fetch_step <= '0;
      mb_error <= 1'b0;
      mb_whole <= 1'b0;
      mb_quad_same <= '0;
      mb_copy <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (der_valid) begin
            state <= der.inter ? ST_READ : (der.conceal && cfg_conceal_copy) ? ST_PRED : ST_RECORD;
            mb_copy <= der.conceal && cfg_conceal_copy;
            cmd_quad <= '0;
            cmd_sub <= '0;
            mb_whole <= whole_same;
            mb_quad_same <= quad_same;
            mb_error <= der.inter && mv_range_error;
          end
        end
        ST_READ: state <= ST_DATA;
        ST_DATA: begin
          state <= implicit_mode ? ST_POC : ST_PRED;
          if ((cmd_used[0] && !tbl_ent_l0.valid) || (cmd_used[1] && !tbl_ent_l1.valid)) begin
            mb_error <= 1'b1;
          end
        end
        ST_POC:  state <= ST_IMPLICIT;
        ST_IMPLICIT: begin
          if (dsf_out_valid) begin
            state <= ST_PRED;
          end
        end
        ST_PRED: begin
          if (pred_space) begin
            state <= ST_FETCH;
            fetch_step <= first_step(fetch_wanted, 2'd0);
          end
        end
        ST_FETCH: begin
          if (fetch_space) begin
            if (fetch_remaining != '0) begin
              fetch_step <= next_step;
            end else if (cmd_last) begin
              state <= ST_RECORD;
            end else begin
              state <= ST_READ;
              if (mb_quad_same[cmd_quad] || (cmd_sub == 2'd3)) begin
                cmd_quad <= cmd_quad + 1'b1;
                cmd_sub  <= '0;
              end else begin
                cmd_sub <= cmd_sub + 1'b1;
              end
            end
          end
        end
        ST_RECORD: begin
          if (rec_space) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign error = rec_push && mb_error;

  // The loop filter tells references apart by this value alone. Field pictures and field
  // macroblocks refer to fields, which the bottom bit separates. A frame reference keeps it
  // clear, and can equal a top field only across a mixed edge, which never compares them.
  function automatic ref_pic_t loop_filter_ref(input logic [DPB_IDX_W-1:0] dpb, input logic bottom);
    ref_pic_t identity;
    identity.dpb = dpb;
    identity.bottom = field_ref && bottom;
    return identity;
  endfunction

  // records, built while the commands go out
  always_ff @(posedge clk) begin
    if ((state == ST_IDLE) && der_valid) begin
      mb <= der;
      motion <= '0;
      store <= '0;
      store.flags <= {5'd0, cfg_field_pic, der.field || cfg_field_pic, !der.inter};
      for (int list = 0; list < 2; list++) begin
        for (int quad = 0; quad < 4; quad++) begin
          store.ref_idx[list][quad] <= (der.inter && der.used[list][quad]) ? 8'(der.ref_idx[list][quad]) :
              8'hff;
        end
        for (int blk = 0; blk < 16; blk++) begin
          store.mv[list][blk][0] <= der.inter ? der.mv[list][blk].mv_x : '0;
          store.mv[list][blk][1] <= der.inter ? der.mv[list][blk].mv_y : '0;
        end
      end
    end
    if (pred_push && !mb_copy) begin
      for (int blk = 0; blk < 16; blk++) begin
        if (cmd_size == 2'd2 || (cmd_size == 2'd1 && blk[3:2] == cmd_quad) || (4'(blk) == cmd_blk)) begin
          for (int list = 0; list < 2; list++) begin
            if (cmd_used[list]) begin
              motion.motion[blk][list] <= {
                loop_filter_ref(ent[list].dpb, ent_bottom[list]),
                mb.mv[list][blk].mv_x[13:0],
                mb.mv[list][blk].mv_y[13:0]
              };
            end
          end
          motion.valid_l0[blk] <= cmd_used[0];
          motion.valid_l1[blk] <= cmd_used[1];
        end
      end
      for (int quad = 0; quad < 4; quad++) begin
        if (cmd_size == 2'd2 || 2'(quad) == cmd_quad) begin
          for (int list = 0; list < 2; list++) begin
            if (cmd_used[list]) begin
              store.ref_pic[list][quad] <= {
                1'b1, ent[list].long_term, ent_bottom[list], ent[list].dpb
              };
            end
          end
        end
      end
    end
  end

endmodule
