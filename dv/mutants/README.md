# RTL mutants

We check the tests by planting one-line faults in the RTL of the units and running, for each, the one test that should catch it. These faults are deliberate test bugs. Each is written into a copy of the tree and never into the product, and the shared packages, the common library and the top level are not mutated.

`draw.py` draws the lines and writes `mutants.tsv`. It lists every line that is logic: assignments, `if`, `case` and `for` headers and the continuation lines of long expressions. Comments, declarations, `begin`/`end`, port lists, instances, generate structure, reset templates and the assertion block are left out. Each line is marked control (conditions, case arms, boolean results, and targets named for valid, ready, grant, state and the like) or data. The fault comes from a fixed list of operators: invert a condition, swap `&&`/`||` (or `&`/`|`), flip `==`/`!=`, change a constant by one, drop a term that ends a sum, swap the arms of a mux, swap two fields of a concatenation, tie the value to 0 or to 1, change `<` to `<=` (and the like), and drop a negation. Of the operators that apply to a line, the row id picks one.

## Drawing

The first draw covered agu, ldq, stq, sbuf, dc, mshr and l2if, which hold 30 rows between them, 15 control and 15 data. Their control and their data lines are each shuffled once by `shuf` with `seed.bin` as its random source, and the first lines of each list that take a fault become rows. seed.bin is 4,096 bytes from /dev/urandom, taken once, and is the random source of every draw.

The units added later get a share of their own, in proportion to their logic lines against those of the first units and at least one row each. Each is shuffled on its own, so adding a unit never moves the rows of another. A share of odd size gives its extra row to the class that has fewer rows among the later units so far. The shares are worked out from the line counts of the tree being drawn, so a unit whose logic grows can gain a row and a share can change class. The table gives the counts of `draw.py` on the tree of 16f3640, where the first units hold 2,850 logic lines. At the first draw they held 2,662, at had 280 lines and three rows (two control, one data) and vt had 108 lines and one data row. On 03224b6 the first units held 2,753.

| unit | files | logic lines | rows | control | data |
| --- | --- | --- | --- | --- | --- |
| at | rtl/vp/gl_at.sv, gl_at_count.sv, gl_at_update.sv | 336 | 4 | 2 | 2 |
| vt | rtl/vp/gl_vt.sv | 119 | 1 | 1 | 0 |
| vpf | rtl/vp/gl_vpf.sv | 154 | 2 | 1 | 1 |
| mdp | rtl/mdp/gl_mdp.sv | 217 | 2 | 1 | 1 |

Each file has one test, chosen before the draw from the tests that pass on the unmodified tree. For the predictor files these are top-level trace runs, where the predictor model checks the timing, address and value of every prediction and most runs also hold coverage and accuracy targets. gl_mdp runs the random test of its unit bench, which compares every output with the store-set model in every cycle. Two rows of the first draw have since been given a test of their own, because the file's test could not see their fault (see Status).

The table is committed before any run. A row leaves it only when it does not build or its line is gone. `draw.py` then drops those rows and refills each unit to its share, keeping every other row as it is, so later draws only add rows.

## Table

| column | contents |
| --- | --- |
| id | row name, m01 upwards, never reused |
| unit, file, line | where the fault goes, with the line number as drawn |
| old, new | the line as drawn and as mutated, whole and with its indentation |
| operator, class | the operator and control or data |
| test | `unit-dc:NAME:SEED`, `unit-mdp:NAME:SEED` or `unit-vp:NAME:SEED` for a unit testbench, otherwise a test name from dv/tests/tests.list |
| status | not-run, killed, equivalent, survived, no-build, line-gone, base-fails or timeout, written by run.sh |
| waiver | empty, or the reason a survivor is accepted |

## Running

`run.sh` takes row ids or unit names (all rows when none are given). It copies rtl/ and dv/ once into `$MUT_BUILD/base` (default build/mut), so that every row of a run sees the same tree. It builds the benches that the picked rows need side by side there, builds the test programs, and runs each test of the picked rows on the unmodified tree. If that tree does not build, the run stops and no row changes. A row whose test fails on the unmodified tree gets base-fails, because a failure of the mutant would then prove nothing.

The rows then run `MUT_JOBS` at a time (`make mutants MUT_JOBS=N`, default the number of cores), longest first: top-level rows before unit-bench rows, and each group by the time its test took on the unmodified tree. Each row's build gets `MUT_BUILD_JOBS` compile jobs, by default the cores divided by `MUT_JOBS`. A top-level row builds only the harness its test runs on (the default build, or the one its `--tb` option names).

Every build of the run goes through ccache when it is on `PATH` (`.ci/run` installs Debian's `ccache`), with its cache in `$MUT_BUILD/ccache`. The build of the unmodified tree fills the cache, and a row then compiles only the C++ files that its changed line reaches and takes the rest, including the harness's own sources, from the cache. Verilator concatenates its output into as many files as there are compile jobs unless told otherwise, and the unmodified tree builds with more jobs than a row, so `run.sh` fixes that number at eight for every build (`--output-groups`, `MUT_OUTPUT_GROUPS`). Without ccache the run still works, prints a line saying so and builds every row in full. The cache holds no result of a test, so a row's verdict comes from its own build and run as before.

A row copies the snapshot into `$MUT_BUILD/ID` and finds its line. The old text must be on the recorded line, or else on exactly one line of the file, because edits above it move it. Spacing is not compared, because Verible realigns a line when its neighbours change (m07's line was realigned this way). Otherwise the row is line-gone. The row writes the new line into the copy, builds the bench there and runs the test. A failing test kills the mutant, whether it fails on a check, on the cycle watchdog, on an assertion or by a crash. A passing test means the mutant survived. A build error is no-build and a wall-clock time-out (`MUT_TIMEOUT`, 1,800 s) is timeout, and neither counts as a kill.

A top-level test of a row runs with `--max-cycles` at four times the cycles of its run on the unmodified tree plus 10,000, unless the test sets its own limit. That limit is the harness's own cycle check, so a mutant that slows a test more than fourfold fails it, and the run no longer waits for such a mutant to crawl to the default limit of 3,000,000 cycles. Build and test times go to `$MUT_BUILD/results.tsv`.

A survivor that has a proof in `eqy/ID.eqy` is then given to eqy, with the unmodified snapshot as gold and the row's copy as gate. The row becomes equivalent only when eqy proves every partition. A failed, undecided or timed-out proof leaves it survived. `eqy/gl_stq_fwd_env.sv` gives the proof of m19 the context of gl_stq, where LS2 valid comes from a flop that is reset together with the mutated one.

`make mutants` runs every row, `make mutants-dc` the rows of dc, mshr and l2if, and `make mutants-vp` those of at, vt and vpf. Each prints one line per row that is not killed and a summary. It fails when a row is neither killed, equivalent nor waived, unless `dv/tests/known_failures.txt` lists its id with a reason, and it fails when more than two rows carry a waiver.

## In CI

`make ci` runs `make mutants` last, after lint, elab, formal and the tests with their coverage, so every row runs in CI and a survivor fails it unless it is proved equivalent, waived, or listed in known_failures.txt with its reason.

`MUT_OPT` replaces the C++ optimisation flags of the row builds, and CI leaves it at the harness default (`-O1`, with the run-once code at `-O0`). We measured the alternative on one harness build of the default build and on three tests, each on a loaded machine (load average 16 to 21, user CPU seconds from `/usr/bin/time`).

| build | harness build | dir_random_flush | dir_random_sv48_2m | vp_tight_loop | cache-cluster bench build | random_mixed:2 |
| --- | --- | --- | --- | --- | --- | --- |
| default | 261 s | 1.0 s | 0.7 s | 5.7 s | 62 s | 1.4 s |
| `-O0` everywhere | 168 s | 8.4 s | 6.4 s | 53.6 s | 44 s | 9.0 s |

With the cache the choice was measured again, on the unmodified tree and on row m45 (a line of gl_ldq_replay.sv), with eight output groups, by hand with `make -f dv/harness/harness.mk` as `run.sh` calls it, at a load average of 17 to 28 on eight cores (user CPU seconds from `/usr/bin/time`).

| build | unmodified tree, 3 jobs, empty cache | row m45, 1 job | compiles taken from the cache | dir_random_flush |
| --- | --- | --- | --- | --- |
| default | 309 s | 40 s (50 s wall) | 64 of 66 | 0.98 s |
| `-O0` everywhere | 146 s | 31 s (37 s wall) | 65 of 66 | 6.6 s |

Of a row's 40 s about 25 s are Verilator itself, which the cache cannot save. With the cache `-O0` saves about 9 CPU-seconds on a row and costs about 6 s on the shortest top-level test and up to ten times the test time on longer ones, so the rows stay at the default. Before the cache, and with Verilator's output in three groups, a row of gl_sbuf_drain.sv (m15) took 62 s and m45 78 s of the 300 s of a full build.

The rows of vt and vpf, and m07 of agu, could run on the predictor unit bench instead, whose tests kill them. In a scratch copy of the tree with their test column changed, `MUT_JOBS=3 MUT_BUILD_JOBS=1 dv/mutants/run.sh m07 m52 m53 m59` killed all four: m07, m52 and m53 with `unit-vp:pf_hit_fill:1` (no prefetch issued, the prefetch engine's assertion `a_slot_in_pipe`, and the value table's assertion `a_fill_va_matches_set`) and m59 with `unit-vp:random:1` (a lookup returns zero). That bench is one Verilator class compiled without optimisation, though, so a changed line recompiles most of it, and the four rows took 156 to 789 s to build against about 50 s for a top-level row through the cache on the same loaded machine. The table keeps their top-level tests.

## Run time

The latest stage was run on the tree of c35b8eb with `make mutants MUT_JOBS=2 MUT_BUILD_JOBS=1` under `taskset` on three of the eight cores, while a synthesis and other jobs used the rest. It took 25 min 30 s of wall time and 2,437 s of user CPU. The unmodified tree was built, which filled an empty cache, and tested in 173 s. Of the 23 top-level rows, 10 took 26 to 41 s to build, where the cache supplied most files, and 13 took 131 to 170 s. The 16 rows of the cache-cluster and store-set benches took 7 to 24 s. The longest tests were those whose survivors went on to eqy (m19 81 s, m41 53 s and m20 42 s with their proofs), and every other test took under 7 s. The rerun of m60 alone took 51 s.

In `.ci/run` on c7c22fb, on the 8-core machine with a synthesis running beside it, the mutant stage took 99 s to build and test the unmodified tree and 1,255 s for the 38 rows, eight at a time with one compile job each. A top-level row's build took 281 to 410 s, a cache-cluster bench 29 to 58 s, and the longest tests were the equivalence proofs' rows (m19 224 s, m41 102 s, m20 89 s). The whole of `.ci/run` took 39 min 42 s, of which the mutant stage was about 23 minutes. An earlier run on the same machine under a load of about 20, `make mutants MUT_JOBS=3 MUT_BUILD_JOBS=1` on 098323d, took 1,169 to 1,740 s per top-level build and was stopped after 7,020 s.

With the cache, six top-level rows were run twice from a scratch copy of the tree, `MUT_JOBS=3 MUT_BUILD_JOBS=1 dv/mutants/run.sh m09 m15 m45 m49 m23 m47`, once at the default optimisation and once with `MUT_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"`, each with an empty cache, at a load average of 13 to 20 on eight cores. Times are wall seconds from `results.tsv`, and the totals are the user and system CPU seconds of the whole run from `/usr/bin/time`.

| row | build, default | test, default | build, `-O0` | test, `-O0` |
| --- | --- | --- | --- | --- |
| unmodified tree, built and tested | 224 | | 240 | |
| m09 (gl_ldq_replay.sv, stuck at 1) | 532 | 12.0 | 609 | 91.0 |
| m15 (gl_sbuf_drain.sv, inverted condition) | 79 | 2.3 | 210 | 7.6 |
| m23 (gl_sbuf.sv, stuck at 1) | 552 | 9.5 | 614 | 85.9 |
| m45 (gl_ldq_replay.sv, stuck at 0) | 105 | 0.3 | 120 | 2.8 |
| m47 (gl_stq.sv, stuck at 1) | 310 | 0.4 | 210 | 4.8 |
| m49 (gl_at_update.sv, stuck at 1) | 536 | 1.6 | 604 | 2.7 |
| whole run | 1,083 wall, 1,407 CPU | | 1,158 wall, 1,401 CPU | |

The cache helps only some rows. m15 and m45 compiled one or two of the 66 files again, while m09, m23 and m49 missed the cache in every file, most likely because a constant lets Verilator drop a variable from the model class whose header every file includes (we did not check which file changed). `-O0` took the same CPU time as the default and longer on the wall clock, and its tests ran up to nine times slower, so CI keeps the default. Verilator's hierarchical build, which would keep the other units' code apart from the mutated one, has not been tried in `run.sh`.

## Status

The latest run of every row was the mutant stage (`make mutants`) of `.ci/run` on the tree of a7c8f29, with all eight cores shared with a synthesis and a layout. It took 703 s. Every test of the table passed on the unmodified tree. Of the 39 rows, 36 were killed and m19, m20 and m41 were proved equivalent by eqy. No row survived, none is waived, and no row was line-gone, no-build, base-fails or timeout. In the run before it, on c35b8eb, m60 survived `vp_snoop_prefetch`, which has no coverage floor, and it was then given `vp_stride_sum_d8` (see Rows drawn on 16f3640).

| id | unit | file | test | status |
| --- | --- | --- | --- | --- |
| m01 | dc | gl_dc_state.sv | `unit-dc:random_mixed_relookup:3` | killed |
| m03 | agu | gl_agu_dtlb.sv | `dir_random_sv39_4k` | killed |
| m07 | agu | gl_agu.sv | `vp_stride_sum_d8` | killed |
| m09 | ldq | gl_ldq_replay.sv | `dir_miss_stream` | killed |
| m11 | dc | gl_dc_state.sv | `unit-dc:random_mixed_relookup:3` | killed |
| m12 | dc | gl_dc_snoop.sv | `unit-dc:random_mixed_relookup:1` | killed |
| m14 | dc | gl_dc_tags.sv | `unit-dc:random_mixed:4` | killed |
| m15 | sbuf | gl_sbuf_drain.sv | `dir_random` | killed |
| m17 | dc | gl_dc_load.sv | `unit-dc:random_mixed:3` | killed |
| m19 | stq | gl_stq_fwd.sv | `prog_forward_partial` | equivalent |
| m20 | sbuf | gl_sbuf_fwd.sv | `prog_forward_partial` | equivalent |
| m21 | dc | gl_dc_load.sv | `unit-dc:plru_hit_touch:1` | killed |
| m23 | sbuf | gl_sbuf.sv | `dir_random_agent_written` | killed |
| m24 | agu | gl_agu_dtlb.sv | `dir_random_sv39_4k` | killed |
| m30 | dc | gl_dc_snoop.sv | `unit-dc:random_mixed_relookup:1` | killed |
| m31 | mshr | gl_mshr.sv | `unit-dc:upgrade_bare_grant:1` | killed |
| m35 | ldq | gl_ldq_replay.sv | `dir_miss_stream_fill_error` | killed |
| m36 | mshr | gl_mshr.sv | `unit-dc:random_mixed_relookup:4` | killed |
| m38 | l2if | gl_l2if.sv | `unit-dc:random_mixed:2` | killed |
| m39 | mshr | gl_mshr_alloc.sv | `unit-dc:reset_fresh_victim:1` | killed |
| m40 | sbuf | gl_sbuf_fwd.sv | `prog_forward_partial` | killed |
| m41 | sbuf | gl_sbuf_drain.sv | `dir_random` | equivalent |
| m42 | dc | gl_dc_data.sv | `unit-dc:random_mixed:2` | killed |
| m43 | stq | gl_stq.sv | `dir_random_flush_sv39` | killed |
| m44 | agu | gl_agu_walk.sv | `dir_reset_walk_remap_asid0` | killed |
| m45 | ldq | gl_ldq_replay.sv | `dir_random_flush` | killed |
| m46 | dc | gl_dc.sv | `unit-dc:random_mixed_relookup:2` | killed |
| m47 | stq | gl_stq.sv | `dir_random_flush` | killed |
| m48 | at | gl_at.sv | `reg_reset_one_cycle` | killed |
| m49 | at | gl_at_update.sv | `vp_tight_loop` | killed |
| m50 | at | gl_at_update.sv | `vp_stride_sum2_wu8` | killed |
| m52 | vpf | gl_vpf.sv | `vp_stride_sum_d8` | killed |
| m53 | vpf | gl_vpf.sv | `vp_stride_sum_d8` | killed |
| m54 | mdp | gl_mdp.sv | `unit-mdp:random:1` | killed |
| m55 | mdp | gl_mdp.sv | `unit-mdp:random:1` | killed |
| m56 | mshr | gl_mshr.sv | `unit-dc:random_mixed_relookup:4` | killed |
| m57 | stq | gl_stq.sv | `dir_random_flush` | killed |
| m58 | at | gl_at_update.sv | `vp_record_four` | killed |
| m60 | vt | gl_vt.sv | `vp_stride_sum_d8` | killed |

m48 resets `p2_valid_r` of gl_at to ones. P2's other flops have no reset, so after a reset of a single cycle P2 can still hold a confident lookup from before the reset. It then looks up the value table, which the reset has cleared, so no prediction is made, and offers the prefetch engine one stale candidate, which at most adds a prefetch that the cleared DTLB drops. No check sees that. After a longer reset P2 holds nothing confident. m48 survived both `vp_stride_scale_d8` and `reg_reset_one_cycle`, a trace run across a one-cycle reset, and no eqy proof of it has been tried. The assertion `a_p2_outputs_from_lookup` of gl_at, added since, now catches it (see Rows of at run again).

### Earlier runs

The runs before the predictor and store-set units were added were on 2524d17 and found 18 rows killed, m19 equivalent and ten survivors (m07, m09, m20, m34, m35, m37, m39, m41, m43, m44). The rows of at, vt, vpf and mdp (m48 to m55) were drawn and committed on 098323d before any of them ran, and every row was started on that commit with `make mutants MUT_JOBS=3 MUT_BUILD_JOBS=1` on the loaded machine, together with `run.sh dc mshr l2if mdp` from a copy. That run was stopped with eight top-level rows not run.

Later the early decode of L2 responses moved m34's line (`assign o_fill_next_mshr_id = rsp_id;`) out of gl_mshr.sv into gl_mshr_rsp.sv under another name, so m34 left the table as line-gone after it had been killed, and `draw.py` drew m57 in its place. The run marked m37 line-gone, because its text (`behind_unperformed_r <= behind_unperformed;`) has left gl_ldq_order.sv, so `draw.py` dropped it and drew m56 in its place. It also marked m03 and m41 line-gone, wrongly: a line with their text differing only in spacing sits elsewhere in their files, and the runner of that commit compared spacing-free text only, so it found two lines and gave up. The runner now takes an exact match first and ignores spacing only when there is none, finds both, and the two rows are not-run. m07's line is found only because spacing is ignored. No other row was line-gone, no-build, base-fails or timeout.

The new rows and what became of them:
- m49, m52, m53, m54 and m55 are killed by their tests.
- m50 loses lane 1's index from the write-through buffer of gl_at_update when both update lanes write in one cycle. vp_tight_loop has a single load, whose two updates of one entry in a cycle chain into one write, so the fault never arises there. Its test is now `vp_stride_sum2_wu8`, whose loop has two loads. A build of the mutant on 95a8cbc fails that test on the assertion `a_base_without_read_buffered` of gl_at_update, and the unmodified tree at 098323d passes it. It was killed again in the latest run.
- m51 sets the initial value of the probe's way vector in gl_vt, and the loop right after it assigns every bit, so the value is never read. It is waived for that reason. An eqy proof was tried with every flop matched. It proved 181 partitions, then `sat` did not finish the partition of the table entries' next state within the 25 minutes it was given on the loaded machine, and the partitions after it were not reached, so there is no eqy file for it.

On 098323d m09, m20, m35 and m43 survived again with their old tests, and m34 and m39 in the cache-cluster bench. m47 ran for the first time and is killed, as are m23 and m45 again. The new tests and proofs below were written for those survivors on the same RTL.

The survivors, with the reason each one survives: m07 waits for the value prefetch engine. m09 and m35 make a parked load replay early and m37 adds load-load flushes, which cost only time in their tests. m20 differs only on a data output while its valid is low, and m41 indexes one entry past its arrays, which is probably equivalent. m43 needs a test with store replays, which dir_random_flush has none of, and why m44 survives has not been analysed. m39 changes only timing. m34 ties `o_fill_next_mshr_id` to zero, a signal that is used at the top level, where gl_ldq_replay sends waiting loads to meet a fill beat. Its row's test runs in the cache-cluster bench, which leaves that port open, so the logic should stay and the row needs a top-level test.

### Survivors run again

The survivors of that run and m47 were run again with `MUT_JOBS=2 MUT_BUILD_JOBS=1 dv/mutants/run.sh` on the tree of their commit, and each one that still survived was given a test or a proof. m37's assignment now also keeps its bits while a line leave is pending, so its line is gone and m56 took its place. m07's line was realigned by the formatter and is found again by the runner, which ignores spacing when there is no exact match.

| id | what the fault does | caught by | status |
| --- | --- | --- | --- |
| m09 | Every parked load is ready at once, so parked loads replay in a loop. The miss stream fills at 45.8% of 32 bytes per cycle against the requirements' 80% (84.0% unmutated). | `dir_miss_stream` | killed |
| m20 | The forwarded-byte mask reads all ones in the first cycle after reset, when LS3 holds no load. | `eqy/m20.eqy` | equivalent |
| m34 | Every fill beat is announced as MSHR 0's, so the waiters of other MSHRs miss their beat and MSHR 0's waiters meet the wrong one. | `perf_bank_stream` | killed |
| m35 | A load that parks for a fill takes any fill of that cycle as its own, so it is woken early and takes another line's fill error as an access fault (the case of DR-9). | `dir_miss_stream_fill_error` | killed |
| m39 | All sixteen records of recent fills are valid after reset, so a miss to an empty set right after a reset retries instead of allocating. | `unit-dc:reset_fresh_victim:1` | killed |
| m41 | The candidate loop makes one more pass, whose writes fall past the ends of its arrays and are dropped. | `eqy/m41.eqy` | equivalent |
| m43 | Every store replay names STQ slot 63, so a store that missed the DTLB never gets its address and the cycle watchdog fires. | `dir_random_flush_sv39` | killed |
| m44 | The DTLB installs the last walk response in the first cycle after reset, with ASID 0. | `dir_reset_walk_remap_asid0` | killed |
| m47 | Every store exception reports an all-ones tval. | `dir_random_flush` | killed |

`o_fill_next_mshr_id`, the signal of m34, is read by gl_ldq_replay at the top level, which sends the loads waiting on the announced beat's MSHR to meet that beat, so the logic is in use. The cache-cluster bench leaves the port open, so m34 is caught at the top level, where the bank stream falls to 1.997 loads per cycle in its window against the requirements' 2 (2.000 unmutated). Note that this margin is small. dir_miss_stream_fill_error puts an error on a fifth of the GrantData messages of a miss stream, and dir_random_flush_sv39 adds Sv39 translation with slow walks to the flushes and backpressure of dir_random_flush, so stores replay after DTLB misses while younger work is squashed. reset_fresh_victim fills a line, holds reset for 20 cycles and then misses to another line of the same set in the first cycle out of reset, which must allocate on its first pass because the fill is older than the 16-cycle rule.

m44 survived `dir_random_sv48_2m`, because that harness ran with ASID 1, built no global pages and restored the same page tables at a mid-run reset, so the entry installed after reset never matched an access, and it would have held the right translation if it had. The harness can now run under ASID 0 or with global pages and move or invalidate pages during a mid-run reset (see the test plan's Translation across reset). `dir_reset_walk_remap_asid0` resets with a walk in flight, presents that walk's response in the first reset cycle and moves every page to a new frame. `MUT_BUILD=$PWD/build/mut MUT_JOBS=1 MUT_BUILD_JOBS=2 dv/mutants/run.sh m44` on 8a2c2d4 killed the row: the first loads after reset read the old frame through the stale entry and fail their value checks. A build of the mutant by hand on 73e860d with the same harness also fails `dir_reset_walk_remap_global`, `dir_random_reset_walk_early` and `dir_random_reset_walk_late`, and passes `dir_random_reset_walk_mid`, which runs under ASID 1 without global pages.

### Rows drawn on 03224b6

m51's line (`ways = '0;`) has left gl_vt.sv, so the row left the table. The shares had moved with the line counts (see Drawing), and `draw.py` drew m58 for at's fourth row and m59 for vt's single control row. m59 makes the lookup mux of gl_vt skip way 0, so a lookup that hits in way 0 returns zero as its value. Its table status, killed by `vp_snoop_prefetch`, comes from the run that drew it, which we did not repeat.

m58 makes U0 of gl_at_update count the one or two oldest slots of the write-through buffer that the writes in U1 push out in the same cycle. An update whose entry is only there skips its bank read, and in U1 neither the buffer nor a read of its own holds the entry. It then trains on whatever its bank's output register holds from the last read of that bank, which is often a lookup of another load. The six loads of the test lie in one kilobyte of code and share their tag, so the update takes that entry's last address, forms a wrong difference and restarts its own entry with that stride and confidence 0. When the last read was a lookup of the same entry, the training happens to be right. No port shows the skipped read, but the lost confidence shows as fewer predictions.

`vp_tight_loop` never meets the case, because its single entry is always in U1 or the newest slot. `vp_record_fields` loads the six fields of one record back to back, so their banks rotate, pairs of updates often leave the queue in consecutive cycles, and each update's last write is in slot 2 or 3 when U1 writes a pair. On the unmodified tree the assertion `a_base_without_read_buffered` holds and the model's checks pass.

| build | result | coverage | AT lookups confident | accuracy |
| --- | --- | --- | --- | --- |
| unmodified | pass | 99.54% | 24,503 of 24,576 | 100% |
| m58 | fails `a_base_without_read_buffered` on both lanes from cycle 42 | | | |
| m58, built with `--no-assert` | fails `vp_coverage>=90` | 66.35% | 16,322 | 100% |

`MUT_JOBS=1 MUT_BUILD_JOBS=2 dv/mutants/run.sh m58` on 0292a1c killed the row on the assertion, and the unmodified tree passed the test in the same run. The last row is a hand build of the mutant without assertions, to show that the coverage floor of the test catches the fault too. The floor of 90% sits below the 99.7% of lookups that the reference model finds at confidence 7 (24,510 of 24,576), which leaves room for the prefetch warm-up, and well above the 40% of the requirements, which the mutant still meets.

### Rows of at run again

The address table was then cut down: the in-flight key became the AT index, the write-through buffer went from four entries to two, the valid bits moved into the macros with a reset sweep, and the predicted-address check became 8 bits. The shrunken buffer changes what m50 and m58 do, so every row of at was run again with `MUT_JOBS=1 MUT_BUILD_JOBS=2 dv/mutants/run.sh at` on c24c15b. The unmodified tree passed all four tests, and all four rows are killed.

| id | what the fault does | caught by | status |
| --- | --- | --- | --- |
| m48 | After a one-cycle reset P2 offers the value table and the prefetch engine a stale confident lookup. | `a_p2_outputs_from_lookup` in `reg_reset_one_cycle`, in the first cycle after the reset | killed |
| m49 | Updates always take the read ports from lookups. | `a_urgent_updates_read` in `vp_tight_loop`, from cycle 8 | killed |
| m50 | A pair of writes enters the buffer with lane 1's index lost. | `a_base_without_read_buffered` in `vp_stride_sum2_wu8`, at cycle 12,420 | killed |
| m58 | U0 counts buffer slots that the writes of the cycle push out. | `a_base_without_read_buffered` in `vp_record_four`, from cycle 38 | killed |

`a_p2_outputs_from_lookup` requires that a VT lookup or a prefetch candidate leaves P2 only for a lookup made on its lane two cycles before, counted from reset by two flops of its own. It fires only if the lookup in P1 during the reset cycle was confident, which `reg_reset_one_cycle` has because its kernel, stride_scale_d8, is predicted on 98% of its loads. A reset in a cycle without such a lookup would leave m48 unseen.

With two buffer entries, `vp_record_fields` no longer meets m58's case. Six entries in turn push an update's last write out of the buffer before it is needed, so m58 survived that test in a run on 9c09674. `vp_record_four` trains four entries of one record. Its two pairs often leave the queue with a cycle between them, so an update finds its entry in the buffer in the cycle that the other pair in U1 pushes it out, which is m58's case, and the row now names that test.

### Rows drawn on 16f3640

When the value table's data moved into register-file macros, the lookup mux of gl_vt went, and with it m59's line. Its text, with other spacing, is on three lines of gl_vt.sv, in the new way-picking function and in the allocation, so it is neither on its own line nor on exactly one line, and `run.sh` finds no line for it. The row is line-gone. We checked every row against the tree of 16f3640 with the rule that `run.sh` uses, and m59 was the only one. `draw.py` then dropped m59 and drew m60 for vt's single control row. The other shares stayed as they were (see Drawing).

m60 flips the value table's probe of prefetch candidates, so the prefetch engine takes a candidate that the table already holds as covered and drops every other one. No prefetch fills a new doubleword, and with the engine present there are no demand fills either, so the table stays empty and no prediction is made. Every value that is still predicted is right, so `vp_snoop_prefetch`, which has no coverage floor, passes. `vp_stride_sum_d8`, the test of gl_vpf.sv, requires 40% coverage and measures 0% on the mutant (57.9% unmutated). `MUT_JOBS=1 MUT_BUILD_JOBS=3 dv/mutants/run.sh m60` on 6801000 killed the row, and the unmodified tree passed the test in the same run.

