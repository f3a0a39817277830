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

The address table is built (``rtl/vp``). The value table and the prefetch engine are specified here but
are not part of this build yet, so the value table answers no lookup and ``o_pred_valid`` stays low. A few
value-table choices below are open until that work is done, and ``specification.rst`` lists them under open
points.

Address table
-------------

The AT has 512 entries in four banks of 128 rows. Each bank is one read and one write port wide and is
built from two 128 x 64 regfile macros behind the 1R1W RAM wrapper, eight macros in all. An entry takes 86
of the 128 bits of a row. Valid bits are in flops, cleared by reset only.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Contents
   * - Tag
     - 16
     - PC[25:10] xor PC[41:26] xor PC[47:42].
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

The bank is PC[3:2] and the row is {PC[1], PC[9:4]} xor PC[16:10]. Together they form the 9-bit index
{row, bank}. Taking the bank from PC[3:2] means that two loads less than 16 bytes apart never share a bank,
and so two loads decoded in one group of four sequential instructions always get both lookups. Two loads
in a 64 MiB region alias in the AT only if their PCs differ in bits 25:10 by a pattern that the index
xor cancels, which needs them to be at least 128 KiB apart.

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
     - PC hash, bank arbitration against the update queue, macro read address. Count the older instances
       in flight. Enter the lookup into the window.
   * - P1
     - D+1
     - AT data out, valid bit and tag check. Predicted address = last + stride x count + stride, formed
       as nine rows (seven shifted strides selected by the count bits, the stride and the last address)
       in a four-level carry-save tree with one final 48-bit add. Stride x distance is formed alongside.
   * - P2
     - D+2
     - VT lookup with the predicted address, byte select, size and sign extension, use rule, registered
       for the core. Prefetch address = predicted address + stride x distance, off the path to the core.
       What the AT learned is written into the window.

Strides are sign-extended and addresses wrap at 48 bits.

In-flight instances
~~~~~~~~~~~~~~~~~~~

In P0 the load's PC key is compared with every place an older instance of the same load can be:

* every valid LDQ entry (64),
* the window of loads looked up but not yet dispatched (32), and lane 0 of the same cycle for lane 1,
* the AT update queue (8) and the two updates in its write stage, because an update counts until the
  cycle of its macro write. A P0 read in that cycle still returns the old entry, and a read in the next
  cycle sees the new one, so the count and the entry always describe the same moment.

The count is the number of matches, at most 107, so it is 7 bits wide. Each older instance moves the
predicted address on by one stride, so back-to-back instances of a loop load predict successive
addresses. An instance is counted without a gap and never twice: dispatch clears its window slot at the
clock edge that fills its LDQ entry, and commit frees the LDQ entry at the edge that puts its record into
the update queue.

The window has one slot per decode tag. A lookup sets the slot of its tag with the load's key, dispatch
clears it, and a flush clears every slot, because every load that has been looked up but not dispatched is
younger than any dispatched instruction. A lookup in the cycle of a flush is not entered. Flushed
instances leave the LDQ and the window in the same way, so the count stays right across a flush.

The PC key is the 9-bit AT index and the low 3 bits of the tag, 12 bits in all, so that each lane's 107
compares and the adder tree that sums them fit in P0. Two different loads share a key only if they share
an index and three tag bits, that is if their PCs agree in bits 16:1 and differ by a multiple of 128 KiB
in a 64 MiB region, or alias through the folded upper bits. Such a false match only adds to the count,
which gives a wrong predicted address. The VT then misses, or the value is wrong and the check in LS3
catches it like any other wrong prediction.

For example, let a loop load at PC 0x40 have last address 0x1000, stride 8 and distance 2, with two older
instances in flight. It predicts 0x1000 + 8 x 2 + 8 = 0x1018, and its prefetch address is
0x1018 + 8 x 2 = 0x1028.

Use rule
~~~~~~~~

``o_pred_valid`` is high only when all of these hold:

* the AT entry is valid, its tag matches and its confidence is 7,
* the VT hit,
* the access at the predicted address fits in one doubleword,
* the store-set predictor names no store in flight for the load (its SSIT entry is valid and its LFST
  entry live),
* value prediction is built and enabled in CTRL.

Every lookup that finds a confident entry is also a prefetch candidate for the prefetch engine, whether
or not the VT hit and whatever the other conditions say. The core chooses whether to use the prediction
and passes the value back at dispatch. A load dispatched before its prediction arrives gets none.

What the AT knew at lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~

P2 writes four facts into the lookup's window slot: whether the entry was confident, whether its stride
was zero, whether the VT hit, and bits 15:0 of the predicted address. At dispatch the LDQ copies them from
the slot of the load's decode tag, and computes the AT index and tag from the dispatched PC. A load
dispatched before D+3 copies an empty slot and trains as if it had not been predicted. At commit the LDQ
compares the kept address bits with the committed address, and calls the address right when they match.
Comparing 16 bits rather than 48 can only call a wrong address right when the two differ by a multiple of
64 KiB, and the effect is one step of prefetch distance.

The LDQ also keeps, per entry, whether the load completed with ``o_ld_cmpl_flush_younger`` (a used
prediction that was wrong) and whether any byte of its last data came from the STQ. A predicted load
reaches the done state only in the LS3 cycle that checks its value, so under the load-load ordering rule
it counts as not performed until its prediction is verified.

Training at commit
~~~~~~~~~~~~~~~~~~

Every committed load that executed and is not an atomic sends a training record to the AT update queue: the
AT index and tag, the committed virtual address, and the flags above. A load that takes an exception never
commits and is not trained. Each record is one read-modify-write of the load's entry.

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
     - Stride set to the difference (its low 16 bits), confidence 0, distance 1.
   * - Used prediction was wrong
     - Confidence 0.
   * - Any byte came from the STQ
     - Confidence 0.
   * - Address predicted right at confidence 7 but the VT missed
     - Distance up by one, saturating at 7, unless the difference was new.

On every hit the last address becomes the committed address. A rule that sets confidence to 0 wins over the
increment. A difference outside the 16-bit signed range counts as a new stride, so such a load never
becomes confident. A load that took a byte from the STQ got its value from a store the VT had not seen, and
without the last rule a loop like ``a[i] += a[i-1]`` would regain confidence every seven instances and be
wrong every time it is used.

Update queue
~~~~~~~~~~~~

The queue holds 8 records and takes up to two per cycle. Its two oldest records leave together when they
can, and each passes through two stages:

* U0 reads the entry. It needs no bank read if the write-through buffer holds the entry, if the write
  stage writes it in this cycle, or if the other record of the pair has the same index.
* U1 applies the training rules and writes the entry to its bank and to the write-through buffer.

The write-through buffer holds the last four entries written, newest first, and U1 takes an entry from it
in preference to the bank read. Because the buffer always holds the writes of the two previous cycles, U1
never trains on a stale bank read. A loop load that commits every cycle therefore reads its bank once, not
once per instance, and leaves the read port to lookups (DR-11).

Two records of one entry leave together and are chained in U1. The second trains on the first one's
result, whose last address is the first record's address, so the second difference is formed in U0 and
only one entry is written. This keeps a load that commits on both lanes every cycle, such as a spin on a
flag, at two updates per cycle. Two records of different entries in one bank leave one per cycle, because a
bank has one write port.

Lookups have the read port of a bank first, and updates use it in the other cycles. When the queue holds 4
or more records at the start of a cycle, updates take the read ports they need before lookups, which then
make no prediction. Updates are never dropped, because the LSU cannot refuse a load commit. The queue drains
two records per cycle as long as its oldest two are in different banks or share an entry. Two loads that
commit in one cycle and are less than 16 bytes apart are always in different banks, so a sustained stream
of one-bank pairs needs a taken branch between the two loads of every commit group and more than four
distinct loads in the loop. The assertion ``a_no_update_dropped`` checks in simulation that the queue never
overflows. It has not failed in the tests run so far, but no proof bounds the queue for every program.

At the end of a simulation ``gl_at`` prints two report lines: its lookups, those lost to lane 0 and to
update reads, the confident lookups, VT hits and predictions, and then the training records, how many were
confident and how many of those had the right address, and the chained pairs.

Address prediction measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the report lines of ``gl_at`` from ``make tb-tests`` (in ``build/tests/<test>.log``) on a
build without the value table. It counts committed loads whose lookup found a confident entry, how many of
those had the right address, and the lookups that lost their bank to an update read.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Test
     - Committed loads
     - Confident
     - Right address
     - Lookups lost to updates
   * - prog_stride_sum_d8_sv48_1g
     - 16,388
     - 16,314
     - 16,200
     - 1
   * - prog_stride_sum_w16_fillerr
     - 12,292
     - 12,202
     - 12,012
     - 1
   * - prog_stride_scale_hu72_wberr
     - 3,586
     - 3,492
     - 3,382
     - 0
   * - prog_prefix_sum_credit1
     - 18,434
     - 12,165
     - 12,106
     - 0
   * - prog_stride_nest_b24_agent
     - 16,644
     - 12,751
     - 1,338
     - 3
   * - perf_bank_stream
     - 25,088
     - 11,045
     - 9,462
     - 12,505 of 25,088

Two results fall short. In stride_nest_b24 the inner loop runs 32 times, and about as many instances are
in flight, so by the time an entry is confident again after a row change the lookups are already for the
next row, whose start the stride does not predict. In perf_bank_stream 16 loads of one iteration commit
at 1.7 per cycle, no entry is still in the write-through buffer when it is next updated, and the updates
need as many bank reads as the lookups. The queue then stays above its watermark and half of the lookups
lose their bank.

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
