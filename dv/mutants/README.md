# Mutants

`mutants.tsv` holds the 30 one-line RTL faults. `draw.sh 30 20261220 rtl/abt_*.v` drew the lines once with
shuf and picked each fault from its fixed operator list; later draws only add rows. A row leaves the table
only if its mutant does not build or its line is gone. Each mutant is applied to its own copy of the tree by
`run.sh` (`make mutants`) and run against the tests in its row, in order, until one fails. A build error or a
time-out is no kill; a TEST FAIL line, which includes the testbench's cycle watchdog, or a failed assertion
is. The status column says `waived` for at most two survivors, with the reason beside it.
