# RTL mutants

We check the tests by planting one-line faults in the RTL of the units (agu, ldq, stq, sbuf, dc, mshr, l2if) and running, for each, the one test that should catch it. The shared packages, the common library and the top level are not mutated.

`draw.py` draws the lines and writes `mutants.tsv`. It lists every line that is logic: assignments, `if`, `case` and `for` headers and the continuation lines of long expressions. Comments, declarations, `begin`/`end`, port lists, instances, generate structure, reset templates and the assertion block are left out. Each line is marked control (conditions, case arms, boolean results, and targets named for valid, ready, grant, state and the like) or data. The control and the data lines are each shuffled once by `shuf` with `seed.bin` as its random source, and the first 15 of each that take a fault become rows. The fault comes from a fixed list of operators: invert a condition, swap `&&`/`||` (or `&`/`|`), flip `==`/`!=`, change a constant by one, drop a term that ends a sum, swap the arms of a mux, swap two fields of a concatenation, tie the value to 0 or to 1, change `<` to `<=` (and the like), and drop a negation. Of the operators that apply to a line, the row id picks one.

seed.bin is 4,096 bytes from /dev/urandom, taken once, and is the random source of every draw.

## Table

| column | contents |
| --- | --- |
| id | row name, m01 upwards, never reused |
| unit, file, line | where the fault goes |
| old, new | the line as drawn and as mutated, whole and with its indentation |
| operator, class | the operator and control or data |
| test | `unit-dc:NAME:SEED` for dc, mshr and l2if (the cache-cluster unit testbench), otherwise a test name from dv/tests/tests.list |
| status | not-run, killed, survived, no-build, line-gone, base-fails or timeout, written by run.sh |
| waiver | empty, or the reason a survivor is accepted |

Each file has one test, chosen before the draw from the tests that pass on the unmodified tree. The table is committed before any run. A row leaves it only when it does not build or its line is gone. `draw.py` then drops those rows and draws new ones up to 30, keeping every other row as it is, so later draws only add rows.

## Running

`run.sh` takes row ids or unit names (all rows when none are given). It copies rtl/ and dv/ once into `$MUT_BUILD/base` (default build/mut), so that every row of a run sees the same tree, builds the unmodified benches there and runs each named test on them. If the unmodified tree does not build, the run stops and no row changes. A row whose test fails on the unmodified tree gets base-fails, because a failure of the mutant would then prove nothing. For each row it copies the snapshot into `$MUT_BUILD/ID`, checks that the old text is exactly on its line (otherwise the row is line-gone), writes the new line into the copy, builds the unit testbench or the top-level harness there and runs the test. A failing test kills the mutant, whether it fails on a check, on the cycle watchdog, on an assertion or by a crash. A passing test means the mutant survived. A build error is no-build and a wall-clock time-out (`MUT_TIMEOUT`, 1,800 s) is timeout, and neither counts as a kill. Build and test times go to `$MUT_BUILD/results.tsv`.

`make mutants` runs every row and `make mutants-dc` the rows of dc, mshr and l2if. Both print one summary line and fail when a row is not killed and not waived, when a row must be redrawn, or when more than two rows carry a waiver. A survivor needs a new test or a proof with eqy that the mutant is equivalent.

With two compile jobs, run.sh took about 10 s to build a cache-cluster mutant and under a second to run its test, and 45 to 70 s to build a top-level mutant and up to 5 s to run its test. A top-level mutant that hangs the pipeline runs to the testbench's cycle limit, which took up to 170 s. The unmodified benches are built once per run.

## Status

The table was drawn and run several times while the RTL was still changing and before the repository had its first commit, so its first runs came before the table was committed, against the rule above. The status column holds the last full run, on a tree in which the top-level tests briefly failed on the unmodified RTL (their rows show base-fails). Of the cache-cluster rows, m21, m31 and m39 survived and m34 is equivalent (its signal is not used yet). `make mutants` and `make mutants-dc` are not part of CI yet, for these reasons and because no row has been run on the committed tree.
