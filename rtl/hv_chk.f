chk/hv_apb_chk.sv
chk/hv_axi_chk.sv
chk/hv_bsf_chk.sv
chk/hv_cabac_chk.sv
chk/hv_cmd_chk.sv
chk/hv_dbf_chk.sv
chk/hv_fifo_chk.sv
chk/hv_interp_chk.sv
chk/hv_ipred_chk.sv
chk/hv_itq_chk.sv
chk/hv_itq_idct_chk.sv
chk/hv_itq_mq_chk.sv
chk/hv_mcf_chk.sv
chk/hv_mif_chk.sv
chk/hv_mvp_chk.sv
chk/hv_nbr_chk.sv
chk/hv_nbr_col_chk.sv
chk/hv_nbr_pair_chk.sv
chk/hv_nbr_store_chk.sv
chk/hv_vld_chk.sv
chk/hv_vld_bits_chk.sv
chk/hv_vld_jpeg_chk.sv
chk/hv_vld_mcu_chk.sv
chk/hv_vld_m2_chk.sv
