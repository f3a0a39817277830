# Gladiolus-LSU

Gladiolus-LSU is the load-store unit of a 4-wide out-of-order RV64 core. It has two load pipes and one
store-address pipe, a 64-entry load queue, a 48-entry store queue, a 16-line committed store buffer, a
64 KiB 4-way VIPT L1 data cache with 16 MSHRs and an 8-entry write-back buffer, a credited link to a
private L2, and a 32-entry DTLB. The design is SystemVerilog for one clock near 425 MHz in ASAP7.

```
             decode lookup      dispatch      load issue x2    store addr / data     commit
                  |                |               |                 |                  |
                  v                v               v                 v                  v
   +---------------------------------------------------------------------------------------+
   |  gl_mdp (store sets)      +---------+    +---------+        +---------+              |
   |  (gl_at, gl_vt, gl_vpf)   | gl_ldq  |<-->| gl_agu  |<------>| gl_stq  |              |
   |                           | 64 ent. |    | LS0/LS1 |        | 48 ent. |              |
   |                           +----+----+    | DTLB 32 |        +----+----+              |
   |                                |  LS3    +----+----+             | commit            |
   |                                |              | LS0 bank req     v                   |
   |                           +----+--------------+----+       +-----------+            |
   |                           |        gl_dc           |<----->|  gl_sbuf  |            |
   |                           | 8 banks x 4 ways, tags |       |  16 lines |            |
   |                           +-----------+------------+       +-----+-----+            |
   |                                       |  fills, victims,          | ownership        |
   |                                       |  snoops                   v                  |
   |                           +-----------+-----------------------------+                |
   |                           |  gl_mshr: 16 MSHRs, write-back buffer   |   gl_regs      |
   |                           +-------------------+---------------------+                |
   |                                               |                                      |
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
  forwarded data, prediction verification, and the store-load and load-load ordering checks that raise
  flush requests.
- A 48-entry store queue with byte-mask forwarding from several older stores and partial overlaps.
- A store-set dependence predictor (1,024-entry SSIT, 64-entry LFST) that makes loads wait for the
  address of a store they conflicted with before, trains on store-load violations, clears itself every
  2^20 cycles and withholds value predictions from loads that depend on a store in flight.
- A 16-line store buffer that coalesces by physical line, forwards to loads, and drains doublewords into
  the cache with read-merge-write, line pinning, ownership requests, a watermark and an age limit.
- A 64 KiB, 4-way, 64-byte-line VIPT data cache with eight data banks of one-port macros, three tag
  copies, MESI line state in flops, tree-PLRU, bank arbitration for two reads and one write per cycle,
  and snoop lookup by colour.
- 16 MSHRs with one allocator for both pipes and the store buffer in LS4, working from registered
  misses and a victim way that the cache proposes in LS3, merging of up to 8 loads, victim eviction at
  allocation, an 8-entry write-back buffer, and snoop resolution against both.
- The L2 link with four credited channels and a 256-bit data path.
- Atomics (every RV64A AMO, LR and SC) and I/O loads run at the ROB head in the store buffer's drain
  path, with an LR reservation and a 64-cycle snoop hold-off. I/O stores drain in commit order as
  uncached writes.
- A register block with run-time enables, an imprecise-error log and event counters (`sw/gl_lsu_regs.h`).

Not built yet (the top level drives their outputs idle, and `doc/` specifies them):


The build options `VP_EN`, `VPF_EN` and `MDP_EN` select the predictors. Each combination has its own file
list in `rtl/builds/`, and `rtl/gl_lsu.f` is the default build with all three.

## Building and testing

The test command is `make ci`, which runs `make lint elab test`. `.ci/run` installs the packages
it needs (Debian `make`, `g++`, `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and
`qemu-user`) and calls it. Verilator 5.052, slang, Yosys with `read_slang` and eqy are expected on `PATH`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the eight builds |
| `make elab` | Yosys reads the design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Programs built and traced, the cache-cluster and store-set unit benches and the top-level test list |
| `make mutants` | Every row of the mutant table (`dv/mutants/`) on its own copy of the RTL, `MUT_JOBS` rows at a time |
| `make mutants-dc` | The mutant rows of gl_dc, gl_mshr and gl_l2if only |
| `make model` | The two Rumur models of the link protocol and the load pipe (outside CI) |

Spike is not served by the package registries used here, so QEMU user mode (`qemu-riscv64` from
Debian's `qemu-user`) stands in for it. Its per-instruction CPU-state log supplies the commit trace that
the harness replays. The test programs are the project's own and live in `dv/tests/cases/`.

The core model issues loads ahead of older store addresses and carries out the LSU's flush requests. A
second hart in the L2 model writes and reads the data that the programs use, and an RVWMO checker decides
every committed load of a trace run from the L2's order of writes (`doc/test_plan.rst`). A second harness,
built without the store-set predictor, runs the tests that end in `_mdp0`, and a third, with a store-set
clear period of 16,384 cycles instead of 2^20, runs `ss_clear`.

## Results

Figures measured by `make test` on the default build. Each is compared with the requirement it serves.

| Figure | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Load-to-use on dependent L1 hits | 4 cycles | 4 cycles | `perf_load_to_use`, `dir_chain` |
| Loads per cycle on a bank-conflict-free stream | 2 | 2.000 (lpc_window) | `perf_bank_stream` |
| Stores per cycle on the same stream | 1 | 1.000 (spc_window) | `perf_bank_stream` |
| Fill bandwidth, streaming misses, L2 at 30 cycles | at least 80% of 32 B/cycle | 84.2% (26.9 B/cycle) | `perf_fill_bw_rotate` |
| Fill bandwidth, streaming misses, cache-cluster bench with its load-queue stand-in | at least 80% of 32 B/cycle | 83.8% (26.8 B/cycle) | `unit-dc bw_stream_miss` |
| Fill bandwidth, unit-stride stream | none, for comparison | 8.0 B/cycle | `perf_fill_bw_unit` |

`make test` ran 167 tests: 164 passed, none failed unexpectedly, and 3 are expected failures listed in
`dv/tests/known_failures.txt`. Its trace runs counted 4,219 store-load violations and 7,198 exposed-load
flushes, and the RVWMO checker accepted every committed load. `make lint` is clean on all eight builds
and `make elab` finds no latch, loop or driver fault. `make model` passed all eight Rumur configurations (about ten minutes in all).

`make synth` (ASAP7, before placement, ideal clocks, WC corner for setup, BC for hold), run on the tree
with the LS4 stage but before the flush change of the LS3 outputs, gives 99,057 um2 in all, of which
30,271 um2 are 44 fakeram_256x64 macros in gl_dc. Per unit: gl_dc 42,421, gl_ldq 17,894, gl_sbuf 12,963,
gl_stq 10,817, gl_mshr 8,419, gl_agu 4,835, gl_regs 1,189 and gl_l2if 484 um2. Setup at 425 MHz is not
met: the worst slack is -65.5 ps on 101 endpoints (it was -730 ps on 5,752 endpoints with allocation in
LS3). Hold passes (+14.5 ps). The target exits non-zero because the predictor's area share cannot be
measured while the predictor is not built.

## Known issues

See `dv/tests/known_failures.txt` for every test that fails today with its reason. In short:

- The margin of the streaming-miss fill bandwidth over 80% is small (84.2% at `perf_fill_bw_rotate`,
  83.8% at `unit-dc bw_stream_miss`): the stream is bound by the MSHR busy time of about 37 cycles.
- Atomics and I/O accesses run without flushes around the start of an access from the second hart's
  random traffic. An ownership error on an atomic under translation reports the physical address as its
  exception value, because the STQ keeps no virtual address.
- `ss_late_25` and `ss_late_100` see two store-load violations where the test allows one. A load waits
  only for the last dispatched store of its set, and when an older store of the set gets its address
  later than that one, the load runs ahead of it and violates again. The specification allows this.
- The periodic clear of the store-set table is tested at a period of 16,384 cycles (`ss_clear`, on a
  third harness) and at 256 in the unit bench. No test runs the product period of 2^20 cycles.
  `ss_clear` sees seven violations after the clear where the test allows one, because the stores
  already in flight are not named in the LFST under the pair's new set.
- Coverage, formal and mutant runs are not yet part of CI. The cache cluster's share of the mutant
  table has three survivors (m21, m31, m39) that need new tests, and the table was first run before it
  was committed (`dv/mutants/README.md`).
- Only the default build runs the tests. The other seven builds are linted. They differ in gl_mdp, which
  the builds without `MDP_EN` leave out, and in units that are not built yet.
- Timing at 425 MHz is not met after synthesis (`make synth`, worst setup slack -65.5 ps, 101
  endpoints). 100 of them are the fill-beat notice, which runs from the response register of gl_l2if
  through the MSHRs' beat decode into the load queue's replay pick and its 64-to-1 VA mux. One path from
  `i_flush_rob_id` to `o_ld_cmpl_valid` failed by 50.5 ps; the flush is now left off the LS3 outputs,
  which has not been synthesized again.
- `syn/config.mk` raises the flow's SYNTH_MEMORY_MAX_BITS to 6,144, because the load queue's 5,568-bit
  entry payload is a flop array with many read ports. This eases a flow limit and awaits approval, or
  the payload must be split.
- `make pnr` has not been run. At about 524,000 cells the layout will have to go unit by unit.
