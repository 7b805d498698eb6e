bind hv_itq hv_tb_mon_itq u_tb_mon_itq (.*);
bind hv_dbf hv_tb_mon_dbf u_tb_mon_dbf (.*);
