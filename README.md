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

The units that are too large to lay out whole have size parameters (gl_ldq `ENTRIES`, gl_stq `ENTRIES`,
gl_sbuf `LINES`, gl_mshr `MSHRS` and `WBB_ENTRIES`, gl_dc `SETS`, gl_mdp `SSIT_DEPTH`, `LFST_DEPTH` and
`STQ_SLOTS`) that default to the package sizes and leave every port as it is. `make pnr` sets them to the
reduced sizes in `syn/config.mk`, and the LSU always uses the defaults.

The build options `VP_EN`, `VPF_EN` and `MDP_EN` select the predictors. Each combination has its own file
list in `rtl/builds/`, and `rtl/gl_lsu.f` is the default build with all three.

## Building and testing

The test command is `make ci`, which runs `make lint elab formal` in one make, then `make coverage`
(which runs `make test` and reports its coverage) and last `make mutants`. `.ci/run` installs the
packages it needs (Debian `make`, `g++`, `ccache`, `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`
and `qemu-user`) and calls it. Verilator 5.052, slang, Verible and Yosys with `read_slang` are expected on `PATH`,
SymbiYosys with the Yices and Bitwuzla solvers for `make formal`, and eqy for `make mutants`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the eight builds, Verilator `-Wall` on each unit at its layout size, and Verible's formatting of every RTL file |
| `make elab` | Yosys reads each of the eight builds and fails on a latch, combinational loop, undriven or multiply driven net, or when a build holds a predictor unit that its options leave out or lacks one they call for |
| `make test` | Programs built and traced, the cache-cluster, store-set and predictor unit benches (the store-set bench also at its layout size), the predictor model's self-check and the top-level test list, every bench built with coverage points |
| `make formal` | SymbiYosys proofs of `dv/formal/` at small sizes, two at a time |
| `make synth` | ASAP7 synthesis and timing before placement, with the area of each unit (outside CI) |
| `make model` | The two Rumur models of the link protocol and the load pipe (outside CI) |
| `make coverage` | `make test`, then line and branch coverage of `rtl/` from its passing tests against 90%, and the cover properties of `dv/coverage/`, each of which must be reached or listed in `dv/coverage/known_uncovered.txt` |
| `make mutants` | Every row of the mutant table (`dv/mutants/`) on its own copy of the RTL, `MUT_JOBS` rows at a time, built through ccache |
| `make gls` | `make gls-reset` and `make gls-test` on the netlist of `make synth` (`GLS_NETLIST`): a reset from X in Icarus with the ASAP7 cell models, and top-level tests on the netlist in Verilator (outside CI) |
| `make budgets` | Each unit's port delays (`syn/unit_budgets.txt`), measured on the netlist of `make synth` (outside CI) |
| `make pnr` | The units of the default build laid out one at a time with the OpenROAD flow, whole or at their reduced sizes, and a summary that fails on any negative slack, DRC violation, unrouted net or missing report (outside CI, `syn/README.md`) |

`make coverage` builds every bench once with Verilator's line, branch and user coverage points and the
bound cover checkers of `dv/coverage/`, so the top-level list runs a single time and serves both the tests
and the coverage report. `make mutants` keeps each row cheap in three ways. A row of a unit with its own
bench (dc, mshr and l2if on the cache-cluster bench, mdp on the store-set bench) runs there, every build
goes through ccache with a fixed number of Verilator output files, so a row recompiles only the C++ that
its changed line reaches, and a top-level row builds only the harness that its test runs on.

`.ci/run` passed in 31 minutes (1,867 s) on the 8-core machine, from an empty build folder and with
an empty HOME, while a synthesis on four cores and a layout on three ran beside it. The RTL was that of
59f3b9b, which every figure below was measured on. A second `.ci/run`, on 925e8f9 with the same RTL and
nothing else on the machine, passed in 28 minutes (1,678 s), 10 of them in the mutant stage.

| Stage | Wall time in `.ci/run` |
| --- | --- |
| `make lint elab formal` (the 23 proofs take 108 s of it) | 3 min 8 s |
| `make coverage` (`make test` on coverage-instrumented benches, then the report) | 16 min 14 s |
| `make mutants` (39 rows) | 11 min 42 s |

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
| Committed loads with a used prediction, strided-array kernels | at least 40% on each | met on 11 of 21 kernels, 0.0% to 98.2% (table below) | `vp_stride_*`, `vp_tight_loop` |
| Correct used predictions, all 189 trace runs | at least 99.5% | 99.70% (472,945 of 474,357) | every trace run |

`make test`, run inside `make coverage` in `.ci/run`, ran 310 tests: 300 passed, none failed
unexpectedly, and 10 are expected failures listed in `dv/tests/known_failures.txt` (the strided kernels
below the coverage target). The count covers the top-level list on nine harnesses (the eight builds and
the short store-set clear, 235 tests), the cache-cluster and store-set unit benches, and it leaves out the
15 tests of the predictor unit bench and the predictor model's self-check, which also passed. The 189
trace runs counted 5,729 store-load violations and 33,673 exposed-load flushes, and the RVWMO checker
accepted every committed load. Every counter of the register block is read through the register port at
the end of every run and compared with the harness's own count of its port event, or bounded where the
event is internal, and `reg_counter_write` checks 23,823 reads taken in mid-traffic exactly, with counter
writes among them (`doc/test_plan.rst`). `make lint` is clean on all eight builds, and `make elab` finds
no latch, loop or driver fault in any of them and finds in each exactly the predictor units that its
options call for.

| Kernel | Used predictions | Kernel | Used predictions |
| --- | --- | --- | --- |
| `vp_stride_scale_d8` | 98.22% | `vp_stride_nest_d72` | 64.63% |
| `vp_stride_scale_bu16` | 97.23% | `vp_stride_sum_wu72` | 57.49% |
| `vp_stride_scale_w24` | 94.61% | `vp_stride_sum2_d16` | 36.71% (below) |
| `vp_stride_sum_d8` | 74.13% | `vp_stride_sum2_h24` | 34.53% (below) |
| `vp_stride_sum2_wu8` | 73.47% | `vp_stride_sum_bu72` | 32.68% (below) |
| `vp_stride_scale_hu72` | 72.39% | `vp_stride_nest_w8` | 25.82% (below) |
| `vp_stride_sum_hu24` | 68.16% | `vp_stride_sum2_bu64` | 21.06% (below) |
| `vp_tight_loop` | 65.93% | `vp_stride_sum_h64` | 0.59% (below) |
| `vp_stride_sum_w16` | 63.99% | `vp_stride_nest_hu16` | 0.36% (below) |
| `vp_stride_sum_du64` | 0.22% (below) | `vp_stride_nest_b24` | 0.04% (below) |
| `vp_stride_sum_b64` | 0.00% (below) | | |

`make synth` (ASAP7, before placement, ideal clocks, WC corner for setup, BC for hold) on 59f3b9b took
3,532 s. It meets setup at 425 MHz and puts the predictor at 9.31% of the LSU. The run before it, on the
RTL of 8d82586 (before the macro-collision bypass, the update-queue rule and the late input budget of
the returned prediction), gave 9.23% and a worst setup slack of +56.6 ps. Earlier runs, before the value
table's data moved into macros and the ownership request was registered, gave 12.68% and -166.5 ps.

| Figure | Requirement | Measured |
| --- | --- | --- |
| Total area | none | 127,460 um2, of which 34,032 um2 are macros (44 fakeram_256x64 in gl_dc, 8 fakeregfile_128x64 in gl_at, 4 in gl_mdp, 2 fakeregfile_64x64 in gl_vt) |
| gl_at, gl_vt and gl_vpf against the LSU | at most 10% | 9.31% (11,869 um2) |
| Setup at 425 MHz, WC | no negative slack | +1.6 ps worst, no failing endpoint |
| Hold, BC (not a sign-off figure before placement) | no negative slack | -21.3 ps worst, 11 failing endpoints |

The flow flattens each unit, so the predictor's area is split by kind rather than by submodule:

| Unit | Area (um2) | Macros | Flops | Other logic |
| --- | --- | --- | --- | --- |
| gl_at | 5,809.5 | 2,201.5 (8 fakeregfile_128x64) | 768.4 (2,108) | 2,839.6 |
| gl_vt | 5,397.4 | 458.6 (2 fakeregfile_64x64) | 1,717.9 (4,713) | 3,220.8 |
| gl_vpf | 662.3 | none | 234.7 (644) | 427.6 |

The worst setup paths run from the load queue's ordering state through the value-table fill into the
data macros' write mask (+1.6 ps), so that route has the least margin.

The gate-level checks ran with `make gls` on the netlist of the `make synth` run of 59f3b9b (757,703
cells, 74,146 of them flops) in 40 minutes (2,374 s). The netlist harness is built unit by unit, one
Verilator library per unit, so that it fits beside other jobs on a 24 GB machine (`doc/test_plan.rst`).

| Check | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Reset from X in Icarus, 8 and 1 reset cycles | every control output known from the first reset edge on | pass (a run without reset finds unknown outputs, as it must) | `make gls-reset` |
| One top-level test on the netlist in Verilator | passes | `dir_smoke` passes (147 cycles) | `make gls-test` |
| Predictor trace run on the netlist | at least 40% of loads with a used prediction | `vp_stride_sum_d8` passes, 74.13% at 99.984% accuracy, as on the RTL | `make gls-test` |

`make pnr` lays the LSU out unit by unit with the stock OpenROAD flow, from the config and SDC of `make
synth`, with each unit's port delays taken from that run's netlist (`syn/README.md`). The budgets were
measured on the `make synth` run of 8d82586. Slack is in ps and area in um2.

| Unit | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gl_agu | whole | 34,524 | 5,003.1 | 117.9 | 443.6 | 36.8 | 23.6 | 0 | yes | `make pnr UNITS=gl_agu` |
| gl_l2if | whole | 5,084 | 629.6 | 840.6 | 1,206.5 | 61.0 | 34.0 | 0 | yes | `make pnr UNITS=gl_l2if` |
| gl_vpf | whole | 5,388 | 705.1 | 10.6 | 159.6 | 43.1 | 34.6 | 0 | yes | `make pnr UNITS=gl_vpf` |
| gl_regs | whole | 8,788 | 1,200.1 | 64.7 | 105.5 | 26.8 | 21.1 | 0 | yes | `make pnr UNITS=gl_regs` |
| gl_at | whole, not finished | | | -88.8 after global routing | | | | | no | `make pnr UNITS=gl_at` |
| gl_vt | not run | | | | | | | | | |
| gl_ldq, gl_stq, gl_sbuf, gl_dc, gl_mshr, gl_mdp | not run, over 40,000 cells and no size parameter | | | | | | | | | |

`make model` passes all eleven Rumur configurations, each inside its five minutes on two threads, the
longest in 139 s at a machine load of 11 to 20 on eight cores (`doc/protocol_models.rst`).

`make coverage`, in `.ci/run`, reached 98.6% of the line points (1,032 of 1,047) and 99.5% of the
branch points (1,106 of 1,112) of `rtl/`, against the 90% of the requirements, and 217 of the 226 cover
properties of `dv/coverage/`. The other nine are listed with their reasons in
`dv/coverage/known_uncovered.txt`, so none is open. The figures per unit and the places that no test
reaches are in `doc/test_plan.rst`. The only exclusion is the assertion and statistics code under
`` `ifndef SYNTHESIS `` (`dv/coverage/exclusions.txt`).

`make formal` passes all 23 SymbiYosys runs over gl_fifo, gl_rr_arb, gl_dc_arb, gl_l2if, gl_mshr_wbb,
gl_dc_state, gl_stq_fwd, gl_ldq_order and gl_mshr_alloc in `.ci/run`, each a complete k-induction proof
(ordering, nothing lost or duplicated, credits, exclusive line states, forwarding from the youngest older
store and never from a younger one, flushes from the oldest store-load or exposed load, one MSHR per
line, no merge after the first fill beat, an ownership request taken only from the registered copy on
the port, and bounded progress), in 108 s (`doc/test_plan.rst`). Each property is also a concurrent
assertion that every simulation runs.

`make mutants`, the last stage of `make ci`, runs the 39 rows of `dv/mutants/mutants.tsv`, each on its
own copy of the RTL. In `.ci/run` it killed 36 and proved 3 equivalent with eqy, so no row survives and
none is waived (`dv/mutants/README.md`). m60 is the row that `draw.py` drew on gl_vt in place of m59,
whose line left with the value table's data. m48, which survived before, is killed by the assertion that
P2's outputs come from a lookup.

## Known issues

`dv/tests/known_failures.txt` gives every test that fails today with its reason. In short:

- The value predictor's coverage is below 40% on 10 of the 21 strided-array kernels. The stride_sum2
  kernels offer two prefetch candidates a cycle to an engine that issues one. The kernels whose every
  instance reads a new line (stride_sum_b64, du64, h64, bu72) find the pipes busy with demand replays and
  the four-MSHR gate of the prefetch engine rarely open. In stride_nest about 32 instances are in flight,
  more than a row, so confident lookups aim past the row end. Two attempts have been made.
- Among the strided kernels that meet the target, the bypass of the address table's macro collisions
  (`doc/spec_predictor.rst`, Reads that meet a write) moved coverage in both directions, for example
  `vp_stride_sum_d8` from 57.94% to 74.13% and `vp_stride_sum_hu24` from 83.98% to 68.16%
  (`make tb-tests`, before and after). A lookup now sees a change of confidence or prefetch distance
  one instance sooner. Why some kernels lost coverage has not been analysed.
- The setup margin at 425 MHz is +1.6 ps before placement (`make synth`), on the route from the load
  queue's ordering state through the value-table fill into the data macros' write mask. Wires and the
  clock tree of a layout can take more than that.
- Hold fails by up to 21.3 ps on 11 endpoints before placement (`make synth`), where decode inputs drive
  the read enable and address pins of gl_mdp's SSIT macros through at most one cell. No hold buffering is done before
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
  why for each. Nine cover properties are reached by no test and are listed with their reasons in
  `dv/coverage/known_uncovered.txt`: Sv39 in S-mode, SUM, MXR, a non-canonical address, a satp change
  with a walk in flight, a second snoop of a line whose write-back entry already answered one, a
  protocol error at the top level and its logging in ERR_STATUS, and a write that clears ERR_STATUS.
- Two line points of `gl_at_update.sv`, the buffer shifts past the second slot, cannot be reached with
  the two-entry write-through buffer, and they stay in the coverage figure as misses.
- `make formal` covers nine units (`doc/test_plan.rst`). The arbiter's and write-back buffer's progress
  bounds count only cycles in which they advance, no proof shows that an ownership request is accepted
  in the end, and that the cache raises its leaving-line flag from a line's invalidation until its event,
  which the exposed-load rule needs, is not proved.
- `make pnr` fails. It lays out the LSU unit by unit, and gl_agu, gl_l2if, gl_vpf and gl_regs are routed
  without DRC violations and meet setup and hold at WC and BC. gl_at had not finished routing, but after
  global routing it missed setup by 88.8 ps at WC on 67 bits of the predicted value (`i_vt_lookup_data`
  through the byte select and sign extension to `o_pred_value`, which must be valid 700 ps into the
  cycle). gl_vt has not been laid out. gl_ldq, gl_stq, gl_sbuf, gl_dc, gl_mshr and gl_mdp are each over
  40,000 cells and have no parameter that sets their size without changing their ports, so none of them
  is laid out, whole or reduced (`syn/README.md`). gl_regs and gl_l2if were laid out twice, with the
  budgets of two synthesis runs, and the other units once.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports.
