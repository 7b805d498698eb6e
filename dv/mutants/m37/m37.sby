[options]
mode prove

[engines]
abc pdr

[script]
read_slang gold/rtl/pkg/hv_pkg.sv gold/rtl/interp/hv_interp_pkg.sv gold/rtl/interp/hv_interp_vfilt.sv --top hv_interp_vfilt
prep -top hv_interp_vfilt
rename hv_interp_vfilt gold
design -stash gold
read_slang gate/rtl/pkg/hv_pkg.sv gate/rtl/interp/hv_interp_pkg.sv gate/rtl/interp/hv_interp_vfilt.sv --top hv_interp_vfilt
prep -top hv_interp_vfilt
rename hv_interp_vfilt gate
design -copy-from gold -as gold gold

# registers without a reset become outputs, so both copies can start from the same value
expose gold/t:$dff %co:+[Q] gold/w:* %i
expose gate/t:$dff %co:+[Q] gate/w:* %i
miter -equiv -flatten -make_outputs -make_assert gold gate miter
read_verilog -formal -sv hv_interp_vfilt_seq.sv
prep -top hv_interp_vfilt_seq

# out-of-range selects map to x, which is left free and independent in each copy
flatten
techmap
setundef -anyseq
opt -fast

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
hv_interp_vfilt_seq.sv
