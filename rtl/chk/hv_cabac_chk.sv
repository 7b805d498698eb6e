// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_cabac_chk
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_eng_clear,

    input logic            cabac_bsf_consume_valid,
    input logic      [5:0] cabac_bsf_consume_bits,
    input logic            bsf_cabac_view_valid,
    input logic            cabac_coef_valid,
    input logic            coef_cabac_ready,
    input coef_blk_t       cabac_coef,
    input logic            cabac_mb_valid,
    input logic            mb_cabac_ready,
    input cabac_mb_t       cabac_mb,

    input logic                    engine_step,
    input bin_kind_e               engine_kind,
    input logic      [  CTX_W-1:0] engine_ctx,
    input logic      [RANGE_W-1:0] engine_range,
    input logic                    bits_used_valid,
    input logic      [ USED_W-1:0] bits_used,
    input logic                    ctx_wr_valid,
    input logic                    ctx_init_busy,
    input logic                    slice_idle,
    input logic                    job_valid,
    input logic                    res_busy,
    input logic                    inter_job_valid,
    input logic                    inter_busy,
    input logic                    inter_done,
    input logic                    mbaff,
    input logic                    mb_bottom,
    input logic                    pair_field,
    input logic                    pcm_record,
    input logic      [        5:0] left_cbp,
    input logic      [       10:0] left_cbf
);

  // producers hold their payload until taken
  a_coef_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      cabac_coef_valid && !coef_cabac_ready |=> cabac_coef_valid && $stable(
      cabac_coef
  ));
  a_mb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      cabac_mb_valid && !mb_cabac_ready |=> cabac_mb_valid && $stable(
      cabac_mb
  ));

  // refills take whole views of at most 32 bits
  a_consume_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_bsf_consume_valid |-> bsf_cabac_view_valid && cabac_bsf_consume_bits != '0
      && cabac_bsf_consume_bits <= 6'd32);

  // the range stays renormalised and a bin never takes more than the initialisation reads
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) engine_range >= RANGE_W'(256));
  a_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_used_valid |-> bits_used <= USED_W'(RANGE_W));

  // decisions name a context of 4:2:0 coding
  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_kind == BIN_DECISION |-> engine_ctx < CTX_W'(460));

  // no bin is decoded while the contexts are being initialised
  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_init_busy |-> !ctx_wr_valid);

  // no decision reads a context while the initialisation writes them
  a_init_no_decision :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ctx_init_busy |=> engine_kind != BIN_DECISION);

  // the contexts are initialised only for a slice that was taken
  a_init_for_slice :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ctx_init_busy |-> !slice_idle);

  // a residual job starts only on an idle decoder and in a cycle the engine moves
  a_job_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !res_busy && engine_step);

  // the motion decoder takes a job the same way and never shares the engine with the residual one
  a_inter_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_job_valid |-> !inter_busy && !res_busy && engine_step);
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(inter_busy && res_busy));
  a_inter_done :
  assert property (@(posedge clk) disable iff (!rst_n) inter_done |-> !inter_busy);

  // MBAFF pairs: only a bottom macroblock ends a slice, both macroblocks carry one field flag, and
  // only MBAFF records carry the field bit
  a_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_mb_valid && mbaff && !mb_bottom |-> !cabac_mb.end_of_slice);
  a_pair_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_mb_valid && mbaff && mb_bottom |-> cabac_mb.field == pair_field);
  a_field_mbaff :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_mb_valid && !mbaff |-> !cabac_mb.field);

  // An I_PCM macroblock must leave a left record whose pattern and coded_block_flag bits read as
  // coded, because the contexts of a left pair merged by rows do not test the kind.
  a_pcm_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      cabac_mb_valid && pcm_record |-> left_cbp == 6'b10_1111 && &left_cbf);

endmodule

bind hv_cabac hv_cabac_chk u_hv_cabac_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_eng_clear          (cmd_eng_clear),
    .cabac_bsf_consume_valid(cabac_bsf_consume_valid),
    .cabac_bsf_consume_bits (cabac_bsf_consume_bits),
    .bsf_cabac_view_valid   (bsf_cabac_view_valid),
    .cabac_coef_valid       (cabac_coef_valid),
    .coef_cabac_ready       (coef_cabac_ready),
    .cabac_coef             (cabac_coef),
    .cabac_mb_valid         (cabac_mb_valid),
    .mb_cabac_ready         (mb_cabac_ready),
    .cabac_mb               (cabac_mb),
    .engine_step            (step),
    .engine_kind            (u_engine.cur.kind),
    .engine_ctx             (u_engine.cur.ctx_idx),
    .engine_range           (u_engine.range),
    .bits_used_valid        (bits_used_valid),
    .bits_used              (bits_used),
    .ctx_wr_valid           (ctx_wr_valid),
    .ctx_init_busy          (init_busy),
    .slice_idle             (state == ST_IDLE),
    .job_valid              (job_valid),
    .res_busy               (res_busy),
    .inter_job_valid        (u_mb.inter_take),
    .inter_busy             (u_mb.inter_busy),
    .inter_done             (u_mb.inter_done),
    .mbaff                  (u_mb.mbaff),
    .mb_bottom              (u_mb.mb_bottom),
    .pair_field             (u_mb.pair_field),
    .pcm_record             (u_mb.cur.kind == MB_IPCM),
    .left_cbp               (u_mb.left_next.cbp),
    .left_cbf               ({u_mb.left_next.luma_dc_cbf, u_mb.left_next.chroma_dc_cbf,
                              u_mb.left_next.luma_cbf, u_mb.left_next.cb_ac_cbf,
                              u_mb.left_next.cr_ac_cbf})
);
/* verilator lint_on SYNCASYNCNET */
