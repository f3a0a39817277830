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
``dv/unit/dc/unit.mk`` names the unit tests. Tests of both benches run in parallel. A test passes when it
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
   * - Two misses to two lines of one set in one LS4 cycle, and an ownership request and a load miss to
       one line in one cycle (DR-14)
     - ``dr14_one_allocation``
   * - A victim proposal for the way that a drain lookup answers in the LS3 or LS4 cycle (DR-15)
     - ``dr15_lookup_victim``
   * - A miss reaching LS4 at every cycle around the first and the last fill beat of its line's MSHR
       (DR-16)
     - ``dr16_merge_at_last_beat``
   * - A miss refused with every MSHR busy and woken by the last beat (DR-17)
     - ``dr17_full_wake``, ``bw_stream_miss``
   * - Loads completed from a fill beat, on both pipes, and one that finds no match and replays
     - Stimulated by ``dir_miss_stream``, ``perf_fill_bw_rotate`` and ``bw_stream_miss``. The
       cache-cluster bench prints how many loads ``bw_stream_miss`` served from the beat, and
       ``miss_fill_replay`` accepts either kind of replay. The top level has no counter for it.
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
   * - Imprecise error on a WriteNC, and AMO causes
     - Not covered: I/O accesses and atomics are not built.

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
   * - FENCE waits for an empty store path
     - ``dir_smoke``, ``dir_random``, ``dir_bank_stream``, ``dir_ownership_error``
   * - Stores to different lines drain in any order, bytes of one line in program order
     - Every run with stores (final memory compare)
   * - Store-load violation flushes the load, and a load in LS2 replays instead
     - Not covered at the top level: the core model does not issue a load ahead of an older store
       address (testbench policy above). Run only in the stand-alone ``gl_ldq`` bench.
   * - A line leaving the cache flushes exposed younger loads
     - Not covered. The LSU already raises flush requests in ``prog_spill_reload_agent`` and
       ``prog_page_cross_sv48``, and the core model carries them out, but no test checks that a required
       flush happens.
   * - Second-hart litmus outcomes against the RVWMO-legal set (DR-7)
     - Not covered: the agent gives lines back unchanged, so only the snoop traffic is tested.

Predictor and store sets
~~~~~~~~~~~~~~~~~~~~~~~~

None of the predictor, prefetch or store-set cover points is covered, because ``gl_at``, ``gl_vt``,
``gl_vpf`` and ``gl_mdp`` are not built. The core model already uses every prediction that arrives and
checks its timing, the flush-younger rule and that no instruction that consumed a wrong value commits.
The points waiting for these units are: a store committing to a predicted address before verification, a
snoop racing a prefetch fill, a predicted load that faults or crosses a line, several instances of one load
in flight across a flush, a flush with prefetches outstanding, the value table cleared by a satp change,
SFENCE.VMA or privilege change (DR-8), the prefix-sum kernel (DR-4), the tight one-load loop (DR-11), the
coverage and accuracy figures on the strided kernels, and store-set training and waiting.

Atomics and I/O
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - AMO of every operation, LR and SC, at the ROB head
     - ``prog_atomics`` (known failure: atomics are not built)
   * - AMO and SC updating the value table (DR-3), acquire ordering (DR-7)
     - Not covered: atomics and the predictor are not built.
   * - I/O loads and stores in program order, uncached
     - ``dir_io`` (known failure: I/O accesses are not built)

Build options
~~~~~~~~~~~~~

All eight combinations of ``VP_EN``, ``VPF_EN`` and ``MDP_EN`` are linted by ``make lint``. Only the default
build runs the tests. The options select no RTL yet, because the units they remove are not built, so the
other seven builds would run the same model.
