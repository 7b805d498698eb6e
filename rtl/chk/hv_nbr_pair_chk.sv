// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_nbr_pair_chk
  import hv_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ctx_clear,
    input logic     cfg_mbaff,
    input logic     syn_wr_take,
    input logic     syn_wr_bottom,
    // only the slice number, field flag and kind_prev are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input nbr_syn_t vld_nbr_syn_wr,
    input logic     unf_wr_take,
    input logic     unf_wr_bottom,
    input nbr_unf_t ipred_nbr_unf_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     cfg_no_row,
    input logic     cfg_mpeg2,
    input logic     nbr_mvp_mot_up_valid,
    input logic     nbr_mif_rd_req_valid,
    input logic     nbr_mif_wr_req_valid,
    input logic     nbr_mif_col_rd_req_valid,
    input logic     nbr_mif_mot_wr_req_valid
);

  // both macroblocks of an mbaff pair belong to one slice and one structure
  logic [SLICE_NUM_W-1:0] syn_top_slice;
  logic                   syn_top_field;
  logic [SLICE_NUM_W-1:0] unf_top_slice;
  logic                   unf_top_field;

  always_ff @(posedge clk) begin
    if (syn_wr_take && !syn_wr_bottom) begin
      syn_top_slice <= vld_nbr_syn_wr.slice_num;
      syn_top_field <= vld_nbr_syn_wr.field;
    end
    if (unf_wr_take && !unf_wr_bottom) begin
      unf_top_slice <= ipred_nbr_unf_wr.slice_num;
      unf_top_field <= ipred_nbr_unf_wr.field;
    end
  end

  a_syn_pair :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_clear)
      syn_wr_take && cfg_mbaff && syn_wr_bottom |-> vld_nbr_syn_wr.slice_num == syn_top_slice
      && vld_nbr_syn_wr.field == syn_top_field);
  a_unf_pair :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_clear)
      unf_wr_take && cfg_mbaff && unf_wr_bottom |-> ipred_nbr_unf_wr.slice_num == unf_top_slice
      && ipred_nbr_unf_wr.field == unf_top_field);

  // jpeg and mpeg-2 pictures neither read nor write memory
  a_no_row_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_no_row |-> !nbr_mif_rd_req_valid && !nbr_mif_wr_req_valid && !nbr_mif_col_rd_req_valid
      && !nbr_mif_mot_wr_req_valid);

  // hv_mvp takes no motion bundle in mpeg-2 pictures
  a_mpeg2_no_motion :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mpeg2 |-> !nbr_mvp_mot_up_valid);

  // the producer writes kind_prev as zero, hv_nbr fills it in
  a_unf_kind_prev :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_clear)
      unf_wr_take |-> ipred_nbr_unf_wr.kind_prev == MB_I4X4);

endmodule

bind hv_nbr hv_nbr_pair_chk u_hv_nbr_pair_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctx_clear               (ctx_clear),
    .cfg_mbaff               (cfg_mbaff),
    .syn_wr_take             (syn_wr_take),
    .syn_wr_bottom           (syn_wr_bottom),
    .vld_nbr_syn_wr          (vld_nbr_syn_wr),
    .unf_wr_take             (unf_wr_take),
    .unf_wr_bottom           (unf_wr_bottom),
    .ipred_nbr_unf_wr        (ipred_nbr_unf_wr),
    .cfg_no_row              (cfg_no_row),
    .cfg_mpeg2               (cfg_mpeg2),
    .nbr_mvp_mot_up_valid    (nbr_mvp_mot_up_valid),
    .nbr_mif_rd_req_valid    (nbr_mif_rd_req_valid),
    .nbr_mif_wr_req_valid    (nbr_mif_wr_req_valid),
    .nbr_mif_col_rd_req_valid(nbr_mif_col_rd_req_valid),
    .nbr_mif_mot_wr_req_valid(nbr_mif_mot_wr_req_valid)
);
/* verilator lint_on SYNCASYNCNET */
