[options]
mode prove

[engines]
abc pdr

[script]
read_slang gold/rtl/pkg/hv_pkg.sv gold/rtl/bsf/hv_bsf_pkg.sv gold/rtl/bsf/hv_bsf_unstuff.sv --top hv_bsf_unstuff
prep -top hv_bsf_unstuff
rename hv_bsf_unstuff gold
design -stash gold
read_slang gate/rtl/pkg/hv_pkg.sv gate/rtl/bsf/hv_bsf_pkg.sv gate/rtl/bsf/hv_bsf_unstuff.sv --top hv_bsf_unstuff
prep -top hv_bsf_unstuff
rename hv_bsf_unstuff gate
design -copy-from gold -as gold gold

# registers without a reset become outputs, so both copies can start from the same value
expose gold/t:$dff %co:+[Q] gold/w:* %i
expose gate/t:$dff %co:+[Q] gate/w:* %i
miter -equiv -flatten -make_outputs -make_assert gold gate miter
read_verilog -formal -sv hv_bsf_unstuff_seq.sv
prep -top hv_bsf_unstuff_seq

# out-of-range selects map to x, which is left free and independent in each copy
flatten
techmap
setundef -anyseq
opt -fast

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
hv_bsf_unstuff_seq.sv
