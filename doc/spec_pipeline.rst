Load pipeline and load queue
============================

The LSU has two identical load pipes and one store-address pipe. A load pipe has four stages, LS0 to LS3,
and a load issued in cycle t writes back at the end of t+3, so a dependent can issue in t+4. A miss goes on
to a fifth stage, LS4, in which the MSHR allocator decides it. A load that cannot finish parks in its LDQ
entry with one wait reason, and the LDQ replays it through a load pipe when the matching event arrives. The
core never issues a load twice.

Load pipe stages
----------------

A bank or tag port is used in the cycle its address is presented to the macro pins. The macro output is
valid in the next cycle and is registered at the end of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 8 84

   * - Stage
     - Cycle
     - Work
   * - LS0
     - t
     - Pick the operation for the pipe: a replay, else a core issue, else a value prefetch (at most one
       prefetch per cycle, into a pipe that neither a replay nor an issue wants and whose bank the other
       pipe's load does not take in another set). Add base and immediate.
       A replay with the from-fill flag requests no bank and no tag port.
       The low 14 bits of the address are ready early and drive the bank request (set VA[13:6], bank
       VA[5:3]) and the pipe's own tag copy. The cache arbitrates in the same cycle. Check that the access
       fits in its doubleword.
   * - LS1
     - t+1
     - Data bank output (the doubleword of all four ways) and tag output, registered at the end of LS1.
       DTLB lookup, permission, canonical and PMA checks. STQ page-offset match. Speculative wakeup
       (``interface.rst`` says for which loads).
   * - LS2
     - t+2
     - Tag compare of the four ways with PA[55:12], way select, line state from flops. STQ full-address
       match and per-byte selection of the youngest older store. Store-buffer line match. MSHR and
       write-back buffer match.
   * - LS3
     - t+3
     - Merge forwarded bytes over cache data, align by VA[2:0], sign- or zero-extend. Check a used
       prediction. Write back and complete, or park. A miss is registered for LS4, together with its
       line's match against every MSHR and write-back entry and the victim way that the cache proposes
       for the set.
   * - LS4
     - t+4
     - Misses only. The allocator merges the miss into an MSHR, allocates one or refuses, from
       registered inputs, and the load parks with the outcome (``spec_cache.rst``).

A replayed load keeps VA[47:0] of its first pass and skips the add. Bits 63:48, which only the
exception value needs, are rebuilt as the sign extension of bit 47 when the access is translated and as
zero when it is not. That is exact, because an access whose upper bits differ from this faults on its
first pass (``spec_translation.rst``), and a fault is taken on the pass that finds it, so it never
replays.

For example, a load A that hits and an add B that uses it run as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Cycle
     - Pipe 0
     - Outputs
     - Core
   * - t
     - A in LS0, bank granted
     -
     -
   * - t+1
     - A in LS1
     - ``o_wakeup_valid[0]`` for A
     - B may be selected for t+4
   * - t+2
     - A in LS2, tag hit
     -
     -
   * - t+3
     - A in LS3
     - ``o_wb_valid[0]``, ``o_ld_cmpl_valid[0]``
     -
   * - t+4
     -
     -
     - B issues with A's value

Bypasses
~~~~~~~~

The pipes see a few results before they reach the arrays:

* bytes of older stores in the STQ, and of committed stores in the store buffer, are merged over cache
  data in LS3 (``spec_store.rst``),
* a byte that the store buffer wrote into a bank in the previous cycle is still forwarded from the store
  buffer, because the load may have read the bank before the write (``spec_store.rst``),
* the MSHR allocator compares each miss in LS4 with the other requests of the cycle and with the previous
  cycle's allocation, which the LS3 match against the MSHRs cannot see (``spec_cache.rst``),
* a load waiting for a fill can take its doubleword from the fill beat in its LS0 cycle, before the beat
  is readable from the bank (``spec_cache.rst``).

Store-address pipe
------------------

The store-address pipe shares LS0 and LS1 with the load pipes but has no cache access. In LS0 it picks a
store replay from the STQ over a core issue (``o_st_issue_ready`` is low in a cycle the STQ replays), adds
base and immediate and checks the doubleword fit. LS1 uses the third DTLB lookup port and makes the same
checks as a load, with store causes and the W and D permission bits. In LS2 the result is written into the
STQ entry: physical address, byte mask, exception, DTLB miss and I/O region. The STQ then searches the LDQ
for younger loads that overlap (``spec_ordering.rst``). A store that misses the DTLB keeps its virtual
address in the STQ, waits for the next walk response and is replayed through the store-address pipe.

Store data arrives on its own port into the STQ entry, before or after the address.

Load queue
----------

The LDQ holds 64 loads in program order between a head and a tail pointer, each with a wrap bit. An entry
is taken at dispatch and freed at commit or by a flush.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Contents
   * - Identity
     - ROB id, destination flag and physical tag, size, sign, atomic kind and operation with aq and rl,
       PC and decode tag.
   * - Prediction
     - Whether the core used a prediction, and the value it used. The predictor's keys for training
       (``spec_predictor.rst``).
   * - STQ boundary
     - The STQ position of the first store younger than the load. Stores before it are older.
   * - Address
     - VA and PA, kept from the first pass.
   * - State
     - Waiting for issue, in a pipe, parked with a wait reason and the id it waits on, or done.
   * - Results
     - Exception and cause, whether any byte came from the STQ, whether the load is performed, and the
       physical doubleword and byte mask it read, for the ordering checks.

The parameter ``ENTRIES`` of gl_ldq sets how many slots hold entries. It defaults to ``LDQ_DEPTH`` and
must be a power of two from 4 to ``LDQ_DEPTH``. It exists for the reduced layouts of ``make pnr``. The
ports keep their widths, the pointers wrap at ``ENTRIES``, and the slots from ``ENTRIES`` up have no flops
and read as empty, so dispatch, replay and the ordering checks name held slots only. No simulation runs
below 64 entries. ``make formal`` proves the ordering checks at 4 entries as well (``gl_ldq_order:store_4``,
``:flush_4`` and ``:exposed_4``).

Dispatch
~~~~~~~~

Up to two loads enter per cycle, in the slots named by ``o_disp_ldq_idx``. The STQ boundary of load lane k
is the STQ tail of that cycle, moved on by one when the store dispatched in the same group is older than
the load (``i_disp_st_older[k]``). An atomic takes a load lane and the store lane with one ROB id, so it
holds an LDQ entry and an STQ entry.

Wait reasons
~~~~~~~~~~~~

A load that cannot finish parks with exactly one wait reason and, where the reason names one, an MSHR id or
an STQ index. When its event arrives it becomes ready for replay.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Wait reason
     - Set when
     - Woken by
   * - WAIT_TLB
     - The DTLB missed.
     - Any walk response (``o_tlb_wake``), installed or not.
   * - WAIT_HEAD
     - The access is to an I/O region, or the load is an atomic.
     - The load being at the ROB head with the store path empty (``spec_ordering.rst``).
   * - WAIT_REPLAY
     - A fill race, a line that left the cache in the cycle before LS3, the search of an overlapping
       older store while the load was in LS1 or LS2 (all in LS3), or MISS_RETRY (in LS4).
     - The next cycle.
   * - WAIT_ST_ADDR
     - The load's entry still depends on an older store named by the store sets at dispatch
       (``spec_ordering.rst``).
     - That store becoming set-resolved, which clears the dependence, also when it happened while the
       load was in the pipe.
   * - WAIT_ST_DATA
     - The youngest older store that writes one of the load's bytes has no data yet.
     - Data arriving for that STQ index.
   * - WAIT_BANK
     - The load lost its tag port in LS0, or lost its bank while its tags hit (``spec_cache.rst``).
     - The next cycle.
   * - WAIT_FILL
     - In LS4, the miss merged into an MSHR or allocated one (MISS_MERGE, MISS_ALLOC).
     - The fill of that MSHR id, or the notice of the fill beat that carries its doubleword.
   * - WAIT_LINE_BUSY
     - In LS4, the line is held by an MSHR under another colour or with 8 merged loads
       (MISS_LINE_BUSY).
     - The fill of the named MSHR id, or the miss wake.
   * - WAIT_MSHR_FULL
     - In LS4, the line is in the write-back buffer, no MSHR is free, no victim way is allowed, or a
       dirty victim finds no write-back entry (MISS_FULL).
     - The miss wake: the arrival of a last fill beat, or a write-back entry being freed.

An event may come before the load parks, because the unit that decided the outcome sampled its state
while the load was still in an earlier stage. A load that parks therefore treats some events as already
seen and becomes ready at once:

* a miss wake, a DTLB wake (``o_tlb_wake``) or data arriving for its STQ index, in its park cycle or in
  either of the two cycles before,
* a fill or fill error of its MSHR id in its park cycle only. An MSHR id handed to a miss always has its
  fill still to come (``spec_cache.rst``), so an earlier fill of that id belongs to an earlier use of the
  MSHR.

The LS4 park compares the MSHR id it writes with the fill_done of its own cycle, so a miss decided in the
cycle that its MSHR completes is ready at once, and one whose fill failed completes with the access fault
on its replay.

The miss wake is raised in the cycle the MSHRs take a last fill beat (``o_fill_next`` with the last flag),
two cycles before that MSHR is freed. A load woken then is ready one cycle later, enters LS0 a cycle after
that and reaches LS4 four cycles after the fill_done, when the MSHR can be allocated again. For example,
with every MSHR busy, a miss refused in cycle 42 whose first MSHR takes its last beat in cycle 46 enters
LS0 in 48, when fill_done is also presented, and allocates in LS4 in 52.

This is the rule that the load-pipe model found as "a miss whose wake comes in its LS3 cycle replays
instead of parking" (``protocol_models.rst``, rule 27).

A fill with its error flag set wakes the loads waiting on that MSHR id too. Each of them completes with a
load access fault (cause 5) on its replay pass instead of reading the cache. That pass raises no wakeup
and writes no register. Fills and errors are matched by MSHR id only, so a load that reuses the slot of a
squashed load never takes another line's error.

Replay scheduler
~~~~~~~~~~~~~~~~

Each cycle t the scheduler picks up to two entries and presents them from flops on the replay ports in
t+1, where they enter LS0. A replay takes its pipe ahead of a core issue, so ``o_ld_issue_ready`` of that
pipe is low in that cycle. An entry presented in t+1 sits out the pick made in t+1. A load that parks in
cycle c, ready at once, enters LS0 again in c+2 at the earliest. A replay that parks again waits for a new
event.

The pick uses the fill notice (``o_fill_next``, ``spec_cache.rst``), which tells in t which beat is written
in t+1, the cycle the picked entries spend in LS0:

#. Loads waiting on WAIT_FILL for the announced beat's MSHR, not yet woken, whose doubleword lies in that
   beat (VA[5] equal to the beat number), come first. The two oldest of them are replayed with a
   from-fill flag and take their data from the beat (``spec_cache.rst``), the older one on pipe 0.
#. The remaining ports take the two oldest ready entries, counted from the head, the older one on pipe 0.
   If the beat in t+1 is a last beat with data, no ready entry is picked, because no load gets a tag port
   in that cycle. If the beat carries data and is not the last, an entry whose VA[5] equals the beat
   number is skipped, because it would lose its bank. Entries parked with WAIT_MSHR_FULL or WAIT_REPLAY
   are not skipped for this reason, because they expect a miss, and a miss needs only the tag port.

LS3 outcome
~~~~~~~~~~~

In LS3 the first matching row decides what happens to the load.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Order
     - Condition
     - Outcome
   * - 1
     - The load was squashed by a flush, now or earlier.
     - Nothing. ``o_wb_cancel`` if it raised a wakeup.
   * - 2
     - Exception from LS1.
     - Complete with the exception. No writeback.
   * - 3
     - The load waits on a fill that came back with an error.
     - Complete with a load access fault. No writeback.
   * - 4
     - DTLB miss.
     - Park WAIT_TLB.
   * - 5
     - I/O region, or an atomic.
     - Park WAIT_HEAD.
   * - 6
     - The store-load search of an overlapping older store came while the load was in LS1 or LS2
       (``spec_ordering.rst``), its line left the cache in the previous cycle, or a fill race.
     - Park WAIT_REPLAY.
   * - 7
     - Store-set dependence still in the entry when the load left LS2 (``spec_ordering.rst``).
     - Park WAIT_ST_ADDR.
   * - 8
     - STQ data pending.
     - Park WAIT_ST_DATA.
   * - 9
     - Not granted (tag port lost, or bank lost with a tag hit, or a from-fill load that found no match).
     - Park WAIT_BANK.
   * - 10
     - Every byte forwarded, or cache hit.
     - Write back and complete.
   * - 11
     - Miss.
     - Go on to LS4.

A load that does not write back in LS3 raises ``o_wb_cancel`` if it raised a wakeup in LS1. A replayed load
raises its own wakeup in the LS1 of its replay and writes back on the pipe it replays in.

A flush kills by marking. Every stage marks its operation killed when the flush squashes its slot, and a
killed operation never writes back, completes, parks or writes its LDQ entry. Some signals ignore a flush
in their own cycle, to keep the ROB id compare off their paths. The writeback and completion outputs of
LS3 may still name a load squashed in that cycle, which ``interface.rst`` allows for the flush cycle, the
miss request that LS3 registers for the MSHR allocator is sent for it, and so is its demand fill of the
value table (``spec_predictor.rst``). Likewise the ownership request of an atomic at the ROB head stands
in the cycle of the flush that squashes it (``spec_store.rst``). The allocator therefore never sees
``i_flush_valid``, ``i_flush_rob_id`` or ``i_rob_head`` in the cycle it decides.

LS4 outcome
~~~~~~~~~~~

In LS4 the allocator's outcome (``spec_cache.rst``) is written into the load's entry:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Outcome
     - Wait reason
     - Id
   * - MISS_ALLOC, MISS_MERGE
     - WAIT_FILL
     - MSHR id
   * - MISS_LINE_BUSY
     - WAIT_LINE_BUSY
     - MSHR id
   * - MISS_FULL
     - WAIT_MSHR_FULL
     - none
   * - MISS_RETRY
     - WAIT_REPLAY
     - none

The outcome is dropped when the load was squashed in its LS3 cycle or is squashed in its LS4 cycle, because
the slot may already hold a new load. The allocator does not see the flush, so an MSHR allocated for such a
load stands and its fill is installed like a prefetch. The entry stays in the pipe state from LS3 to LS4,
so it is never picked for replay in between.

Prediction check
~~~~~~~~~~~~~~~~

A load dispatched with a used prediction carries the predicted value in its entry. When the load writes
back in LS3, the real value (merged, aligned and extended) is compared with it in all 64 bits. If they are
equal the load completes normally. If they differ the load writes back the real value and completes with
``o_ld_cmpl_flush_younger``, and the core flushes every younger instruction, so nothing that consumed the
wrong value commits. A predicted load that takes an exception completes with the exception, and the
prediction is not checked.

Completion, commit and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load completes exactly once, in the LS3 of the pass that writes it back or takes its exception. The core
commits up to two loads per cycle from the head, and commit frees their entries and sends their training
updates to the address table.

A flush squashes every entry in the flushed range and moves the tail back, with the timing given in
``interface.rst``. Pipe operations of squashed loads are killed as described under the LS3 outcome. A
slot can be dispatched again while the old operation is still in a pipe, and that operation must never
write back or complete for the new entry. Fills and walks started for squashed loads continue. A squashed
load's entry in an MSHR is ignored when the fill arrives, because only parked entries that name that MSHR
id take the fill.

The store-load and load-load checks in gl_ldq raise ``o_flush_req_valid`` for a load
(``spec_ordering.rst``). How the request behaves at the port is given in ``interface.rst``.
