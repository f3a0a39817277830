# RTL mutants

We check the tests by planting one-line faults in the RTL of the units (agu, ldq, stq, sbuf, dc, mshr, l2if) and running, for each, the one test that should catch it. These faults are deliberate test bugs. Each is written into a copy of the tree and never into the product, and the shared packages, the common library and the top level are not mutated.

`draw.py` draws the lines and writes `mutants.tsv`. It lists every line that is logic: assignments, `if`, `case` and `for` headers and the continuation lines of long expressions. Comments, declarations, `begin`/`end`, port lists, instances, generate structure, reset templates and the assertion block are left out. Each line is marked control (conditions, case arms, boolean results, and targets named for valid, ready, grant, state and the like) or data. The control and the data lines are each shuffled once by `shuf` with `seed.bin` as its random source, and the first 15 of each that take a fault become rows. The fault comes from a fixed list of operators: invert a condition, swap `&&`/`||` (or `&`/`|`), flip `==`/`!=`, change a constant by one, drop a term that ends a sum, swap the arms of a mux, swap two fields of a concatenation, tie the value to 0 or to 1, change `<` to `<=` (and the like), and drop a negation. Of the operators that apply to a line, the row id picks one.

seed.bin is 4,096 bytes from /dev/urandom, taken once, and is the random source of every draw.

## Table

| column | contents |
| --- | --- |
| id | row name, m01 upwards, never reused |
| unit, file, line | where the fault goes, with the line number as drawn |
| old, new | the line as drawn and as mutated, whole and with its indentation |
| operator, class | the operator and control or data |
| test | `unit-dc:NAME:SEED` for the cache-cluster unit testbench, otherwise a test name from dv/tests/tests.list |
| status | not-run, killed, equivalent, survived, no-build, line-gone, base-fails or timeout, written by run.sh |
| waiver | empty, or the reason a survivor is accepted |

Each file has one test, chosen before the draw from the tests that pass on the unmodified tree. Two rows have since been given a test of their own, because the file's test could not see their fault (see Status). The table is committed before any run. A row leaves it only when it does not build or its line is gone. `draw.py` then drops those rows and draws new ones up to 30, keeping every other row as it is, so later draws only add rows.

## Running

`run.sh` takes row ids or unit names (all rows when none are given). It copies rtl/ and dv/ once into `$MUT_BUILD/base` (default build/mut), so that every row of a run sees the same tree. It builds the unmodified benches there side by side, builds the test programs, and runs each test of the picked rows on the unmodified tree. If that tree does not build, the run stops and no row changes. A row whose test fails on the unmodified tree gets base-fails, because a failure of the mutant would then prove nothing.

The rows then run `MUT_JOBS` at a time (`make mutants MUT_JOBS=N`, default the number of cores), top-level rows first because they take longest. Each row's build gets `MUT_BUILD_JOBS` compile jobs, by default the cores divided by `MUT_JOBS`. A row copies the snapshot into `$MUT_BUILD/ID` and finds its line. The old text must be whole on the recorded line, or else on exactly one line of the file, because edits above it move it. Otherwise the row is line-gone. The row writes the new line into the copy, builds the unit testbench or the top-level harness there and runs the test. A failing test kills the mutant, whether it fails on a check, on the cycle watchdog, on an assertion or by a crash. A passing test means the mutant survived. A build error is no-build and a wall-clock time-out (`MUT_TIMEOUT`, 1,800 s) is timeout, and neither counts as a kill. `MUT_OPT` can replace the C++ optimisation flags of the builds (for example `OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0`), and is not used in CI. Build and test times go to `$MUT_BUILD/results.tsv`.

A survivor that has a proof in `eqy/ID.eqy` is then given to eqy, with the unmodified snapshot as gold and the row's copy as gate. The row becomes equivalent only when eqy proves every partition. A failed, undecided or timed-out proof leaves it survived. `eqy/gl_stq_fwd_env.sv` gives the proof of m19 the context of gl_stq, where LS2 valid comes from a flop that is reset together with the mutated one.

`make mutants` runs every row and `make mutants-dc` the rows of dc, mshr and l2if. Both print one line per row that is not killed and a summary, and fail when a row is neither killed, equivalent nor waived, unless `dv/tests/known_failures.txt` lists its id with a reason. They also fail when more than two rows carry a waiver. A survivor needs a new test or a proof with eqy that it is equivalent. `make ci` does not run `make mutants` yet, because ten rows survive and the rows on RTL that changed since the run above have not been run again.

## Run time

A run costs one build of the top-level harness per top-level row and one build of the cache-cluster bench per cache-cluster row, so its length is roughly the total compile time divided by the cores, plus a tail. The tail is the rows whose fault hangs the pipeline, which run to the cycle watchdog of their test. On the shared 8-core machine, loaded by other builds to a load average of about 17, `make mutants MUT_JOBS=3 MUT_BUILD_JOBS=1` took 3,306 s. Of that, 429 s went to building and testing the unmodified tree. A top-level row's build on one compile job took between 197 and 780 s and a cache-cluster row's about 60 s, depending on the load, and a test that ran to its watchdog took up to 585 s (m23). An earlier `make mutants` with two compile jobs per build took 45 to 70 s per top-level build and about 10 s per cache-cluster build.

No run on an idle machine has been timed. An estimate from the earlier build times is 1,700 to 2,400 CPU-seconds of builds, which is 5 to 10 minutes on 8 cores with the default `MUT_JOBS`, about 10 to 15 minutes on 4 cores and 20 to 25 minutes on 2, so adding the table to `make ci` would likely take it past its aim of about ten minutes on 8 cores. `MUT_OPT` with `-O0` builds faster and runs the watchdog tails slower, and has not been measured.

## Status

The table was drawn and run several times while the RTL was still changing, before the repository had its first commit, and its last run then was on a tree whose top-level tests failed, so eleven rows showed base-fails. None of those runs count.

On 2026-12-20, on the committed tree (2524d17), `make mutants` was started with the serial runner of that commit. Every test of the table passed on the unmodified tree there. That runner wanted the old text on its recorded line, and later commits had moved the lines of ten rows (m07, m09, m17, m21, m23, m29, m35, m43, m45, m46), so it called them line-gone. Only m29's text has left its file. The run was stopped after ten rows, and the runner now follows a moved line by its text. The RTL has not changed since, and every row was run again on it with `make mutants MUT_JOBS=3 MUT_BUILD_JOBS=1`, after m21, m31 and m36 had been tried alone with `run.sh`.

Two rows got new tests, because the test chosen for their file cannot see their fault. m21 ties the set of the PLRU touch of a load hit to all ones, and random_mixed never checks which way is evicted, so its test is now `plru_hit_touch`, which checks every victim against a tree-PLRU model. m31 stops an Upgrade from being marked lost, which matters only if the L2 answers it with a Grant, so its test is now `upgrade_bare_grant`, in which the L2 model does that and gl_mshr must report a protocol error. m19 is proved equivalent by `eqy/m19.eqy`.

| id | unit | file | test | status | run |
| --- | --- | --- | --- | --- | --- |
| m01 | dc | gl_dc_state.sv | `unit-dc:random_mixed_relookup:3` | killed | `make mutants MUT_JOBS=3` |
| m03 | agu | gl_agu_dtlb.sv | `dir_random_sv39_4k` | killed | `make mutants MUT_JOBS=3` |
| m07 | agu | gl_agu.sv | `dir_random_sv39_4k` | survived | `make mutants MUT_JOBS=3` |
| m09 | ldq | gl_ldq_replay.sv | `dir_random_flush` | survived | `make mutants MUT_JOBS=3` |
| m11 | dc | gl_dc_state.sv | `unit-dc:random_mixed_relookup:3` | killed | `make mutants MUT_JOBS=3` |
| m12 | dc | gl_dc_snoop.sv | `unit-dc:random_mixed_relookup:1` | killed | `make mutants MUT_JOBS=3` |
| m14 | dc | gl_dc_tags.sv | `unit-dc:random_mixed:4` | killed | `make mutants MUT_JOBS=3` |
| m15 | sbuf | gl_sbuf_drain.sv | `dir_random` | killed | `make mutants MUT_JOBS=3` |
| m17 | dc | gl_dc_load.sv | `unit-dc:random_mixed:3` | killed | `make mutants MUT_JOBS=3` |
| m19 | stq | gl_stq_fwd.sv | `prog_forward_partial` | equivalent | `make mutants MUT_JOBS=3` |
| m20 | sbuf | gl_sbuf_fwd.sv | `prog_forward_partial` | survived | `make mutants MUT_JOBS=3` |
| m21 | dc | gl_dc_load.sv | `unit-dc:plru_hit_touch:1` | killed | `make mutants MUT_JOBS=3` |
| m23 | sbuf | gl_sbuf.sv | `dir_random_agent_written` | killed | `make mutants MUT_JOBS=3` |
| m24 | agu | gl_agu_dtlb.sv | `dir_random_sv39_4k` | killed | `make mutants MUT_JOBS=3` |
| m30 | dc | gl_dc_snoop.sv | `unit-dc:random_mixed_relookup:1` | killed | `make mutants MUT_JOBS=3` |
| m31 | mshr | gl_mshr.sv | `unit-dc:upgrade_bare_grant:1` | killed | `make mutants MUT_JOBS=3` |
| m34 | mshr | gl_mshr.sv | `unit-dc:random_mixed_relookup:4` | survived | `make mutants MUT_JOBS=3` |
| m35 | ldq | gl_ldq_replay.sv | `dir_random_flush` | survived | `make mutants MUT_JOBS=3` |
| m36 | mshr | gl_mshr.sv | `unit-dc:random_mixed_relookup:4` | killed | `make mutants MUT_JOBS=3` |
| m37 | ldq | gl_ldq_order.sv | `dir_random_agent` | survived | `make mutants MUT_JOBS=3` |
| m38 | l2if | gl_l2if.sv | `unit-dc:random_mixed:2` | killed | `make mutants MUT_JOBS=3` |
| m39 | mshr | gl_mshr_alloc.sv | `unit-dc:random_mixed:1` | survived | `make mutants MUT_JOBS=3` |
| m40 | sbuf | gl_sbuf_fwd.sv | `prog_forward_partial` | killed | `make mutants MUT_JOBS=3` |
| m41 | sbuf | gl_sbuf_drain.sv | `dir_random` | survived | `make mutants MUT_JOBS=3` |
| m42 | dc | gl_dc_data.sv | `unit-dc:random_mixed:2` | killed | `make mutants MUT_JOBS=3` |
| m43 | stq | gl_stq.sv | `dir_random_flush` | survived | `make mutants MUT_JOBS=3` |
| m44 | agu | gl_agu_walk.sv | `dir_random_sv48_2m` | survived | `make mutants MUT_JOBS=3` |
| m45 | ldq | gl_ldq_replay.sv | `dir_random_flush` | killed | `make mutants MUT_JOBS=3` |
| m46 | dc | gl_dc.sv | `unit-dc:random_mixed_relookup:2` | killed | `make mutants MUT_JOBS=3` |
| m47 | stq | gl_stq.sv | `dir_random_flush` | not-run | drawn after the run |

The parallel run took 3,306 s in all, 429 s of it for the unmodified tree. It killed 18 rows, proved m19 equivalent, found m29 line-gone and left 10 survivors. m47 was drawn afterwards to replace m29 and has not been run. The rows that showed base-fails before the first commit have now run against a passing base: m03, m15, m23, m24 and m45 are killed, and m07, m09, m35, m37, m41 and m44 survive.

The survivors, with the reason each one survives: m07 waits for the value prefetch engine. m09 and m35 make a parked load replay early and m37 adds load-load flushes, which cost only time in their tests. m20 differs only on a data output while its valid is low, and m41 indexes one entry past its arrays, which is probably equivalent. m43 needs a test with store replays, which dir_random_flush has none of, and why m44 survives has not been analysed. m39 changes only timing. m34 ties `o_fill_next_mshr_id` to zero, a signal that is used at the top level, where gl_ldq_replay sends waiting loads to meet a fill beat. Its row's test runs in the cache-cluster bench, which leaves that port open, so the logic should stay and the row needs a top-level test.

### Survivors run again

The survivors of that run and m47 were run again with `MUT_JOBS=2 MUT_BUILD_JOBS=1 dv/mutants/run.sh` on the tree of their commit, and each one that still survived was given a test or a proof. m07 and m37 are line-gone there, because the formatter realigned m07's line and m37's assignment now also keeps its bits while a line leave is pending. Their places go to the next draw.

| id | what the fault does | caught by | status |
| --- | --- | --- | --- |
| m09 | Every parked load is ready at once, so parked loads replay in a loop. The miss stream fills at 45.8% of 32 bytes per cycle against the requirements' 80% (84.0% unmutated). | `dir_miss_stream` | killed |
| m20 | The forwarded-byte mask reads all ones in the first cycle after reset, when LS3 holds no load. | `eqy/m20.eqy` | equivalent |
| m34 | Every fill beat is announced as MSHR 0's, so the waiters of other MSHRs miss their beat and MSHR 0's waiters meet the wrong one. | `perf_bank_stream` | killed |
| m35 | A load that parks for a fill takes any fill of that cycle as its own, so it is woken early and takes another line's fill error as an access fault (the case of DR-9). | `dir_miss_stream_fill_error` | killed |
| m39 | All sixteen records of recent fills are valid after reset, so a miss to an empty set right after a reset retries instead of allocating. | `unit-dc:reset_fresh_victim:1` | killed |
| m41 | The candidate loop makes one more pass, whose writes fall past the ends of its arrays and are dropped. | `eqy/m41.eqy` | equivalent |
| m43 | Every store replay names STQ slot 63, so a store that missed the DTLB never gets its address and the cycle watchdog fires. | `dir_random_flush_sv39` | killed |
| m44 | The DTLB installs the last walk response in the first cycle after reset, with ASID 0. | `dir_random_sv48_2m` | survived |
| m47 | Every store exception reports an all-ones tval. | `dir_random_flush` | killed |

`o_fill_next_mshr_id`, the signal of m34, is read by gl_ldq_replay at the top level, which sends the loads waiting on the announced beat's MSHR to meet that beat, so the logic is in use. The cache-cluster bench leaves the port open, so m34 is caught at the top level, where the bank stream falls to 1.997 loads per cycle in its window against the requirements' 2 (2.000 unmutated). Note that this margin is small. dir_miss_stream_fill_error puts an error on a fifth of the GrantData messages of a miss stream, and dir_random_flush_sv39 adds Sv39 translation with slow walks to the flushes and backpressure of dir_random_flush, so stores replay after DTLB misses while younger work is squashed. reset_fresh_victim fills a line, holds reset for 20 cycles and then misses to another line of the same set in the first cycle out of reset, which must allocate on its first pass because the fill is older than the 16-cycle rule.

m44 still survives. The harness runs with ASID 1, builds no global pages and restores the same page tables at a mid-run reset, so the entry installed after reset never matches an access, and it would hold the right translation if it did. A test for it needs the harness to run with ASID 0 or global pages and to change a mapping across a mid-run reset.
