module hv_cabac_mb
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         slice_go,
    input cabac_slice_t slice,

    input  logic       mb_valid,
    output logic       mb_ready,
    input  cabac_nbr_t mb_nbr,

    output bin_req_t [1:0] next_req,
    input  logic           step,
    input  logic           bin_valid,
    input  logic           bin,
    input  logic     [7:0] raw,

    output logic                        job_valid,
    output res_job_t                    job,
    input  logic                        res_busy,
    input  bin_req_t [ 1:0]             res_req,
    input  logic                        res_done,
    input  logic                        res_coded,
    input  logic                        res_error,
    input  logic     [63:0][COEF_W-1:0] res_levels,

    output logic      blk_valid,
    input  logic      blk_ready,
    output coef_blk_t blk,

    output logic      rec_valid,
    input  logic      rec_ready,
    output cabac_mb_t rec,

    input  logic overrun,
    output logic mb_error,
    output logic slice_end
);

  localparam int unsigned LIMIT_W = $clog2(PARSE_MB_CYCLE_LIMIT_CABAC + 1);
  // mb_qp_delta codes 51 (+26) and above 52 (-26) are out of range
  localparam logic [5:0] QP_DELTA_HIGH = 6'd51;
  localparam logic [5:0] QP_DELTA_LOW = 6'd52;

  cabac_mb_state_t cur;
  cabac_slice_t cfg;
  logic i_slice;
  logic inter_small;
  logic [3:0] pcm_row;
  logic [5:0] qp_delta_bins;
  logic mb_take;
  logic decoded;

  assign i_slice = (cfg.slice_type == SLICE_I);

  // neighbours, above from the upper-row record and left from the previous macroblock
  cabac_side_t above;
  cabac_side_t left;
  cabac_side_t left_next;
  cabac_side_t above_in;
  logic prev_ok;
  logic prev_qp_nz;

  assign above_in = '{
          ok: mb_nbr.above_ok,
          kind: mb_nbr.above.kind,
          field: mb_nbr.above.field,
          skip: mb_nbr.above.cabac.own.skip,
          direct_16x16: mb_nbr.above.cabac.own.direct_16x16,
          ref_gt0: mb_nbr.above.cabac.own.ref_gt0,
          ref_gt1: mb_nbr.above.cabac.own.ref_gt1,
          abs_mvd: mb_nbr.above.cabac.own.abs_mvd,
          transform_8x8: mb_nbr.above.transform_8x8,
          cbp: side_cbp(mb_nbr.above.kind, mb_nbr.above.cbp),
          chroma_mode: mb_nbr.above.chroma_mode,
          luma_dc_cbf: mb_nbr.above.cabac.own.luma_dc_cbf,
          chroma_dc_cbf: mb_nbr.above.cabac.own.chroma_dc_cbf,
          luma_cbf: mb_nbr.above.cabac.own.luma_cbf,
          cb_ac_cbf: mb_nbr.above.cabac.own.cb_ac_cbf,
          cr_ac_cbf: mb_nbr.above.cabac.own.cr_ac_cbf
      };

  // MBAFF pairs: the top macroblock of the pair above, the left pair and the own top macroblock
  logic mbaff;
  logic mb_bottom;
  logic prev_skipped;
  logic pair_field;
  logic left_pair_field;
  logic field_infer;
  cabac_side_t above_top_in;
  cabac_side_t above_bottom_hold;
  cabac_side_t above_top_hold;
  logic above_field_hold;
  logic left_ok_hold;
  cabac_side_t [1:0] left_pair;
  cabac_side_t top_left;
  cabac_side_t top_above;
  cabac_side_t own_above;
  cabac_side_t [1:0] left_map;
  cabac_side_t [1:0] above_map;
  logic [1:0] field_inc;
  logic bottom_skip;
  logic bottom_left_skip;
  logic [1:0] bottom_skip_inc;

  assign mbaff = cfg.mbaff;
  assign above_top_in = '{
          ok: mb_nbr.above_ok,
          kind: mb_nbr.above.cabac.pair_top_syn.kind,
          field: mb_nbr.above.field,
          skip: mb_nbr.above.cabac.pair_top.skip,
          direct_16x16: mb_nbr.above.cabac.pair_top.direct_16x16,
          ref_gt0: mb_nbr.above.cabac.pair_top.ref_gt0,
          ref_gt1: mb_nbr.above.cabac.pair_top.ref_gt1,
          abs_mvd: mb_nbr.above.cabac.pair_top.abs_mvd,
          transform_8x8: mb_nbr.above.cabac.pair_top_syn.transform_8x8,
          cbp: side_cbp(mb_nbr.above.cabac.pair_top_syn.kind, mb_nbr.above.cabac.pair_top_syn.cbp),
          chroma_mode: mb_nbr.above.cabac.pair_top_syn.chroma_mode,
          luma_dc_cbf: mb_nbr.above.cabac.pair_top.luma_dc_cbf,
          chroma_dc_cbf: mb_nbr.above.cabac.pair_top.chroma_dc_cbf,
          luma_cbf: mb_nbr.above.cabac.pair_top.luma_cbf,
          cb_ac_cbf: mb_nbr.above.cabac.pair_top.cb_ac_cbf,
          cr_ac_cbf: mb_nbr.above.cabac.pair_top.cr_ac_cbf
      };

  // skipped pairs take the field flag of the left pair, else of the pair above, else frame
  assign field_infer = left_ok_hold ? left_pair_field : (above_bottom_hold.ok && above_field_hold);
  assign field_inc = {above_bottom_hold.ok && above_field_hold, left_ok_hold && left_pair_field};

  // neighbours of the bottom macroblock while the top one, skipped, holds the inferred field flag
  assign bottom_left_skip = (cur.field == left_pair_field) ? left_pair[1].skip : left_pair[0].skip;
  assign bottom_skip_inc = {
    cur.field && above_bottom_hold.ok && !above_bottom_hold.skip, left_ok_hold && !bottom_left_skip
  };

  // the neighbours A and B of clause 6.4.12.2 for a frame (0) or field (1) macroblock
  always_comb begin
    for (int f = 0; f < 2; f++) begin
      left_map[f] = left_pair[mb_bottom];
      if (1'(f) != left_pair_field) begin
        left_map[f] = left_pair[0];
        for (int row = 0; row < 4; row++) begin
          if (f == 0) begin
            left_map[f].luma_cbf[row]   = left_pair[0].luma_cbf[{mb_bottom, 1'(row/2)}];
            left_map[f].abs_mvd[0][row] = left_pair[0].abs_mvd[0][{mb_bottom, 1'(row/2)}];
            left_map[f].abs_mvd[1][row] = left_pair[0].abs_mvd[1][{mb_bottom, 1'(row/2)}];
          end else begin
            left_map[f].luma_cbf[row]   = left_pair[row/2].luma_cbf[{1'(row%2), 1'b0}];
            left_map[f].abs_mvd[0][row] = left_pair[row/2].abs_mvd[0][{1'(row%2), 1'b0}];
            left_map[f].abs_mvd[1][row] = left_pair[row/2].abs_mvd[1][{1'(row%2), 1'b0}];
          end
        end
        for (int row = 0; row < 2; row++) begin
          if (f == 0) begin
            left_map[f].cb_ac_cbf[row] = left_pair[0].cb_ac_cbf[mb_bottom];
            left_map[f].cr_ac_cbf[row] = left_pair[0].cr_ac_cbf[mb_bottom];
            left_map[f].cbp[row*2+1] = left_pair[0].cbp[{1'b0, mb_bottom, 1'b1}];
            left_map[f].ref_gt0[0][row] = left_pair[0].ref_gt0[0][mb_bottom];
            left_map[f].ref_gt0[1][row] = left_pair[0].ref_gt0[1][mb_bottom];
            left_map[f].ref_gt1[0][row] = left_pair[0].ref_gt1[0][mb_bottom];
            left_map[f].ref_gt1[1][row] = left_pair[0].ref_gt1[1][mb_bottom];
          end else begin
            left_map[f].cb_ac_cbf[row] = left_pair[row].cb_ac_cbf[0];
            left_map[f].cr_ac_cbf[row] = left_pair[row].cr_ac_cbf[0];
            left_map[f].cbp[row*2+1] = left_pair[row].cbp[1];
            left_map[f].ref_gt0[0][row] = left_pair[row].ref_gt0[0][0];
            left_map[f].ref_gt0[1][row] = left_pair[row].ref_gt0[1][0];
            left_map[f].ref_gt1[0][row] = left_pair[row].ref_gt1[0][0];
            left_map[f].ref_gt1[1][row] = left_pair[row].ref_gt1[1][0];
          end
        end
      end
      left_map[f].ok = left_ok_hold;
    end
    above_map[0] = mb_bottom ? top_above : above_bottom_hold;
    above_map[1] = (!mb_bottom && above_field_hold) ? above_top_hold : above_bottom_hold;
  end

  function automatic logic inter_kind(input mb_kind_e kind);
    return (kind == MB_P) || (kind == MB_B);
  endfunction

  function automatic logic skip_kind(input mb_kind_e kind);
    return (kind == MB_P_SKIP) || (kind == MB_B_SKIP);
  endfunction

  mb_kind_e skip_type;
  assign skip_type = (cfg.slice_type == SLICE_B) ? MB_B_SKIP : MB_P_SKIP;

  // after the prediction modes
  function automatic cabac_mb_state_e after_modes();
    return cfg.mono ? MB_ST_CBP_LUMA : MB_ST_CHROMA_MODE;
  endfunction

  // after the macroblock prediction, where a zero pattern skips mb_qp_delta
  function automatic cabac_mb_state_t after_cbp(input cabac_mb_state_t s);
    cabac_mb_state_t n;
    n = s;
    n.index = '0;
    if ({s.cbp_chroma, s.cbp_luma} == '0) begin
      n.state = MB_ST_END;
    end else if (inter_kind(
            s.kind
        ) && s.cbp_luma != '0 && cfg.transform_8x8_mode && !inter_small) begin
      n.state = MB_ST_TRANSFORM;
    end else begin
      n.state = MB_ST_QP_DELTA;
    end
    return n;
  endfunction

  // state after the bin in flight decodes as b
  function automatic cabac_mb_state_t advance(input cabac_mb_state_t s, input logic b,
                                              input logic res_finish, input logic out_finish,
                                              input logic inter_take, input logic inter_finish);
    cabac_mb_state_t n;
    logic last_mode;
    logic pb_intra;
    logic [4:0] pb_code;
    n = s;
    last_mode = (s.index == (s.transform_8x8 ? 6'd3 : 6'd15));
    unique case (s.state)
      MB_ST_SLICE_ALIGN: begin
        if (decoded) begin
          n.syntax_error = b;
          n.state = MB_ST_SLICE_INIT;
        end
      end
      MB_ST_SLICE_INIT: if (decoded) n.state = MB_ST_MB_WAIT;
      MB_ST_MB_START: begin
        n = '0;
        n.state = i_slice ? MB_ST_TYPE : MB_ST_SKIP;
        n.kind = MB_I4X4;
        if (mbaff) begin
          n.field = mb_bottom ? pair_field : field_infer;
          n.state = (i_slice && !mb_bottom) ? MB_ST_FIELD : MB_ST_FIELD_SET;
        end
      end
      MB_ST_FIELD: begin
        if (decoded) begin
          n.field = b;
          n.field_seen = 1'b1;
          n.state = skip_kind(s.kind) ? MB_ST_END : MB_ST_FIELD_SET;
        end
      end
      MB_ST_FIELD_SET: begin
        if (i_slice) begin
          n.state = MB_ST_TYPE;
        end else if (mb_bottom && prev_skipped) begin
          if (bottom_skip) n.kind = skip_type;
          n.state = bottom_skip ? MB_ST_END : MB_ST_PB_TYPE;
        end else begin
          n.state = s.field_seen ? MB_ST_PB_TYPE : MB_ST_SKIP;
        end
      end
      MB_ST_SKIP: begin
        if (decoded) begin
          if (b) begin
            n.kind  = skip_type;
            n.state = (mbaff && !mb_bottom) ? MB_ST_PAIR_SKIP : MB_ST_END;
          end else if (mbaff && !mb_bottom) begin
            n.state = MB_ST_FIELD;
          end else begin
            n.state = MB_ST_PB_TYPE;
          end
        end
      end
      // a skipped top macroblock reads the bottom skip flag and then the field flag of the pair
      MB_ST_PAIR_SKIP: if (decoded) n.state = b ? MB_ST_END : MB_ST_FIELD;
      MB_ST_PB_TYPE: begin
        if (decoded) begin
          n.index = s.index + 1'b1;
          n.bits  = {s.bits[2:0], b};
          if (pb_type_done(cfg.slice_type, s.index[2:0], s.bits, b, pb_intra, pb_code)) begin
            n.index = '0;
            n.type_code = pb_code;
            if (pb_intra) begin
              n.state = MB_ST_TYPE;
            end else begin
              n.kind  = (cfg.slice_type == SLICE_B) ? MB_B : MB_P;
              n.state = MB_ST_INTER;
            end
          end
        end
      end
      MB_ST_INTER: if (inter_take) n.state = MB_ST_INTER_WAIT;
      MB_ST_INTER_WAIT: begin
        if (inter_finish) begin
          n.index = '0;
          n.state = MB_ST_CBP_LUMA;
        end
      end
      MB_ST_TYPE: begin
        if (decoded) begin
          if (b) begin
            n.state = MB_ST_TYPE_PCM;
          end else begin
            n.state = cfg.transform_8x8_mode ? MB_ST_TRANSFORM : MB_ST_PREV_MODE;
          end
        end
      end
      MB_ST_TYPE_PCM: begin
        if (decoded) begin
          if (b) begin
            n.kind  = MB_IPCM;
            n.state = MB_ST_PCM_ALIGN;
          end else begin
            n.kind  = MB_I16X16;
            n.state = MB_ST_TYPE_LUMA;
          end
        end
      end
      MB_ST_TYPE_LUMA: begin
        if (decoded) begin
          n.cbp_luma = {4{b}};
          n.state = MB_ST_TYPE_CHROMA;
        end
      end
      MB_ST_TYPE_CHROMA: begin
        if (decoded) begin
          n.cbp_chroma = {1'b0, b};
          n.state = b ? MB_ST_TYPE_CHROMA_TWO : MB_ST_TYPE_PRED_HIGH;
        end
      end
      MB_ST_TYPE_CHROMA_TWO: begin
        if (decoded) begin
          n.cbp_chroma = b ? 2'd2 : 2'd1;
          n.state = MB_ST_TYPE_PRED_HIGH;
        end
      end
      MB_ST_TYPE_PRED_HIGH: begin
        if (decoded) begin
          n.i16_mode[1] = b;
          n.state = MB_ST_TYPE_PRED_LOW;
        end
      end
      MB_ST_TYPE_PRED_LOW: begin
        if (decoded) begin
          n.i16_mode[0] = b;
          n.index = '0;
          n.state = cfg.mono ? MB_ST_QP_DELTA : MB_ST_CHROMA_MODE;
        end
      end
      MB_ST_TRANSFORM: begin
        if (decoded && inter_kind(s.kind)) begin
          n.transform_8x8 = b;
          n.state = MB_ST_QP_DELTA;
        end else if (decoded) begin
          n.transform_8x8 = b;
          n.kind = b ? MB_I8X8 : MB_I4X4;
          n.state = MB_ST_PREV_MODE;
        end
      end
      MB_ST_PREV_MODE: begin
        if (decoded) begin
          n.prev_flag[s.index[3:0]] = b;
          n.sub = '0;
          if (!b) begin
            n.state = MB_ST_REM_MODE;
          end else if (last_mode) begin
            n.index = '0;
            n.state = after_modes();
          end else begin
            n.index = s.index + 1'b1;
          end
        end
      end
      MB_ST_REM_MODE: begin
        if (decoded) begin
          n.rem_mode[s.index[3:0]][s.sub] = b;
          n.sub = s.sub + 1'b1;
          if (s.sub == 2'd2) begin
            if (last_mode) begin
              n.index = '0;
              n.state = after_modes();
            end else begin
              n.index = s.index + 1'b1;
              n.state = MB_ST_PREV_MODE;
            end
          end
        end
      end
      MB_ST_CHROMA_MODE: begin
        if (decoded) begin
          if (!b || s.index == 6'd2) begin
            n.chroma_mode = 2'(s.index) + 2'(b);
            n.index = '0;
            if (s.kind == MB_I16X16) begin
              n.state = MB_ST_QP_DELTA;
            end else begin
              n.state = MB_ST_CBP_LUMA;
            end
          end else begin
            n.index = s.index + 1'b1;
          end
        end
      end
      MB_ST_CBP_LUMA: begin
        if (decoded) begin
          n.cbp_luma[s.index[1:0]] = b;
          n.index = s.index + 1'b1;
          if (s.index == 6'd3) begin
            n.index = '0;
            n.state = MB_ST_CBP_CHROMA;
            if (cfg.mono) begin
              n = after_cbp(n);
            end
          end
        end
      end
      MB_ST_CBP_CHROMA: begin
        if (decoded) begin
          if (s.index == '0 && !b) begin
            n.cbp_chroma = 2'd0;
            n = after_cbp(n);
          end else if (s.index == '0) begin
            n.index = 6'd1;
          end else begin
            n.cbp_chroma = b ? 2'd2 : 2'd1;
            n = after_cbp(n);
          end
        end
      end
      MB_ST_QP_DELTA: begin
        if (decoded) begin
          n.index = s.index + 1'b1;
          if (!b) begin
            n.state = MB_ST_RESIDUAL;
            n.syntax_error = (s.index == QP_DELTA_HIGH);
          end else if (s.index == QP_DELTA_LOW) begin
            n.syntax_error = 1'b1;
          end
        end
      end
      MB_ST_RESIDUAL: begin
        if (res_finish) n.state = MB_ST_END;
        else if (job_valid) n.state = MB_ST_RES_WAIT;
      end
      MB_ST_RES_WAIT: if (res_finish) n.state = MB_ST_RES_OUT;
      MB_ST_RES_OUT: if (out_finish) n.state = MB_ST_RESIDUAL;
      // libx264 sets one of these bits, so their values are not checked
      MB_ST_PCM_ALIGN: begin
        if (decoded) begin
          n.index = '0;
          n.sub   = '0;
          n.state = MB_ST_PCM;
        end
      end
      // PCM samples come in plane raster order, a strip of four rows makes whole 4x4 blocks
      MB_ST_PCM: begin
        if (decoded) begin
          n.index = s.index + 1'b1;
          if (s.index == ((s.sub == 2'd0) ? 6'd63 : 6'd31)) begin
            n.index = '0;
            n.state = MB_ST_PCM_OUT;
          end
        end
      end
      MB_ST_PCM_OUT: begin
        if (out_finish) begin
          n.state = MB_ST_PCM;
          if (pcm_row == ((s.sub == 2'd0) ? 4'd12 : 4'd4)) begin
            n.sub = s.sub + 1'b1;
            if (s.sub == (cfg.mono ? 2'd0 : 2'd2)) n.state = MB_ST_PCM_INIT;
          end
        end
      end
      MB_ST_PCM_INIT: if (decoded) n.state = MB_ST_END;
      // end_of_slice_flag follows the bottom macroblock of an MBAFF pair only
      MB_ST_END: begin
        if (mbaff && !mb_bottom) begin
          n.end_of_slice = 1'b0;
          n.state = MB_ST_RECORD;
        end else if (decoded) begin
          n.end_of_slice = b;
          n.state = MB_ST_RECORD;
        end
      end
      default: begin
      end
    endcase
    return n;
  endfunction

  // residual blocks and block output
  logic res_finish;
  logic out_finish;
  logic [NUM_COEF_BLKS-1:0] cbf;
  logic [NUM_COEF_BLKS-1:0] sent;

  hv_cabac_blk u_blk (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear || mb_error),
      .mb_start     (mb_take),
      .load         (cur.state == MB_ST_QP_DELTA && decoded && !bin),
      .kind         (cur.kind),
      .transform_8x8(cur.transform_8x8),
      .cbp_luma     (cur.cbp_luma),
      .cbp_chroma   (cur.cbp_chroma),
      .mono         (cfg.mono),
      .field        (cfg.field || cur.field),
      .left         (left),
      .above        (above),
      .residual     (cur.state == MB_ST_RESIDUAL),
      .res_wait     (cur.state == MB_ST_RES_WAIT),
      .res_out      (cur.state == MB_ST_RES_OUT),
      .pcm_out      (cur.state == MB_ST_PCM_OUT),
      .pcm_write    (cur.state == MB_ST_PCM && decoded),
      .pcm_plane    (cur.sub),
      .pcm_index    (cur.index),
      .raw          (raw),
      .step         (step),
      .job_valid    (job_valid),
      .job          (job),
      .res_busy     (res_busy),
      .res_done     (res_done),
      .res_coded    (res_coded),
      .res_levels   (res_levels),
      .res_finish   (res_finish),
      .out_finish   (out_finish),
      .pcm_row      (pcm_row),
      .blk_valid    (blk_valid),
      .blk_ready    (blk_ready),
      .blk          (blk),
      .cbf          (cbf),
      .sent         (sent)
  );

  // motion syntax after mb_type
  logic inter_take;
  logic inter_busy;
  logic inter_done;
  logic inter_finish;
  logic inter_error;
  bin_req_t [1:0] inter_req;
  mb_inter_syn_t inter_syn;
  logic [1:0][3:0] inter_ref_gt0;
  logic [1:0][3:0] inter_ref_gt1;
  logic [1:0][15:0][1:0][MVD_SAT_W-1:0] inter_abs_mvd;
  inter_job_t inter_job;

  // a field macroblock of an MBAFF frame indexes the fields of the lists
  logic [1:0][4:0] field_num_ref_minus1;
  assign field_num_ref_minus1 = {
    {cfg.num_ref_minus1[1][3:0], 1'b1}, {cfg.num_ref_minus1[0][3:0], 1'b1}
  };

  assign inter_job = '{
          b_slice: cfg.slice_type == SLICE_B,
          type_code: cur.type_code,
          num_ref_minus1: cur.field ? field_num_ref_minus1 : cfg.num_ref_minus1,
          direct_8x8_inference: cfg.direct_8x8_inference
      };
  assign inter_take = (cur.state == MB_ST_INTER) && !inter_busy && step;
  assign inter_finish = (cur.state == MB_ST_INTER_WAIT) && inter_done;

  hv_cabac_inter u_inter (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || mb_error),
      .mb_clear   (cur.state == MB_ST_MB_START),
      .job_valid  (inter_take),
      .job        (inter_job),
      .busy       (inter_busy),
      .left       (left),
      .above      (above),
      .mbaff      (mbaff),
      .field      (cur.field),
      .next_req   (inter_req),
      .step       (step),
      .bin_valid  (bin_valid),
      .bin        (bin),
      .done       (inter_done),
      .error      (inter_error),
      .small_parts(inter_small),
      .syn        (inter_syn),
      .ref_gt0    (inter_ref_gt0),
      .ref_gt1    (inter_ref_gt1),
      .abs_mvd    (inter_abs_mvd)
  );

  // the engine is driven by the residual or motion decoder while it owns the bins
  cabac_mb_state_t [1:0] succ;
  bin_req_t [1:0] mb_req;
  cabac_mb_state_t nxt;

  assign mb_ready = (cur.state == MB_ST_MB_WAIT);
  assign mb_take  = (cur.state == MB_ST_MB_WAIT) && mb_valid;
  assign decoded  = step && bin_valid && !res_busy && !inter_busy;

  hv_cabac_mb_ctx u_mb_ctx (
      .slice_type     (cfg.slice_type),
      .left           (left),
      .above          (above),
      .prev_ok        (prev_ok),
      .prev_qp_nz     (prev_qp_nz),
      .field_inc      (field_inc),
      .bottom_skip_inc(bottom_skip_inc),
      .pair_top       (mbaff && !mb_bottom),
      .succ           (succ),
      .next_req       (mb_req)
  );

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      succ[b] = advance(cur, 1'(b), res_finish, out_finish, inter_take, inter_finish);
    end
    nxt = bin ? succ[1] : succ[0];

    // The handshakes of the client move between states that issue no bin, so they are applied
    // here and kept out of the request path that reaches the engine.
    if (mb_take) nxt.state = MB_ST_MB_START;
    if (rec_valid && rec_ready) nxt.state = cur.end_of_slice ? MB_ST_IDLE : MB_ST_MB_WAIT;
  end

  always_comb begin
    if (res_busy || job_valid) begin
      next_req = res_req;
    end else if (inter_busy || inter_take) begin
      next_req = inter_req;
    end else begin
      next_req = mb_req;
    end
  end

  // record of the macroblock once its blocks have left
  logic [QP_W-1:0] qp;
  logic [QP_W-1:0] qp_next;
  logic signed [7:0] qp_delta;
  logic signed [7:0] qp_sum;
  logic [LIMIT_W-1:0] mb_cycles;

  assign rec_valid = (cur.state == MB_ST_RECORD) && !blk_valid;
  assign slice_end = rec_valid && rec_ready && cur.end_of_slice;

  // mb_qp_delta from its unary code k, (-1)^(k+1) * Ceil(k / 2)
  assign qp_delta = cur.index[0] ? 8'(({2'b00, cur.index} + 8'd1) >> 1) : -8'({2'b00, cur.index} >> 1);
  assign qp_sum = $signed({2'b00, qp}) + qp_delta;
  always_comb begin
    if (qp_sum < 0) begin
      qp_next = QP_W'(qp_sum + 8'sd52);
    end else if (qp_sum >= 8'sd52) begin
      qp_next = QP_W'(qp_sum - 8'sd52);
    end else begin
      qp_next = QP_W'(qp_sum);
    end
  end

  hv_cabac_rec u_rec (
      .kind         (cur.kind),
      .transform_8x8(cur.transform_8x8),
      .i16_mode     (cur.i16_mode),
      .prev_flag    (cur.prev_flag),
      .rem_mode     (cur.rem_mode),
      .chroma_mode  (cur.chroma_mode),
      .cbp_luma     (cur.cbp_luma),
      .cbp_chroma   (cur.cbp_chroma),
      .end_of_slice (cur.end_of_slice),
      .qp           (qp),
      .cbf          (cbf),
      .sent         (sent),
      .direct_16x16 (cur.kind == MB_B && cur.type_code == '0),
      .field        (cur.field),
      .inter_syn    (inter_syn),
      .ref_gt0      (inter_ref_gt0),
      .ref_gt1      (inter_ref_gt1),
      .abs_mvd      (inter_abs_mvd),
      .rec          (rec),
      .left_next    (left_next)
  );

  // the finished top macroblock as the upper neighbour of a frame bottom macroblock
  assign own_above = '{
          ok: 1'b1,
          kind: cur.kind,
          field: cur.field,
          skip: rec.nbr.skip,
          direct_16x16: rec.nbr.direct_16x16,
          ref_gt0: rec.nbr.ref_gt0,
          ref_gt1: rec.nbr.ref_gt1,
          abs_mvd: rec.nbr.abs_mvd,
          transform_8x8: cur.transform_8x8,
          cbp: side_cbp(cur.kind, rec.cbp),
          chroma_mode: cur.chroma_mode,
          luma_dc_cbf: rec.nbr.luma_dc_cbf,
          chroma_dc_cbf: rec.nbr.chroma_dc_cbf,
          luma_cbf: rec.nbr.luma_cbf,
          cb_ac_cbf: rec.nbr.cb_ac_cbf,
          cr_ac_cbf: rec.nbr.cr_ac_cbf
      };

  // errors end the slice
  logic res_fail;
  assign res_fail = res_error || inter_error;
  assign mb_error = (cur.state != MB_ST_IDLE) && (cur.syntax_error || overrun || res_fail
      || mb_cycles >= LIMIT_W'(PARSE_MB_CYCLE_LIMIT_CABAC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= '0;
      cfg <= '0;
      above <= '0;
      left <= '0;
      prev_ok <= 1'b0;
      prev_qp_nz <= 1'b0;
      qp <= '0;
      mb_cycles <= '0;
    end else if (clear || mb_error) begin
      cur <= '0;
      mb_cycles <= '0;
    end else begin
      if (slice_go) begin
        cfg <= slice;
        qp <= slice.slice_qp;
        left <= '0;
        prev_qp_nz <= 1'b0;
        cur <= '0;
        cur.state <= MB_ST_SLICE_ALIGN;
      end else if (step) begin
        cur <= nxt;
      end

      if (cur.state == MB_ST_MB_WAIT && mb_valid) begin
        above <= above_in;
        left.ok <= mb_nbr.left_ok;
        prev_ok <= mb_nbr.prev_ok;
        mb_cycles <= '0;
      end else if (!(cur.state inside {MB_ST_IDLE, MB_ST_SLICE_ALIGN, MB_ST_SLICE_INIT, MB_ST_MB_WAIT, MB_ST_RECORD})
          && mb_cycles < LIMIT_W'(PARSE_MB_CYCLE_LIMIT_CABAC)) begin
        mb_cycles <= mb_cycles + 1'b1;
      end

      if (cur.state == MB_ST_QP_DELTA && decoded && !bin) begin
        qp <= qp_next;
      end

      // an MBAFF macroblock takes its neighbours once its field flag is known
      if (mbaff && nxt.state == MB_ST_FIELD_SET && cur.state != MB_ST_FIELD_SET && step) begin
        left  <= left_map[nxt.field];
        above <= above_map[nxt.field];
      end

      // neighbours for the next macroblock, the previous one in decoding order also in MBAFF pairs
      if (rec_valid && rec_ready) begin
        if (!mbaff) left <= left_next;
        prev_qp_nz <= (cur.kind != MB_IPCM) && (rec.cbp != '0 || cur.kind == MB_I16X16)
            && (qp_delta_bins != 6'd1);
      end
    end
  end

  // MBAFF pair state, the bundle copies are taken with the macroblock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_bottom <= 1'b0;
      prev_skipped <= 1'b0;
      bottom_skip <= 1'b0;
      pair_field <= 1'b0;
      left_pair_field <= 1'b0;
      above_bottom_hold <= '0;
      above_top_hold <= '0;
      above_field_hold <= 1'b0;
      left_ok_hold <= 1'b0;
      left_pair <= '0;
      top_left <= '0;
      top_above <= '0;
    end else if (clear) begin
      prev_skipped <= 1'b0;
    end else begin
      if (cur.state == MB_ST_MB_WAIT && mb_valid) begin
        mb_bottom <= mb_nbr.bottom;
        above_bottom_hold <= above_in;
        above_top_hold <= above_top_in;
        above_field_hold <= mb_nbr.above.field;
        left_ok_hold <= mb_nbr.left_ok;
      end
      if (cur.state == MB_ST_PAIR_SKIP && decoded) begin
        bottom_skip <= bin;
      end
      if (rec_valid && rec_ready && mbaff) begin
        prev_skipped <= skip_kind(cur.kind);
        pair_field   <= cur.field;
        if (mb_bottom) begin
          left_pair[0] <= top_left;
          left_pair[1] <= left_next;
          left_pair_field <= cur.field;
        end else begin
          top_left  <= left_next;
          top_above <= own_above;
        end
      end
    end
  end

  // number of mb_qp_delta bins of the current macroblock, one means a delta of zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_delta_bins <= '0;
    end else if (cur.state == MB_ST_MB_START) begin
      qp_delta_bins <= '0;
    end else if (cur.state == MB_ST_QP_DELTA && decoded) begin
      qp_delta_bins <= cur.index + 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{cfg.cabac_init_idc, cfg.slice_qp, cfg.mbaff};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
