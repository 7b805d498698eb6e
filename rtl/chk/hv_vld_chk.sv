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
    input bsf_start_t       vld_bsf_start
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

  // consumption only from a valid view, 1 to 32 bits
  a_consume_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_consume_valid |-> bsf_vld_view_valid && vld_bsf_consume_bits != '0
          && vld_bsf_consume_bits <= 6'd32);

endmodule

bind hv_vld hv_vld_chk u_hv_vld_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_eng_clear        (cmd_eng_clear),
    .vld_bsf_consume_valid(vld_bsf_consume_valid),
    .vld_bsf_consume_bits (vld_bsf_consume_bits),
    .bsf_vld_view_valid   (bsf_vld_view_valid),
    .vld_itq_coef_valid   (vld_itq_coef_valid),
    .itq_vld_coef_ready   (itq_vld_coef_ready),
    .vld_itq_coef         (vld_itq_coef),
    .vld_itq_mb_valid     (vld_itq_mb_valid),
    .itq_vld_mb_ready     (itq_vld_mb_ready),
    .vld_itq_mb           (vld_itq_mb),
    .vld_nbr_syn_wr_valid (vld_nbr_syn_wr_valid),
    .nbr_vld_syn_wr_ready (nbr_vld_syn_wr_ready),
    .vld_nbr_syn_wr       (vld_nbr_syn_wr),
    .vld_bsf_start_valid  (vld_bsf_start_valid),
    .bsf_vld_start_ready  (bsf_vld_start_ready),
    .vld_bsf_start        (vld_bsf_start)
);
/* verilator lint_on SYNCASYNCNET */
