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

The address table, the value table and the prefetch engine are in ``rtl/vp`` as ``gl_at``, ``gl_vt``
and ``gl_vpf``.

Address table
-------------

The AT has 512 entries in four banks of 128 rows. Each bank is one read and one write port wide and is
built from two 128 x 64 regfile macros behind the 1R1W RAM wrapper, eight macros in all. An entry takes 88
of the 128 bits of a row, its valid bit included, so a lookup and an update see the valid bit and the
entry of the same moment.

The macros cannot be cleared at reset, so the AT sweeps them afterwards. In the 128 cycles after reset
every bank writes an invalid entry into one row a cycle, rows 0 to 127, and a read made before the sweep
ends counts as invalid whatever the row holds, so lookups in that time make no prediction. The sweep owns
the write ports, so the bank write of an update that reaches U1 in that time is dropped. The trained entry
still enters the write-through buffer, so an entry that the buffer holds when the sweep ends keeps that
training, and its next update writes it to the bank. Letting updates go first would let a loop that commits
every cycle hold the sweep off for good. The cost is a few predictions after each reset, and it saves the
512 valid flops and their four 128-to-1 read selects.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Contents
   * - Valid
     - 1
     - Set by every update write, cleared by the reset sweep.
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
   * - Store-dependent
     - 1
     - Set when a committed load of the entry took a byte from the STQ, cleared when the entry is
       replaced (see the use rule).

The bank is PC[3:2] and the row is {PC[1], PC[9:4]} xor PC[16:10]. Together they form the 9-bit index
{row, bank}. Taking the bank from PC[3:2] means that two 4-byte loads less than 16 bytes apart never
share a bank, so two such loads decoded in one group of four sequential instructions always get both
lookups. Compressed loads can share a bank in one group (0x0 and 0x2 are both in bank 0), and then lane 1
makes no prediction. Two PCs share an entry's row when the xor cancels, that is when they differ by a
pattern d in PC[16:10] and by the same pattern in {PC[1], PC[9:4]}. They can then be as close as 1,040
bytes (0x1000 and 0x1410 both index row 4 of bank 0), and they evict each other, because their tags
differ.

Two lookups per cycle come from decode, one per load lane. If both lanes read one bank in a cycle, lane 1
makes no prediction. A lookup whose bank read port is taken by an update makes no prediction either.

Prediction stages
~~~~~~~~~~~~~~~~~

P0 is the decode cycle D. The prediction's valid flag and decode tag leave a flop at the start of D+3,
where the core can use the prediction for a load it dispatches in D+3 or later. The value comes out of
the VT's data macro in D+3 (about 220 ps after the edge at WC) and passes the byte select and sign
extension on its way to the port, so it is a late output, valid about 0.7 ns into D+3 at WC. A load
dispatched in D+3 still gets its prediction, because the core takes the value with the dispatch at the
end of the cycle.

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
     - AT data out, or the entry written in P0 from the write-through buffer. Valid bit and tag
       check. Predicted address = last + stride x count + stride, formed as nine rows (seven shifted
       strides selected by the count bits, the stride and the last address) in a four-level carry-save
       tree with one final add, over the low bits only (see below). Stride x distance is formed
       alongside.
   * - P2
     - D+2
     - VT tag lookup in flops with the predicted address, and the set and hit way presented to the
       lane's VT data macro, which samples them at the edge that ends P2. Match against the STQ and the
       use rule, registered for the core with the byte offset, size and sign. Prefetch address =
       predicted address + stride x distance, off the path to the core. What the AT learned is written
       into the window.
   * - D+3
     - D+3
     - VT data out of the macro, byte select, size and sign extension, to ``o_pred_value``.

Strides are sign-extended and addresses wrap at 48 bits.

The stride times the count plus one fits in 23 signed bits (a 16-bit stride times at most 128). The tree
therefore adds only bits 22:0 of the last address, with two guard bits, and its 25-bit sum lies between
-2^23 and 2^24. The guard bits then say whether bits 47:23 of the last address stay, go up by one or go
down by one, and those three values are formed beside the tree, so no carry runs through the upper bits.
For example, last address 0x7F_FFF8 with stride 8 and no older instance gives a low sum of 0x80_0000,
whose guard bits are 01, and the predicted address is 0x80_0000. The prefetch address is formed the same
way from the predicted address and stride x distance.

In-flight instances
~~~~~~~~~~~~~~~~~~~

In P0 the load's PC key is compared with every place an older instance of the same load can be:

* every valid LDQ entry (64),
* the window of loads looked up but not yet dispatched (32), and lane 0 of the same cycle for lane 1,
* the AT update queue (8).

An update counts while it is in the queue, and no longer once it reaches U1. A P0 read in the cycle of
the U1 write takes the written entry (see Reads that meet a write below), and a read in a later cycle
finds it in the bank, so the count and the entry always describe the same moment.

The count is the number of matches, at most 105, so it is 7 bits wide. Each older instance moves the
predicted address on by one stride, so back-to-back instances of a loop load predict successive
addresses. An instance is counted without a gap and never twice: dispatch clears its window slot at the
clock edge that fills its LDQ entry, and commit frees the LDQ entry at the edge that puts its record into
the update queue.

The window has one slot per decode tag. A lookup sets the slot of its tag with the load's key, dispatch
clears it, and a flush clears every slot, because every load that has been looked up but not dispatched is
younger than any dispatched instruction. A lookup in the cycle of a flush is not entered. Flushed
instances leave the LDQ and the window in the same way, so the count stays right across a flush.

The PC key is the 9-bit AT index and the low 3 bits of the tag, 12 bits in all, so that each lane's 105
compares and the adder tree that sums them fit in P0. Two different loads share a key only if they share
an index and three tag bits. Within a 64 MiB region that needs an index alias as above whose pattern
leaves PC[12:10] alone, for example 0x80 and 0x2000, which are 8,064 bytes apart. Such a false match only adds to the count,
which gives a wrong predicted address. The VT then misses, or the value is wrong and the check in LS3
catches it like any other wrong prediction.

For example, let a loop load at PC 0x40 have last address 0x1000, stride 8 and distance 2, with two older
instances in flight. It predicts 0x1000 + 8 x 2 + 8 = 0x1018, and its prefetch address is
0x1018 + 8 x 2 = 0x1028.

Reads that meet a write
~~~~~~~~~~~~~~~~~~~~~~~

A regfile macro returns undefined data for a row that is read at the edge that writes it
(``interface.rst``, Where requests meet). The RAM wrapper's simulation model returns X there, and in
Verilator a pattern that differs from both the old and the new row in every byte. Two AT readers can meet
a write of their row, and neither uses such data:

* A lookup in P0 and the U1 write of its entry. Each lane compares its row with the row that the update
  writes into the lane's bank in that cycle, and a lane that matches takes its entry in P1 from the
  write-through buffer, into which the write has just gone. U1 names the buffer slot of each write: lane
  1's write goes to slot 0, and lane 0's to slot 1 when lane 1 writes too and to slot 0 otherwise. P1
  therefore picks between the bank's data and one buffer slot, with no index compare.
* An update read in U0 and the U1 write of its entry. U0 never reads an entry that U1 writes in the same
  cycle, because it then takes the entry from the write-through buffer in U1 (Update queue below).

The reset sweep writes a row of every bank in each of its cycles, so a read in that time can meet a
sweep write. Such a read counts as invalid, as does every read made before the sweep ends.

For example, let the loop load at PC 0x40 (bank 0, row 4) reach U1 in the cycle in which a younger
instance is looked up. The lookup reads row 4 of bank 0 at the edge at which U1 writes it. It takes the
new entry from slot 0 of the buffer instead, and because the committed instance left the count in that
cycle, it predicts the same address that the old entry would have given with that instance counted, as
long as the committed address followed the stride. What it does see one instance sooner is a change of
confidence or prefetch distance made by that update.

Making no prediction for such a lookup would save the entry select. But in a loop that runs steadily a
load's lookups and its updates come at the same rate and a fixed number of cycles apart, so when they
meet at all they tend to meet in every iteration, and the load would lose nearly all of its predictions.
In ``vp_tight_loop`` 12,267 of the 12,288 lookups met the write of their entry, and in
``vp_stride_sum_d8`` 16,361 of 16,410 (gl_at's report line, ``make tb-tests``).

The bypass costs a 7-bit row compare, a match flop and a slot flop per lane in P0, and a 2-to-1 select
of the 88-bit entry per lane in P1. Leaving the two U1 records out of the count removed four 12-bit key
compares from P0 (two per lane) in exchange. The assertions ``a_collided_lookup_unused`` and
``a_bypass_takes_written_entry`` in gl_at check in every simulation that a lookup that met a write took
the entry that the write put in the buffer, ``a_write_in_named_slot`` in gl_at_update that the slot U1
names holds that entry, and ``a_update_read_not_written`` that U0 never read a row that U1 wrote outside
the sweep.

Use rule
~~~~~~~~

``o_pred_valid`` is high only when all of these hold:

* the AT entry is valid, its tag matches and its confidence is 7,
* the VT hit,
* the access at the predicted address fits in one doubleword,
* the store-set predictor names no store in flight for the load (its SSIT entry is valid and its LFST
  entry live),
* no STQ entry whose address is known writes the predicted doubleword, and no VT write of the store
  buffer or the atomic unit in the P2 cycle does, both compared on address bits 11:3,
* no atomic (AMO, LR or SC) is in the STQ,
* if the AT entry is marked store-dependent, no store is between decode and its address, that is, none
  looked up in decode and not yet dispatched and none in the STQ waiting for its address,
* no older instance with the same PC key is held, that is, none in the LDQ has executed with a wrong used
  prediction or with a byte from the STQ, and no record in the update queue carries either flag,
* value prediction is built and enabled in CTRL.

The hold covers the time between an instance that proves wrong and the write that sets its entry's
confidence to 0. Without it every instance looked up in that time is predicted from the same entry, and
after the flush of a wrong prediction the core refills the window with instances of the same loop, so
most of them are wrong as well. The hold is an OR of the in-flight compares, each masked by its entry's
flags, so it adds no compare to P0 and sits beside the count adder tree. An LDQ entry is held from the
LS3 cycle that sets its flags until it commits, and its record is held while it is in the update queue.
A lookup in the cycle of the record's U1 write takes the written entry, whose confidence is already 0.
A false key match can only withhold a prediction.

The store conditions exist because the VT learns a store only when it enters the store buffer at commit.
A load looked up while an older store to its doubleword is still in the STQ would be predicted from the
old value, and the LDQ would catch it and flush. In P2 each lane compares bits 11:3 of its predicted
address with bits 11:3 of every valid STQ entry whose address is known, 48 compares of 9 bits, against the
STQ's registered state. The STQ holds physical addresses, but bits 11:3 lie in the page offset and are
the same in the virtual address, so no translation is needed. A store to the same offset in another page
withholds a prediction it need not, and it can never let a wrong one through. For example, with
``sd x5, 0x18(x6)`` addressed to PA 0x8_0000_2218 and still in the STQ, a load predicted at VA 0x3_4218 or
0x3_421c is withheld (bits 11:3 are 0x043 in both), and one at 0x3_4220 is not.

The match uses the STQ state at the start of P2, so a store addressed in the P2 cycle itself is missed. A
store that commits in the P2 cycle still withholds. A store that committed in the cycle before has left
the STQ, but the store buffer writes its bytes into the VT from a register one cycle after commit, so
the P2 lookup in that cycle still reads the old value. We therefore also compare the two VT write ports
(``o_vt_update`` of gl_sbuf and of its atomic unit) in the P2 cycle.

The match cannot see a store that is still in decode or waiting for its address. The store-set condition
covers that time for a load whose SSIT entry is valid, but only from the store's dispatch. The
last condition covers the rest for loads that are known to read stores in flight. Each AT entry keeps a
store-dependent bit, set when a committed load of that entry took any byte from the STQ and kept until
the entry is replaced. While the bit is set, the load is withheld whenever any store at all lies between
decode and its address. The AT keeps one bit per decode tag for stores (set by ``i_dec_st_valid``, cleared
at the store's dispatch and by any flush, like the load window) and ORs it with the STQ entries that are
valid, have no address and no exception. Loads that never forward from the STQ, such as the strided
kernels, never set the bit and lose nothing.

For example, take a loop that loads ``x`` every iteration and writes a byte of ``x`` every 24th
(``vp_invariant_store``). The instances of the load that are looked up after a store's decode and read
the cache after its commit need every one of the three store conditions. While the store is between
decode and its address, the store-dependent bit withholds them (the instances that forwarded from the
first store set it). While it is in the STQ with its address, the match on bits 11:3 does, and in the
cycle after its commit the match on the VT write does. With either the VT-write match or the
store-dependent condition left out, the test had 247 wrong predictions, about two for every store, and
with all three 1 (``make tb-tests``). The wrong instance's flush puts the next instances after the store,
so whichever hole is left open takes the first instance of each store.

An atomic withholds every prediction from its dispatch until it leaves the STQ. An AMO or SC writes the L1D
and the VT at the ROB head before it commits, and a load of a lock or counter next to it is the case where
a prediction is most likely to be stale. Atomics are rare, so little coverage is lost.

All of these are ORs of registered vectors. The STQ compares are 9-bit equalities on flops at both ends,
and they meet the VT lookup only at the final AND of the use rule.

Every lookup that finds a confident entry is also a prefetch candidate for the prefetch engine, whether
or not the VT hit and whatever the other conditions say. The core chooses whether to use the prediction
and passes the value back at dispatch. A load dispatched before its prediction arrives gets none.

What the AT knew at lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~

P2 writes four facts into the lookup's window slot: whether the entry was confident, whether its stride
was zero, whether the VT hit, and an 8-bit check of the predicted address, which is bits 7:0 xor bits
15:8. At dispatch the LDQ copies them from the slot of the load's decode tag, and computes the AT index
and tag from the dispatched PC. A load dispatched before D+3 copies an empty slot and trains as if it had
not been predicted. At commit the LDQ forms the same check of the committed address, and calls the address
right when the two match. A wrong address passes only if bits 15:0 of the two addresses xor to two equal
bytes (for example 0x2000 and 0x2101, or any two addresses 64 KiB apart), so a count that is a few
strides off is still seen. The effect of a false match is one step of prefetch distance.

The LDQ also keeps, per entry, whether the load completed with ``o_ld_cmpl_flush_younger`` (a used
prediction that was wrong) and whether any byte of its last data came from the STQ. A predicted load
reaches the done state only in the LS3 cycle that checks its value, so under the load-load ordering rule
it counts as not performed until its prediction is verified.

Training at commit
~~~~~~~~~~~~~~~~~~

Every committed load that executed and is not an atomic sends a training record to the AT update queue: the
AT index and tag, the committed virtual address, and the flags above. A load that takes an exception never
commits and is not trained. Each record is one read-modify-write of the load's entry. The records of a
commit group fill the lanes from lane 0 in commit order, so an atomic or an I/O load on lane 0 (neither
trains) moves the record of lane 1 down to lane 0.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Effect on the entry
   * - Tag miss or invalid entry
     - Replaced. Last address set, stride 0, confidence 0, distance 1, store-dependent set if a byte came
       from the STQ.
   * - Tag hit, difference equals the stride
     - Confidence up by one, saturating at 7.
   * - Tag hit, new difference
     - Stride set to the difference (its low 16 bits), confidence 0, distance 1.
   * - Used prediction was wrong
     - Confidence 0.
   * - Any byte came from the STQ
     - Confidence 0, store-dependent set.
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

The write-through buffer holds the last two entries written, newest first, and U1 takes an entry from it
in preference to the bank read. A bank read in U0 sees every write up to the cycle before, and the buffer
holds the writes of the cycle of the read, so U1 never trains on a stale bank read. Because U0 skips
the read of an entry that U1 writes, its bank read never meets a write of its row, and an update never
trains on undefined data. A loop load that
commits every cycle finds its entry in U1 or in the buffer, so it reads its bank once, not once per
instance, and leaves the read port to lookups (DR-11). An update skips its read only if its entry will
still be in the buffer in U1, that is if the writes of the cycle do not push it out.

Two records of one entry leave together and are chained in U1. The second trains on the first one's
result, whose last address is the first record's address, so the second difference is formed in U0 and
only one entry is written. This keeps a load that commits on both lanes every cycle, such as a spin on a
flag, at two updates per cycle. Two records of different entries in one bank leave one per cycle, because a
bank has one write port.

Lookups have the read port of a bank first, and updates use it in the other cycles. When the queue holds 4
or more records at the start of a cycle, updates take the read ports they need before lookups, which then
make no prediction, so from 4 records up the oldest record leaves in every cycle. The queue drains two
records per cycle as long as its oldest two are in different banks or share an entry, and one otherwise.

Two loads that commit in one cycle and are less than 16 bytes apart are always in different banks. Two
distinct loads in one bank with a taken branch between them are enough to outrun the queue, whatever the
depth of the write-through buffer, because the limit is the bank's single write port. Take this loop::

   0x1000: ld   a0, 0(s0)
   0x1004: j    0x1040
   0x1040: ld   a1, 8(s0)
   0x1044: addi s2, s2, -1
   0x1048: bnez s2, 0x1000

Both loads are in bank 0, in rows 4 and 0. A miss at the ROB head lets the LDQ fill with completed
instances, which then commit four instructions a cycle, that is 8 loads every 5 cycles. One record
leaves per cycle, so the queue gains 0.6 records a cycle and is full after about 14 cycles. The commit
interface also allows two load commits in every cycle for up to 32 cycles from a full LDQ.

Queue overflow
~~~~~~~~~~~~~~

The LSU cannot refuse a load commit, so a record that does not fit in the queue is discarded. A cycle's
records are taken while the queue has room for them, and the room counts the record that leaves in that
cycle when the queue holds 4 or more, as above. The room is 8 minus the records queued, plus one from 4
records up. It comes from flops only, so the decode lookups stay off the push. As a result only a full
queue discards, and it then takes the first record of the cycle and discards the second. A discarded
record leaves the in-flight count in its commit cycle, as a record whose write the reset sweep drops does.

A lost record leaves a hole in its entry's history. The entry's last address stays one instance behind,
and the lost instance is no longer counted, so a lookup made before the load's next write would be
predicted one stride short. To avoid that wrong prediction, the discarded record marks every record with
the same PC key that is still in the queue as a wrong used prediction, and adds its STQ flag to them. This
includes a record that leaves for U1 in that cycle and the first record of the discarded one's own cycle.
The marked records hold every lookup of the load until they write its entry, and the entry is written with
confidence 0 and, if the discarded record took a byte from the STQ, with the store-dependent bit. A
discarded record that carried the wrong-prediction or STQ flag therefore passes both on to the marked
records, and the load is held as long as it would have been. A loop-invariant load, for which the hole
would have done no harm, loses its confidence in the same way and regains it after seven more instances.

For example, with the queue full in the loop above, the loads at 0x1000 and 0x1040 commit together in
one cycle, and the record of the load at 0x1040 is discarded. The queue holds older records of that load,
so they are marked, the load is withheld until the newest of them has set its confidence to 0, and it
retrains from there.

A discarded record with no other record of its key in the queue marks nothing. A record of the load that
is in U1 in that cycle is written in the same cycle and cannot be marked. This happens when the queue and
the first record of the cycle hold only other loads, for example in the loop above once the queue has
filled with records of 0x1000 because those of 0x1040 were discarded for several cycles in a row. The
earlier discards of such a run have marked the load, so its entry is usually at confidence 0 already. If
the entry is confident with a nonzero stride, though, a lookup made before the load's next record is
written can be predicted one or more strides short, and a lost STQ flag leaves the entry confident and
without the store-dependent bit, so the load can be predicted while a store is in flight. The check in
LS3 catches every such wrong value and flushes, so committed values are right in every case, and the
wrong instance's own record sets the confidence to 0. The ``gl_at`` report line counts these discards as
unmarked.

These assertions check the rule in every simulation:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Checks
   * - ``a_queue_within_depth``
     - The queue never holds more than 8 records.
   * - ``a_discard_only_when_full``
     - A record is discarded only when 8 records are queued at the start of the cycle.
   * - ``a_discard_newest``
     - The second record of a cycle is taken only if the first one is.
   * - ``a_discard_marks_load``
     - In the cycle after a discard, every record of the same PC key in the queue or in U1 carries the
       wrong flag, and the STQ flag if the discarded record had it.

In the 24 predictor tests of the default build run with this rule (``vp_tight_loop``, ``vp_record_four``,
``vp_record_fields``, the 20 ``vp_stride_*`` and ``reg_reset_one_cycle``, ``make tb-tests``), the queue
never held more than 4 records, nothing was discarded, and every coverage and accuracy figure was the
same as before the rule. ``vp_queue_overflow`` runs the loop above behind a cache miss every eight
iterations. The queue reaches 8 records and discards 1,062 of 8,704 records, none of them unmarked, and the
run has 100% accuracy but only 7.07% coverage. Its lookups find a confident entry 1,058 times in 8,704,
where the predictor model has 8,631 at confidence 7, because every discard takes the load it marks back
to confidence 0. A third of the lookups (2,950) also lose their bank to the other load of the pair in
decode (``make tb-tests``). A queue of 4 with a watermark of 2 was tried earlier and cost
``vp_record_four`` a quarter of its predictions (72.84% against its 90% floor), because updates then take
the read ports from lookups twice as early.

At the end of a simulation ``gl_at`` prints two report lines: its lookups, those lost to lane 0 and to
update reads, those that took the written entry from the buffer, the confident lookups, VT hits and predictions, the usable predictions withheld by the
store match, by an atomic and by the store-dependent condition (each counted once, in that order), and
then the training records, how many were
confident and how many of those had the right address, the chained pairs, the largest number of
records the queue held, the discarded records and how many of those marked nothing.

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

The VT holds 64 entries in 16 sets of 4 ways. The set index is address bits [6:3], which lie inside the
page offset, so a lookup by virtual address and an update by physical address find the same set. The valid
bits, hashed tags, physical addresses and cache locations are in flops, because every coherence event
compares them. The data is in two fakeregfile_64x64 macros, one per lookup lane, behind the masked 1R1W
RAM wrapper. Each has one row per entry, row = {set, way}, and both take the same write in the same
cycle.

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
     - The doubleword, in the same row of both data macros.

A lookup compares the hashed tag of the predicted address with the four ways of its set in P2. If several
ways hit, the lowest wins. The hit is answered in P2, and the set and hit way go to the lane's data
macro as its read row, so the whole doubleword comes out in D+3, where gl_at selects the bytes. A false
hit on the hash is a wrong prediction, which the check in LS3 catches. Every coherence match uses the
exact physical address or the cache location. The hashed tag is what keeps the predictor inside its area
budget. The prefetch engine has two more tag ports of the same kind, without data, to test whether a
candidate is already covered.

The macro samples its read row at the edge that ends P2, so a lookup sees the writes of every cycle
before P2, as a table in flops read in P2 would. Its read data is undefined when the same row is written
at that edge, and the RAM wrapper's simulation model returns X there (a garbage pattern in Verilator).
A lookup therefore misses and makes no prediction when, in its P2 cycle, an update hits its row or a
fill is possible in its set (a prefetch return, or a demand fill offered by the load queue). The fill is
taken at the set rather than the row, and whether or not it is written, because the demand fill's valid
arrives late in the cycle from the load queue, and its write and its way settle too late for the lookup's
hit. For example, if a prefetch fill is offered to set 5 in the P2
cycle of a lookup whose tag matches the entry in set 5, way 2 (row 22), the lookup reports a miss,
whichever way the fill replaces. A lookup of the same address one cycle later compares against the
tags as the fill left them and, on a hit, reads that entry's data.

Allocation
~~~~~~~~~~

The VT has one allocation port. Its sources are prefetch returns and, in a build without the prefetch
engine or while the engine is disabled in CTRL, demand loads. A demand fill comes from the LDQ in LS3 for a
load that hit the L1D, whose address the AT predicted at confidence 7 with a zero stride, whose own
prediction did not hit the VT, and whose store-buffer forwarding mask is empty. It carries the cache
doubleword before any STQ byte is merged in. Without this source nothing would ever fill the VT in that
build. The LDQ offers the fill earlier in the cycle than it knows the fill is valid. The offer needs only
the load's registered state (a demand-fill candidate with no exception, TLB miss, I/O or atomic access,
stale read or store-set wait), while the valid also waits for the cache hit and the STQ and store-buffer
forwarding. One pipe is picked per cycle by its offer, pipe 0 first, so a valid fill in pipe 1 is lost
when pipe 0 offers one and does not fill. A load squashed by a flush in its LS3 cycle still makes its demand fill, because the flush compare
does not fit in front of the allocation port in that cycle. The doubleword is the cache's, so such a fill
is as good as a prefetch return, and one squashed in an earlier cycle makes none.

Every allocation first looks for the same physical doubleword in its set and overwrites that way, so a
doubleword never has two entries. Otherwise it takes the lowest invalid way, and otherwise the way named
by the set's round-robin pointer, which then moves on. For example, a loop-invariant load that fills the
VT on every instance keeps rewriting one way, and a store to its doubleword updates that one copy.

An allocation shares one data write bus with the update record described below. The bus writes one row
of both data macros per cycle. Its row, data and bit write mask are set by any possible fill, which is a
prefetch return or an offered demand fill, and only the macros' write enable waits for the fill guard.
With no possible fill the update's byte mask becomes the bit write mask. When an update meets a possible
fill of another doubleword, it invalidates the entry it matches instead of writing its bytes, whether or
not the fill is written, so no committed store is left out of the table. An update of the possible fill's
own doubleword keeps the bus and writes its bytes, because the fill guard always drops that fill. An allocation also takes its way over every invalidation of that way in the same cycle, since it
replaces the way's contents.

Coherence
~~~~~~~~~

An entry is valid only while its line is in the L1D (and for one cycle after an eviction), and it never
holds data older than the last committed store, atomic or snoop to its doubleword.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect on entries
   * - Store entering the store buffer (``o_vt_update``)
     - The written bytes of the matching entry are updated in the same cycle. If a fill of another
       doubleword is possible in that cycle, the matching entry is invalidated instead.
   * - AMO or successful SC writing the L1D
     - The same as a store, one cycle after the write.
   * - SnpInvalid accepted by the cache
     - Every entry whose colour and PA[11:6] name the snooped set is invalidated, in the cycle the cache
       accepts the snoop.
   * - Eviction at MSHR allocation
     - The entry whose colour, PA[11:6] and way name the evicted location is invalidated, one cycle
       after the allocation cycle.
   * - SnpShared
     - None.
   * - satp write, SFENCE.VMA, privilege change
     - Every entry is cleared at the end of the cycle in which ``i_sfence_valid`` is high or ``i_satp``
       or ``i_priv`` first differs from its value in the cycle before, and a lookup in that cycle misses.
   * - Ownership error in the store buffer
     - Every entry is cleared.

The cache reports a line leaving by its line-left event, 3 or 4 cycles after the line became invalid and
later still when evictions queue up for the read engine. We do not use it. The VT acts on the two events
that make the line invalid, the snoop's acceptance, which comes no later than the state change, and the
allocation's eviction, one cycle after the state change. A snoop matches by cache set because the way is known only inside the cache, so it
can also invalidate entries of up to three other lines of that set. Snoops are rare enough that this costs
little, and it saves 64 line-address comparators. An ownership error clears the whole table for the same
reason. It means that bytes already written into the VT will not reach memory, and it is rare.

The VT takes one update record per cycle, so every entry needs one doubleword comparator rather than
two. A store entering the store buffer and an atomic's write never meet, because an atomic starts with
the store buffer empty and no younger store commits before the atomic completes. The assertion
``a_one_update_source`` checks this. The atomic's record reaches the VT one cycle after its cache write,
which keeps the cache's bank grant off the entries. Every prediction is withheld while an atomic is in the
STQ, and the atomic stays there until after its completion, so no lookup reads the old bytes in that
cycle. The assertion ``a_vt_update_before_completion`` in gl_sbuf_amo checks that the record comes before
the completion.

The eviction is registered inside the VT and invalidates its entry one cycle after the MSHR allocation,
which keeps the allocator's decision off the entries' next-state logic. In that cycle the entry can
still hit a lookup, and its data is still the committed value. Stores update the VT by physical address
whether or not the line is in the L1D, and a snoop of the set invalidates the entry at its acceptance as
before. Another hart cannot write the line within one cycle of the eviction, because that needs a
request to the L2 and a response from it. The fill guard treats the eviction as touching the set in the
cycle after the allocation, as described below.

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
read in LS2 in the cycle after the acceptance still hits. An atomic's record comes a cycle after its cache
write, so a read whose LS1 or LS2 is the write cycle sees the record in its LS2 or LS3 cycle. A store that entered the store buffer before the read's LS2 cycle shows up in the
read's store-buffer forwarding mask instead, and the fill is not offered at all. Both fill sources go
through the guard, which finds the pipe by the fill's doubleword and takes the way from that pipe's cache
result.

The guard sees the eviction only from the VT's own register, one cycle after the allocation, so the
allocator stays off the write bus too. A read whose LS3 or LS2 is the cycle after the allocation is
poisoned, and a read with a later LS2 misses in the cache. A fill written in the allocation cycle itself
goes in, and the late invalidation removes it in the next cycle with the rest of the evicted location,
because the fill's way is the way its pipe hit.

Value prefetch engine
---------------------

The prefetch engine takes the prefetch address of every prediction made at confidence 7, whether or not
the VT hit, and registers it. In the next cycle it drops the address if the VT or one of its 8 entries
already holds that doubleword, or if all 8 entries are busy. Otherwise an entry takes it. Up to two
candidates are taken per cycle, lane 0 first, so a lane 1 candidate for the doubleword of lane 0 is dropped
as covered, and with one entry free lane 0 takes it and lane 1 is dropped.

An entry is idle, ready to issue, in the pipe, or waiting for a fill. In every cycle with a ready entry
the engine offers one entry's aligned doubleword on gl_agu's prefetch port, which places it in a load-pipe
slot that neither a replay nor a core issue wants, at most one per cycle. The lowest ready entry is
offered, with the exceptions for held-back prefetches below. In the cache the prefetch has the lowest bank
priority (``spec_cache.rst``). The engine tracks its slot to LS3, where it reads the pipe's registered LS2
record, the cache result and the store-buffer forwarding mask itself. The LDQ ignores prefetch slots.

gl_agu also skips a free slot when the load in the other pipe reads the prefetch's bank in another cache
set, because the cache would give that bank to the load and the prefetch would come back from LS3 four
cycles later for another pass. It tells the engine so with ``o_pf_held``. Holding it back costs one cycle
instead. This matters for a loop load that runs one instance per cycle. At distance 7 its prefetch has
about one cycle of slack before the lookup of the instance it serves, and with a stride of 8 the demand
load issuing beside it is often the instance 8 older, which reads the same bank one line lower. Before
this rule, vp_stride_sum_d8 filled 9,102 VT entries and hit 27 times in 16,337 confident lookups, because
nearly every prefetch lost its bank once and arrived late. With it the test reaches 70.05% coverage (both
from ``make tb-tests``).

A held-back entry is offered again in the next cycle, because by then the load beside it has usually moved
on to the next bank. If it is held back again, the engine passes over it and offers the lowest ready entry
that has not been passed over. Passed entries are offered again once no other ready entry is left, lowest
first, and an entry leaves the passed set when it issues. An offer that finds no idle slot at all changes
neither the retry nor the passed set. For example, with a loop-invariant load reading bank 0 of set 0 in
every cycle, a prefetch of bank 0 in set 0x4D is offered twice, and the prefetches behind it then issue
one per cycle. It is offered again only when every other ready entry has been passed over, and it issues in the
first cycle after the loop. Note that the lowest-first order has no bound of its own. An entry waits as
long as lower entries keep becoming ready, as the stale entries of a loop that outruns the engine do.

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
does clearing the prefetch enable in CTRL: every entry goes idle and the slots still in the pipe are ignored.
A prefetch that is in LS3 in the cancel cycle can still ask for an MSHR and get one, and such an MSHR, like
one allocated earlier, completes as a plain line fill. A value-table fill of that cycle is still offered
after a satp or privilege change or SFENCE.VMA, and the value table's clear in the same cycle refuses it. The top level detects the change as a
difference between ``i_satp`` or ``i_priv`` and their values in the previous cycle, or ``i_sfence_valid``.

The engine's issued, dropped and filled events and the value table's hits are counted in the PF_ISSUED,
PF_DROPPED, PF_FILLED and VT_HITS registers, whose events are defined in ``registers.rst``.
At most one prefetch issues per cycle, but several can end in one, so the engine reports its dropped and
filled events as counts. A cancel drops up to 8 at once. In a build without VP_EN up to two end filled
in one cycle, one by a hit in LS3 and another by the fill of its MSHR, and the filled count is 2 bits
wide for that case.

At the end of a simulation ``gl_vpf`` prints two report lines: the candidates, how many were covered,
taken, issued and sent again from LS3, and then the LS3 outcomes (dropped on translation or on the store
buffer, hits, fills, misses and MSHRs allocated).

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
Instance 2 trains the entry with confidence 0 when it commits. Until that write the new instances find
instance 2 held and are not predicted, although they are still prefetch candidates.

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
allocator, and with small models of the cache, store buffer and MSHRs. The cache model answers the
allocator's victim requests as gl_dc does: it proposes a way for the LS3 set, registers it, and in LS4
withdraws it if a tag write lands in that way, and its fills reach the allocator as installs. After every
cycle the bench checks that each valid VT entry lies on a line the cache model holds at the entry's
location, or on the location evicted in the cycle before, and carries the committed value in the rows of
both data macros, and that no eviction takes a way that another MSHR will fill. The value of every lookup
that hits is checked in the next cycle against the memory that the lookup saw.
Beside them the bench runs gl_at_update on four banks in flops, with a reference queue written from the
rules above. In every cycle the reference checks each bank write and the key and hold of every record in
the queue. Its directed tests are:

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
   * - ``update_beside_fill``
     - A store to one doubleword enters the store buffer 2 cycles before to 2 cycles after the cycle in
       which a prefetch fill of another doubleword takes the write bus. With an entry of the stored
       doubleword already in the VT, the entry must be invalidated when the two meet and updated
       otherwise. With a prefetch of the stored doubleword one cycle behind the fill, it must not write
       the old bytes. A lookup of the stored doubleword in every cycle may miss, but a hit must return
       the committed value.
   * - ``update_beside_fill_rows``
     - A prefetch fill of a new doubleword goes into a full set while a store updates one of the set's
       entries in the same cycle, 16 times. The fill must replace the stored entry's way in some rounds
       and another way in the others, and the stored entry must be gone afterwards. Lookups of both
       doublewords run in the fill cycle and the next. The stored one must miss in the fill cycle when
       its way was replaced, and the new one must miss in the fill cycle and hit in the next.
   * - ``update_beside_dropped_fill``
     - With the engine disabled, a store updates a VT entry in the LS3 cycle of a demand load whose fill
       is offered and then dropped, because the store buffer holds bytes of its doubleword. The entry
       must miss in that cycle and afterwards, twice.
   * - ``same_row_read_write``
     - A lookup in the cycle its row is written, by a store's update (three byte masks), by a fill over
       a valid way and by a demand fill that rewrites its own way, must miss, and the row must read
       back the new value in the next cycle.
   * - ``held_back_prefetch``
     - A core load on pipe 0 reads bank 0 of one set in every cycle for 60 cycles, and a prefetch of bank 0
       in another set waits in the lowest entry. It must not issue during the loop. The loop's own
       prefetch and one of another bank, taken a cycle later, must issue at most one and two cycles
       later than a lone prefetch and hit in the VT during the loop. The held prefetch must issue in the
       first cycle without the loop load, and then fill.
   * - ``update_queue_full``
     - Two records a cycle for two entries of bank 0 (rows 4 and 0) for 32 cycles, with one single record
       halfway so that each load is the second of its cycle for 16 cycles, and in two of the full cycles
       one load on both lanes. The queue must fill, discard the second record of each full cycle, mark the queued
       records of the discarded one's load and the first record of its cycle, and pass on one discarded
       STQ flag and one discarded wrong flag. The report's discard count must match the reference.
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
