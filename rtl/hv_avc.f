-GAVC_BUILD=1
pkg/hv_pkg.sv
pkg/hv_mb_type_pkg.sv
cmd/hv_cmd_pkg.sv
ipred/hv_ipred_pkg.sv
itq/hv_itq_pkg.sv
itq/hv_itq_mq_pkg.sv
vld/hv_vld_pkg.sv
vld/hv_vld_jpeg_pkg.sv
vld/hv_vld_m2_pkg.sv
bsf/hv_bsf_pkg.sv
cabac/hv_cabac_tbl_pkg.sv
cabac/hv_cabac_pkg.sv
common/hv_fifo.sv
common/hv_ram_1r1w.sv
common/hv_ram_sp.sv
common/hv_rst_sync.sv
bsf/hv_bsf.sv
bsf/hv_bsf_fetch.sv
bsf/hv_bsf_unstuff.sv
bsf/hv_bsf_scan.sv
bsf/hv_bsf_window.sv
vld/hv_vld.sv
vld/hv_vld_bits.sv
vld/hv_vld_coef.sv
vld/hv_vld_coeff_token.sv
vld/hv_vld_ctx.sv
vld/hv_vld_cbp.sv
vld/hv_vld_inter.sv
vld/hv_vld_pred.sv
vld/hv_vld_blocks.sv
vld/hv_vld_mb.sv
vld/hv_vld_out.sv
vld/hv_vld_rec.sv
vld/hv_vld_level.sv
vld/hv_vld_runs.sv
vld/hv_vld_res.sv
vld/hv_vld_slice.sv
vld/hv_vld_run_before.sv
vld/hv_vld_total_zeros.sv
vld/hv_vld_cabac.sv
vld/hv_vld_jpeg_tbl.sv
vld/hv_vld_jpeg.sv
vld/hv_vld_mcu_out.sv
vld/hv_vld_mcu.sv
vld/hv_vld_m2_tab.sv
vld/hv_vld_m2_blk.sv
vld/hv_vld_m2_out.sv
vld/hv_vld_m2.sv
cabac/hv_cabac_bits.sv
cabac/hv_cabac_ctx.sv
cabac/hv_cabac_engine.sv
cabac/hv_cabac_res.sv
cabac/hv_cabac_inter_type.sv
cabac/hv_cabac_inter.sv
cabac/hv_cabac_rec.sv
cabac/hv_cabac_blk.sv
cabac/hv_cabac_mb_ctx.sv
cabac/hv_cabac_mb.sv
cabac/hv_cabac.sv
itq/hv_itq.sv
itq/hv_itq_dcs.sv
itq/hv_itq_deq.sv
itq/hv_itq_out.sv
itq/hv_itq_seq.sv
itq/hv_itq_tp.sv
itq/hv_itq_tr1d.sv
itq/hv_itq_idct_1d.sv
itq/hv_itq_idct_tp.sv
itq/hv_itq_idct.sv
itq/hv_itq_mq_tbl.sv
itq/hv_itq_mq.sv
itq/hv_itq_jpeg.sv
ipred/hv_ipred.sv
ipred/hv_ipred_add.sv
ipred/hv_ipred_ctx.sv
ipred/hv_ipred_mbdc.sv
ipred/hv_ipred_plane.sv
ipred/hv_ipred_pred.sv
ipred/hv_ipred_seq.sv
dbf/hv_dbf.sv
dbf/hv_dbf_bs.sv
dbf/hv_dbf_edge.sv
dbf/hv_dbf_work.sv
dbf/hv_dbf_pair.sv
dbf/hv_dbf_side.sv
dbf/hv_dbf_sched.sv
dbf/hv_dbf_filt.sv
dbf/hv_dbf_in.sv
dbf/hv_dbf_nv12.sv
dbf/hv_dbf_out.sv
dbf/hv_dbf_param.sv
dbf/hv_dbf_tbl.sv
dbf/hv_dbf_wr.sv
nbr/hv_nbr.sv
nbr/hv_nbr_ctx.sv
nbr/hv_nbr_bundle.sv
nbr/hv_nbr_port.sv
nbr/hv_nbr_col.sv
nbr/hv_nbr_store.sv
nbr/hv_nbr_walk.sv
mif/hv_mif.sv
mif/hv_mif_arb.sv
mif/hv_mif_fence.sv
mif/hv_mif_rd.sv
mif/hv_mif_wr.sv
cmd/hv_cmd.sv
cmd/hv_cmd_ctx.sv
cmd/hv_cmd_desc.sv
cmd/hv_cmd_fetch.sv
cmd/hv_cmd_pic.sv
cmd/hv_cmd_regs.sv
cmd/hv_cmd_sched.sv
cmd/hv_cmd_slice.sv
cmd/hv_cmd_ref.sv
mvp/hv_mvp_pkg.sv
mvp/hv_mvp_recip.sv
mvp/hv_mvp_dsf.sv
mvp/hv_mvp_tbl.sv
mvp/hv_mvp_pred.sv
mvp/hv_mvp_direct.sv
mvp/hv_mvp_op.sv
mvp/hv_mvp_col.sv
mvp/hv_mvp_derive.sv
mvp/hv_mvp_cmd.sv
mvp/hv_mvp_m2.sv
mvp/hv_mvp.sv
mcf/hv_mcf_pkg.sv
mcf/hv_mcf_setup.sv
mcf/hv_mcf_tag.sv
mcf/hv_mcf_fill.sv
mcf/hv_mcf_data.sv
mcf/hv_mcf.sv
interp/hv_interp_pkg.sv
interp/hv_interp_seq.sv
interp/hv_interp_hfilt.sv
interp/hv_interp_vfilt.sv
interp/hv_interp_wgt.sv
interp/hv_interp_buf.sv
interp/hv_interp.sv
top/hv_top.sv
