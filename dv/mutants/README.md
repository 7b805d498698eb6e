# Mutants

Every row of `table.tsv` is a deliberate test bug: a one-line fault in the
RTL that a unit's own testbench must catch. The rows were drawn by
`scripts/mutants.sh draw 30 2026`, which takes lines at random with
`shuf` from each unit in turn, half from control logic (lines naming a
valid, ready, state, counter or condition) and half from the datapath,
and picks the fault from a fixed list of operators. Generated tables are
left out of the draw. Rows m31 and m32 came from `draw 2 2026`, and
m33 to m40 from `draw 8 2026 interp mcf mvp cabac` when those units
joined, so their share of the table was drawn from their own lines only.
Rows m41 to m44 belong to the JPEG MCU sequencer of hv_vld, which
`unit_vld` does not reach, so they name `unit_jpeg_mcu`. Their lines were
picked by hand from `hv_vld_mcu.sv` and `hv_vld_mcu_out.sv`, two in
control logic and two in the datapath, and each takes the first operator
of the draw's list that its line holds.
Rows m45 to m52 were placed by hand on the lines of the JPEG paths of
hv_itq and hv_ipred when those paths landed, because a draw over the
whole unit would rarely reach them. Each applies one of the draw's
operators to the part of its line that only JPEG pictures exercise where
the line has one, and its class follows the control pattern of the draw.
Rows m53 to m56 were placed by hand on lines of `hv_mvp_m2.sv` when the
MPEG-2 vector unit landed, two in control logic and two in the datapath,
with the first operator of the draw's list that each line holds. They
name `unit_mvp_m2`, because `unit_mvp` reaches that module only in its
MPEG-2 run (`unit_mvp_mpeg2`), which `unit_mvp_quick` leaves out.
Rows m57 to m60 were placed in the same way on the lines of the MPEG-2
paths of hv_itq and hv_ipred. Row m19 left the table when the residual
memory of hv_ipred was split in two for field-DCT macroblocks, because
its line is gone, and the other rows of hv_itq and hv_ipred whose lines
moved were given their new line numbers.
Rows m61 to m68 were not drawn. They were placed by hand on the JPEG
lines of hv_cmd, hv_nbr and hv_mvp (validation, MCU grid, table words,
the unavailable answers of hv_nbr and the concealment copy), with faults
from the same operator list.
Rows m69 to m75 were placed by hand in the same way on the JPEG lines of
hv_dbf_filt, hv_dbf_wr and hv_dbf_nv12 (the unfiltered pass, the column
and chroma entries of the writer and the chroma beats of each sampling).
Rows m76 to m79 were placed by hand on lines of `hv_vld_m2.sv` when the
MPEG-2 parse path was instantiated in hv_vld: two in control logic (the
check of skipped macroblocks in I and B pictures and the step of the
slice number) and two in the datapath (whether dct_type is coded and the
magnitude of a motion vector difference), each with the first operator
of the draw's list that its line holds. Their unit column is vld, the
unit that holds the path, and they name `unit_vld_m2`, whose quick target
runs the whole stream list because that takes only seconds.
Rows m80 and m81 were placed by hand on the lines of `hv_mcf_data.sv`
that serve a field access to a buffer stored in frame order (the
two-cycle read of a row pair and the macroblock row of a chroma row), one
in control logic and one in the datapath. They name `unit_mcf`.

`scripts/mutants.sh run` applies each row of the units listed in
`enabled_units.txt` to a copy of the repository under `build/mutants/`,
builds the named test there and runs it. A row counts as killed only when
the test builds, runs and fails. A fault that does not build, or whose
line is gone, is reported and does not count as a kill. The product's
own sources are never changed.

Rows leave the table only when their fault does not build or their line
is gone. Later draws add rows.

A surviving row gets a new test, or is proved equivalent to the design
(`scripts/mutants.sh equiv ID MODULE` runs eqy on the module that holds
the line) and listed in `equivalent.tsv`. At most two rows may be waived,
each with its reason in `waived.tsv`. The run reports both lists and does
not run their rows.

A fault in state that is always written again before it is read, such as a
reset value that every launch overwrites, differs in a register, so eqy's
structural partitions cannot prove it. Such a row has its own SymbiYosys
project in `dv/mutants/ID/`, run by `scripts/mutants.sh seq ID`. The
project builds a miter of the module and its faulty copy, holds reset in
the first cycle and leaves every input free after it, and proves with
`abc pdr` that no output ever differs. Registers without a reset start
from the same arbitrary value in both copies.

m37 of hv_interp moves a loop bound one past the end of an array, so the
extra write falls outside the array, which simulation ignores and no test
can see. Its eqy run had not finished when the unit landed (666 of 4,280
partitions proved in ten minutes). m37 was then proved from reset with its
own SymbiYosys project, and hv_interp joined the run with m33 killed.

hv_cabac is in the run, with m36 killed and m40 proved. m40 moves the
lane loop of the context initialisation one past its end, so each group
also writes an out-of-range lane into the first context of the next
group, which that group overwrites a cycle later, and an initialisation
cut short by a clear leaves it there until the next start. No decision
reads the contexts in either case, so outputs do differ at times and the
project in `dv/mutants/m40/` proves a weaker claim than the other rows.
Its wrapper states the invariants as assertions (equal registers, and
equal contexts in every group written since the last start) and proves
by induction with `smtbmc bitwuzla` that both copies give the same reads
once an initialisation has run to its end and none is running, which is
the only time hv_cabac decodes a decision. The checker assertion
`a_init_no_decision` covers the time of the initialisation.
