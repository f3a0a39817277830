Load value predictor
====================

The predictor guesses a load's address first and its value next, as described in "AVPP: Address-first
Value-next Predictor with Value Prefetching for Improving the Efficiency of Load Value Prediction" (section
on the predictor overview). An address table (AT), indexed by the load's PC, predicts the address from the
last committed address and a stride. A small value table (VT), indexed by that predicted address, returns
the value. The VT is filled by a prefetch engine (VPF), which fetches the value that a later instance of
the same load will need, following the reference's section on value prefetching. A prediction leaves the
LSU three cycles after decode, and the core may write it into the register file at dispatch. The LDQ checks
it when the load executes.

From the reference's taxonomy of value prediction policies we take three choices: the AT is updated at
commit (correct update), dispatch is never held for a late prediction (not-delay dispatch), and older
instances of the same load that are still in flight are counted rather than ignored. The sizes are the
reference's: 512 AT entries, 64 VT entries, 3-bit confidence and 3-bit prefetch distance.

The value table and the prefetch engine are built. The address table is not built yet, so nothing is looked
up, no prefetch candidate arrives and ``o_pred_valid`` is always low. The few choices still open are listed
in ``specification.rst`` under open points.

Address table
-------------

The AT has 512 entries in four banks of 128. Each bank is one read and one write port wide and is built
from two 128 x 64 regfile macros, eight in all. Valid bits are in flops. A hash of the PC selects the bank
and the row.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Contents
   * - Tag
     - up to 58
     - PC bits above the index, hashed to fit.
   * - Last address
     - 48
     - Virtual address of the last committed instance.
   * - Stride
     - 16
     - Signed difference between the last two committed addresses.
   * - Confidence
     - 3
     - Saturating, 7 is confident.
   * - Prefetch distance
     - 3
     - How many instances ahead of the predicted one the prefetch reaches, 1 to 7.

Two lookups per cycle come from decode, one per load lane. If both lanes read one bank in a cycle, lane 1
makes no prediction. A lookup whose bank read port is taken by an update makes no prediction either.

Prediction stages
~~~~~~~~~~~~~~~~~

P0 is the decode cycle D. The prediction leaves a flop at the start of D+3, where the core can use it for
a load it dispatches in D+3 or later.

.. list-table::
   :header-rows: 1
   :widths: 8 8 84

   * - Stage
     - Cycle
     - Work
   * - P0
     - D
     - PC hash, bank arbitration, macro read address. Count the older instances in flight.
   * - P1
     - D+1
     - AT data out and tag check. Predicted address = last + stride x count + stride, formed in one
       carry-save tree with one final 48-bit add. Stride x distance is formed alongside.
   * - P2
     - D+2
     - VT lookup with the predicted address, byte select, size and sign extension, registered for the
       core. Prefetch address = predicted address + stride x distance, off the path to the core.

Strides are sign-extended and addresses wrap at 48 bits.

In-flight instances
~~~~~~~~~~~~~~~~~~~

In P0 the load's PC key is compared with every place an older instance of the same load can be:

* every LDQ entry,
* the window of loads looked up but not yet dispatched, including lane 0 of the same cycle,
* the AT update queue, where a committed load's update counts until its write can be seen by a P0 read.

The count is the number of matches. Each older instance moves the predicted address on by one stride, so
back-to-back instances of a loop load predict successive addresses. Flushed instances leave the LDQ and
the window, so the count stays right across a flush. A flush empties the whole window, because every load
that has been looked up but not dispatched is younger than any dispatched instruction.

For example, let a loop load at PC 0x40 have last address 0x1000, stride 8 and distance 2, with two older
instances in flight. It predicts 0x1000 + 8 x 2 + 8 = 0x1018, and its prefetch address is
0x1018 + 8 x 2 = 0x1028.

Use rule
~~~~~~~~

``o_pred_valid`` is high only when all of these hold:

* the AT entry hit with confidence 7,
* the VT hit,
* the access at the predicted address fits in one doubleword,
* the store-set predictor names no store in flight for the load (its SSIT entry is valid and its LFST
  entry live),
* value prediction is built and enabled in CTRL.

The core chooses whether to use the prediction and passes the value back at dispatch. A load dispatched
before its prediction arrives gets none.

Training at commit
~~~~~~~~~~~~~~~~~~

Every committed load sends its PC, committed virtual address and a few flags from its LDQ entry to the AT
update queue. The flags say whether a prediction was used and wrong, whether any byte came from the STQ,
whether the AT predicted this address at confidence 7, and whether the VT hit at that lookup. Each update
is one read-modify-write of the load's entry.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Effect on the entry
   * - Tag miss or invalid entry
     - Replaced. Last address set, stride 0, confidence 0, distance 1.
   * - Tag hit, difference equals the stride
     - Confidence up by one, saturating at 7.
   * - Tag hit, new difference
     - Stride set to the difference, confidence 0, distance 1.
   * - Used prediction was wrong
     - Confidence 0.
   * - Any byte came from the STQ
     - Confidence 0.
   * - Address predicted right at confidence 7 but the VT missed
     - Distance up by one, saturating at 7.

On every hit the last address becomes the committed address. A rule that sets confidence to 0 wins over the
increment. A difference outside the 16-bit signed range counts as a new stride, so such a load never
becomes confident. A load that took a byte from the STQ got its value from a store the VT had not seen, and
without the last rule a loop like ``a[i] += a[i-1]`` would regain confidence every seven instances and be
wrong every time it is used. A load that takes an exception never commits and is not trained.

Updates are never dropped, because the LSU cannot refuse a load commit. Lookups have the read port of a
bank first, and updates use it in the other cycles. Above a watermark of queue occupancy, updates take the
read port from lookups, which then make no prediction. The depth of the queue and the watermark are not
fixed yet. A four-entry write-through buffer holds the entries
updated last. An update that finds its entry there reads it from the buffer instead of the macro, so a
loop load that commits every cycle reads the macro once rather than once per instance and leaves the read
port to lookups.

Value table
-----------

The VT holds 64 entries in 16 sets of 4 ways, all in flops. The set index is address bits [6:3], which lie
inside the page offset, so a lookup by virtual address and an update by physical address find the same
set.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Contents
   * - Valid
     - 1
     -
   * - Virtual tag
     - 16
     - VA[22:7] xor VA[38:23] xor VA[47:39] of the doubleword.
   * - Physical address
     - 49
     - PA[55:7]. With the set index it gives the exact doubleword PA[55:3].
   * - Colour and way
     - 4
     - Where the L1D holds the line: VA[13:12] and the cache way the read hit.
   * - Data
     - 64
     - The doubleword.

A lookup compares the hashed tag of the predicted address with the four ways of its set and returns the
whole doubleword. If several ways hit, the lowest wins. A false hit on the hash is a wrong prediction,
which the check in LS3 catches. Every coherence match uses the exact physical address or the cache
location. The hashed tag is what keeps the predictor inside its area budget. Lookups answer
combinationally in P2, and gl_at registers the result. The prefetch engine has two more read ports of the
same kind, without data, to test whether a candidate is already covered.

Allocation
~~~~~~~~~~

The VT has one allocation port. Its sources are prefetch returns and, in a build without the prefetch
engine or while the engine is disabled in CTRL, demand loads. A demand fill comes from the LDQ in LS3 for a
load that hit the L1D, whose address the AT predicted at confidence 7 with a zero stride, whose own
prediction did not hit the VT, and whose store-buffer forwarding mask is empty. It carries the cache
doubleword before any STQ byte is merged in. Without this source nothing would ever fill the VT in that
build.

Every allocation first looks for the same physical doubleword in its set and overwrites that way, so a
doubleword never has two entries. Otherwise it takes the lowest invalid way, and otherwise the way named
by the set's round-robin pointer, which then moves on. For example, a loop-invariant load that fills the
VT on every instance keeps rewriting one way, and a store to its doubleword updates that one copy.

Coherence
~~~~~~~~~

An entry is valid only while its line is in the L1D, and it never holds data older than the last
committed store, atomic or snoop to its doubleword.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect on entries
   * - Store entering the store buffer (``o_vt_update``)
     - The written bytes of the matching entry are updated in the same cycle.
   * - AMO or successful SC writing the L1D
     - The same, from a second update record.
   * - Both updates to one doubleword in one cycle
     - The entry is invalidated.
   * - SnpInvalid accepted by the cache
     - Every entry whose colour and PA[11:6] name the snooped set is invalidated, in the cycle the cache
       accepts the snoop.
   * - Eviction at MSHR allocation
     - The entry whose colour, PA[11:6] and way name the evicted location is invalidated, in the
       allocation cycle.
   * - SnpShared
     - None.
   * - satp write, SFENCE.VMA, privilege change
     - Every entry is cleared, and a lookup in that cycle misses.
   * - Ownership error in the store buffer
     - Every entry is cleared.

The cache reports a line leaving by its line-left event, 3 or 4 cycles after the line became invalid and
later still when evictions queue up for the read engine. We do not use it. The VT acts on the two events
that make the line invalid, the snoop's acceptance and the allocation's eviction, and both come no later
than the state change. A snoop matches by cache set because the way is known only inside the cache, so it
can also invalidate entries of up to three other lines of that set. Snoops are rare enough that this costs
little, and it saves 64 line-address comparators. An ownership error clears the whole table for the same
reason. It means that bytes already written into the VT will not reach memory, and it is rare.

Fill guard
~~~~~~~~~~

A fill is dropped if anything touched its doubleword between the cache read and the VT write. The VT keeps
its own record of each load pipe from LS2 to LS3 (doubleword and cache set) and poisons it on any of
these, in the read's LS2 or LS3 cycle or in the cycle before its LS2:

* a store or atomic update of the doubleword,
* a snoop invalidation of the line's set,
* an eviction from the line's set,
* a context change or ownership error.

The cycle before LS2 matters for snoops, which change the line state one cycle after acceptance, so a
read in LS2 in the cycle after the acceptance still hits. It also matters for an AMO write, which can land
in the read's LS1 cycle. A store that entered the store buffer before the read's LS2 cycle shows up in the
read's store-buffer forwarding mask instead, and the fill is not offered at all. Both fill sources go
through the guard, which finds the pipe by the fill's doubleword and takes the way from that pipe's cache
result.

Value prefetch engine
---------------------

The prefetch engine takes the prefetch address of every prediction made at confidence 7, whether or not
the VT hit, and registers it. In the next cycle it drops the address if the VT or one of its 8 entries
already holds that doubleword, or if all 8 entries are busy. Otherwise an entry takes it. Up to two
candidates are taken per cycle.

An entry is idle, ready to issue, in the pipe, or waiting for a fill. The lowest ready entry issues the
aligned doubleword on gl_agu's prefetch port, which places it in a load-pipe slot that neither a replay
nor a core issue wants, at most one per cycle. In the cache the prefetch has the lowest bank priority
(``spec_cache.rst``). The engine tracks its slot to LS3, where it reads the pipe's registered LS2 record,
the cache result and the store-buffer forwarding mask itself. The LDQ ignores prefetch slots.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - In LS3
     - Outcome
   * - DTLB miss, fault or I/O region
     - Dropped. A prefetch never starts a walk or raises an exception.
   * - Bank not granted, or a fill raced the read
     - Issued again.
   * - Store buffer holds a byte of the doubleword
     - Dropped.
   * - Cache hit
     - The doubleword is offered to the VT and the prefetch ends. It counts as filled if the fill guard
       takes it, and as dropped if not.
   * - Miss, MSHR allocated
     - Waits for ``fill_done`` of that MSHR id, then issues again to read the line.
   * - Miss, any other answer, or a fill error
     - Dropped.
   * - Miss again after its own fill
     - Dropped, so a prefetch uses at most one MSHR.

A miss goes to the allocator as its pipe's miss request with the prefetch flag set. The LDQ makes no
request for a prefetch slot, and the top level puts the engine's request on the pipe's slot. The
allocator never merges a prefetch, allocates for one only while fewer than four MSHRs are busy and the
prefetch wins the allocation slot, and answers MISS_FULL otherwise (``spec_cache.rst``).

A flush leaves outstanding prefetches running, because they fetch committed memory state and their returns
follow the coherence rules above. A satp write, SFENCE.VMA or privilege change cancels them all, and so
does clearing the prefetch enable in CTRL: every entry goes idle, the slots still in the pipe are ignored,
and an MSHR already allocated completes as a plain line fill. The top level detects the change as a
difference between ``i_satp`` or ``i_priv`` and their values in the previous cycle, or ``i_sfence_valid``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts
   * - Prefetches issued
     - Entries entering a load pipe for the first time. A second pass is not counted.
   * - Prefetches dropped
     - Issued entries that end without a fill, including those cancelled. Candidates turned away before
       issue are not counted.
   * - Prefetches filled
     - Entries that end by writing the VT, or, without a VT, that end with their line in the L1D.
   * - Value-table hits
     - Lookups that hit, up to two per cycle.

Every issued prefetch ends as exactly one of filled or dropped, so issued minus filled minus dropped is
the number in flight.

Checking and recovery
---------------------

A used prediction is carried in the LDQ and checked against the real value in LS3 (``spec_pipeline.rst``).
On a mismatch the load writes back the real value and completes with ``o_ld_cmpl_flush_younger``, and
the core flushes every younger instruction, so nothing that consumed the wrong value commits. The flush
also removes the younger instances of the same load from the in-flight count.

Several instances of one load can be in flight across such a flush. Say instances 1 to 4 of a loop load
were predicted from one AT entry, and instance 2 is wrong. Instance 2 completes with the flag, instances 3
and 4 and everything else younger are flushed, and instance 1 is unaffected. When the new instances 3 and
4 are looked up, the count sees instances 1 and 2 still in flight, so their predicted addresses are right.
Instance 2 trains the entry with confidence 0 when it commits. A new instance looked up before that can
still be predicted, and it is checked like any other.

A predicted load that faults completes with its exception and is not trained. A predicted load whose real
address crosses a doubleword faults as misaligned like any other load.

Builds without the full predictor
---------------------------------

Without VP_EN there is no VT. With VPF_EN the AT and prefetch engine stay, and confident address
predictions prefetch lines into the L1D only: a hit ends the prefetch, and a miss allocates an MSHR under
the same gate and ends with the fill. Every lookup counts as a VT miss, so the distance of a confident
load rises to 7.

Without VPF_EN the VT is filled by demand loads, as described under allocation. A build without a unit
has no instance of it, and the top level drives the unit's outputs idle.

Verification
------------

The unit testbench (``make unit-vp``) runs gl_vt and gl_vpf with the real address pipes and MSHR
allocator, and with small models of the cache, store buffer and MSHRs. After every cycle it checks that
each valid VT entry lies on a line the cache model holds at the entry's location and carries the
committed value. Its directed tests are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``pf_hit_fill``
     - A prefetch hit fills the VT, and a covered candidate is not issued.
   * - ``store_race``
     - A store enters the store buffer 2 cycles before to 5 cycles after the prefetch's LS0. Up to LS3 it
       drops the prefetch, and later it updates the entry.
   * - ``snoop_race``
     - A snoop invalidation 0 to 5 cycles after LS0 never leaves an entry of the line, and drops the
       prefetch when it comes between the read and the fill.
   * - ``flush_keeps_prefetches``
     - Queued prefetches and one waiting on its MSHR survive 40 cycles of core issue on both pipes and all
       fill afterwards. A flush itself reaches neither the engine nor the pipe's prefetch slot, so the
       top-level tests must show that part.
   * - ``satp_cancels``
     - A context change clears the VT, a lookup in that cycle misses, and queued, in-pipe and missing
       prefetches are cancelled and never fill.
   * - ``mshr_gate``
     - With four MSHRs busy a prefetch miss is dropped without allocating, with three it allocates, fills
       and re-reads. A fill error drops it.
   * - ``pf_drops``
     - I/O and unmapped addresses drop the prefetch, and a bank not granted issues it again.
   * - ``demand_fill_one_entry``
     - With the engine disabled, a loop-invariant load fills the VT on every instance, with stores and
       drains in between, and the table never holds two entries for the doubleword (DR-18).
   * - ``random`` (seeds 1 to 3)
     - 6,000 cycles of random candidates on both lanes, stores and drains, snoops, core loads, bank
       denials, fill errors, context changes and engine switches over twelve lines in four cache sets.
       Every issued prefetch must end as filled or dropped.

The assertion that no two valid entries hold one physical doubleword is in gl_vt and runs in every
simulation.

Area
----

gl_at, gl_vt and gl_vpf together may take at most 10% of the LSU's area at ``make synth``. The logic that
counts is the logic that synthesizes inside those three modules.
