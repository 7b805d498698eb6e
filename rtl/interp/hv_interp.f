rtl/interp/hv_interp_pkg.sv
rtl/interp/hv_interp_seq.sv
rtl/interp/hv_interp_hfilt.sv
rtl/interp/hv_interp_vfilt.sv
rtl/interp/hv_interp_wgt.sv
rtl/interp/hv_interp_buf.sv
rtl/interp/hv_interp.sv
