Design review
=============

First and second rounds: the architecture plan and miss allocation in LS4
--------------------------------------------------------------------------

The architecture plan was reviewed before design work. Each reviewer worked concrete cases through the
plan (operations meeting on one state, full queues, errors and resets in mid-operation) and recomputed its
budgets, and reported only faults that could be shown with a failing case. A second reading of the plan
added the cases marked R2. A second round, after the first ``make synth`` run missed setup at 425 MHz by 730 ps
on the LS3 miss allocation, reviewed the move of allocation into LS4 and the value-table fill without the
prefetch engine, and added DR-14 to DR-18. The plan was fixed for every finding below. The last column
names the test or run that covers the case. Where it gives a result, that is from the last full ``make
test``, and a test listed in ``dv/tests/known_failures.txt`` is named with the reason it fails.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two loads to one missing line in the same or adjacent cycles each allocate an MSHR, because an LS2
       match cannot see an LS3 allocation. The line is installed in two ways and a later drain updates
       only one of them.
     - high
     - One allocator serves both pipes and compares each miss with every MSHR, the other pipe's miss
       and the previous cycle's allocation. It decides in LS4 since the second round.
     - Unit bench ``dr1_same_cycle`` and ``dr1_back_to_back``, top-level ``dir_dual_miss``, and the
       gl_dc assertions that a lookup and a fill hit at most one way.
   * - DR-2
     - The drain writes one doubleword of line X, a snoop takes X, and the next doubleword is written
       into an invalid way or into a new line in that way. The committed store is lost.
     - high
     - The line is pinned from the drain lookup to its last write, each write re-checks the line state,
       a byte is cleared only once written under M or E, and ownership is requested again if the line
       left.
     - Unit bench ``dr2_snoop_between_writes``. The ``rnd_*`` runs stimulate it at the top level, where
       the second hart takes and writes lines that the program stores to and the final memory is
       compared, but no counter confirms a snoop between two drain writes.
   * - DR-3
     - An AMO or SC writes counter C while the value table holds the old value of C, and the next
       prediction returns data older than the last committed store.
     - high
     - AMO and successful SC writes update value-table entries and poison prefetches in flight, like
       stores entering the store buffer.
     - ``vp_amo_counter`` reads a counter with a confident load while AMOADD and LR/SC update it.
       It passes (``make test``).
   * - DR-4
     - In ``a[i] += a[i-1]`` the load forwards from an uncommitted store that the value table has not
       seen. Confidence recovers every seven instances and every used prediction is wrong.
     - high
     - A load that took any byte from the STQ sets its address-table confidence to 0 at commit.
     - The rule is in ``gl_at_update``. ``vp_prefix_sum``, ``vp_spill_reload`` and
       ``vp_vpf0_spill_reload`` run the two kernels, and their predictions count in the accuracy over all
       trace runs. All pass (``make test``).
   * - DR-5
     - With four banks on VA[4:3] a fill beat occupies every bank, so a line costs three bank cycles and
       fill bandwidth stops at 67%.
     - medium
     - Eight banks on VA[5:3], one 256x64 macro per way. A beat takes half of the banks.
     - ``perf_fill_bw_rotate`` and ``dir_miss_stream``, reported by ``make test``. Eight banks alone gave
       53%. The target was met (84.2%) only after loads waiting on a fill were completed from its beat
       and a load that loses its bank but misses in its tags was allowed to allocate.
   * - DR-6
     - With every victim dirty, a GrantData finds the write-back buffer full, its beats wait in the
       receive buffers, and the WriteBackAcks that would free the buffer cannot arrive.
     - high
     - The victim is chosen and evicted at MSHR allocation and its write-back entry is taken then.
       Allocation waits instead, and every response is consumed on arrival.
     - Unit bench ``dirty_victims_min_credit``, top-level ``prog_copy_dirty_credit1`` and the Rumur
       protocol model's deadlock check (``make model``).
   * - DR-7
     - ``amoswap.aq`` then ``ld``: the load executes early, a snoop changes the data, and the load commits
       a value from before the lock was taken, because the AMO is not a load.
     - high
     - Atomics take an LDQ entry too and count as loads not yet performed until they execute.
     - ``prog_acquire_litmus`` runs the acquire AMO and LR against the second hart's writes.
       It passes (``make test``).
   * - DR-8
     - A wrong-path walk is in flight across SFENCE.VMA and installs a stale PTE. The value table, which
       has no ASID, predicts another process's data after a satp switch.
     - high
     - Walks in flight across SFENCE.VMA or a satp write are not installed. The value table is cleared
       and prefetches are cancelled on a satp write, SFENCE.VMA and a privilege change. The core holds
       SFENCE.VMA until the store path is empty.
     - ``vp_switch`` moves satp and the privilege under a running program and checks that no value from
       the old pages is predicted. The unit-vp test ``satp_cancels`` covers prefetches cancelled by a
       context change. Both pass (``make test``). ``prog_page_cross_pagefault_sv48`` stimulates
       SFENCE.VMA with walks in flight. No test has a walk in flight across a satp write, or clears the
       value table with SFENCE.VMA.
   * - DR-9
     - A squashed load's MSHR waiter is keyed by LDQ slot. A new load reuses the slot, waits on another
       MSHR, and takes the first line's fill error as a precise access fault.
     - high
     - Fills and errors are delivered by MSHR id and taken only by LDQ entries waiting on that id.
     - Unit bench ``fill_error_by_id`` checks delivery by MSHR id. Slot reuse after a flush with an
       error on the flushed line has no test.
   * - DR-10
     - The predictor's P1 stage computes count + 1, a 16x7 multiply, a 48-bit add and the prefetch add
       in series, about 3.7 ns against 2.35 ns.
     - high
     - A carry-save tree forms last + stride x count + stride with one final add. Stride x distance is
       formed in parallel and the prefetch address is added in P2.
     - Built in ``gl_at`` as described. On the ``make synth`` netlist before placement (WC), no ``gl_at``
       endpoint fails, on the tree with the address table alone (worst path the P0 count from
       ``i_dec_ld_pc``, 394 ps of slack) and on the tree with all three predictor units.
       ``vp_latency`` requires a mean lookup-to-prediction time of 3 cycles. It passes (``make test``).
   * - DR-11
     - A loop load that commits every cycle needs two address-table reads per cycle, so updates take the
       read port and no lookup predicts.
     - high
     - A four-entry write-through buffer of recent updates serves update reads.
     - Built in ``gl_at_update`` with two entries, which hold the writes of the cycle of a bank read.
       ``vp_tight_loop`` runs a one-load loop against the coverage and accuracy targets. It passes
       (``make test``). The report line of ``gl_at`` counts the lookups lost to update reads, but no
       test sets a bound on that count. ``vp_record_four`` and
       ``vp_record_fields`` train four and six entries in turn, so updates meet their entries in the
       buffer slots that the next writes push out. They pass (``make tb-tests``).
   * - DR-12
     - The address table, value table and prefetch engine come to 10.5% of the LSU area once the table
       logic and read ports are counted.
     - high
     - The value table keeps a 16-bit hashed virtual tag next to the exact physical address.
     - The area report of ``make synth``. On the tree with all three units, before the stricter use
       rule and the store chains, ``gl_at`` took 6,771 um2 (2,202 of it in eight macros), ``gl_vt``
       11,163 um2 and ``gl_vpf`` 665 um2, 14.3% of a 130,471 um2 LSU, and with the store chains 14.1% of
       134,074 um2. After the value table got one write bus (fourth round) the share is 12.68% of
       132,185 um2 (``gl_at`` 6,625, ``gl_vt`` 9,471, ``gl_vpf`` 662). The fix alone did not keep the
       share under the 10% limit. With the changes of the fifth and sixth rounds, ``make synth`` gives
       9.31% (``gl_at`` 5,809.5, ``gl_vt`` 5,397.4, ``gl_vpf`` 662.3 um2, in the README).
   * - DR-13
     - The prediction leaves no slack before dispatch if it is combinational in the dispatch cycle.
     - medium
     - P0 is the decode cycle and the prediction leaves a flop at the start of D+3.
     - Assertion ``a_pred_three_after_lookup`` in ``gl_at``, the predictor model's check of the
       prediction cycle in every trace test, and ``vp_latency``, which passes (``make test``).
   * - R2-1
     - An AMO at the ROB head has written the L1D when an interrupt makes the core flush the head
       instruction. The AMO runs again after the handler and adds twice. An I/O load loses a device
       FIFO entry the same way.
     - high
     - The LSU asserts ``o_head_started`` before the first irreversible step of an access at the head.
       From then until its completion the core must not flush it.
     - ``prog_amo_interrupt``, ``prog_lrsc_interrupt`` and ``prog_io_interrupt`` interrupt the n-th
       access at the head n mod N cycles after it arrives, and fail unless the sweep hit the cycles
       before, at and after ``o_head_started``. All pass (``make test``).
   * - R2-2
     - A load reads the tags one cycle before the last fill beat of its line writes them, misses, and
       reaches LS3 when the MSHR is freed. It allocates a second MSHR and the line is installed twice,
       or it merges after the waiters were woken and never wakes.
     - high
     - A load whose set had a tag write after its LS1 read replays from LS0 without merging or
       allocating (``fill_race``).
     - Unit bench ``fill_race`` and the Rumur load-pipe model (``make model``).
   * - R2-3
     - Polling loads in the bank of a committed store keep the bank busy, the store buffer stays below
       its watermark, and the store never drains, so the other hart waits forever.
     - high
     - A store-buffer line that has waited 64 cycles takes its bank ahead of loads until it drains.
     - Unit bench ``urgent_drain`` and the Rumur load-pipe model's progress check.
   * - R2-4
     - A spin loop on LR restarts the 64-cycle snoop hold-off before each snoop can be answered, so the
       lock release from the other hart never gets ownership.
     - high
     - The hold-off is not started or restarted while a snoop to the reserved line waits.
     - The Rumur load-pipe model (configuration pipe_lr, ``make model``) and the top-level tests
       ``prog_lr_spin`` and ``prog_acquire_litmus`` with the hold-off check (``make test``).
   * - R2-5
     - The L2 answers a store buffer's ReadUnique with an error. The line can never be written under M
       or E, so the store buffer never empties and every FENCE waits forever.
     - high
     - On an ownership error the store buffer discards that line's bytes, releases its pin, invalidates
       matching value-table entries and logs the error.
     - Unit bench ``ownership_error`` and top-level ``dir_ownership_error``.
   * - DR-14
     - Both pipes miss two lines of one set in one cycle, both read the same set state and get the same
       proposed way, and LS4 gives both MSHRs that way. The second fill overwrites the first line
       without an eviction while the L2 still lists it as held. A store-buffer ownership request and a
       load miss to one line in one cycle are not compared, so the line lands in two ways.
     - high
     - At most one allocation per cycle. Every request of the cycle is compared by line with every
       other, requests to one line share the allocation, and a request to another line replays.
     - Unit bench ``dr14_one_allocation`` (same-set misses from both pipes with the set empty and full,
       and an ownership request and a load miss in one cycle), and the gl_dc_state assertion that a fill
       hits at most one way. The test passes (``make test``).
   * - DR-15
     - The drain looks line X up (in E, the PLRU victim) in cycle t and pins it at the end of t. A load
       missing in the same set proposes X's way in LS3 at t and LS4 evicts X at t+1, while the drain's
       write still sees E and clears its bytes. The committed store is lost.
     - high
     - LS4 checks the proposed victim against the pins, and a drain lookup answered in the LS3 or LS4
       cycle counts as a pin.
     - Unit bench ``dr15_lookup_victim`` (the load's LS4 from two cycles before to seven after the
       lookup) and the load-pipe model's counterexample ``victim_recheck_in_ls4``.
       It passes (``make test``).
   * - DR-16
     - A load matches MSHR M in LS3 in cycle t. M's last beat wakes its waiters in t+1 while the load is
       in LS4, and the load is written to wait on M only at the end of t+1. M is freed and the load waits
       forever or takes a reused M's error. The same window loses MSHR frees and prefetch fills.
     - high
     - A merge is refused once the MSHR has taken its first fill beat. The MSHR id written in LS4 is
       compared with that cycle's fill, fill error and free.
     - Unit bench ``dr16_merge_at_last_beat`` (misses reaching LS4 at every cycle from two before the
       first beat to the last beat, with and without a gap between the beats), ``fill_race``, and the
       load-pipe model's counterexample ``merge_refused_after_first_beat``.
       It passes (``make test``).
   * - DR-17
     - On a stream that keeps every MSHR busy, a freed MSHR is reused only after a parked load wakes and
       replays to LS4, about 39 cycles per use, 82% and not the 91% first claimed. One lost replay per
       reuse puts it under 80%.
     - medium
     - Loads parked on MSHR_FULL wake with the last beat, one beat before the MSHR is freed. The budget
       was restated.
     - Unit bench ``dr17_full_wake`` (the refused load allocates four cycles after the fill_done) and
       ``bw_stream_miss``, top-level ``perf_fill_bw_rotate``. Figures in the README.
       All pass (``make test``).
   * - DR-18
     - Without the prefetch engine each instance of a zero-stride confident load fills the value table
       again, so one doubleword takes all four ways of its set, and a store that updates one copy leaves
       another stale.
     - medium
     - Every allocation first matches the exact physical address in the set and overwrites that way. A
       demand fill is skipped when the load's prediction hit, and it takes the cache doubleword before
       STQ bytes are merged.
     - ``vp_invariant_store`` and, without the prefetch engine, ``vp_vpf0_invariant_store``,
       ``vp_vpf0_spill_reload`` and ``vp_vpf0_stride_nest_w8``, and the unit-vp test
       ``demand_fill_one_entry``, which checks one entry per doubleword. All pass (``make test``).

Third round: store-set refinement
---------------------------------

The store chains, the training into the store's dispatch set and the LFST repair after a flush were
reviewed from the specification. The reviewer had only the requirements, the plan and the specification
and worked cases through by hand. SC-1 and SC-2 were written against an earlier design that walked the
chain back over several cycles, so we checked the repair as built for each of them. Six open questions
of the same review are answered in the store-set sections of ``spec_ordering.rst``. SC-4 concerns the
address table's use rule and is handled in the predictor.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SC-1
     - The LFST entry is rewound by walking the chain over several cycles. A load dispatched in the cycle
       after the flush depends on a squashed slot, which a younger store N of the set later reuses, so
       the load waits on a younger store. If N's base is the load's result, the two deadlock.
     - high
     - No fault in the repair as built. It reads only the flush cycle, puts the entry back only on a
       slot that survived the flush and is not set-resolved, and clears the relink bit of every slot a
       later flush squashes. An entry naming a squashed store is cleared in the flush cycle, so no load
       or store dispatched afterwards names a squashed slot.
     - Unit bench ``rewind_reuse`` (loads dispatched in the two cycles after the flush, the squashed
       slot reused by a store of the set), ``squash``, ``rewind`` and ``random``, and ``ss_flush``.
       All pass (``make unit-mdp``, ``make tb-tests``).
   * - SC-2
     - The entry is rewound to a predecessor that has already resolved and stays live naming it. When
       the slot is reused by a store of the same set, that store takes itself as predecessor and never
       resolves.
     - high
     - No fault as built. An entry stops being live in every cycle in which its slot is shown
       set-resolved and is cleared at the end of it, and a rewind is written only if the survivor is
       not set-resolved in that cycle. The assertion ``a_pred_not_self`` checks that no store takes
       its own slot as predecessor.
     - Unit bench ``rewind_reuse`` (survivors resolving in the flush cycle and in the rewind cycle,
       then a store of the set in the survivor's slot) and ``rewind``. Both pass (``make unit-mdp``).
   * - SC-3
     - ``interface.rst`` said that a load dispatched in the cycle of the named store's address does not
       wait for it. With chains, B's address can arrive while A, its predecessor, has none, and the
       load must wait.
     - medium
     - The row now says that the load takes no dependence only if the store is shown set-resolved in
       that cycle. The RTL already behaved so, and the specification gives the cycle for a store with
       and without a predecessor.
     - Unit bench ``wake_at_dispatch`` (chained store), ``lfst`` (store without a predecessor). Both
       pass (``make unit-mdp``).
   * - SC-4
     - The prediction gate in D+2 cannot see stores of the set that were looked up but not yet
       dispatched.
     - medium
     - Fixed in part by the address table's use rule (``spec_predictor.rst``). A load whose entry is
       marked store-dependent (a committed instance took a byte from the STQ) gets no prediction while
       any store is looked up and not yet dispatched or waits in the STQ for its address. A load of the
       set that never took a byte from the STQ is not covered.
     - ``vp_invariant_store`` and ``prog_forward_partial`` in the accuracy figure of ``make test``.
       No test of a load that is predicted wrong for this reason alone.
   * - SC-5
     - Training reads the load's SSIT index from its LDQ slot after the violation. An older branch flush
       in the search cycle squashes the pair, the slot is dispatched again with an unrelated load L',
       and L' joins the store's set.
     - low
     - No fault as built. The LDQ does not report a load squashed in the search cycle, and gl_mdp reads
       both slot tables and the store's dispatch set in the report cycle, before any dispatch of that
       cycle is written. A flush in the report cycle or later leaves the training on the pair that
       violated, which is wanted. The specification now states both.
     - Unit bench ``train_flush`` (a flush in the search cycle and in the report cycle, both slots
       dispatched again at once), and the gl_ldq assertion ``a_violation_names_queued_load`` in every
       top-level test. All pass (``make unit-mdp``, ``make tb-tests``).

Fourth round: value-table write bus and registered flush routes
---------------------------------------------------------------

The second ``make synth`` run left the predictor at 14.1% of the LSU and setup 769 ps short, so the value
table was given one update record and one data write bus, its eviction was registered, and the head
atomic's ownership request, the drain refusal and the counter events were taken from registers. A reviewer with
only the requirements, the plan, the specification and the two change proposals worked cases through
them by hand. The table gives what was built for each finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-1
     - A store's update loses the write bus to a prefetch fill of another doubleword. If the fill guard
       and the use rule watched the bus, a prefetch of the stored doubleword read before the store
       would be written with the old bytes, and a lookup in that cycle would not be withheld.
     - high
     - As built, the guard and the use rule in gl_at take the update records (store buffer and atomic)
       whether they write bytes or invalidate. The bus carries data only.
     - The assertion ``a_update_beside_fill_leaves_no_entry``, the harness's check of every value the
       VT returns against the committed memory image in every top-level run, and ``update_beside_fill``
       (``make unit-vp``), which sweeps the store from 2 cycles before to 2 cycles after the fill. It
       passes.
   * - AR-2
     - With the eviction registered, an entry is still valid in the cycle after its line left the
       L1D, which breaks the stated invariant and the unit bench's check.
     - medium
     - The invariant now reads "in the L1D, or evicted in the cycle before" (``spec_predictor.rst``),
       with the timing argument: no other hart can write the line within a cycle of its eviction. The
       message model keeps the eviction atomic.
     - Unit bench check after every cycle (``make unit-vp``), the assertion ``a_evicted_entry_invalid``
       two cycles after each eviction. ``make model`` was not run again.
   * - AR-3
     - The allocator takes the head atomic's ownership request in the cycle of a flush that squashes
       the atomic. If the engine kept the grant, it would write the line for a squashed AMO, which then
       runs a second time.
     - high
     - The engine still sees the flush and goes idle. Only the request to the allocator is not
       withdrawn, and its fill is installed with nothing waiting (``spec_store.rst``).
     - ``prog_lrsc_interrupt`` (three grants taken in a flush cycle, counted by a probe build),
       ``prog_amo_interrupt`` and the atomics tests. All pass (``make tb-tests``).
   * - AR-4
     - Deciding the drain refusal a cycle early misses a snoop taken in the write's own cycle, and the
       written bytes are lost.
     - high
     - The registered form was built. The write's own refusal stays in its cycle, and only the return
       of the line to lookup and the end of the drain hold come a cycle later.
     - The assertion ``a_refused_line_leaves``, ``unit-dc`` and the drain and ownership tests, and
       ``snoop_around_drain_write``, which sends each snoop from 8 cycles before to 4 after the drain
       write. It passes (``make unit-dc``).
   * - AR-5
     - Registered events change what a counter write and a read include, and an event register left
       out of reset would count an event of the last reset cycle.
     - low
     - ``registers.rst`` gives the cycles a read and a write include. The event registers are reset.
     - ``reg_reset_*``, ``ctrl_*``, and ``reg_counter_write`` and ``reg_counter_write_reset``, which
       write counters in mid-traffic and check every read exactly against the port events. Both pass
       (``make tb-tests``).
   * - AR-6
     - A store's update and an atomic's write never meet, because an atomic starts with the store
       buffer empty, so the proposed set invalidation for that case could never run.
     - low
     - Dropped. The assertion ``a_one_update_source`` checks that the two never meet.
     - The assertion in every top-level run.
   * - AR-7
     - An update that loses the bus to an allocation turns into an invalidation, which could cost a
       loop-invariant load several predictions after each store.
     - low
     - The allocation keeps the bus, because strided kernels fill the VT in most cycles and their
       stores rarely hit a live entry. An update that hits a live entry in a fill cycle invalidates it.
     - The coverage and accuracy figures of ``make test`` (``vp_stride_*``, ``vp_invariant_store``).
       No separate count of updates turned into invalidations.

Fifth round: value-table data in register-file macros
-----------------------------------------------------

``make synth`` measured the predictor at 12.68% of the LSU against the 10% limit, with the value table at
9,471 um2, so its data moved into two fakeregfile_64x64 macros, one per lookup lane. A first draft also let
the prefetch engine issue two prefetches a cycle for the kernels with two loads per iteration. A reviewer
with only the requirements and the plan worked cases through the change by hand. The table gives what was
built for each finding and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - Two prefetches issued in one cycle return to LS3 together and meet the value table's single
       write bus, so one fill is always lost. The second issue path, coverage probe and compare with the
       outstanding entries add area that the change is meant to save.
     - high
     - Dropped. The engine issues one prefetch a cycle as before, and the ``stride_sum2`` kernels stay
       below the coverage target for that reason.
     - The area per submodule of ``make synth``, which was not run with these tests, and the coverage
       of ``vp_stride_sum2_bu64``, ``vp_stride_sum2_d16``, ``vp_stride_sum2_h24`` and
       ``vp_stride_sum2_wu8``. The first three are known failures at 21.06%, 36.71% and 34.53%, and
       ``vp_stride_sum2_wu8`` reaches 73.47% (``make tb-tests``).
   * - DR-20
     - The draft read "an allocation, else one update record" as if the update waited. A store's update
       held behind two fills lets a lookup in the next cycle read the old row after the store committed.
     - high
     - The allocation takes the bus, and an update that meets it invalidates its entry in the same
       cycle. At most one update record comes per cycle. A lookup whose row is written in its P2 cycle
       makes no prediction.
     - Unit bench ``update_beside_fill_rows``: a store to a resident of a full set in the cycle a
       prefetch fill takes the bus, with the fill replacing the stored entry's row in some rounds and
       another row in the others, and lookups of both doublewords in that cycle and the next. Also
       ``update_beside_fill`` and the bench's check of every entry against the committed image. Both
       pass, with 4 of the 16 rounds on the stored entry's row (``make unit-vp``).
   * - DR-21
     - Each lane's data array is 64 x 64 = 4,096 bits, and the wrapper maps only arrays over 4,096 bits
       to macros, so synthesis would keep the flops and save nothing.
     - medium
     - The wrapper maps the value table's arrays onto fakeregfile_64x64 by name, with the bit write
       mask.
     - The macro list and the area of gl_vt in ``make synth``. The unit bench ``same_row_read_write``
       reads a row in the cycle a store's update, a fill over a valid way or a demand fill of the same
       doubleword writes it. The lookup must make no prediction, so the macro model's undefined read
       data never reaches a hit, and the row must read back the new value in the next cycle. In every
       trace run the predictor model checks the value of each ``o_pred_valid`` against the committed
       image, and the scoreboard checks every committed load. ``same_row_read_write`` passes, with 8
       lookups that met the fill replacing their way (``make unit-vp``). On the table in flops before
       the change it failed, because those lookups hit with the old data. ``make synth`` was not run
       with these tests.
   * - DR-22
     - The value now reaches the core about 0.6 ns into D+3 instead of at a flop's clock-to-output. A core
       budget written from "leaves a flop at D+3" fails by about 0.5 ns.
     - medium
     - The valid flag and the tag stay on a flop. The value is a late output, valid about 0.7 ns into
       D+3 at WC, in ``interface.rst``, the SDC and the core model.
     - The output delay of ``o_pred_value`` in ``make synth``. In the harness the core model takes the
       value only after the inputs of D+3 have settled. ``vp_dispatch_d3``, ``vp_dispatch_later`` and
       ``vp_dispatch_mixed`` dispatch predicted loads in D+3, from D+4 to D+8, and in D+3 or D+4 with
       flushes, and the predictor model checks each used value against the prediction it checked
       against the committed image. The three runs use 8,106, 0 and 261 right predictions in D+3 and
       0, 12,218 and 9,693 later, all above 99.5% accuracy (``make tb-tests``). ``make synth`` was not
       run with these tests.

Sixth round: address-table cuts, macro collisions and the registered ownership request
---------------------------------------------------------------------------------------

To bring the predictor under 10%, the address table's datapath was cut: a narrower in-flight key, a
two-entry write-through buffer, valid bits in the macros' spare columns with a sweep after reset, and an
8-bit check of the predicted address. For timing, the MSHR allocator takes the store buffer's ownership
request from a register, and for the exception value the STQ keeps the head atomic's effective address.
Reviewers with only the requirements and the plan worked cases through these changes in two passes, the
second after the fixes of the first. A gate-level run with a random model of the regfile macro found
DR-24 at the same time. The table gives what was built and the tests that cover each case.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - A draft cut the in-flight key to the 9-bit AT index. Two loads of one index and different tags
       (PCs 0x12000 and 0x12410) in flight together then count each other, so the first predicts the
       next doubleword, which the prefetch has already brought into the value table.
     - medium
     - The key keeps the index and three tag bits, 12 bits in all.
     - ``vp_index_pair`` and ``vp_index_pair_flush`` check 867 and 1,036 predictions made beside the
       other load, all right (``make tb-tests``). On a copy of the RTL with the key cut back to the
       index, both fail at 95.72% and 98.83% accuracy.
   * - DR-24
     - The regfile macros define no read data for a row read at the edge that writes it. The value
       table was built for that, but an AT lookup, an AT update read and the SSIT's training relied on
       the old row. With a macro model that returns random bits there, ``vp_stride_sum_d8`` fell from
       57.94% to 0.01% coverage, because nearly every lookup of a loop load meets the write of its own
       entry.
     - medium
     - One rule for every macro in ``interface.rst``: such a read is undefined and never used. An AT
       lookup that meets the write of its entry takes the written entry from the write-through buffer
       slot that U1 names, and U1's records leave the in-flight count (DR-27). U0 never reads an entry
       that U1 writes. An SSIT lookup that meets a training write takes the row as training read it. The
       SSIT's index-by-slot tables, which a dispatch and a violation report can write and read in one
       cycle (unit bench ``train_flush``), moved into flops. The RAM wrapper's Verilator model returns
       a pattern unlike both rows.
     - In ``vp_tight_loop`` 12,267 of 12,288 lookups take the written entry, and every ``vp_`` test keeps
       its accuracy target (``make tb-tests``). Assertions ``a_collided_lookup_unused``,
       ``a_bypass_takes_written_entry``, ``a_update_read_not_written`` and ``a_lookup_reads_old_id``,
       and ``train_flush`` (``make unit-mdp``).
   * - DR-25
     - The documents said that PCs share an AT entry only when they are at least 128 KiB apart and that
       loads less than 16 bytes apart never share a bank. PCs 1,040 bytes apart share an entry, PCs
       8,064 bytes apart share the in-flight key, and compressed loads 2 bytes apart share a bank.
     - low
     - ``spec_predictor.rst`` and ``test_plan.rst`` give the real distances. The predictor model skips
       only PCs that share a key, and checks PCs that share only an entry.
     - ``vp_index_pair`` (PCs 1,040 bytes apart, ``make tb-tests``).
   * - DR-26
     - The allocator compares the registered ownership request with the MSHRs a cycle before it decides.
       A request for line X compared in the cycle f in which X's MSHR takes its last fill beat could be
       told to wait on that MSHR after its ``fill_done`` had gone, and a committed store would never
       drain.
     - high
     - None needed in the RTL. The MSHR counts as completing from f, so such a request is decided stale
       in f+1 and looks the line up again, and one compared earlier sees ``fill_done`` after its
       decision. ``spec_cache.rst`` states the rule.
     - ``own_at_last_beat`` (``make unit-dc``) registers the request from f-2 to f+2, for X in E, in S and
       for another line of the set, alone on the port and shown a cycle ahead, and
       ``random_mixed_next`` runs random traffic through the next-line path. ``make formal``
       (``gl_mshr_alloc:lines`` and ``:own``) proves one MSHR per line and the named outcome.
   * - DR-27
     - A bypass that hands a lookup the entry being written while the count still includes that record
       predicts one stride ahead, in every loop that commits once a cycle.
     - high
     - The records in U1 leave the in-flight count in the cycle their entry is forwarded, so the
       predicted addresses are the same as with read-old data.
     - The predictor model checks every predicted address in every trace run. ``vp_tight_loop`` keeps
       100% accuracy (``make tb-tests``).
   * - DR-28
     - Two loads of one AT bank, a taken branch apart, commit eight records every five cycles after a
       miss at the ROB head. A bank writes one record a cycle, so the 8-record update queue overflows
       after about 14 cycles, whatever the write-through depth, and the plan gave no rule for it.
     - medium
     - A full queue takes the first record of a cycle and discards the second, which leaves the
       in-flight count and marks the queued records of its load, so the load is held until its entry is
       written with confidence 0. A discard that finds no record of its load marks nothing (known issue).
     - ``update_queue_full`` (``make unit-vp``) against the bench's reference queue, and
       ``vp_queue_overflow``, which discards 1,062 of 8,704 records at 100% accuracy (``make tb-tests``).
   * - DR-29
     - A load dispatched in D+3 hands the late predicted value back on ``i_disp_ld_pred_value`` in the
       same cycle, but the SDC gave that input the common 471 ps, so timing credited the path with at
       least 229 ps that it does not have.
     - medium
     - The returned value and its used flag get a maximum input delay of 700 + 471 = 1,171 ps in the
       SDC and ``interface.rst``.
     - ``make synth``.
   * - DR-30
     - The reset section of ``specification.rst`` still said that the AT needs no sweep, which contradicts
       the predictor chapter, and the plan did not say what a reset of the core alone does.
     - medium
     - The reset section gives the sweep, and the core must be reset with the LSU.
     - ``vp_reset_sweep`` and ``vp_reset_sweep_one_cycle`` (``make tb-tests``), where no lookup made in the
       128 cycles of the sweep may be predicted.

The 8-bit address check held. For power-of-two strides up to 256 it passes no wrong count, and a false
pass only raises the prefetch distance by one step. The two-entry write-through buffer holds every write
of the cycle of a U0 read, so U1 never trains on stale data.

Seventh round: unit layouts and the release audit
--------------------------------------------------

The unit layouts of ``make pnr`` timed the two late predictor paths with wires for the first time, and
both missed. A feature audit against the requirements, a pass over the interface for requests that meet,
and a style pass over every RTL file found the other cases below. Each row was fixed and rerun as given.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-31
     - The predicted value left gl_at 88.8 ps late at WC after global routing. The byte select shifted
       the macro's doubleword by the offset, and the sign bit came from the shifted value, so the sign
       fill waited for the shift.
     - high
     - The offset, size and sign are decoded in D+2 into one-hot byte selects, a sign-bit select and a
       fill mask. In D+3 every result byte is one AND-OR over the macro's bytes, and the sign bit is
       picked beside it.
     - ``make unit-vp``, and the 51 ``vp_*`` tests with every kernel's coverage unchanged
       (``make tb-tests``). ``make pnr UNITS=gl_at`` after global routing: the predicted value meets its
       700 ps, and the one failing endpoint is the prediction's valid flop behind the value table's hit,
       whose input budget was measured before DR-32.
   * - DR-32
     - The value table's lookup hit left gl_vt 98.5 ps late at WC after clock-tree synthesis. The demand
       fill arrives late from the load queue, and the hit waited for the fill's way choice and a compare
       of its row with the lookup's row.
     - high
     - A fill offered to the lookup's set makes the lookup miss, whether or not it is written, and an
       update still counts only on the lookup's row (``spec_predictor.rst``).
     - ``make unit-vp``, and the ``vp_*`` and ``vt_*`` tests at 100% accuracy, the largest coverage change
       being ``vp_stride_nest_d72`` from 64.63% to 64.04% (``make tb-tests``). ``make pnr UNITS=gl_vt``
       meets setup and hold after clock-tree synthesis and after global routing.
   * - DR-33
     - The AGU's issue readies, the STQ's dispatch and data readies and the store buffer's commit ready
       followed registered state, so they were high in the first cycle of a reset that came during
       traffic, against the interface's reset rule. The harness checked readies only from the second
       reset cycle.
     - medium
     - Each of these readies is gated with ``i_rst_n``, as the load queue's already was, and the harness
       checks every ready in every reset cycle (valids from the second).
     - ``dir_random_reset``, ``reg_reset_directed``, ``reg_reset_short``, ``reg_reset_one_cycle`` and
       ``dir_random_reset_walk_mid`` (``make tb-tests``). The AGU's assertion ``a_no_core_ready_in_reset``
       fails on the RTL before the fix.
   * - DR-34
     - ``dir_random_wb_error`` ran its random traffic over 64 lines, which never evict, so it injected no
       write-back error and checked nothing of its own.
     - medium
     - The test runs over 320 lines, polls the error log and must log at least one error.
     - ``dir_random_wb_error`` and ``audit_errlog_wback`` (``make tb-tests``).
   * - DR-35
     - No document decided six cases of requests that meet: a walk response against SFENCE.VMA or a satp
       change, the cycle of a value-table clear, two prefetch candidates for one doubleword, an issue
       for a squashed load, inputs without a ready during reset, and both pipes merging into a nearly
       full MSHR.
     - medium
     - Each outcome was read off the RTL and written once in ``interface.rst`` or the unit chapter. None
       of them was unsafe.
     - ``iface_merge_limit``, ``iface_merge_limit_flush`` and ``iface_pair_same_dw`` (``make tb-tests``).
       The walk-response and clear cases have no test, because the harness cannot place them.
   * - DR-36
     - ``make synth`` of the release candidate missed setup by 12.8 ps on 96 endpoints. A satp or
       privilege change cancelled the prefetch engine's value-table fill in the same cycle, so the
       64-bit satp compare reached the data macros' write mask through the fill's valid.
     - medium
     - The prefetch engine no longer gates its fill's valid with the context change. The value table's
       clear in that cycle already refuses every fill, because the clear poisons the load pipes' LS3
       doublewords that a fill must match (``spec_predictor.rst``).
     - ``make synth``: +10.0 ps, no failing endpoint. The ``vp_*`` and ``ctrl_*`` tests,
       ``audit_satp_switch_sv39`` and ``make unit-vp`` pass, and every strided kernel's coverage is unchanged
       (``make tb-tests``).
   * - DR-37
     - ``make synth`` with slow-corner macro libraries missed setup at WC by 15.0 ps on 96 endpoints. The
       demand fill's valid waits for the STQ's forwarding select, and it picked the fill's pipe in gl_ldq
       and, through the fill guard, set the data macros' bit write mask, whose driver loads 16 macro
       pins.
     - medium
     - The LDQ offers a demand fill from the load's registered state and picks the pipe by the offer.
       The VT takes the write row, data and mask from any possible fill, and only the macros' write
       enable and the entries wait for the clean fill. An update beside a possible fill of another
       doubleword invalidates its entry, as beside a written one (DR-20), and a lookup misses when a
       fill is possible in its set (``spec_predictor.rst``).
     - ``make unit-vp`` with ``update_beside_dropped_fill``, which also fails on a copy of the RTL whose
       dropped update leaves its entry valid. ``vp_stride_sum_d8``, ``vp_stride_scale_d8``,
       ``vp_tight_loop``, ``vp_invariant_store``, ``vp_snoop_prefetch``, ``vp_flush_prefetch``,
       ``rnd_stride_sum_d8``, ``prog_prefix_sum_credit1`` and four ``--tb vpf0`` tests pass with the
       same coverage as before, except ``vt_set_churn_vpf0`` from 29.96% to 26.56% (``make tb-tests``).
       ``make synth``: +110.1 ps at WC, no failing endpoint.

Eighth round: the port audit of release 1.0
-------------------------------------------

Release 1.0 was checked at its ports against the documents, and its constraints against its own results.
Each fault below was confirmed in the RTL and mended at its cause, and each test fails on the release 1.0
RTL and passes now. A slow-corner timing of the macros (DR-37) and two faults that the mends exposed
belong to the same round.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-38
     - An MSHR allocated while its line was dirty in the cache under another colour sent its read after
       another miss evicted that copy, before the WriteBackAck. The write-back entry then answered a
       snoop meant for the new copy, and a committed store and another hart's write were lost.
     - high
     - Each MSHR holds one wait bit per write-back entry of its line, set when the later of the two is
       made and cleared by that entry's WriteBackAck (``spec_cache.rst``). The L2 models fail any read
       that meets an unacknowledged WriteBack of its line.
     - ``col_wbb_alias``, ``col_alias_random_*`` (``make tb-tests``), ``alias_read_waits_wb_ack`` and
       ``random_alias`` (``make unit-dc``).
   * - DR-39
     - A line granted again under another colour and evicted again while its first write-back entry
       waited for its WriteBackAck had two entries. A snoop matched both, and the answer went to the
       cache, which no longer held the line, so the newer entry's data was lost.
     - high
     - An entry is marked answered when a snoop takes its data or a fill installs its line, and snoops
       match only entries not yet answered. The top-level L2 model holds several WriteBacks of one line.
     - ``wbb_snoop_after_regrant`` (``make unit-dc``), ``col_alias_random_agent_s8`` (``make tb-tests``).
   * - DR-40
     - An atomic at the ROB head, or a committed store, never got ownership while younger loads of its
       line missed under two other colours, because each ownership request waited on the next load's
       MSHR and then missed under its own colour.
     - high
     - An ownership request that had to wait on another MSHR of its line claims the line, and while the
       claim stands no load or prefetch gets a new MSHR for it (``spec_cache.rst``, Ownership claims).
     - ``own_colour_livelock``, ``col_amo_*``, ``col_lrsc_*``, ``col_store_amo_*`` and ``col_poll_*``
       with ``store_drain_max<=2000`` (``make tb-tests``).
   * - DR-41
     - A prefetch that gl_agu held back for its bank was offered again in every cycle, so a load that
       read that bank in another set every cycle stopped every prefetch behind it.
     - medium
     - A held-back entry is offered once more and then passed over until no other ready entry is left
       (``spec_predictor.rst``).
     - ``held_back_prefetch`` (``make unit-vp``), ``vp_pf_stall`` (``make tb-tests``).
   * - DR-42
     - A misaligned atomic on a faulting, unmapped or non-canonical address reported the page or access
       fault, or walked first, instead of address misaligned.
     - medium
     - The store-address pipe checks an atomic's alignment to its size with the other address checks,
       ahead of translation (``spec_translation.rst``).
     - ``atomic_misaligned_sv39`` and ``atomic_misaligned_recorded_sv39`` (``make tb-tests``).
   * - DR-43
     - In a build without VP_EN or VPF_EN the predictor and prefetch counters kept a written value.
     - low
     - Those counters are not built and read 0.
     - ``counter_probe_*`` on the six builds without a feature and on the default build (``make
       tb-tests``).
   * - DR-44
     - The assertion ``a_fill_after_read`` fired on legal traffic, because it marked a way until two
       cycles after its last read.
     - low
     - The assertion tracks the reads that the line engine still owes.
     - ``evict_snoop_churn`` (``make unit-dc``), ``col_set_churn_*`` (``make tb-tests``).
   * - DR-45
     - With DR-38 an LR's ReadUnique of its just-evicted line waits for the WriteBackAck, and the loads
       right behind the SC then evicted the reserved line in every round, so the SC failed more than 16
       times in a row (``lrsc_evict``).
     - high
     - The reserved way is kept out of victim choice during the LR's hold-off (``spec_ordering.rst``).
     - ``lrsc_evict`` and ``lrsc_evict_interrupt`` finish with no failed SC, which misses their
       ``sc_retries>=40`` target (known failure). Assertion ``a_evict_not_reserved``.
