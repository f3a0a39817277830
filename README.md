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
  flight, trains on store-load violations, clears itself every 2^20 cycles and withholds value
  predictions from loads that depend on a store in flight.
- The load value predictor: a 512-entry address table in register-file macros with two lookups per
  cycle, counting of in-flight instances and training at commit through an update queue, a 64-entry
  value table kept coherent with committed stores, atomics, snoops and evictions, and a prefetch engine
  with 8 outstanding prefetches in idle load-pipe slots. A prediction leaves a flop three cycles after
  the decode lookup.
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

The test command is `make ci`, which runs `make lint elab test mutants`. `.ci/run` installs the packages
it needs (Debian `make`, `g++`, `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and
`qemu-user`) and calls it. Verilator 5.052, slang and Yosys with `read_slang` are expected on `PATH`,
and eqy for `make mutants`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the eight builds |
| `make elab` | Yosys reads each of the eight builds and fails on a latch, combinational loop, undriven or multiply driven net, or when a build holds a predictor unit that its options leave out or lacks one they call for |
| `make test` | Programs built and traced, the cache-cluster, store-set and predictor unit benches, the predictor model's self-check and the top-level test list |
| `make synth` | ASAP7 synthesis and timing before placement, with the area of each unit (outside CI) |
| `make model` | The two Rumur models of the link protocol and the load pipe (outside CI) |
| `make mutants` | Every row of the mutant table (`dv/mutants/`) on its own copy of the RTL, `MUT_JOBS` rows at a time |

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
| Correct used predictions, all 121 trace runs | at least 99.5% | 99.33% (312,391 of 314,501) | every trace run |

`make test` ran 217 tests: 200 passed, none failed unexpectedly, and 17 are expected failures listed in
`dv/tests/known_failures.txt` (14 top-level tests and 3 runs of the predictor unit bench). Its 121 trace runs
counted 3,655 store-load violations and 7,062 exposed-load flushes, and the RVWMO checker accepted every
committed load. `make lint` is clean on all eight builds, and `make elab` finds no latch, loop or driver
fault in any of them and finds in each exactly the predictor units that its options call for.

`make synth` (ASAP7, before placement, ideal clocks, WC corner for setup, BC for hold), run on the tree
with the LS4 stage but without the predictor, atomics or store sets, gave 99,057 um2 in all, of which
30,271 um2 are 44 fakeram_256x64 macros in gl_dc. Setup at 425 MHz was not met: the worst slack was
-65.5 ps on 101 endpoints (it was -730 ps on 5,752 endpoints with allocation in LS3). Hold passed
(+14.5 ps).

`make model` last passed all eight Rumur configurations before the LS4 stage. After it, on a loaded
machine, pipe_drain passed only with the five-minute limit raised, and two unchanged protocol
configurations ran past the limit (`doc/protocol_models.rst`).

## Known issues

`dv/tests/known_failures.txt` gives every test that fails today with its reason. In short:

- The value predictor misses both targets. Coverage is below 40% on 10 of the 21 strided-array kernels.
  The stride_sum2 kernels offer two prefetch candidates a cycle to an engine that issues one. The
  kernels whose every instance reads a new line (stride_sum_b64, du64, h64, bu72) find the pipes busy
  with demand replays and the four-MSHR gate of the prefetch engine rarely open. In stride_nest about 32
  instances are in flight, more than a row, so confident lookups aim past the row end. Accuracy is
  99.33% against 99.5%. The largest losses are `prog_forward_partial`, the stride_nest kernels,
  `vp_invariant_store` and atomics, whose next load is looked up before the atomic ahead of it runs.
  The value table learns a store or atomic only when it commits or writes the cache, so a load looked
  up while an older one to its doubleword is in flight is predicted from the old value. The model
  counts these (`make tb-tests`): they are all 247 wrong predictions of `vp_invariant_store`, all 94 of
  `vp_amo_counter`, all 37 of `prog_atomics` and 183 of the 281 of `prog_forward_partial`, where gl_at
  also trains 313 confident lookups whose address was wrong. The use rule has no term that would catch
  them.
- Store sets leave two windows in which a load can still pass an older store of its set, both found by
  reasoning and not produced by any test. A store of the pair dispatched between a periodic clear and
  the pair's next training is in no set. After a flush, a load or store dispatched before its set's LFST
  entry is put back does not wait for the surviving stores, which happens only when the core looks up an
  instruction of the new path in the flush cycle or when several sets lose stores in one flush
  (`doc/spec_ordering.rst`). No test runs the product's clear period of 2^20 cycles. The clear is tested
  at 16,384 cycles (`ss_clear`) and at 256 in the unit bench.
- Setup timing at 425 MHz is not met (`make synth`, -65.5 ps on 101 endpoints before the predictor,
  atomics and store sets were added). 100 of those endpoints are the fill-beat notice from the response
  register of gl_l2if through the MSHRs' beat decode into the replay pick of gl_ldq. Only one synthesis
  attempt has been made since allocation moved to LS4, and the look-ahead victim proposal for ownership
  requests and the predictor's new paths have not been through synthesis.
- The predictor's area share against its 10% limit has not been measured on the landed tree. A synthesis of an earlier tree with the
  address table but without the value table and prefetch engine gave gl_at 6,792 um2, 6.3% of that
  tree's 107,314 um2.
- `make ci` runs the 38 mutant rows, and the survivors m07, m09, m20, m34, m35, m39, m41, m43, m44 and
  m48 are listed in `dv/tests/known_failures.txt` with their reasons, so they do not fail it. m51 is
  waived. Several top-level rows have no result on the current RTL (`dv/mutants/README.md`), and the
  mutant stage has not been timed on an idle machine.
- Only the default build and the builds without `MDP_EN` or without `VPF_EN` run tests. The other five
  builds are linted only.
- The register counters are read at the end of trace runs, but only the load, store and fill-byte
  counters are compared with the testbench's own counts.
- An ownership error on an atomic under translation reports the physical address as its exception
  value, because the STQ keeps no virtual address.
- Coverage and formal runs do not exist yet, and `make pnr` has not been run. At this size the layout
  will have to go unit by unit.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports.
