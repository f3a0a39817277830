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

The predictor and the prefetch engine are specified here but not built yet, so ``o_pred_valid`` is always
low. A few choices below are open until that work is done, and ``specification.rst`` lists them under
open points.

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
set. Any four bits inside the page offset would do, and these are a choice of this specification.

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
     - Hash of VA[47:7] of the doubleword.
   * - Physical address
     - 53
     - PA[55:3], exact.
   * - Data
     - 64
     - The doubleword.

A lookup compares the hashed tag of the predicted address with the four ways of its set. A false hit on the
hash is a wrong prediction, which the check in LS3 catches. Every coherence match uses the exact physical
address. The hashed tag is what keeps the predictor inside its area budget.

Coherence
~~~~~~~~~

A VT entry is valid only while its line is in the L1D, and it never holds data older than the last
committed store, atomic or snoop to its doubleword:

* a store entering the store buffer, and an AMO or successful SC writing the L1D, update the bytes of a
  matching entry in the same cycle,
* a snoop invalidation or an eviction of a line invalidates every entry in that line,
* a SnpShared changes no data and leaves the entries of its line valid,
* an ownership error in the store buffer invalidates the entries of that line,
* only prefetch returns allocate entries, and a return is dropped if a snoop invalidation, eviction,
  committed store, AMO or SC touched its doubleword since the prefetch read the data,
* a satp write, SFENCE.VMA or privilege change clears every entry.

The cache reports an eviction by its line-left event 3 or 4 cycles after the line became invalid
(``spec_cache.rst``). If the VT invalidates on that event alone, an entry outlives its line for those
cycles. How the VT closes that window is an open point.

A prefetch return overwrites an entry with the same physical doubleword, else takes an invalid way, else
replaces a way chosen round-robin within the set (a choice of this specification).

Value prefetch engine
---------------------

The prefetch engine takes the prefetch address of every prediction made at confidence 7, whether or not
the VT hit. It drops the address if the VT or one of its 8 outstanding entries already covers that
doubleword, or if all 8 entries are busy. Otherwise an entry takes it and issues it as a doubleword read
into a load-pipe slot that neither a replay nor a core issue wants, at most one per cycle, at the lowest
bank priority.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - In the pipe
     - Outcome
   * - DTLB miss, fault or I/O region
     - Dropped. A prefetch never starts a walk or raises an exception.
   * - Bank not granted
     - Issued again.
   * - Store buffer holds a byte of the doubleword
     - Dropped.
   * - Cache hit
     - The doubleword fills the VT in LS3, unless a snoop invalidation, eviction, store, AMO or SC touched
       it since the read.
   * - Miss, MSHR allocated
     - Waits for the fill of that MSHR id and then issues again to read the line. An MSHR is allocated only
       while fewer than four are busy and the prefetch wins the allocation slot (``spec_cache.rst``).
   * - Miss, any other answer, or fill error
     - Dropped. A prefetch never merges into an MSHR, so a miss to a line already being filled is dropped
       too.

A flush leaves outstanding prefetches running, because they fetch committed memory state and their returns
follow the coherence rules above. A satp write, SFENCE.VMA or privilege change cancels them all. Each
prefetch issued, dropped and filled is counted.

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

Without VPF_EN the VT is never filled, so no prediction is ever used even with VP_EN set. Whether that
build should stay so is an open point.

Area
----

gl_at, gl_vt and gl_vpf together may take at most 10% of the LSU's area at ``make synth``. The logic that
counts is the logic that synthesizes inside those three modules.
