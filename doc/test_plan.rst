Test plan
=========

We verify Gladiolus-LSU on two benches, and ``make test`` runs both. The top-level bench (``make
tb-tests``) drives the Verilated ``gl_lsu`` from a trace-driven core model, or from a directed driver that
sends lists of accesses straight at the ports. Behind the LSU sit an L2 model with a second-hart agent and
an L2 TLB model. The core model replays the commit trace that QEMU writes for each test program in
``dv/tests/cases/`` and checks every committed load value against it. Directed runs check each access at
commit against the transaction-level reference model. The cache-cluster bench (``make unit-dc``) drives
``gl_dc``, ``gl_mshr`` and ``gl_l2if`` directly and reaches cases that are hard to time from the core
ports.

Every run also checks the port rules of ``doc/interface.rst`` as they happen: wakeup in t+1 and exactly one
of writeback or cancel in t+3, completions only for instructions in the ROB, readies and valids low in
reset, the link credits and message order in the L2 model, and the RTL assertions. At the end of a run the
L2 snoops every line it granted to the L1 (newest first in each L1 set, stopping in a set once four lines
were found there) and compares the whole memory with the reference model. It then reads the error log and
the load, store and fill-byte counters.

Tests and results
-----------------

``dv/tests/tests.list`` names the top-level tests with their program, seed and options, and
``dv/unit/dc/unit.mk`` names the unit tests. A test whose options include ``--build NAME`` runs on a second
harness built from ``rtl/builds/gl_lsu_NAME.f``. Tests of both benches run in parallel. A test passes when it
exits with status 0 and prints its ``PASS`` line. A test that fails and is listed in
``dv/tests/known_failures.txt`` is reported as XFAIL and does not fail ``make test``. A listed test that
passes is reported as XPASS, so that the list gets updated. A crash, a time-out or a missing result line is
a failure even for a listed test. ``make test-summary`` then prints the counts of both benches and each
measured target next to its requirement, and says when a figure is below its target.

A subset runs with ``make tb-tests TB_TESTS="dir_smoke prog_misaligned"``. Logs are in
``$(BUILD_DIR)/tests`` and ``$(BUILD_DIR)/unit_dc/logs``.

Testbench policy
----------------

The store-load and load-load ordering checks are built in ``gl_ldq``, but the core model issues a load
only after the address of every older store has been sent. This is a policy of the testbench, not a mode
of the design. It keeps the store-load check from being exercised at the top level, and so far that check
has run only in a stand-alone bench of ``gl_ldq`` that is not part of ``make test``. The load-load check
is reached at the top level through snoops and evictions. The policy is dropped once a top-level test
verifies the store-load check.

The page-fault handler of the core model maps the page and then executes SFENCE.VMA for the faulting
address, once the store path is empty, before it executes the instruction again. The LSU may keep the fault
of a walk until an SFENCE.VMA, as the RISC-V privileged specification allows without Svvptc. A page that
faults again after its SFENCE.VMA fails the test.

Value predictor checks
----------------------

Every trace run carries a model of the predictor (``dv/harness/vp_model.cpp``) that watches the core-side
ports. It follows each load from its decode lookup to its commit, keeps an address-table entry for every
load PC, trained from the commit stream with the table of ``spec_predictor.rst``, and keeps the committed
memory image of this hart. The design trains its table some cycles after commit, at a time the
specification leaves open, so the model checks only what follows from the commit stream and from the port
timing.

The model's confidence is an upper bound on the design's. It applies every rule of the training table
except the one for a load that took a byte from the STQ, because whether a byte came from the STQ depends
on when the older store committed relative to the load's last pass. That rule can only lower the design's
confidence. The model computes the address-table index and the 12-bit in-flight key of every load PC as
``spec_predictor.rst`` gives them. Two PCs that share an entry or a key change each other's predictions in
ways the model does not follow, so the predictions of such PCs are not checked, and the run reports how
many were skipped. The test programs are far smaller than the 128 KiB that such a collision needs, but the
handler of misaligned accesses runs at its own PCs and can meet a program PC.

For every ``o_pred_valid`` in cycle t the model checks the following:

* The lookup of the same decode tag on the same lane was made in cycle t-3 (DR-13).
* The entry could be at confidence 7. Let p be the number of older instances of the PC since reset, counted
  at the lookup, committed or still in flight (in the LDQ, or looked up and not yet dispatched). For each
  of the entry's last 64 versions j (the state after commit j) whose confidence is 7, the predicted address
  is last_j + stride_j x (p - j + 1). Without such a version the prediction fails.
* The access at one of those addresses fits in a doubleword, and the value, sized and extended as the
  lookup asked, equals the committed image after the commits of cycle t-3 or of cycle t-2. A store updates
  the value table in the cycle after its commit and the lookup reads it in cycle t-1, so a store committed
  in t-2 may or may not be seen. A value that matches only an older image fails (correctness rule 3).
  While an AMO or SC is under way at the ROB head, the value it writes is accepted as well.

Any recent version is accepted because the design counts the instances whose updates it cannot see yet, so
all versions of a steady stride give the same address, and after a change of stride an older version
legally gives an address that the newer one would not. Such a prediction is wrong and the LDQ check
catches it. Sixty-four versions is a bound of the model, not of the specification. The committed image is
this hart's committed stores over the L2 model's memory, read through the current translation. The
second-hart agent gives its lines back unchanged, so a snoop never changes data here, and a write by
another hart to a byte that this hart also wrote is not modelled.

``make vp-model-check``, part of ``make test``, feeds the model hand-made port sequences and confirms
that it accepts a confident prediction of the committed value and of a value just stored, and that it
rejects a prediction from the wrong address, one below confidence 7, one older than a committed store and
one that comes two cycles after its lookup.

The core model checks the rest of the recovery: that a wrong used prediction completes with
``o_ld_cmpl_flush_younger``, and that no instruction that consumed a wrong value commits.

Coverage is the share of committed plain loads (atomics excluded) that carried a used prediction. Accuracy
is the share of those used predictions whose value equals the value the load wrote back. The core uses
every prediction that arrives. Each trace run prints both on its result line, and ``make test-summary``
reports the coverage of each ``vp_stride_`` test and of ``vp_tight_loop`` against the 40% target, and the
accuracy over the used predictions of all trace runs against the 99.5% target. The strided-array kernels
and ``vp_tight_loop`` also carry both targets themselves.

The model does not check the following:

* the rule for a byte from the STQ, the prefetch distance and the prefetch addresses, because none of
  them shows at the ports (a prefetch that misses sends a ReadShared that cannot be told from a load's),
* lookups lost to update reads (DR-11), because no port or counter shows them. The model counts confident
  lookups that got no prediction, which also counts value-table misses and store-set blocks,
* the store-set gate of the use rule, because the model has no store-set predictor,
* the value-table clear on SFENCE.VMA, because no test changes a mapping under a running program.

The value-table clear on a satp write and on a privilege change (DR-8) is tested by ``vp_switch``. Once a
marker load has committed and the fence after it holds dispatch, so that no access is in flight, the
testbench moves satp to a second page table that maps every segment to other physical pages, and later
moves the privilege to M, where the physical address is the virtual one. It copies the committed contents
to the new pages first, so the trace stays right. The program then rewrites the array and reads it again.
A value-table entry left over from the old pages would return the value from before the rewrite, because
the stores update only entries of the new physical addresses, and the model reports it as older than the
committed image. The core model itself keeps satp and the privilege constant, so the testbench overrides
both inputs from the switch on.

Atomics, I/O accesses and the ROB head
--------------------------------------

The core model dispatches an atomic as a load lane and the store lane in one group, sends its address and
(for SC and AMO) its data on the store ports, and waits for ``o_head_started`` and ``o_head_cmpl_valid``. It
never flushes an access from its ``o_head_started`` until it commits, so an access runs once. With
``--interrupt-sweep N`` the n-th atomic or I/O load to reach the ROB head gets an interrupt (n mod N) cycles
after it got there. Before or in the cycle of ``o_head_started`` the interrupt flushes the access, which runs
again, and after it the interrupt waits until the access commits. The run fails unless the sweep hit all three
cases, because a sweep that never reaches the start checks nothing.

Each committed value is checked against the trace, which QEMU cannot give for everything these tests do. The
core model then follows the program's own loop instead of failing:

* An LR or AMO that returns a value which the release agent replaced only after the atomic's
  ``o_head_started`` runs again, as the program's spin loop would. An old value read after the agent's write
  fails the run. An AMO runs again only when its write leaves memory unchanged (``amoswap`` of 1 onto 1, ``amoor``
  with 0), so a second execution is harmless.
* An SC that fails where QEMU's succeeded sends the loop back to its LR, but only if the L2 answered a snoop or
  took a WriteBack of the line since the LR. Otherwise the run fails, and so it does after 16 failures in a row.
* An atomic to the I/O region faults, and the handler skips it. The programs give such atomics operands that
  leave memory as it was, so the trace stays right.

The L2 model has a device at the base of the I/O region (``dv/harness/io_device.h``). Its doubleword at
0x40_0000_0100 is a FIFO, and every ReadNC of it pops one entry, whatever the size. A ReadNC answered with an
error pops nothing. The reference model numbers the entries by the FIFO reads committed before, so an I/O load
that runs twice, or a ReadNC that a flush should have cancelled, shows up as a wrong value, and at the end of
the run the device's reads must equal the committed ones. The rest of the region reads and writes as memory.
Every ReadNC must also follow an ``o_head_started`` of an I/O load by at least one cycle, one ReadNC per start.
An AMO that ran twice shows up in the old value of the next AMO to its doubleword and in the final memory
compare.

Two second-hart agents serve these tests. The snoop agent of the other tests takes lines and gives them back
unchanged, and ``--agent-symbols`` limits it to the lines of the named symbols. The release agent
(``--release-agent OLD``, ``dv/harness/release_agent.h``) works through rounds named by the symbols
``agent_flag_N`` and, optionally, ``agent_data_N``. Memory starts with OLD in each flag and zero in each data
doubleword. Once the L1 has owned a flag's line for 10 to 90 cycles, the agent writes the data and then the
flag, each under unique ownership, with the values the program saw under QEMU.

The checks and their bounds are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule
   * - Snoop latency (``--check-holdoff``)
     - Every snoop is answered within 96 cycles of being sent: the 64-cycle hold-off and 32 cycles for the
       snoop ahead of it and the answer.
   * - LR hold-off (``--check-holdoff``)
     - A snoop sent 4 or more cycles after an LR's ``o_head_started``, when no other snoop of the line was
       waiting, is not answered before 60 cycles after that start or the next SC to the line, whichever is
       first.
   * - Spin release
     - The agent gets a flag line within 200 cycles of asking, and no atomic returns the old value more than
       200 cycles after the agent's write.
   * - Store path
     - When a FENCE commits, and when an atomic starts, every doubleword written before it is owned by the L1
       (E or M in the L2's directory) or holds the reference value in the L2.
   * - Ownership
     - When an AMO or LR starts, the L2's directory lists its line as E or M for the L1.

The store-path check cannot see a store that waits in the store buffer while its line is already owned, so
it catches only a store path that reports empty before it has asked for ownership. Acquire ordering is
checked by value in ``prog_acquire_litmus``, whose loads must not return data from before the agent's write.
Whether the racing interleaving happens in a run is not counted, and the full check of outcomes against the
RVWMO-legal set is not part of these tests.

Cover points
------------

The tables list what must be hit in each area and the tests that hit it. "Stimulated" means the test
creates the case but no counter confirms that it happened. Where nothing covers a point the table says
why.

Pipelines and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Two hits per cycle, one on each pipe
     - ``hit_both_pipes``, ``dir_bank_stream``, ``perf_bank_stream``
   * - Two loads to one bank in one cycle, same row and different rows
     - ``bank_conflict``, ``bank_same_row``
   * - Dependent load issued 4 cycles after its producer
     - ``perf_load_to_use``, ``dir_chain``, ``prog_pointer_chase_sv39_2m``
   * - Wakeup cancelled and the load written back later
     - Every run with misses (the core model counts the cancels)
   * - Forwarding from several stores with partial overlap, and a load waiting for store data
     - ``prog_forward_partial``, ``dir_smoke``, ``dir_random``
   * - Every size, signed and unsigned, unaligned inside a doubleword
     - ``prog_mixed_sizes``, ``dir_smoke``, ``dir_random``
   * - Branch flush with loads in the pipes, and a flushed slot dispatched again
     - ``dir_random_flush``, ``prog_forward_partial``, ``prog_stride_nest_b24_agent``
   * - Backpressure on decode, dispatch, issue and commit
     - ``dir_random_flush``, ``prog_forward_partial``, ``prog_prefix_sum_credit1``
   * - Store data before and after the store address
     - Stimulated by every trace run with stores (the core model sends address and data on their own)

Cache and MSHRs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Two loads to one missing line in one cycle, and in neighbouring cycles (DR-1)
     - ``dr1_same_cycle``, ``dr1_back_to_back``, ``dir_dual_miss``
   * - A fill race (tag read before the fill's tag write)
     - ``fill_race``
   * - Loads completed from a fill beat, on both pipes, and one that finds no match and replays
     - Stimulated by ``dir_miss_stream`` and ``perf_fill_bw_rotate``. No counter confirms it, and the
       cache-cluster bench does not use the rule.
   * - A load that loses its bank with a tag miss and allocates from its tags alone
     - Stimulated by ``dir_miss_stream`` and ``perf_fill_bw_rotate``. No counter confirms it.
   * - Secondary misses merged into one MSHR
     - ``dir_dual_miss``, ``perf_fill_bw_unit``, ``bw_unit_stride``
   * - Every MSHR busy (MISS_FULL), and a miss that must retry
     - ``bw_stream_miss``, ``dir_miss_stream``, ``perf_fill_bw_rotate``
   * - Dirty victims with the write-back buffer full at one credit per channel (DR-6)
     - ``dirty_victims_min_credit``, ``dir_store_stream_credit1``, ``prog_copy_dirty_credit1``
   * - A snoop between two drain writes of one line (DR-2)
     - ``dr2_snoop_between_writes``
   * - A snoop that hits the write-back buffer, and a load to a line in it
     - ``snoop_hits_wbb``
   * - A second snoop of a line whose write-back entry already answered one, after the line was granted
       again
     - Not covered: no test reaches it yet.
   * - A victim held back because its way was filled in the last 16 cycles
     - Not covered by a counter. No directed test yet.
   * - A store to a line in the write-back buffer
     - Stimulated by ``random_mixed`` and ``dir_evict_dirty``
   * - An Upgrade lost to a snoop, answered with GrantData
     - ``upgrade_lost``
   * - Urgent drain ahead of loads
     - ``urgent_drain``
   * - Drain pin against an allocation in the same set, and a held ownership request
     - ``pin_alloc_race``, ``own_request_held``
   * - One line under two colours
     - ``colour_alias``, ``dir_alias_sv39``
   * - Eviction of a set with 7, 8, 12 and 16 lines in use
     - ``dir_evict_dirty_7lines``, ``dir_evict_dirty_8lines``, ``dir_evict_dirty``,
       ``dir_evict_dirty_16lines``

Link protocol
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - One credit per channel
     - ``dir_random_credit1``, ``dir_store_stream_credit1``, ``prog_copy_dirty_credit1``,
       ``prog_prefix_sum_credit1``, ``dirty_victims_min_credit``
   * - Late responses and a gap between the two GrantData beats
     - ``dir_random_credit1``
   * - Grants in S, E and M
     - ``dir_random_grants``
   * - Snoops from the second hart on lines the L1 holds
     - ``dir_random_agent``, ``dir_random_agent_written``, ``dir_evict_dirty_agent``,
       ``prog_mixed_sizes_sv39_agent``, ``prog_spill_reload_agent``, ``prog_stride_nest_b24_agent``
   * - A snoop to a line the L1 does not hold
     - ``prog_mixed_sizes_sv39_agent``, and the final snoops of every run
   * - Colour snoop before a grant under a new colour
     - ``dir_alias_sv39``, ``colour_alias``
   * - A protocol error setting the sticky error bit
     - Not covered: the L2 model sends only legal messages. Every run checks that the bit stays clear.

Translation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Every page size: 4 KiB, 2 MiB, 1 GiB
     - ``dir_random_sv39_4k``, ``dir_random_sv48_2m``, ``dir_random_sv39_1g``,
       ``prog_pointer_chase_sv39_2m``, ``prog_stride_sum_d8_sv48_1g``
   * - Sv39 and Sv48, U-mode and S-mode
     - ``dir_random_sv39_4k`` (U), ``dir_random_sv48_2m`` (S), ``prog_page_cross_sv48``
   * - Slow walks, walk requests held, responses out of order
     - ``dir_random_sv39_4k``, ``prog_page_cross_pagefault_sv48``
   * - Invalid leaf, page fault, handler and SFENCE.VMA
     - ``prog_mixed_sizes_pagefault``, ``prog_pointer_chase_pagefault_2m``,
       ``prog_page_cross_pagefault_sv48``, ``dir_random_pagefault``
   * - A or D clear
     - ``prog_mixed_sizes_clear_ad``
   * - Accesses on both sides of a page boundary
     - ``prog_page_cross_sv48``
   * - SUM and MXR
     - Not covered: the testbench has no option that maps user pages for S-mode or execute-only pages.
   * - Non-canonical address
     - Not covered: no test program or directed list forms one.
   * - satp change and SFENCE.VMA with a walk in flight (DR-8)
     - Stimulated by ``prog_page_cross_pagefault_sv48`` for SFENCE.VMA. A satp change is not covered,
       because the core model holds satp constant.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Cause 4, load address misaligned
     - ``prog_misaligned``, ``dir_smoke``, ``dir_random``
   * - Cause 6, store address misaligned
     - ``prog_misaligned``, ``dir_smoke``, ``dir_random``
   * - Cause 5, load access fault, from no PMA region and from a GrantData error
     - ``dir_pma_fault``, ``dir_fill_error``, ``prog_stride_sum_w16_fillerr``, ``fill_error_by_id``,
       ``random_errors``
   * - Cause 7, store access fault
     - ``dir_pma_fault``
   * - Cause 13, load page fault
     - ``prog_mixed_sizes_pagefault``, ``prog_mixed_sizes_clear_ad``, ``dir_random_pagefault``
   * - Cause 15, store page fault
     - ``prog_mixed_sizes_clear_ad``, ``dir_random_pagefault``
   * - Imprecise error on an ownership request, logged with its address
     - ``dir_ownership_error``, ``ownership_error``
   * - Imprecise error on a WriteBackAck
     - ``dir_random_wb_error``, ``prog_stride_scale_hu72_wberr``
   * - Imprecise error on a WriteNC, logged with its address
     - ``prog_io_writenc_error`` (known failure: I/O accesses are not built)
   * - Precise load access fault on a ReadNC error, with the load run again
     - ``prog_io_readnc_error`` (known failure)
   * - Access fault of an atomic to the I/O region (causes 5 and 7)
     - ``prog_amo_io`` (known failure)

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Readies, valids and credits low in reset, transfers offered in reset not taken
     - Every top-level run (power-on reset), ``dir_random_reset``, ``prog_mixed_sizes_reset``
   * - Reset in mid-traffic
     - ``dir_random_reset``, ``prog_mixed_sizes_reset``, ``reset_mid_traffic``
   * - An access in the first cycle after reset
     - Every top-level run (a register read is offered across the end of reset), ``reset_mid_traffic``
   * - 4 response and 2 snoop credits returned after reset
     - ``reset_mid_traffic``
   * - Counters restart at reset
     - ``dir_random_reset``, ``prog_mixed_sizes_reset``

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - FENCE waits for an empty store path, and every older store is in the cache under ownership
     - ``prog_fence_drain_agent`` (store-path check at every FENCE), ``dir_smoke``, ``dir_random``,
       ``dir_bank_stream``, ``dir_ownership_error``
   * - Stores to different lines drain in any order, bytes of one line in program order
     - Every run with stores (final memory compare)
   * - Store-load violation flushes the load, and a load in LS2 replays instead
     - Not covered at the top level: the core model does not issue a load ahead of an older store
       address (testbench policy above). Run only in the stand-alone ``gl_ldq`` bench.
   * - A line leaving the cache flushes exposed younger loads
     - Not covered. The LSU already raises flush requests in ``prog_spill_reload_agent`` and
       ``prog_page_cross_sv48``, and the core model carries them out, but no test checks that a required
       flush happens.
   * - Acquire LR and AMO followed by a load of data another hart wrote before the flag (DR-7)
     - ``prog_acquire_litmus`` (known failure: atomics are not built)
   * - Second-hart litmus outcomes against the RVWMO-legal set
     - Not covered: the snoop agent gives lines back unchanged, and the release agent checks only the
       acquire pattern above.

Predictor and store sets
~~~~~~~~~~~~~~~~~~~~~~~~

"Counted" means the model's figure of that name must be at least 1 for the test to pass.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Coverage of at least 40% on every strided-array kernel, accuracy of at least 99.5%
     - ``vp_stride_*`` (one for each ``stride_*`` kernel), accuracy also over every trace run
   * - Prediction exactly three cycles after its lookup (DR-13)
     - Checked on every prediction of every trace run, and measured by ``vp_latency``
   * - A one-load tight loop (DR-11)
     - ``vp_tight_loop`` (coverage and accuracy targets). Lookups lost to update reads are not counted.
   * - A load that takes bytes from the STQ, in-place prefix sum and spill/reload (DR-4)
     - ``vp_prefix_sum``, ``vp_spill_reload``, ``vp_vpf0_spill_reload``, in the accuracy over all runs
   * - A store commits to a predicted address between prediction and verification
     - ``vp_store_race`` (counted as ``vp_store_races``)
   * - A snoop invalidation races a value-prefetch fill
     - Stimulated by ``vp_snoop_prefetch``, ``vp_random_sum2_h24`` and ``vp_random_nest_b24``. No port
       shows the fill.
   * - A predicted load faults, or crosses a line
     - ``vp_fault_cross`` (counted as ``vp_used_faulted`` and ``vp_used_crossing``)
   * - Several instances of one load in flight across a flush
     - ``vp_flush_instances`` (counted as ``vp_flush_splits``), ``vp_random_*``
   * - A flush with prefetches outstanding
     - Stimulated by ``vp_flush_prefetch`` and ``vp_random_*``. No port shows an outstanding prefetch.
   * - Reset in mid-traffic with predictions on
     - ``vp_random_nest_b24``, ``vp_random_scale_w24``
   * - A loop-invariant load with stores to its doubleword, with and without the prefetch engine (DR-18)
     - ``vp_invariant_store``, ``vp_vpf0_invariant_store``. The check that no two valid value-table
       entries hold one physical address is an RTL assertion and not part of these tests.
   * - The build without VPF_EN
     - ``vp_vpf0_invariant_store``, ``vp_vpf0_spill_reload``, ``vp_vpf0_stride_nest_w8``, on the harness
       built from ``rtl/builds/gl_lsu_vp1_vpf0_mdp1.f``
   * - A counter read by a confident load and updated by AMOADD and by LR/SC (DR-3)
     - ``vp_amo_counter`` (known failure while atomics are not built)
   * - The value table cleared by a satp change or a privilege change (DR-8)
     - ``vp_switch`` (counted as ``vp_mode_changes``, at least 2). SFENCE.VMA is not covered.
   * - Store-set training and waiting
     - Not covered: ``gl_mdp`` is not built.

Atomics and I/O
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Every AMO operation, word and doubleword, with each of aq and rl, at the ROB head
     - ``prog_amo_ops``, ``prog_atomics``
   * - The same with the agent taking the line between AMOs
     - ``prog_amo_ops_agent``, ``prog_atomics_agent``
   * - LR/SC loops that succeed under snoop traffic, with the hold-off checked
     - ``prog_lrsc_snoop``
   * - SC without a reservation: after an SC, to another line than the LR's, after a second LR
     - ``prog_lrsc``
   * - Spin on LR and on ``amoswap`` against the agent's release, within the bounds above
     - ``prog_lr_spin``
   * - Interrupt before, in and after the cycle of ``o_head_started``, for AMOs, LR/SC and I/O loads
     - ``prog_amo_interrupt``, ``prog_lrsc_interrupt``, ``prog_io_interrupt``
   * - AMO and SC updating the value table (DR-3)
     - Not covered: the predictor is not built.
   * - I/O loads and stores in program order, uncached, FIFO reads never repeated
     - ``prog_io_fifo``, ``prog_io_interrupt``, ``dir_io``

Every test in this table fails today and is listed in ``dv/tests/known_failures.txt``, because the LSU does
not execute atomics or I/O accesses yet. None of them has run against RTL that does.

Build options
~~~~~~~~~~~~~

All eight combinations of ``VP_EN``, ``VPF_EN`` and ``MDP_EN`` are linted by ``make lint``. The default
build runs every test, and the build with value prediction but without the prefetch engine
(``gl_lsu_vp1_vpf0_mdp1``) runs the three ``vp_vpf0_`` tests, because only there do demand loads fill the
value table. The other six builds run no test.
