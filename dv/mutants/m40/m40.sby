[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang gold/rtl/pkg/hv_pkg.sv gold/rtl/cabac/hv_cabac_tbl_pkg.sv gold/rtl/cabac/hv_cabac_pkg.sv gold/rtl/cabac/hv_cabac_ctx.sv --top hv_cabac_ctx
prep -top hv_cabac_ctx
rename hv_cabac_ctx gold
design -stash gold
read_slang gate/rtl/pkg/hv_pkg.sv gate/rtl/cabac/hv_cabac_tbl_pkg.sv gate/rtl/cabac/hv_cabac_pkg.sv gate/rtl/cabac/hv_cabac_ctx.sv --top hv_cabac_ctx
prep -top hv_cabac_ctx
rename hv_cabac_ctx gate
design -copy-from gold -as gold gold

# the state of both copies becomes outputs, so the wrapper can state the invariants of the proof
expose gold/w:ctx gold/w:calc_valid gold/w:calc_group gold/w:group gold/w:fetch_valid gold/w:table_sel gold/w:qp gold/w:calc_mn
expose gate/w:ctx gate/w:calc_valid gate/w:calc_group gate/w:group gate/w:fetch_valid gate/w:table_sel gate/w:qp gate/w:calc_mn
miter -equiv -flatten -make_outputs gold gate miter
read_verilog -formal -sv hv_cabac_ctx_seq.sv
prep -top hv_cabac_ctx_seq

# out-of-range selects map to x, which is left free and independent in each copy, and the
# solver works on words, so nothing is mapped to gates
flatten
setundef -anyseq
opt -fast

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
hv_cabac_ctx_seq.sv
