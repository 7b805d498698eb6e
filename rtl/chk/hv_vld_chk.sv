// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_vld_chk
  import hv_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             cmd_eng_clear,
    input logic             vld_bsf_consume_valid,
    input logic       [5:0] vld_bsf_consume_bits,
    input logic             bsf_vld_view_valid,
    input logic             vld_itq_coef_valid,
    input logic             itq_vld_coef_ready,
    input coef_blk_t        vld_itq_coef,
    input logic             vld_itq_mb_valid,
    input logic             itq_vld_mb_ready,
    input mb_syn_t          vld_itq_mb,
    input logic             vld_nbr_syn_wr_valid,
    input logic             nbr_vld_syn_wr_ready,
    input nbr_syn_t         vld_nbr_syn_wr,
    input logic             vld_bsf_start_valid,
    input logic             bsf_vld_start_ready,
    input bsf_start_t       vld_bsf_start,

    input logic                                parse_abort,
    input logic                                parse_bank,
    input logic                                push_valid,
    input logic                                push_has_bank,
    input logic                                coef_write_start,
    input logic [          3:0]                coef_start_pending,
    input logic [          3:0][BLK_IDX_W-1:0] coef_start_blk,
    input logic                                coef_start_bank,
    input logic [          3:0]                coef_write_pending,
    input logic [          3:0]                coef_write_now,
    input logic [          3:0][BLK_IDX_W-1:0] coef_write_blk,
    input logic                                coef_write_bank,
    input logic                                coef_rd_en,
    input logic                                coef_rd_bank,
    input logic [BLK_IDX_W-1:0]                coef_rd_blk,
    input logic                                res_level_done,
    input logic [          2:0]                res_suffix_len,
    input logic [         17:0]                res_level_magnitude,
    input logic [          2:0]                res_next_suffix_len,
    input logic                                skip_pending,
    input logic                                inter_slice,
    input logic                                cavlc_consume_valid,
    input logic                                cabac_consume_valid,
    input logic                                mcu_consume_valid,
    input logic                                m2_consume_valid,
    input logic                                cabac_blk_valid,
    input logic [BLK_IDX_W-1:0]                cabac_blk_idx,
    input logic                                bank_free,
    input logic                                field_pic,
    input logic                                mbaff_pic,
    input logic                                mpeg2_pic,
    input logic                                out_push,
    input logic [          2:0]                out_count,
    input logic [          2:0]                out_written,
    input logic                                out_write_pending,
    input logic                                out_pop,
    input logic                                out_cur_valid,
    input logic [          3:0]                out_group_wr_en,
    input logic [          3:0]                out_group_rd_en
);

  // producers hold their payload until taken
  a_coef_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      vld_itq_coef_valid && !itq_vld_coef_ready |=> vld_itq_coef_valid && $stable(
      vld_itq_coef
  ));
  a_mb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      vld_itq_mb_valid && !itq_vld_mb_ready |=> vld_itq_mb_valid && $stable(
      vld_itq_mb
  ));
  a_nbr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      vld_nbr_syn_wr_valid && !nbr_vld_syn_wr_ready |=> vld_nbr_syn_wr_valid && $stable(
      vld_nbr_syn_wr
  ));
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      vld_bsf_start_valid && !bsf_vld_start_ready |=> vld_bsf_start_valid && $stable(
      vld_bsf_start
  ));

  // records and blocks are well formed
  a_coef_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_coef_valid |-> vld_itq_coef.blk < BLK_IDX_W'(NUM_COEF_BLKS));
  a_conceal_no_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && vld_itq_mb.info.kind == MB_CONCEAL |-> vld_itq_mb.coef_sent == '0);
  a_last_pic_ends_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && vld_itq_mb.info.last_in_pic |-> vld_itq_mb.info.last_in_slice);
  a_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid |-> vld_itq_mb.info.qp_y < QP_W'(52));

  // the field bit follows the picture structure outside MBAFF frames, and MPEG-2 records leave
  // it clear
  a_field_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && !mbaff_pic |-> vld_itq_mb.info.field == (field_pic && !mpeg2_pic));
  a_field_upper_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_nbr_syn_wr_valid && !mbaff_pic |-> vld_nbr_syn_wr.field == field_pic);
  a_bottom_only_mbaff :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && !mbaff_pic |-> !vld_itq_mb.info.bottom);

  // both macroblocks of an MBAFF pair are frame or field macroblocks
  logic pair_top_field;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_top_field <= 1'b0;
    end else if (vld_itq_mb_valid && itq_vld_mb_ready && !vld_itq_mb.info.bottom) begin
      pair_top_field <= vld_itq_mb.info.field;
    end
  end

  a_pair_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && mbaff_pic && vld_itq_mb.info.bottom && vld_itq_mb.info.kind != MB_CONCEAL
      |-> vld_itq_mb.info.field == pair_top_field);

  // inter syntax only in P and B records, skipped macroblocks carry no residual. MPEG-2 intra
  // records carry concealment vectors and its skipped ones a motion type, which hv_vld_m2_chk
  // covers.
  logic record_inter;
  logic record_skip;
  assign record_inter = vld_itq_mb.info.kind inside {MB_P, MB_B, MB_P_SKIP, MB_B_SKIP};
  assign record_skip  = vld_itq_mb.info.kind inside {MB_P_SKIP, MB_B_SKIP};

  a_inter_syntax_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && !record_inter && !mpeg2_pic |-> vld_itq_mb.inter == '0);
  a_skip_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_itq_mb_valid && record_skip |-> vld_itq_mb.coef_sent == '0 && vld_itq_mb.info.cbp == '0
          && (mpeg2_pic || vld_itq_mb.inter.partition == 2'd3));
  a_skip_run_inter :
  assert property (@(posedge clk) disable iff (!rst_n) skip_pending |-> inter_slice);

  // consumption only from a valid view, 1 to 32 bits
  a_consume_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_consume_valid |-> bsf_vld_view_valid && vld_bsf_consume_bits != '0
          && vld_bsf_consume_bits <= 6'd32);

  // only one macroblock layer reads the view, and CABAC blocks go to a free bank with the
  // collection writer idle
  a_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cavlc_consume_valid && cabac_consume_valid));
  a_cabac_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_blk_valid |-> bank_free && cabac_blk_idx < BLK_IDX_W'(NUM_COEF_BLKS)
          && coef_write_pending == '0 && !coef_write_start);

  // the MPEG-2 path reads the view alone and only in MPEG-2 pictures
  a_mpeg2_consumer :
  assert property (@(posedge clk) disable iff (!rst_n) m2_consume_valid |-> mpeg2_pic);
  a_mpeg2_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpeg2_pic |-> !cavlc_consume_valid && !cabac_consume_valid && !mcu_consume_valid);

  // a record can leave before its last block reaches the ram, so that write must finish in its
  // first cycle, must survive an abort of the next macroblock and must precede every read
  a_handover_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_has_bank |-> (coef_write_pending & ~coef_write_now) == '0);
  a_abort_keeps_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_abort && (coef_write_pending != '0) |-> coef_write_bank == parse_bank);

  logic [3:0] read_hits_start;
  logic [3:0] read_hits_pending;

  always_comb begin
    for (int quad = 0; quad < 4; quad++) begin
      read_hits_start[quad] = coef_write_start && coef_start_pending[quad]
          && coef_start_bank == coef_rd_bank && coef_start_blk[quad] == coef_rd_blk;
      read_hits_pending[quad] = coef_write_pending[quad] && coef_write_bank == coef_rd_bank
          && coef_write_blk[quad] == coef_rd_blk;
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_rd_en |-> (read_hits_start == '0) && (read_hits_pending == '0));

  // entry store of the output stage: four entries, a payload is read only once written, and every
  // group of macros sees the same enables
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count <= 3'd4 && out_written <= out_count);
  a_out_pop :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      out_pop |-> out_written != '0 && !out_cur_valid);
  a_out_push_written :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      out_push |=> out_write_pending);
  a_out_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_group_wr_en == {4{out_write_pending}} && out_group_rd_en == {4{out_pop}});

  // the suffix length taken from the prefix agrees with the magnitude rule of the standard
  logic [2:0] suffix_from_magnitude;

  always_comb begin
    suffix_from_magnitude = (res_suffix_len == '0) ? 3'd1 : res_suffix_len;
    if (res_level_magnitude > (18'd3 << (suffix_from_magnitude - 1'b1))
        && suffix_from_magnitude < 3'd6) begin
      suffix_from_magnitude = suffix_from_magnitude + 1'b1;
    end
  end

  a_suffix_from_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_level_done |-> res_next_suffix_len == suffix_from_magnitude);

endmodule

bind hv_vld hv_vld_chk u_hv_vld_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_eng_clear(cmd_eng_clear),
    .vld_bsf_consume_valid(vld_bsf_consume_valid),
    .vld_bsf_consume_bits(vld_bsf_consume_bits),
    .bsf_vld_view_valid(bsf_vld_view_valid),
    .vld_itq_coef_valid(vld_itq_coef_valid),
    .itq_vld_coef_ready(itq_vld_coef_ready),
    .vld_itq_coef(vld_itq_coef),
    .vld_itq_mb_valid(vld_itq_mb_valid),
    .itq_vld_mb_ready(itq_vld_mb_ready),
    .vld_itq_mb(vld_itq_mb),
    .vld_nbr_syn_wr_valid(vld_nbr_syn_wr_valid),
    .nbr_vld_syn_wr_ready(nbr_vld_syn_wr_ready),
    .vld_nbr_syn_wr(vld_nbr_syn_wr),
    .vld_bsf_start_valid(vld_bsf_start_valid),
    .bsf_vld_start_ready(bsf_vld_start_ready),
    .vld_bsf_start(vld_bsf_start),
    .parse_abort(parse_abort),
    .parse_bank(bank),
    .push_valid(push_valid),
    .push_has_bank(push_entry.has_bank),
    .coef_write_start(u_coef.start_write),
    .coef_start_pending(u_coef.start_pending),
    .coef_start_blk(u_coef.start_blk),
    .coef_start_bank(u_coef.start_bank),
    .coef_write_pending(u_coef.write_pending),
    .coef_write_now(u_coef.write_now),
    .coef_write_blk(u_coef.write_blk),
    .coef_write_bank(u_coef.write_bank),
    .coef_rd_en(u_coef.rd_en),
    .coef_rd_bank(u_coef.rd_bank),
    .coef_rd_blk(u_coef.rd_blk),
    .res_level_done       (u_res.step && !u_res.error && (u_res.state == u_res.RES_LEVEL
        && u_res.value_zeros != 5'd16 || u_res.state == u_res.RES_ESCAPE)),
    .res_suffix_len(u_res.suffix_len),
    .res_level_magnitude(u_res.u_level.level_magnitude),
    .res_next_suffix_len(u_res.next_suffix_len),
    .skip_pending(u_mb.skip_left != '0),
    .inter_slice(u_mb.inter_slice),
    .cavlc_consume_valid(cavlc_consume_valid),
    .cabac_consume_valid(cabac_consume_valid),
    .mcu_consume_valid(mcu_consume_valid),
    .m2_consume_valid(m2_consume_valid),
    .cabac_blk_valid(cabac_blk_valid),
    .cabac_blk_idx(cabac_blk.blk),
    .bank_free(bank_free),
    .field_pic(field_pic),
    .mpeg2_pic(mpeg2_pic),
    .mbaff_pic(mbaff_pic),
    .out_push(u_out.push),
    .out_count(u_out.count),
    .out_written(u_out.written),
    .out_write_pending(u_out.write_pending),
    .out_pop(u_out.pop),
    .out_cur_valid(u_out.cur_valid),
    .out_group_wr_en({
      u_out.g_group[3].ram_wr_en,
      u_out.g_group[2].ram_wr_en,
      u_out.g_group[1].ram_wr_en,
      u_out.g_group[0].ram_wr_en
    }),
    .out_group_rd_en({
      u_out.g_group[3].ram_rd_en,
      u_out.g_group[2].ram_rd_en,
      u_out.g_group[1].ram_rd_en,
      u_out.g_group[0].ram_rd_en
    })
);
/* verilator lint_on SYNCASYNCNET */
