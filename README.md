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
  cycle, counting of in-flight instances and training at commit through an update queue, a 64-entry
  value table kept coherent with committed stores, atomics, snoops and evictions, and a prefetch engine
  with 8 outstanding prefetches in idle load-pipe slots. The value table's data sits in two register-file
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

The test command is `make ci`, which runs `make lint elab test formal mutants`. `.ci/run` installs the packages
it needs (Debian `make`, `g++`, `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and
`qemu-user`) and calls it. Verilator 5.052, slang and Yosys with `read_slang` are expected on `PATH`,
SymbiYosys with the Yices and Bitwuzla solvers for `make formal`, and eqy for `make mutants`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the eight builds |
| `make elab` | Yosys reads each of the eight builds and fails on a latch, combinational loop, undriven or multiply driven net, or when a build holds a predictor unit that its options leave out or lacks one they call for |
| `make test` | Programs built and traced, the cache-cluster, store-set and predictor unit benches, the predictor model's self-check and the top-level test list |
| `make formal` | SymbiYosys proofs of `dv/formal/` at small sizes, two at a time |
| `make synth` | ASAP7 synthesis and timing before placement, with the area of each unit (outside CI) |
| `make model` | The two Rumur models of the link protocol and the load pipe (outside CI) |
| `make mutants` | Every row of the mutant table (`dv/mutants/`) on its own copy of the RTL, `MUT_JOBS` rows at a time |
| `make coverage` | Line and branch coverage of `rtl/` over the top-level list and the three unit benches, built again with Verilator's coverage points, against 90% (outside CI) |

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
| Correct used predictions, all 176 trace runs | at least 99.5% | 99.66% (405,690 of 407,074) | every trace run |

`make test` ran 292 tests: 282 passed, none failed unexpectedly, and 10 are expected failures listed in
`dv/tests/known_failures.txt` (the strided kernels below the coverage target). The count covers the
top-level list on nine harnesses (the eight builds and the short store-set clear), the cache-cluster and
store-set unit benches, and it leaves out the 12 tests of the predictor unit bench and the predictor
model's self-check, which also passed. The 176 trace runs counted 5,181 store-load violations and 32,612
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

`make model` passes all eleven Rumur configurations, each inside its five minutes on two threads, the
longest in 139 s at a machine load of 11 to 20 on eight cores (`doc/protocol_models.rst`).

`make coverage` reached 98.8% of the line points (983 of 995) and 99.0% of the branch points (1,049 of
1,060) of `rtl/` on the current RTL, against the 90% of the requirements. The figures per unit and the
points that no test reaches are in `doc/test_plan.rst`. The only exclusion is
the assertion and statistics code under `` `ifndef SYNTHESIS `` (`dv/coverage/exclusions.txt`). The run
took 18 minutes from an empty build folder with `make -j8 coverage COV_JOBS=8` while little else ran.
The target is not part of `make ci`, which would then take about an hour.

`make formal` passes all 23 SymbiYosys runs over gl_fifo, gl_rr_arb, gl_dc_arb, gl_l2if, gl_mshr_wbb,
gl_dc_state, gl_stq_fwd, gl_ldq_order and gl_mshr_alloc, each a complete k-induction proof (ordering,
nothing lost or duplicated, credits, exclusive line states, forwarding from the youngest older store and
never from a younger one, flushes from the oldest store-load or exposed load, one MSHR per line, no merge
after the first fill beat, and bounded progress), in 1,023 s on eight cores at a load average of about
19 (`doc/test_plan.rst`). Each property is also a concurrent assertion that every simulation runs.

`make mutants`, the last stage of `make ci`, runs the 39 rows of `dv/mutants/mutants.tsv`, each on its
own copy of the RTL. In `.ci/run` it killed 35, proved 3 equivalent with eqy and left m48, which is
listed as a known failure (`dv/mutants/README.md`). m51 left the table when its line went, and m58 and
m59 were drawn in its place. `.ci/run` took 42 minutes on eight cores with a synthesis running beside
it, 23 of them in the mutant stage. After the address-table cuts, `dv/mutants/run.sh at` killed all four
rows of the address table, m48 among them, so no row of the table survives (`dv/mutants/README.md`).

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
- Mutant row m48 survives its tests and is listed in `dv/tests/known_failures.txt`, so it does not fail
  `make ci`. Its fault shows only after a reset of a single cycle, as one stale prefetch candidate. The
  other 38 rows are killed or proved equivalent, and none is waived (`dv/mutants/README.md`).
- The counters VT_HITS, the three prefetch counters, HITS, BANK_CONFLICTS, VIOLATIONS and
  EXPOSED_FLUSHES count internal events, so the tests only bound them.
- Atomics pay for the exact exception value of an ownership error. An atomic whose address arrives while
  an older atomic still waits for the head engine is translated again later, so programs that keep
  several atomics in flight run slower. Measured with `make test` on the same harness before and after
  this rule: `prog_atomics` 48,364 to 49,602 cycles, `prog_amo_ops` 16,115 to 17,908, `prog_lrsc` 8,226
  to 8,824 and `prog_lrsc_snoop` 19,355 to 26,175 (not analysed further). No target covers atomics.
- `make coverage` measures lines and branches only. The cover points of `doc/test_plan.rst` rest on the
  tests named there, because the RTL has no cover properties to count.
- `make formal` covers nine units (`doc/test_plan.rst`). The arbiter's and write-back buffer's progress
  bounds count only cycles in which they advance, no proof shows that an ownership request is accepted
  in the end, and that the cache raises its leaving-line flag from a line's invalidation until its event,
  which the exposed-load rule needs, is not proved.
- `make pnr` fails. It lays out the LSU unit by unit, and gl_agu, gl_l2if, gl_vpf and gl_regs are routed
  without DRC violations and meet setup and hold at WC and BC (`syn/README.md`). gl_vt has not been laid
  out on the current RTL, and gl_at had not finished routing, but after global routing it missed setup by
  88.8 ps at WC on the predicted value (`i_vt_lookup_data` to `o_pred_value`). gl_ldq, gl_stq, gl_sbuf,
  gl_dc, gl_mshr and gl_mdp are each over 40,000 cells and have no size parameter, so they are not laid
  out at all.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports.
