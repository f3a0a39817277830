# Gladiolus-LSU

Gladiolus-LSU is the load-store unit of a 4-wide out-of-order RV64 core. It has two load pipes and one
store-address pipe, a 64-entry load queue, a 48-entry store queue, a 16-line committed store buffer, a
64 KiB 4-way VIPT L1 data cache with 16 MSHRs and an 8-entry write-back buffer, a credited link to a
private L2, a 32-entry DTLB, a store-set dependence predictor and an address-first, value-next load
value predictor with value prefetching. The design is SystemVerilog for one clock near 425 MHz in ASAP7.

```
             decode lookup      dispatch      load issue x2    store addr / data     commit
                  |                |               |                 |                  |
                  v                v               v                 v                  v
   +---------------------------------------------------------------------------------------+
   |  +--------+ +--------+    +---------+    +---------+        +---------+              |
   |  | gl_at  | | gl_mdp |    | gl_ldq  |<-->| gl_agu  |<------>| gl_stq  |              |
   |  | 512    | | SSIT   |--->| 64 ent. |    | LS0/LS1 |        | 48 ent. |              |
   |  +---+----+ | LFST   |    | LS3/LS4 |    | DTLB 32 |        +----+----+              |
   |      |      +--------+    +----+----+    +----+----+             | commit            |
   |  +---+----+ +--------+         |              | LS0 bank req     v                   |
   |  | gl_vt  |<| gl_vpf |    +----+--------------+----+       +-----------+            |
   |  | 64 ent.| | 8 pref.|--->|        gl_dc           |<----->|  gl_sbuf  |            |
   |  +--------+ +--------+    | 8 banks x 4 ways, tags |       |  16 lines |            |
   |      ^ store bytes        +-----------+------------+       +-----+-----+            |
   |      +-------------------------------|----------------------------+ ownership       |
   |                           +-----------+-----------------------------+                |
   |                           |  gl_mshr: 16 MSHRs, write-back buffer   |   gl_regs      |
   |                           +-------------------+---------------------+                |
   |                                       +-------+-------+                              |
   |                                       |   gl_l2if     |                              |
   +---------------------------------------+---------------+------------------------------+
                                             req rsp snp dat  (credited, 256-bit data)
                                                   L2
```

## Features

Built and running at the top level:

- Two load pipes (LS0 to LS3, and LS4 for misses) with a 4-cycle load-to-use latency, a speculative
  wakeup two cycles before the data and a cancel in the data cycle.
- Address generation and a 32-entry fully associative DTLB for Sv39, Sv48 and Bare with 4 KiB, 2 MiB
  and 1 GiB pages, ASID and global bits, permission and canonical checks, PMA regions from parameters,
  two outstanding walks with merging, and SFENCE.VMA.
- A 64-entry load queue with one wait reason per parked load, a replay scheduler, byte-merging of
  forwarded data, prediction verification with flush-younger on a mismatch, and the store-load and
  load-load ordering checks that raise flush requests.
- A 48-entry store queue with byte-mask forwarding from several older stores and partial overlaps.
- A store-set dependence predictor (1,024-entry SSIT, 64-entry LFST) that makes loads wait for the
  addresses of every store of the set they conflicted with before, through a chain of the set's stores in
  flight, trains on store-load violations, repairs its last-store table after a flush (a dispatch in
  between finds the surviving store itself), clears itself
  every 2^20 cycles and withholds value predictions from loads that depend on a store in flight.
- The load value predictor: a 512-entry address table in register-file macros with two lookups per
  cycle, counting of in-flight instances and training at commit through an update queue that discards
  and marks records when full, a 64-entry value table kept coherent with committed stores, atomics,
  snoops and evictions, and a prefetch engine with 8 outstanding prefetches in idle load-pipe slots. The value table's data sits in two register-file
  macros, one per lookup lane. A prediction's valid flag leaves a flop three cycles after the decode
  lookup, with the value as a late output of the same cycle, and it is withheld while a store or atomic
  to its doubleword may still be in flight.
- A 16-line store buffer that coalesces by physical line, forwards to loads, and drains doublewords into
  the cache with read-merge-write, line pinning, ownership requests, a watermark, an age limit and a
  bounded hold of snoops so that a committed store always drains.
- A 64 KiB, 4-way, 64-byte-line VIPT data cache with eight data banks of one-port macros, three tag
  copies, MESI line state in flops, tree-PLRU, bank arbitration for two reads and one write per cycle,
  and snoop lookup by colour.
- 16 MSHRs with one allocator in LS4 for both pipes, the store buffer and the prefetch engine, working
  from registered misses and a victim way that the cache proposes in LS3, merging of up to 8 loads,
  victim eviction at allocation, an 8-entry write-back buffer, and snoop resolution against both.
- The L2 link with four credited channels and a 256-bit data path.
- Atomics (every RV64A AMO, LR and SC) and I/O loads run at the ROB head in the store buffer's drain
  path, with an LR reservation and a 64-cycle snoop hold-off. I/O stores drain in commit order as
  uncached writes.
- A register block with run-time enables, an imprecise-error log and event counters (`sw/gl_lsu_regs.h`).

The build options `VP_EN`, `VPF_EN` and `MDP_EN` select the predictors. Each combination has its own file
list in `rtl/builds/`, and `rtl/gl_lsu.f` is the default build with all three.

## Building and testing

The test command is `make ci`, which runs `make lint elab formal` in one make, then `make coverage`
(which runs `make test` and reports its coverage) and last `make mutants`. `.ci/run` installs the
packages it needs (Debian `make`, `g++`, `ccache`, `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`
and `qemu-user`) and calls it. Verilator 5.052, slang and Yosys with `read_slang` are expected on `PATH`,
SymbiYosys with the Yices and Bitwuzla solvers for `make formal`, and eqy for `make mutants`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the eight builds |
| `make elab` | Yosys reads each of the eight builds and fails on a latch, combinational loop, undriven or multiply driven net, or when a build holds a predictor unit that its options leave out or lacks one they call for |
| `make test` | Programs built and traced, the cache-cluster, store-set and predictor unit benches, the predictor model's self-check and the top-level test list, every bench built with coverage points |
| `make formal` | SymbiYosys proofs of `dv/formal/` at small sizes, two at a time |
| `make synth` | ASAP7 synthesis and timing before placement, with the area of each unit (outside CI) |
| `make model` | The two Rumur models of the link protocol and the load pipe (outside CI) |
| `make coverage` | `make test`, then line and branch coverage of `rtl/` from its passing tests against 90%, and the cover properties of `dv/coverage/`, each of which must be reached or listed in `dv/coverage/known_uncovered.txt` |
| `make mutants` | Every row of the mutant table (`dv/mutants/`) on its own copy of the RTL, `MUT_JOBS` rows at a time, built through ccache |
| `make gls` | `make gls-reset` and `make gls-test` on the netlist of `make synth` (`GLS_NETLIST`): a reset from X in Icarus with the ASAP7 cell models, and top-level tests on the netlist in Verilator (outside CI) |

`make coverage` builds every bench once with Verilator's line, branch and user coverage points and the
bound cover checkers of `dv/coverage/`, so the top-level list runs a single time and serves both the tests
and the coverage report. `make mutants` keeps each row cheap in three ways. A row of a unit with its own
bench (dc, mshr and l2if on the cache-cluster bench, mdp on the store-set bench) runs there, every build
goes through ccache with a fixed number of Verilator output files, so a row recompiles only the C++ that
its changed line reaches, and a top-level row builds only the harness that its test runs on.

The two long stages were measured on the trees of c242ff7 (coverage) and c35b8eb (mutants), on the
8-core machine shared with a synthesis and other jobs, each limited to three parallel jobs.

| Stage | Command | Wall time |
| --- | --- | --- |
| `make coverage` | `make -j1 coverage JOBS=3 TB_JOBS=3 DCU_JOBS=3 MDU_JOBS=3 VPU_JOBS=3 TB_BUILD_SIDE=3 TB_BUILD_JOBS=1` at a load average of 9 to 18 | 45 min 8 s |
| `make mutants` | `make mutants MUT_JOBS=2 MUT_BUILD_JOBS=1` under `taskset` on three cores, from an empty cache | 25 min 30 s |

Of the coverage stage, the unit benches took about 3 minutes, the nine harnesses, three at a time with
one compile job each, 29 minutes, and the test programs and the top-level list on three jobs 13
minutes. `make lint`, `make elab` and `make formal` were not run for this measurement, and `.ci/run`,
which gives `make ci` all eight cores, has not been run on this tree, so the time of the whole of
`make ci` against its half hour is not known yet.

Spike is not served by the package registries used here, so QEMU user mode (`qemu-riscv64` from
Debian's `qemu-user`) stands in for it. Its per-instruction CPU-state log supplies the commit trace that
the harness replays. The test programs are the project's own and live in `dv/tests/cases/`.

The core model issues loads ahead of older store addresses, uses every prediction it is offered and
carries out the LSU's flush requests. A second hart in the L2 model writes and reads the data that the
programs use, and an RVWMO checker decides every committed load of a trace run from the L2's order of
writes. A reference model of the predictor, trained from the commit stream, checks every prediction's
timing, confidence, address and value against the committed memory image (`doc/test_plan.rst`). Besides
the default build, the harness is built for each of the other seven builds, which run a smoke set each
(`--tb` in `dv/tests/tests.list`), and for the default build with a store-set clear period of 16,384
cycles instead of 2^20 (`ss_clear`).

## Results

Figures measured by `make test` on the default build. Each is compared with the requirement it serves.

| Figure | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Load-to-use on dependent L1 hits | 4 cycles | 4 cycles | `perf_load_to_use`, `dir_chain` |
| Loads per cycle on a bank-conflict-free stream | 2 | 2.000 | `perf_bank_stream` |
| Stores per cycle on the same stream | 1 | 1.000 | `perf_bank_stream` |
| Fill bandwidth, streaming misses, L2 at 30 cycles | at least 80% of 32 B/cycle | 84.2% (26.9 B/cycle) | `perf_fill_bw_rotate` |
| Fill bandwidth, streaming misses, cache-cluster bench | at least 80% of 32 B/cycle | 83.8% (26.8 B/cycle) | `unit-dc bw_stream_miss` |
| Fill bandwidth, unit-stride stream | none, for comparison | 8.0 B/cycle | `perf_fill_bw_unit` |
| Committed loads with a used prediction, strided-array kernels | at least 40% on each | met on 11 of 21 kernels, 0.0% to 98.2% | `vp_stride_*`, `vp_tight_loop` |
| Correct used predictions, all 183 trace runs | at least 99.5% | 99.69% (451,682 of 453,083) | every trace run |

`make test`, run inside `make coverage` on c242ff7, ran 299 tests: 286 passed, none failed
unexpectedly, and 13 are expected failures listed in `dv/tests/known_failures.txt` (the ten strided
kernels below the coverage target and the three atomic ownership-error tests). The count covers the
top-level list on nine harnesses (the eight builds and the short store-set clear), the cache-cluster and
store-set unit benches, and it leaves out the 14 tests of the predictor unit bench and the predictor
model's self-check, which also passed. The 183 trace runs counted 5,695 store-load violations and 33,578
exposed-load flushes, and the RVWMO checker accepted every committed load. Every counter of the register
block is read through the register port at the end of every run and compared with the harness's own
count of its port event, or bounded where the event is internal, and `reg_counter_write` checks 23,823
reads taken in mid-traffic exactly, with counter writes among them (`doc/test_plan.rst`). `make lint` is
clean on all eight builds, and `make elab` finds no latch, loop or driver fault in any of them and finds
in each exactly the predictor units that its options call for.

`make synth` (ASAP7, before placement, ideal clocks, WC corner for setup, BC for hold) was run three
times. The first run, before the store chains, gave 130,471 um2 and a worst setup slack of -880.8 ps on
12,918 endpoints. The second, with the store chains and the early decode of L2 responses, gave 134,074
um2, a predictor share of 14.1% and -769.0 ps on 9,793 endpoints. The third run was made before the
value table's data moved into register-file macros and before the MSHR allocator took the store buffer's
ownership request from a register, and took 7,223 s. It carries the value
table's single write bus and late eviction, the smaller address-table datapath, the stricter use rule,
and the registered ownership request, drain refusal and counter events.

| Figure | Requirement | Measured (third run) |
| --- | --- | --- |
| Total area | none | 132,185 um2, of which 33,573 um2 are macros (44 fakeram_256x64 in gl_dc, 8 fakeregfile_128x64 in gl_at, 4 in gl_mdp) |
| gl_at, gl_vt and gl_vpf against the LSU | at most 10% | 12.68% (16,758 um2: gl_at 6,625, gl_vt 9,471, gl_vpf 662) |
| Setup at 425 MHz, WC | no negative slack | -166.5 ps worst, 199 failing endpoints |
| Hold, BC | no negative slack | -20.7 ps worst, 9 failing endpoints |

The gate-level checks ran on the netlist of a `make synth` run on the RTL of 8d82586 (758,186 cells,
74,073 of them flops), with the harness of f208d95. The RTL has changed since, and neither target has
been run again.
The netlist harness is built unit by unit, one Verilator library per unit, so that it fits beside other
jobs on a 24 GB machine (`doc/test_plan.rst`).

| Check | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Reset from X in Icarus, 8 and 1 reset cycles | every control output known from the first reset edge on | pass, 4 min 53 s, 7.5 GB peak | `make gls-reset` |
| One top-level test on the netlist in Verilator | passes | `dir_smoke` passes (147 cycles) | `make gls-test GLS_TESTS=dir_smoke` |
| Harness build on the netlist | none | 30 min at `GLS_JOBS=1`, 4.1 GB peak | `make gls-test GLS_TESTS=dir_smoke` |
| Predictor trace run on the netlist | at least 40% of loads with a used prediction | 0.01%, known failure (see Known issues) | `make gls-test` (`gls_vp_stride_sum_d8`) |

`make model` passes all eleven Rumur configurations, each inside its five minutes on two threads, the
longest in 139 s at a machine load of 11 to 20 on eight cores (`doc/protocol_models.rst`).

`make coverage` reached 98.5% of the line points (1,013 of 1,028) and 99.1% of the branch points (1,078
of 1,088) of `rtl/` on c242ff7, against the 90% of the requirements, and 212 of the 221 cover
properties of `dv/coverage/`. The other nine are listed with their reasons in
`dv/coverage/known_uncovered.txt`, and the run passed. Three store-set points were written after that
run, and `make unit-mdp cov-report` reached 215 of the 224 over the new store-set data and the other
benches' data of that run. The figures per unit and the places that no test
reaches are in `doc/test_plan.rst`. The only exclusion is the assertion and statistics code under
`` `ifndef SYNTHESIS `` (`dv/coverage/exclusions.txt`). The run took 45 minutes on three jobs (see
Building and testing).

`make formal` passes all 23 SymbiYosys runs over gl_fifo, gl_rr_arb, gl_dc_arb, gl_l2if, gl_mshr_wbb,
gl_dc_state, gl_stq_fwd, gl_ldq_order and gl_mshr_alloc, each a complete k-induction proof (ordering,
nothing lost or duplicated, credits, exclusive line states, forwarding from the youngest older store and
never from a younger one, flushes from the oldest store-load or exposed load, one MSHR per line, no merge
after the first fill beat, and bounded progress), in 1,023 s on eight cores at a load average of about
19 (`doc/test_plan.rst`). Each property is also a concurrent assertion that every simulation runs.
Since the allocator registers the ownership request, its eight runs have been run again on their own
with `make formal ONLY=gl_mshr_alloc` and all pass in 124 s at a load average of about 11. The other 15
runs were not run again after that change.

`make mutants`, the last stage of `make ci`, runs the 39 rows of `dv/mutants/mutants.tsv`, each on its
own copy of the RTL. On c35b8eb it killed 35, proved 3 equivalent with eqy and left m60, so the
stage failed. m60 is the row that `draw.py` drew on gl_vt in place of m59, whose line left with the value
table's data. Its fault stops every prefetch of a new doubleword, which `vp_snoop_prefetch` cannot see
because it has no coverage floor. With `vp_stride_sum_d8` as its test the row is killed (0% coverage
against 40%), so no row of the table survives and none is waived (`dv/mutants/README.md`).

## Known issues

`dv/tests/known_failures.txt` gives every test that fails today with its reason. In short:

- The value predictor's coverage is below 40% on 10 of the 21 strided-array kernels. The stride_sum2
  kernels offer two prefetch candidates a cycle to an engine that issues one. The kernels whose every
  instance reads a new line (stride_sum_b64, du64, h64, bu72) find the pipes busy with demand replays and
  the four-MSHR gate of the prefetch engine rarely open. In stride_nest about 32 instances are in flight,
  more than a row, so confident lookups aim past the row end. Two attempts have been made.
- The predictor takes 12.68% of the LSU area against the 10% limit (`make synth`, third run above)
  after two attempts. The second attempt gave the value table one update record and one data write bus
  (11,463 to 9,471 um2) and cut the address table's valid-bit reads and adders (6,839 to 6,625 um2, with
  the stricter use rule's compares added). The value table is still near three times the plan's
  estimate, because its 8,600 flops alone take about 3,200 um2 and two lookups, two probes and the
  update compare read them. The value table's data has since moved into two fakeregfile_64x64 macros,
  with the value as a late output in D+3. `make synth` has not been run on that change, so the figures
  above are from before it.
- The address table's logic has since been cut without changing a size, the two lookups a cycle, the
  prediction timing or the use rule: the write-through buffer holds two entries, the valid bits sit in
  the macros' spare columns and are cleared by a sweep in the 128 cycles after reset, and the
  predicted-address check kept per load is 8 bits. `make synth` has not been run on these changes, so
  the share above is still the last measured one.
- The regfile macros return undefined data for a row read at the edge that writes it, so an address-table
  lookup that meets the write of its entry now takes the written entry from the write-through buffer
  (`doc/spec_predictor.rst`). Such a lookup now sees a change of confidence or prefetch distance one
  instance sooner, and the coverage of 35 of the 47 `vp_*` tests moved, in both directions, for example
  `vp_stride_sum_d8` from 57.94% to 74.13%, `vp_stride_sum_hu24` from 83.98% to 68.16%,
  `vp_stride_sum_wu72` from 65.41% to 57.49% and `vp_stride_sum_w16` from 69.28% to 63.99%
  (`make tb-tests`, before and after). Every test that passed still passes, and the coverage and
  accuracy quoted for the known failures are a little off now. Why some kernels lost coverage has not
  been analysed. Only the top-level tests of the default build, the predictor and store-set tests of the
  other builds and the unit benches were run on the change, not all of `make test`, so the Results above
  are from before it.
- Setup timing at 425 MHz is not met. The best figure is the third run above, -166.5 ps on 199
  endpoints, after the flush and ROB-head inputs were taken off the allocator and the value table and the
  counter events and drain refusal were registered (-769.0 ps on 9,793 endpoints in the second run).
  Every failing path now starts at the store buffer's ownership pick (`u_own_pick.o_line`), whose line
  the MSHRs compare in the same cycle before the miss response reaches the LDQ's replay state (128
  endpoints, -113.5 ps), the store buffer's hold (67, -72.7 ps) and, through the prefetch engine, a
  counter event register (4, -166.5 ps). Since that run the allocator registers the ownership request
  with its line compares, a cycle ahead for the line that the store buffer shows next, and decides from
  those flops, so the pick's line now ends in a register (`doc/spec_cache.rst`). `make synth` has not been run on that change.
- Hold fails by up to 20.7 ps on 9 endpoints before placement, where decode inputs drive the read enable
  and address pins of gl_mdp's SSIT macros through at most one cell. No hold buffering is done before
  placement.
- A store of a pair dispatched between a periodic clear of the SSIT and the pair's next training is in
  no set, so a load can pass it once per clear (`ss_clear` shows one violation before the clear and one
  after). This is the cost of the flash clear. The prediction gate sees a store of the set that is looked
  up but not yet dispatched only for loads marked store-dependent, and after a flush it reads the LFST
  entry before the entry is put back, so in both cases a prediction can be used that verification then
  finds wrong. A load or store dispatched after a flush and before its set's LFST entry is put back now
  finds the surviving store itself (unit bench `rewind_dispatch`), but no top-level test reaches that
  case, because the core model dispatches three cycles after decode. No test runs the product's clear
  period of 2^20 cycles. The clear is tested at 16,384 cycles (`ss_clear`) and at 256 in the unit bench.
- A full AT update queue discards the second record of a cycle and marks the queued records of its load,
  so the load is held until its entry is written with confidence 0. A discarded record that finds no
  other record of its load in the queue marks nothing. If that entry is confident with a nonzero stride,
  a lookup before the load's next record is written can be predicted one or more strides short, and a
  discarded STQ flag is lost, so the load can be predicted while a store is in flight
  (`spec_predictor.rst`, "Queue overflow"). The check in LS3 catches the wrong value and flushes. The
  `gl_at` report line counts these discards as unmarked.
- The counters VT_HITS, the three prefetch counters, HITS, BANK_CONFLICTS, VIOLATIONS and
  EXPOSED_FLUSHES count internal events, so the tests only bound them.
- Atomics pay for the exact exception value of an ownership error. An atomic whose address arrives while
  an older atomic still waits for the head engine is translated again later, so programs that keep
  several atomics in flight run slower. Measured with `make test` on the same harness before and after
  this rule: `prog_atomics` 48,364 to 49,602 cycles, `prog_amo_ops` 16,115 to 17,908, `prog_lrsc` 8,226
  to 8,824 and `prog_lrsc_snoop` 19,355 to 26,175 (not analysed further). No target covers atomics.
- The ownership error of an atomic that a flush cancelled is reported three cycles later than a
  store-buffer line's (`doc/spec_store.rst`), so another imprecise error that arrives up to two cycles
  after it is logged first. The harness expects the log in that order, but no test makes two errors meet
  this closely, and a copy of the harness without the three-cycle lag still passes
  `atomic_own_error_interrupt`.
- The harness takes an ownership error on a line without a committed plain store as a flushed atomic's,
  and any other one as a store-buffer line's, whose line must keep its old contents. A test that gave an
  interrupted atomic an error on a line that plain stores had written earlier would fail in the harness,
  not in the design. No test does this.
- A store to a line that a load miss has just brought in asks the allocator for ownership once more
  than it needs. The load's allocation puts the line's way into the victim history, and a request that
  waits on the load's MSHR leaves the line's install in the line history, and only a stale request
  clears either entry. So the first Upgrade after a fill in S, and the first request after a wait on the
  fill, are taken as stale and cost one more lookup, about six cycles. No data is lost or duplicated
  (`own_at_last_beat`, `make unit-dc`).
- Some cover points of `doc/test_plan.rst` are not written as cover properties, and the test plan says
  why for each. Five of them could be written and are not yet: a flushed slot dispatched again, a load
  that meets a fill beat and finds no match, a colour snoop before a grant under a new colour, a
  predecessor whose slot is dispatched again while its successor waits, and a flush squashing loads in
  LS4. Nine cover properties are reached by no test and are listed with their reasons in
  `dv/coverage/known_uncovered.txt`: Sv39 in S-mode, SUM, MXR, a non-canonical address, a satp change
  with a walk in flight, a second snoop of a line whose write-back entry already answered one, a
  protocol error at the top level and its logging in ERR_STATUS, and a write that clears ERR_STATUS.
- Two line points of `gl_at_update.sv`, the buffer shifts past the second slot, cannot be reached with
  the two-entry write-through buffer, and they stay in the coverage figure as misses.
- `make formal` covers nine units (`doc/test_plan.rst`). The arbiter's and write-back buffer's progress
  bounds count only cycles in which they advance, no proof shows that an ownership request is accepted
  in the end, and that the cache raises its leaving-line flag from a line's invalidation until its event,
  which the exposed-load rule needs, is not proved.
- The half hour that the requirements set for `make ci` is not shown yet. `.ci/run` has not been run on
  this tree, and the coverage and mutant stages, measured on three jobs, took 45 and 26 minutes.
- `make pnr` has not been run. At this size the layout will have to go unit by unit.
- `gls_vp_stride_sum_d8` fails on the netlist of 8d82586 (`make gls-test`), at 0.01% coverage against
  57.94% on its RTL. There the address table read a row in the cycle in which its update stage wrote it
  (16,361 times) and relied on the old data, which the regfile macro does not define, so our macro model
  returned random bits and the predictions failed verification. Committed values stayed correct. The RTL
  has since taken such an entry from the write-through buffer, and on the design as Yosys elaborates it
  the test now passes at 74.13% (`make gls-test` with `GLS_NETLIST` set to it, on a7c8f29), but no
  netlist of that RTL has been simulated, so the failure stays listed.
- `make pnr` fails. It lays out the LSU unit by unit, and gl_agu, gl_l2if, gl_vpf and gl_regs are routed
  without DRC violations and meet setup and hold at WC and BC (`syn/README.md`). gl_vt has not been laid
  out on the current RTL, and gl_at had not finished routing, but after global routing it missed setup by
  88.8 ps at WC on the predicted value (`i_vt_lookup_data` to `o_pred_value`). gl_ldq, gl_stq, gl_sbuf,
  gl_dc, gl_mshr and gl_mdp are each over 40,000 cells and have no size parameter, so they are not laid
  out at all.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports.
