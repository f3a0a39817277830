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
  victim eviction at allocation, an 8-entry write-back buffer, and snoop resolution against both. A
  request waits for the WriteBackAck of every write-back entry of its line, and an ownership request that
  had to wait on another request's MSHR claims its line, so that misses under other colours cannot hold
  it off.
- The L2 link with four credited channels and a 256-bit data path.
- Atomics (every RV64A AMO, LR and SC) and I/O loads run at the ROB head in the store buffer's drain
  path, with an LR reservation and a 64-cycle hold-off of snoops and of the line's eviction. I/O stores
  drain in commit order as uncached writes.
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

`.ci/run` passed on the release from a clean clone and with an empty HOME, on the 8-core machine, in 25
minutes (1,486 s). The mutant rows took 487 s of it.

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

This README describes release 1.1 of Gladiolus-LSU. Its synthesized RTL is that of commit 6955369. Later
commits change the testbench, the documents, the unit port budgets and one assertion of gl_mdp, which sits
outside synthesis (gl_mdp.sv read with SYNTHESIS defined is the same text as at 6955369). The table gives
every target of the requirements beside its measured figure and the make target that measured it. `make
ci` ran on 8873161, `make synth`, `make gls` and `make model` on the RTL of 6955369, and the layouts on
the commits named below the layout table.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Load-to-use on dependent L1 hits | 4 cycles | 4 cycles (`perf_load_to_use`, `dir_chain`) | `make test` |
| Loads per cycle on a bank-conflict-free stream | 2 | 2.000 (`perf_bank_stream`) | `make test` |
| Stores per cycle on the same stream | 1 | 1.000 (`perf_bank_stream`) | `make test` |
| Fill bandwidth, streaming misses, L2 at 30 cycles | at least 80% of 32 B/cycle | 84.2%, 26.9 B/cycle (`perf_fill_bw_rotate`), and 83.8% on the cache-cluster bench (`bw_stream_miss`) | `make test` |
| Committed loads with a used prediction, strided-array kernels | at least 40% on each | met on 11 of 21 kernels, 0.00% to 98.23% (table below), and not met by `vp_pf_stride64` | `make test` |
| Correct used predictions, all trace runs | at least 99.5% | 99.73% (559,810 of 561,302 in 227 runs) | `make test` |
| Correct used predictions, each kernel | at least 99.5% | not met by 3 kernels: `vp_stride_nest_hu16` 70.49% (43 of 61), `vp_stride_nest_w8` 94.02% (4,006 of 4,261) and `vp_stride_sum_h64` 92.50% (37 of 40). Not measured on `vp_stride_sum_b64` and `vp_pf_stride64`, which make no used prediction | `make test` |
| Predictor area (gl_at, gl_vt, gl_vpf) | at most 10% of the LSU | 9.27% (11,877.2 of 128,193.0 um2) | `make synth` |
| Setup at 425 MHz before placement, WC, macros timed slow | no negative slack | +110.1 ps worst, no failing endpoint | `make synth` |
| `o_pred_value` at WC, promised 700 ps after the edge | no negative slack | +110.1 ps (leaves at 589.9 ps) | `make synth` |
| Layout of every unit: routed, no DRC, no negative slack at WC and BC | all units | not met: 6 of 12 units pass, gl_stq misses setup at WC by 105.9 ps, and 5 units were not laid out on this RTL (layout table below) | `make pnr` |
| Line and branch coverage of `rtl/` | at least 90% each | 98.5% of lines (1,064 of 1,080), 99.8% of branches (1,158 of 1,160) | `make coverage` |
| Cover points of the test plan | every point reached or listed | 234 of 234 reached | `make coverage` |
| Proofs at small sizes | pass | 28 of 28 SymbiYosys runs over 9 units, each a complete induction proof | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 39 rows: 36 killed, 3 equivalent (eqy), none waived | `make mutants` |
| Link protocol and load-pipe models | pass | 11 of 11 Rumur configurations (the models do not contain this release's write-back wait bits, ownership claims or the LR's way hold) | `make model` |
| Lint and elaboration | clean | 8 builds clean in Verilator `-Wall` and slang, 6 units clean at their layout sizes, 53 files in Verible format, 8 builds without latch, loop or driver fault | `make lint`, `make elab` |
| Netlist from X through reset, and a top-level test on the netlist | every control output known, test passes | every control output known through resets of 8 and 1 cycles, and `dir_smoke` and `vp_stride_sum_d8` pass | `make gls` |

`.ci/run` passed on 8873161 from a clean clone with an empty HOME in 25 minutes (1,486 s). Its `make test`
ran 411 tests: 398 passed, none failed unexpectedly, and 13 are the expected failures of
`dv/tests/known_failures.txt`, each of which failed only on the figures listed for it. The count covers
the top-level list on nine harnesses (the eight builds and the short store-set clear, 324 tests), the
cache-cluster bench (62) and the store-set bench (25). The predictor unit bench (17 tests), the store-set
bench at its layout size (25) and the predictor model's self-check passed as well and are not in the
count. The 227 trace runs counted 6,114 store-load violations and 56,375 exposed-load flushes, and the
RVWMO checker accepted every committed load. Every counter of the register block is read through the
register port at the end of every run and compared with the harness's own count of its port event, or
bounded where the event is internal (`doc/test_plan.rst`). The error log is also read while other
registers are written with bit 0 set and while the port carries a random payload on its idle cycles.

| Kernel | Used predictions | Kernel | Used predictions |
| --- | --- | --- | --- |
| `vp_stride_scale_d8` | 98.23% | `vp_stride_nest_d72` | 63.49% |
| `vp_stride_scale_bu16` | 97.13% | `vp_stride_sum_wu72` | 61.98% |
| `vp_stride_scale_w24` | 94.61% | `vp_stride_sum2_d16` | 36.70% (below) |
| `vp_stride_sum2_wu8` | 73.52% | `vp_stride_sum2_h24` | 34.68% (below) |
| `vp_stride_scale_hu72` | 72.39% | `vp_stride_sum_bu72` | 32.63% (below) |
| `vp_stride_sum_d8` | 70.05% | `vp_stride_nest_w8` | 25.80% (below) |
| `vp_stride_sum_w16` | 69.39% | `vp_stride_sum2_bu64` | 20.46% (below) |
| `vp_stride_sum_hu24` | 68.14% | `vp_stride_sum_h64` | 0.98% (below) |
| `vp_tight_loop` | 65.94% | `vp_stride_nest_hu16` | 0.36% (below) |
| `vp_stride_sum_du64` | 0.22% (below) | `vp_stride_nest_b24` | 0.04% (below) |
| `vp_stride_sum_b64` | 0.00% (below) | | |

`make synth` (ASAP7, before placement, ideal clocks, WC corner for setup, BC for hold) ran on the RTL of
6955369 in 2,884 s on three cores. Each corner times the SRAM macros with a copy of their typical library
scaled to that corner, 1.5 at WC and 0.7 at BC (`syn/README.md`), so a macro read takes 327 ps at WC.

| Figure | Requirement | Measured |
| --- | --- | --- |
| Total area | none | 128,193.0 um2, of which 34,031.6 um2 are macros (44 fakeram_256x64 in gl_dc, 8 fakeregfile_128x64 in gl_at, 4 in gl_mdp, 2 fakeregfile_64x64 in gl_vt), 764,092 cells |
| gl_at, gl_vt and gl_vpf against the LSU | at most 10% | 9.27% (gl_at 5,887.8, gl_vt 5,335.9, gl_vpf 653.5 um2) |
| Setup at 425 MHz, WC | no negative slack | +110.1 ps worst, no failing endpoint (the value table's data macro through gl_at to `o_pred_value`) |
| Hold, BC (not a sign-off figure before placement) | no negative slack | -5.9 ps worst, 3 failing endpoints (decode valids into gl_mdp's SSIT macro read enables, with no cell between) |

`make pnr` lays the LSU out unit by unit with the stock OpenROAD flow, from the config and SDC of `make
synth`, with each unit's port delays measured by `make budgets` on the netlist of a `make synth` run of
the same unit RTL (`syn/README.md`). Units far over 40,000 cells run at the reduced sizes of
`syn/config.mk`. Slack is in ps and area in um2.

| Unit | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gl_regs | whole | 9,645 | 1,279.3 | 347.8 | 392.0 | 47.5 | 37.1 | 0 | yes | `make pnr UNITS=gl_regs` |
| gl_vpf | whole | 5,317 | 705.8 | 58.1 | 454.7 | 49.3 | 37.0 | 0 | yes | `make pnr UNITS=gl_vpf` |
| gl_l2if | whole | 5,090 | 631.5 | 863.1 | 1,162.6 | 62.1 | 36.0 | 0 | yes | `make pnr UNITS=gl_l2if` |
| gl_mshr | `MSHRS 2 WBB_ENTRIES 1` | 28,371 | 3,923.7 | 147.5 | 312.4 | 26.0 | 12.9 | 0 | yes | `make pnr UNITS=gl_mshr` |
| gl_stq | `ENTRIES 12` | 24,374 | 3,132.2 | -105.9 | 176.7 | 20.5 | 25.1 | 0 | yes | `make pnr UNITS=gl_stq` |
| gl_sbuf | `LINES 2` | 25,995 | 3,307.4 | 16.4 | 262.5 | 68.9 | 34.7 | 0 | yes | `make pnr UNITS=gl_sbuf` |
| gl_ldq | `ENTRIES 4` | 19,507 | 2,310.8 | 13.3 | 288.1 | 31.2 | 32.7 | 0 | yes | `make pnr UNITS=gl_ldq` |
| gl_agu | whole | | | | | | | | | not laid out on this RTL |
| gl_dc | `SETS 8` | | | | | | | | | not laid out |
| gl_mdp | `SSIT_DEPTH 256 LFST_DEPTH 16 STQ_SLOTS 24` | | | | | | | | | not laid out |
| gl_vt | whole | | | | | | | | | not laid out on this RTL |
| gl_at | whole | | | | | | | | | not laid out on this RTL |

The first five rows ran on 7335ad8, whose RTL of those units is that of the release, with the budgets
of the `make synth` run of 8e9da4f, and the next two on 6506778 with the budgets of the release's own
`make synth`. Every layout times the macros with the per-corner libraries. The gate-level checks ran
with `make gls` on the netlist of the release's `make synth`. The netlist harness is built unit by unit,
one Verilator library per unit, so that it fits beside other jobs on a 24 GB machine
(`doc/test_plan.rst`).

| Check | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Reset from X in Icarus, 8 and 1 reset cycles | every control output known from the first reset edge on | pass | `make gls-reset` |
| One top-level test on the netlist in Verilator | passes | `dir_smoke` passes (147 cycles) | `make gls-test` |
| Predictor trace run on the netlist | at least 40% of loads with a used prediction | `vp_stride_sum_d8` passes (23,606 cycles, 70.05%), as on the RTL | `make gls-test` |

## Known issues

`dv/tests/known_failures.txt` gives every test that fails today with the figures it misses and its
reason. In short:

- The value predictor's coverage is below 40% on 10 of the 21 strided-array kernels, and on
  `vp_pf_stride64`. The stride_sum2 kernels offer two prefetch candidates a cycle to an engine that issues
  one. The kernels whose every instance reads a new line (stride_sum_b64, du64, h64, bu72) find the pipes
  busy with demand replays and the four-MSHR gate of the prefetch engine rarely open. In stride_nest about
  32 instances are in flight, more than a row, so confident lookups aim past the row end.
  `vp_pf_stride64` loads bank 0 of a new set in every cycle, so no prefetch of a later instance can share
  a cycle with a load, and 13 of 400 prefetches issue. Two attempts have been made at the kernels.
- Used predictions are below 99.5% correct on `vp_stride_nest_hu16` (70.49%), `vp_stride_nest_w8`
  (94.02%) and `vp_stride_sum_h64` (92.50%), and `vp_stride_sum_b64` and `vp_pf_stride64` make no used
  prediction to measure (`make test`). Every wrong prediction is caught in LS3 and flushed, so no wrong
  value commits. In stride_nest_w8 the address aimed past the row end is one slot off and hits a
  prefetched entry of the next row. Why hu16 and h64 predict wrongly has not been analysed.
- The prefetch engine now passes over an entry that gl_agu holds back twice in a row, but it still offers
  its lowest ready entry first, so an entry that is never held back can wait for as long as lower entries
  keep becoming ready. `vp_stride_sum_d8` fell from 74.13% to 70.05% with that change and
  `vp_stride_sum_w16` rose from 63.98% to 69.39% (`make tb-tests`, before and after). The drop has not
  been analysed. Earlier, the bypass of the address table's macro collisions moved coverage in both
  directions as well (`vp_stride_sum_hu24` from 83.98% to 68.14%).
- An update of the value table that meets a fill offered in the same cycle invalidates its entry instead
  of writing it, because the write mask follows the early offer (DR-37). Builds in which demand loads
  fill the table lose some coverage: `vt_set_churn_vpf0` fell from 29.96% to 26.56% (`make tb-tests`).
- `lrsc_evict` and `lrsc_evict_interrupt` miss their target `sc_retries>=40` (0 in both). The reserved
  way is kept out of victim choice during the LR's hold-off, so the younger loads of those tests no
  longer clear the reservation, which is the case the target counts. The harness has no figure for the
  longest run of failed SCs, which would test the new rule, and the 16-failure limit of the core model
  is the only bound checked.
- A store-buffer line or atomic that claims its line (`doc/spec_cache.rst`, Ownership claims) makes
  misses to that line under other colours wait until it drains or completes. `dir_alias_sv39` took
  18,916 cycles instead of 17,792. The bound on a claimed request is given in steps, not cycles, and a
  stale answer caused by the allocator's history overflowing or by an L2 snoop can still repeat.
- The L2 model keeps a queue per line and returns request credits at once, so it never holds a read at
  the head of the request channel as `doc/spec_link.rst` (Rules of the L2) allows an L2 to do. The
  L1's rule that a GrantAck goes out before new requests on its MSHR id, and the snoop-order deadlock
  that the rules of the L2 exclude, are not tested against an L2 that holds its channel.
- The store buffer reports an ownership error a second time four cycles after the response, two cycles
  after the MSHRs' report (unless a stale completion ended the line's wait on MSHR 0), so a write that
  clears ERR_STATUS.VALID in the third or fourth cycle logs the error twice (`doc/registers.rst`, Error
  log). The harness matches error reports from the first beat of a response with a slack of six cycles,
  not with the exact cycles that the error log now specifies.
- `audit_errlog_idle_payload` sees a log cleared by the idle payload only through the first-error check
  of a later entry, because the poll holds each logged error for about four cycles. The error-log tests
  run only on the default build.
- Two write-back entries of one line can now be in flight together, when the line was granted again
  under another colour before the first entry's WriteBackAck. `col_alias_random_agent_s8` reaches this
  once, after the first entry's data had arrived, and no test reaches the other order. The marking of a
  write-back entry as answered when a fill installs its line is reached by no test.
- `a_fill_after_read` in gl_dc_snoop keeps one bit per half of a line, so when an M snoop and an eviction
  of the same line both owe a read of the same half, the snoop's read clears the eviction's. The
  assertion can miss that case but cannot fire on legal traffic. The top-level misaligned-atomic tests
  use word atomics only.
- The core model looks up every atomic on a load lane and on the store lane, under one decode tag or two
  (`--atomic-one-tag`, `--atomic-one-tag-rate`). The forms that look an atomic up on one lane alone, which
  `doc/interface.rst` also allows, are not tested, and how often a one-tag atomic took load lane 1 at the
  top level was not counted. The store-set bench looks up one-tag atomics on both load lanes
  (`atomic_one_tag`, `make unit-mdp`).
- No test checks that `a_lookup_tags_differ` of gl_mdp still fires on an illegal lookup, two load lanes
  under one tag or a load lane and the store lane under one tag with different PCs. A probe on a copy of
  the bench showed it firing in both cases and staying quiet for one-tag atomics on either load lane. The
  probe is not in the tree.
- `make pnr` fails, so the requirements' release criterion of a passing layout is not met. Six of the
  twelve units are routed without DRC violations and meet setup and hold at WC and BC: gl_regs, gl_vpf
  and gl_l2if whole, and gl_mshr, gl_sbuf and gl_ldq at their reduced sizes.
  gl_stq at 12 entries is routed without DRC violations but misses setup at WC by 105.9 ps on
  `o_ls3_fwd`, the forwarded store data. Its best of two layouts missed by 48.2 ps, with older budgets
  and typical macro timing. A unit budget takes the worst bit of a port on both sides, so the bit with
  the longest route through the load queue sets the budget of every bit, while in `make synth` every
  route through that port has at least 110 ps. Budgets per bit have not been tried. gl_agu and gl_vt,
  which changed in this release, and gl_at were not laid out again, and gl_dc and gl_mdp have never been
  laid out, for machine time: gl_agu takes 80 minutes and the macro units an hour or more each in the
  detailed router. gl_at and gl_vt had two layouts each on earlier RTL, both stopped in the detailed
  router (gl_vt +3.8 ps and gl_at -19.5 ps at WC after global routing, `syn/README.md`).
- `make synth` times ideal clocks before placement and reports hold only at BC, where 3 endpoints miss
  by up to 5.9 ps (decode valids into gl_mdp's SSIT macro read enables, with no cell between). With the
  macros' hold time scaled to 75 ps at WC those pins miss by about 38 ps at WC before placement. The
  layouts repair hold at both corners.
- The reduced layouts leave the deep searches of the full-size units untimed with wires: the load
  queue's 64-entry ordering, replay and flush picks (4 entries laid out), the store queue's 48-entry
  forwarding search (12), the store buffer's 16-line searches and age matrix (2), the MSHRs' line
  compares and the write-back buffer's muxes (2 and 1), the cache's 256-set state and PLRU reads (8),
  and the store-set predictor's LFST and chain selects (16 LFST entries, 24 store slots). The LSU's worst
  setup route before placement starts in the load queue's ordering state, so no layout covers it. The
  reduced sizes are simulated only in the store-set unit bench (`make unit-mdp-reduced`) and proved only
  in `gl_ldq_order` at 4 entries and `gl_stq_fwd` at 12 (`make formal`).
- The requirements ask for a cache in four banks. It has eight, one 256x64 macro per way and bank,
  because with four banks a fill beat occupies every bank and the fill bandwidth tops out at 67%
  (`doc/design_review.rst`, DR-5).
- A store of a pair dispatched between a periodic clear of the SSIT and the pair's next training is in
  no set, so a load can pass it once per clear (`ss_clear` shows one violation before the clear and one
  after). This is the cost of the flash clear. The prediction gate sees a store of the set that is looked
  up but not yet dispatched only for loads marked store-dependent, and after a flush it reads the LFST
  entry before the entry is put back, so in both cases a prediction can be used that verification then
  finds wrong. A load or store dispatched after a flush and before its set's LFST entry is put back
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
- An eviction raises its line-left event 3 or 4 cycles after the line's state is cleared, and only that
  event clears the LR reservation. An SC cannot write the line before a refill, which by the cycle count
  in `doc/specification.rst` (Open points) comes at least a cycle after the event. That count is the only
  argument: no test, assertion or model places an SC in the window.
- The counters VT_HITS, the three prefetch counters, HITS, BANK_CONFLICTS, VIOLATIONS and
  EXPOSED_FLUSHES count internal events, so the tests only bound them.
- Atomics pay for the exact exception value of an ownership error. An atomic whose address arrives while
  an older atomic still waits for the head engine is translated again later, so programs that keep
  several atomics in flight run slower. Measured with `make test` on the same harness before and after
  this rule: `prog_atomics` 48,364 to 49,602 cycles, `prog_amo_ops` 16,115 to 17,908, `prog_lrsc` 8,226
  to 8,824 and `prog_lrsc_snoop` 19,355 to 26,175 (not analysed further). No target covers atomics.
- The ownership error of an atomic that a flush cancelled is logged three cycles later than a
  store-buffer line's (`doc/spec_store.rst`), so another imprecise error that arrives up to two cycles
  after it is logged first. `audit_errlog_own_lag` makes errors meet this closely and checks that order.
- The harness takes an ownership error on a line without a committed plain store as a flushed atomic's,
  and any other one as a store-buffer line's, whose line must keep its old contents. A test that gave an
  interrupted atomic an error on a line that plain stores had written earlier would fail in the harness,
  not in the design. No test does this.
- The hold-off monitor takes a WriteBack of the reserved line, or a snoop that finds it gone after a
  fetch into its set, as the end of an LR's hold-off. Whether the line-left event came before such a
  snoop left the check stage cannot be seen at the ports, so a design that let a snoop pass a few cycles
  early would not be caught. The monitor also takes only an SC to the reserved line, not any SC, as an
  early end, which is stricter than `doc/spec_ordering.rst`.
- A stale ownership request completes under MSHR id 0, which it shares with a real MSHR. The real
  MSHR's fill can end a stale wait, and the stale completion can end a real wait on MSHR 0, one lookup
  early in both cases. Neither takes the other's error (`doc/spec_cache.rst`). A store to a line that a
  load miss has just brought in also asks the allocator for ownership once more than it needs, about six
  cycles (`own_at_last_beat`, `make unit-dc`). No data is lost or duplicated.
- `make formal` covers nine units (`doc/test_plan.rst`). The arbiter's and write-back buffer's progress
  bounds count only cycles in which they advance, no proof shows that an ownership request is accepted
  in the end or that a claimed line reaches its claimant, and that the cache raises its leaving-line
  flag from a line's invalidation until its event, which the exposed-load rule needs, is not proved.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports.
