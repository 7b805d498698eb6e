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

The rows of hv_cabac (m36, m40) are drawn but the unit is not yet in
`enabled_units.txt`. m36 is killed (`scripts/mutants.sh one`). m37 of
hv_interp and m40 move a loop bound or an index check one past the end of
an array, so the extra write falls outside the array, which simulation
ignores and no test can see. Their eqy runs had not finished when the
units landed (m37 had proved 666 of 4,280 partitions in ten minutes, m40
was still partitioning hv_cabac_ctx). m37 was then proved from reset with
its own SymbiYosys project, and hv_interp joined the run.
