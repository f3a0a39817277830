Specification
=============

Gladiolus-LSU is the load-store unit of a 4-wide out-of-order RV64 core. Each cycle it accepts two loads
and one store address from the core's issue logic, translates them, and answers loads from the store
queue, the committed store buffer or a 64 KiB L1 data cache. Misses go to a private L2 over a credited link
of our own definition. Alongside the memory path sits an address-first, value-next load value predictor
with value prefetching, following "AVPP: Address-first Value-next Predictor with Value Prefetching for
Improving the Efficiency of Load Value Prediction", and a store-set dependence predictor. Every load stays
legal under RVWMO while loads run ahead on predicted values.

The rename stage, ROB, register file, issue selection, L2, L2 TLB and second hart are outside the block
and are modelled in the testbench. What the LSU shows at its ports is specified in ``interface.rst``, and
the register block in ``registers.rst``. This document and the ``spec_*.rst`` files describe how the block
works inside.

Block diagram
-------------

::

      core:   decode lookup     dispatch      load and store issue      commit, flush
                   |               |                  |                       |
         +---------v--------+  +---v--------+  +------v---------+   +---------+
         | gl_at  P0 P1 P2  |  | gl_mdp     |  | gl_agu         |<->| L2 TLB  |
         | 512 entries      |  | SSIT 1,024 |  | 2 load pipes   |   | (model) |
         +----+---------+---+  | LFST 64    |  | 1 store pipe   |   +---------+
              |         |      +-----+------+  | DTLB 32        |
         +----v---+ +---v----+       |         +---+--------+---+
         | gl_vt  | | gl_vpf +-------|-- slot -->+        |
         | 64     | | 8 out  |       |             |        |
         +----^---+ +----+---+  +----v-------+ LS2 |   +----v-------+
              |          |      | gl_ldq     |<----+-->| gl_stq     |
              |          |      | 64 entries |<------->| 48 entries |
              |          |      +----+-------+ forward +----+-------+
              |          |           | LS3                   | commit
              |          |      +----v-------+  drain  +-----v------+
              +----------|------+ gl_dc      |<------->| gl_sbuf    |
           store bytes,  +----->| 64 KiB     |         | 16 lines   |
           snoops, fills        +----+-------+         +------------+
                                     |
                                +----v-------+
                                | gl_mshr    |  16 MSHRs, 8 write-back entries
                                +----+-------+
                                     |
                                +----v-------+
                                | gl_l2if    |  request, response, snoop, data
                                +----+-------+
                                     |
                                 private L2 (model)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Unit
     - Contents
     - Described in
   * - gl_lsu
     - Top level, register block, build options
     - this document, ``registers.rst``
   * - gl_agu
     - Two load-address pipes and one store-address pipe (LS0 and LS1), 32-entry DTLB, PMA check, L2 TLB
       port
     - ``spec_pipeline.rst``, ``spec_translation.rst``
   * - gl_ldq
     - 64-entry load queue, replay scheduler, LS3 result merge and writeback, prediction verification,
       ordering checks
     - ``spec_pipeline.rst``, ``spec_ordering.rst``
   * - gl_stq
     - 48-entry store queue, byte-mask forwarding, violation search, commit into the store buffer
     - ``spec_store.rst``
   * - gl_sbuf
     - 16 committed lines with byte masks, coalescing, forwarding, drain, value-table updates, atomics and
       uncached stores
     - ``spec_store.rst``, ``spec_ordering.rst``
   * - gl_dc
     - Data banks, tag copies, line-state flops, bank arbitration, replacement, snoop lookup, fill and
       victim paths
     - ``spec_cache.rst``
   * - gl_mshr
     - 16 MSHRs, 8-entry write-back buffer, snoop resolution, fill sequencing
     - ``spec_cache.rst``
   * - gl_l2if
     - Credit counters, response register, snoop buffer of the L2 link
     - ``spec_link.rst``
   * - gl_at, gl_vt, gl_vpf
     - Address table, value table, value prefetch engine
     - ``spec_predictor.rst``
   * - gl_mdp
     - Store sets
     - ``spec_ordering.rst``

What is built
-------------

Every unit in the table above is built and runs at the top level in the default build. The memory path
is gl_agu, gl_ldq, gl_stq, gl_sbuf, gl_dc, gl_mshr, gl_l2if and the register block. gl_ldq contains the
replay scheduler, the prediction check and the store-load and load-load ordering checks that drive
``o_flush_req_valid``, and it reports each violation and exposed-load flush to the register block's
counters. Load misses and the store buffer's ownership requests are allocated in LS4 (gl_ldq_ls4,
gl_mshr_alloc). gl_sbuf_amo runs atomics, LR/SC with its reservation and snoop hold-off, and I/O accesses
at the ROB head. gl_sbuf_hold holds snoops to a store-buffer line for up to 32 cycles so that the drain
can write it first. The value predictor (gl_at, gl_vt, gl_vpf in ``rtl/vp``) and the store-set predictor
(gl_mdp) are built as well, and the build options below can leave them out.

The tests known to fail are listed with their reasons in ``dv/tests/known_failures.txt``. The list
holds the strided kernels whose prediction coverage is below the 40% target. The store buffer also has two known weaknesses on ownership
errors, described in ``spec_store.rst``.

Addresses and geometry
----------------------

Virtual addresses are 48 bits and physical addresses 56 bits. A line is 64 bytes and the cache has 256
sets, so the set index is VA[13:6] and the tag is PA[55:12]. The two index bits above the 4 KiB page
offset, VA[13:12], are the line's colour. Ages inside the LSU are queue positions with a wrap bit.
Instructions are ordered by ROB id relative to ``i_rob_head``.

An access that fits inside one aligned doubleword completes in one pass whatever its alignment. An access
that crosses a doubleword boundary raises the address-misaligned exception, which RISC-V permits, so no
access ever touches two lines or two pages.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Target
     - Figure
     - Measured by
   * - L1-hit loads and stores sustained on a bank-conflict-free stream
     - 2 loads and 1 store per cycle
     - ``make test`` (``perf_bank_stream``)
   * - Load-to-use latency
     - 4 cycles
     - ``make test`` (``perf_load_to_use``, ``dir_chain``)
   * - Fill bandwidth on streaming misses, L2 model at 30 cycles (from a request on the link to its first
       GrantData beat on the link)
     - at least 80% of 32 bytes per cycle
     - ``make test`` (``perf_fill_bw_rotate``)
   * - Committed loads carrying a used prediction, strided-array kernels
     - at least 40%
     - ``make test`` (``vp_stride_*`` kernels and ``vp_tight_loop``)
   * - Used predictions that are correct, all kernels
     - at least 99.5%
     - ``make test`` (every trace run)
   * - Area of gl_at, gl_vt and gl_vpf
     - at most 10% of the LSU
     - ``make synth``

The README gives the measured results with the run that produced them.

The bandwidth stream loads one doubleword per line and rotates that doubleword through the line, so the
banks share the load traffic. We budget it as follows. With a 30-cycle L2 an MSHR is busy for about 37
cycles: about 2 from allocation to the request, 32 from the request to beat 0 (30 of them between the two on the link), one more beat and 2 to ``fill_done``. Counting
the cycle before it is allocated again, 16 MSHRs carry at most 16 x 64 / 38, about 26.9 bytes per cycle,
which is 84% of the fill path. A line costs each bank one fill write, and the miss pass of its load costs
one bank a read. The loads waiting for the line take their data straight from the fill beat
(``spec_cache.rst``) and need no second read, and a miss pass that loses its bank still allocates from its
tags alone. A bank therefore sees about 1.1 accesses per line on this stream, and at most two per line on a
stream whose loads all fall in one bank, which leaves the MSHRs as the limit in both. A unit-stride stream
is capped at 16 bytes per cycle by the two 8-byte load pipes and is reported without a target.

The cache-cluster bench (``make unit-dc``, ``bw_stream_miss``) drives the cache with a C++ stand-in for the
load queue that neither uses the fill notice nor completes loads from the fill, so its figure does not
measure the design's load queue. The top-level stream
(``make test``, ``perf_fill_bw_rotate``) runs the real load queue.

Errors
------

Every error the LSU can see and its outcome:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Access crosses a doubleword boundary
     - Address-misaligned exception, precise (cause 4, or 6 for a store or AMO).
   * - Atomic not aligned to its size
     - Address-misaligned exception, precise (cause 4 for LR, 6 for SC and AMO).
   * - Non-canonical address, invalid leaf, permission failure, A clear, or D clear on a store
     - Page fault, precise (cause 13 or 15).
   * - Walk reports an access fault
     - Access fault, precise (cause 5 or 7).
   * - Physical address in no PMA region, untranslated address with any of bits 63:48 set, or an
       atomic to an I/O region
     - Access fault, precise (cause 5 or 7).
   * - GrantData with error for an MSHR with waiting loads
     - The line is not installed. Every load waiting on that MSHR id completes with a load access fault.
   * - Grant or GrantData with error for the store buffer's ownership request
     - Imprecise. The line's bytes are discarded, the value table is cleared, and the error is logged
       (ERR_INFO 1). A failed Upgrade leaves the line in S.
   * - WriteBackAck with error
     - Imprecise. The write-back entry is freed and the error is logged (ERR_INFO 2).
   * - NcAck with error for a WriteNC
     - Imprecise, logged (ERR_INFO 3).
   * - NcData with error for a ReadNC
     - Load access fault, precise, on the I/O load.
   * - Error on the ownership request of an atomic
     - Access fault on the atomic, precise (cause 5 for LR, 7 for SC and AMO), with the atomic's effective
       address as the exception value. Nothing is written.
   * - Prefetch that misses the DTLB, faults, targets I/O, finds the MSHR gate closed or meets a fill
       error
     - Dropped and counted. A prefetch never raises an exception or starts a walk.
   * - Snoop to an absent line
     - Answered as a miss (state I, no data).
   * - Link message that no state expects (listed in ``spec_link.rst``)
     - Assertion in simulation and the sticky protocol error bit in ERR_STATUS.

When several exceptions apply to one access, the order of ``spec_translation.rst`` decides which is
reported. An imprecise error sets ERR_STATUS bit 0 and records the line or byte address in ERR_ADDR and the
source in ERR_INFO. Only the first error is kept until software clears the bit, and ``o_err_irq`` stays high
while the bit is set. A committed store whose ownership request failed is lost, which is why the error is
raised to software.

Reset
-----

There is one clock domain and one synchronous active-low reset. The LSU and its L2 link form one reset
domain, and the L2 and the L2 TLB must be reset with the LSU, because the L2 would otherwise hold credits
and line ownership that the LSU has forgotten. Resetting the LSU alone is not supported. What the ports
do during and after reset is stated in ``interface.rst``.

Reset clears flops only. The tag and data macros, the value-table data macros and the SSIT macros keep
their contents, which are unreachable behind cleared valid bits, so one reset cycle is enough for them.
The address table keeps its valid bits in its macros, so after reset it writes one invalid row a cycle
in every bank for 128 cycles. Until that sweep ends, every read of the table counts as invalid, lookups
make no prediction and the bank writes of updates are dropped. An update still enters the write-through
buffer, so an entry that the buffer holds when the sweep ends keeps its training (``spec_predictor.rst``).

The core must be reset together with the LSU. The LDQ, the STQ and the predictor's in-flight counts hold
entries for instructions that only the core's ROB commits or flushes, so a core reset alone would leave
them waiting for good.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - State
     - After reset
   * - Cache lines
     - Every line invalid (dirty data is lost), PLRU state zero.
   * - LDQ, STQ, store buffer
     - Empty. Committed stores not yet drained are lost.
   * - MSHRs, write-back buffer
     - Free. Fills and write-backs in flight are forgotten.
   * - L2 link
     - Credits held by the LSU zero, snoop buffer empty, response register empty.
   * - DTLB
     - Every entry invalid, both walk slots free, fault records clear.
   * - Address table, value table, prefetch engine
     - Value-table valid bits clear, address-table sweep started (128 cycles without predictions),
       update queue and write-through buffer empty, no prefetch outstanding.
   * - Store sets
     - SSIT valid bits clear, LFST empty, clear interval restarted.
   * - LR reservation
     - Clear, snoop hold-off off.
   * - Registers
     - CTRL enables set, ERR_STATUS, ERR_ADDR and ERR_INFO zero, counters zero.

Build options
-------------

Three options select the predictors at build time. They are the defines ``GL_VP_EN``, ``GL_VPF_EN`` and
``GL_MDP_EN``, which ``gl_pkg`` turns into VP_EN, VPF_EN and MDP_EN. Each defaults to 1, and every one of
the eight combinations is linted and elaborated (file lists in ``rtl/builds``). The default build runs
every test, and each of the other seven runs a smoke set on a harness of its own (``test_plan.rst``). A
feature left out is not built at all, and its outputs and counters are tied to zero. ``make elab`` fails
when a build holds an instance of a unit that its options leave out, or any wire or flop under that
instance's name, and when a unit that the options call for is missing or has no flops. The run-time
enables in CTRL only switch a built feature off (``registers.rst``).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Option
     - Effect when 0
   * - VP_EN
     - No value table and no value prediction. ``o_pred_valid`` is always low. The address table stays
       only if VPF_EN is 1.
   * - VPF_EN
     - No prefetch engine. With VP_EN set, demand loads of confident zero-stride loads fill the value
       table instead (``spec_predictor.rst``).
   * - MDP_EN
     - No SSIT and no LFST. Loads never wait on stores, violations still flush, and the store-set
       condition of the prediction use rule always holds.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - VP_EN
     - VPF_EN
     - MDP_EN
     - Built
   * - 1
     - 1
     - 1
     - Everything (the default).
   * - 1
     - 0
     - x
     - Address table and value table, no prefetch engine. Demand loads fill the value table.
   * - 0
     - 1
     - x
     - Address table and prefetch engine without a value table. Confident address predictions prefetch
       lines into the L1D only, and no value is predicted.
   * - 0
     - 0
     - x
     - Neither address table nor value table nor prefetch engine.

MDP_EN adds or removes gl_mdp in every row. The eight builds therefore differ in which of gl_at, gl_vt,
gl_vpf and gl_mdp they contain, each selected by its own generate block in ``gl_lsu`` (gl_at is present
when VP_EN or VPF_EN is set). They also differ in the BUILD register, and ``i_disp_ld_pred_used`` is
ignored when VP_EN is 0.

Open points
-----------

An eviction raises its line-left event 3 or 4 cycles after the line's state flops are cleared
(``spec_cache.rst``), and the LR reservation in gl_sbuf_amo is cleared by that event only. An SC that
writes in between is refused by the line-state check of its write and asks for ownership again. The
event clears the reservation before the line can be in E or M again, by this count. A refill of the
line needs a miss or an ownership request that finds the line gone, which is at least the cycle after
the clear, then the registered allocation (one cycle), the request on the link (one), the L2's answer
no sooner than the next cycle, and two data beats, so the line is back no earlier than 5 cycles after
the clear, and an SC that writes it passes its merge step later still. The margin over the event's 4
cycles is therefore about one cycle, and it rests on this count alone. No test, assertion or model
places an SC write in the window. The value table does not have this
window, because it watches the allocation (``spec_predictor.rst``).

Registers
---------

The register map, the run-time enables, the error log and the event counters are specified in
``registers.rst`` and in ``sw/gl_lsu_regs.h``.

Further documents
-----------------

* ``spec_pipeline.rst``: load pipeline, store-address pipe and load queue
* ``spec_store.rst``: store queue, forwarding and store buffer
* ``spec_cache.rst``: data cache, MSHRs and write-back buffer
* ``spec_link.rst``: the L2 link protocol
* ``spec_ordering.rst``: memory ordering, store sets, fences, atomics and I/O
* ``spec_predictor.rst``: address table, value table and value prefetch engine
* ``spec_translation.rst``: DTLB, walks and permissions
* ``protocol_models.rst``: the Rumur models of the link protocol and the load pipeline, and the rules
  they found
* ``test_plan.rst``: the testbenches, the RVWMO checker and the cover points
