# Planted faults

Every row of `table.tsv` is a deliberate test bug: a one-line change to the
RTL that a test must catch. `scripts/mutants.sh draw` picks the lines with
`shuf` (half on control lines) and the fault from a fixed list of operators,
and appends the rows. Rows are added before any run and leave the table only
if they no longer build or their line is gone. `make mutants` applies each row
to a copy of the tree, never to the product, and runs the row's test there. A
failing check or the testbench's cycle watchdog kills a mutant. A build error
or a wall-clock time-out does not.

The first draw took 30 rows across the units:

| Unit | Share of the first 30 rows |
|---|---|
| vb_fft | 3 |
| vb_ingress, vb_gisync | 2 each |
| vb_pilot, vb_tint, vb_eq, vb_loops, vb_seq | 3 each |
| vb_fint, vb_regs, vb_tapest, vb_dd | 2 each |

Row M22 (`vb_eq`) left the table when the first-pass stream rewrote its line,
and M33 was drawn for `vb_eq` in its place. M31 and M32 were drawn for the
one-dimensional tap-value job and the window placement, in the landing where
their tests first passed.

M34 to M36 were drawn over the lock-ratio lines of `vb_loops_meas` and
`vb_pilot_meas` when the lock test became a ratio to the pilot power. Rows
M34 to M41 were drawn with the script from the changed lines of those files
only, so that they fall on the new logic.

M37 to M41 were drawn over the power floor and the phase margin of the lock
test when those were added to `vb_loops_meas` and `vb_loops`.
