# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted
in a copy of the RTL to check that the named test catches them. They are
never applied to the product sources.

`run_mutants.py --draw UNIT COUNT` shuffles the unit's RTL lines with `shuf`
(seeded per unit), takes each drawn line in turn, applies the first operator
of the fixed list that fits it, and adds the row, half of each unit's share on
control lines and half on datapath lines. Rows are only ever added. A row
leaves the table only if its mutant does not build or its line is gone. Rows
1, 7, 14, 28, 29, 30 and 33 have left the table because their lines are
gone, row 14 when the forwarding stage's uncorrectable pick was restructured
into two levels and row 33 when the halt acknowledge timer began to count
held cycles in a halt without drain. Row 38 was drawn for the sequencer in
its place.

The units in `ci_units.txt` run in `make mutants`: a mutant is killed when its
test fails, including by a cycle watchdog. A survivor fails the run unless its
`waiver` column gives the reason (at most two waivers), and a build error or a
wall-clock time-out counts as a failure, not a kill.

A row whose `waiver` column starts with `equivalent:` is not simulated. The
original unit and the mutant copy are both read with `SYNTHESIS` defined, so
checker code is left out, and Yosys first proves the two flattened views equal
with `equiv_simple` and `equiv_induct`. Only when that leaves a signal
unproved does eqy run on the same views. A row that neither proves fails the
run, and so does a row whose line is gone.

The rows start longest first (the equivalence rows, then the units with the
longest tests) and are reported in table order with the seconds each took.
