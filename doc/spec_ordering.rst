Memory ordering
===============

Gladiolus-LSU implements RVWMO. Loads run out of order and ahead of older stores whose addresses are not
known yet, and dependents of a load can run on a predicted value before the load executes. Two checks
make every such load legal. The store-load check catches a load that missed the data of an older store,
and the exposed-load check catches a load whose value another hart may have overwritten before an older
load was performed. Atomics and I/O accesses do not speculate at all. They run at the ROB head.

Both checks are built in gl_ldq and drive ``o_flush_req_valid``, and store sets (gl_mdp) hold back the
loads that have conflicted before.

Where a load's bytes come from
------------------------------

Each byte comes from the youngest older store in the STQ that writes it, else from the store buffer, else
from the cache (``spec_store.rst``). All matching is on physical addresses. A store younger than the load is
never forwarded.

Performed loads
---------------

A load is performed when it has completed with its data, which for a load with a used prediction
includes the check of the prediction in the same LS3. A load that completed with an exception counts as
performed too, because it never commits a value. An atomic is performed when it has executed at the ROB
head. A load that is parked, still in a pipe or not yet issued is not performed.

Store-load check
----------------

When a store's physical address arrives in the STQ in cycle a, the STQ searches the LDQ in the next cycle
(s = a+1) with the store's position (including its wrap bit), doubleword address and byte mask. A load is
younger than the store when the store lies before the load's STQ boundary. A store a whole queue (48 slots)
before the boundary lies before it too, which happens when the STQ was full at the load's dispatch and its
oldest store gets its address late. In s the search is compared with
every younger load that has completed with data, and with the operation in LS3 in s. A younger one whose
doubleword matches and whose byte mask overlaps the store's is flagged. The operation in LS3 is flagged
whether it completes or parks, to keep its outcome off this path, and a parked load flagged in this way gets
a needless flush. An operation that still had a store-set dependence in LS2 always parks, and it is not
flagged. Store sets make such a load meet its store's search in LS3 often, because the two tend to issue
together, and flushing it would undo the wait.

A load sees a store in its forwarding match only if the store's address arrived before the load's LS1
cycle (``spec_store.rst``). An operation in LS2 in s, or in LS2 in s+1, may have made its match without the
store. It is not flagged. It is marked stale and replays from LS3 (WAIT_REPLAY), and its replay sees the
store. Together these cases leave no younger overlapping load unchecked, whether it has completed or is
still in a pipe.

The check keeps no per-byte source, so it also flags a load whose overlapping bytes all came from stores
younger than the searching store. Such a load read a legal value, and the extra flush costs time only.

A flagged load is flushed and executed again:

#. the LSU raises a flush request naming the load (``interface.rst``),
#. the core flushes from the load, inclusive, and dispatches it again,
#. the store sets are trained on the store and the oldest load that its search flagged (below), and the
   violation counter counts one for the search.

Exposed-load check
------------------

When a line leaves the L1 by snoop invalidation or eviction, every load that completed with data from that
line and is younger than the oldest load not yet performed is flushed and executed again. The flush starts
at the oldest such load, and the exposed-load counter counts one.

Evictions count as well as snoops, because after a silent clean eviction the L1 no longer sees the snoop
that another hart's store causes.

For example, take the message-passing pattern. The other hart stores ``data`` and then ``flag``, and we
run ``ld flag`` followed by ``ld data``. If ``ld flag`` misses while ``ld data`` hits the old value, ``ld
data`` is executed and ``ld flag`` is not performed. When the other hart's store to ``data`` snoops out
our copy, ``ld data`` is younger than the unperformed ``ld flag`` and is flushed, so it reads the new value
after ``ld flag`` has performed.

The same rule keeps two loads to one address in order, and it keeps address and data dependencies in order
when a younger load ran on an address computed from a predicted value. A younger load whose line stayed put
until the older load was performed could have read the same value after it, so nothing else needs to be
flushed.

The cache raises the line-left event in cycle e at least two cycles after the last cycle in which the line
was valid, so every load that hit the line has reached LS3 by then. The LDQ compares the event in e+1 with
its completed loads, and the operation in LS3 in e+1 that read the line replays instead of completing
(``spec_pipeline.rst``).

The event can come long after the line became invalid, because a snoop waits for the cache's line engine
and an eviction waits in the eviction queue behind others. An older load may perform in that time, and
the set of loads behind the oldest unperformed load would then miss the loads it must flush. So the LDQ
keeps the union of every cycle's set for as long as gl_dc reports a leaving line in flight
(``o_line_leave_pending``, high from the snoop's compare cycle or the cycle after the eviction's
allocation until the line-left event). For the loads it holds, the set only shrinks over time, because a
performed load stays performed. The union therefore contains the set of the cycle in which the line became
invalid, and the loads it adds can only cause extra flushes. The compare in e+1 uses the union registered
in e, and entries freed by commit or flush leave it.

The two checks flag loads independently. The flush request names the oldest flagged load and changes only
to an older one (``interface.rst``).

Fences
------

The core holds FENCE until ``o_store_path_empty`` is high and dispatches nothing younger until the FENCE
commits. Every older store is then written into the cache under ownership, and every older load has
committed, which orders any FENCE variant, FENCE.TSO included.

SFENCE.VMA is held the same way. The LSU then invalidates matching DTLB entries, marks walks in flight
stale (``spec_translation.rst``), clears every value-table entry and cancels every prefetch in flight. A
satp write and a privilege change clear the value table and cancel prefetches too, so a prediction never
carries data across address spaces or privilege levels.

Store sets
----------

Store sets keep a load from running ahead of a store that it has conflicted with before. gl_mdp holds two
tables and a chain record for every STQ slot.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Table
     - Contents
   * - SSIT
     - 1,024 entries indexed by PC[10:1] XOR PC[20:11]. Each has a valid bit in flops and a 6-bit
       store-set id (SSID). The ids sit eight to a row in 128 x 48-bit regfile macros, entry i in row
       i[9:3] and column i[2:0]. There are four copies of the rows, one for each decode lane (two loads
       and a store) and one that training reads, and every write goes to all four.
   * - LFST
     - 64 entries, one per SSID, each a valid bit and the STQ slot and ROB id of the last dispatched store
       of the set, while that store is not set-resolved (below). An entry is live while its valid bit is
       set and its store is not shown set-resolved.
   * - Store chains
     - 48 records in flops, one per STQ slot: a predecessor valid bit and STQ slot, an address-known bit,
       a set-resolved bit, the set the store was dispatched with (valid bit and SSID), the store's ROB id
       and a relink bit.

Reset clears the SSIT valid bits, the LFST, the predecessor, address-known, dispatch-set and relink bits,
the answers kept for dispatch and any training in progress, and sets every set-resolved bit. The id rows
keep their contents, but an id is never used behind a clear valid bit.

Decode and dispatch
~~~~~~~~~~~~~~~~~~~

A lookup in decode cycle D sees the SSIT as it stands at the start of D. Its answer (valid bit and SSID)
is kept under the lookup's decode tag and is used by a dispatch in D+1 or later. A dispatch in D itself
would find the answer of an earlier lookup with that tag, so the core dispatches an instruction at least
one cycle after its lookup.

At dispatch:

* a store of a valid set takes the store that the set's live LFST entry names, if there is one, as its
  predecessor (or the set's surviving store after a flush, see Flushes below), and then writes its own
  STQ slot and ROB id into the entry, which makes it live,
* every store clears its slot's address-known and set-resolved bits, writes its predecessor valid bit
  (clear for a store of no set, or of a set with neither a live entry nor a marked survivor), and
  records in its slot the set it was dispatched with (or no set) and its ROB id, so a slot dispatched
  again never keeps the predecessor of its last store,
* a load of a valid set depends on the store that the set's live LFST entry names, if there is one, or
  on the set's surviving store after a flush,
* a store dispatched in the same group and older than the load (``i_disp_st_older``) counts as dispatched
  first, so a load of the same set depends on it, while a younger store of the group does not count,
* an atomic takes no dependence, because it waits at the ROB head anyway.

The dependence is kept in the load's LDQ entry as an STQ slot. The LFST is written only at dispatch, so a
load only ever depends on a store older than itself, and a waiting load cannot hold back the store it
waits for.

A store's LFST entry stops being live in the first cycle in which the store is shown set-resolved to the
LDQ (``o_st_set``), and its valid bit is cleared at the end of that cycle. It is also cleared when a flush
squashes the store (an older store of the set may then take the entry back, see Flushes below). A load or
store dispatched in that first cycle takes no dependence on the store. For a store without a predecessor
that is the cycle of its address wake. For a chained store it is the cycle after the one in which its
address is known and its predecessor's set-resolved bit is set (cycle 135 in the example below). A load
dispatched in the cycle of a chained store's address wake, or in the cycle in which the chain reaches the
store, therefore still depends on it and is released one cycle later.

When a store of the set is dispatched in the cycle in which the entry's valid bit is cleared, the
dispatch wins and the entry names the new store, which takes no predecessor. A squash never meets a
write, because the queues drop a dispatch in the cycle of a flush and no entry is put back in that
cycle.

Store chains
~~~~~~~~~~~~

The store-set rule of the architecture is that a load waits for the address of the last dispatched store
of its set. The core may send the addresses of a set's stores out of order, so the load could still run
ahead of an older store of the set and violate again. We refine the rule in the way of the original design ("Memory
Dependence Prediction using Store Sets", Chrysos and Emer, ISCA 1998, the section on the last fetched
store table), in which every store of a set depends on the store of the set dispatched before it, so a
load that waits for the last store waits for all of them. The core issues store addresses on its own and
the LSU cannot hold a store back, so we build that wait inside gl_mdp instead.

Each store records its predecessor at dispatch, so the stores of a set in flight form a chain from the
oldest to the one the LFST names. A store is set-resolved once its own address is known and its
predecessor, if it has one, is set-resolved. The address is known from the STQ's address-wake event,
which comes one cycle after the address is written, for a translated address or a fault but not for a
DTLB miss. The bits are registered and each store looks only at its own predecessor, so a chain resolves
one store per cycle:

* a store without a predecessor, or one that has dropped it, becomes set-resolved in the cycle of its
  address wake, and a load that depends on it is released in that cycle,
* any other store becomes set-resolved at the end of the first cycle in which its address is known and
  its predecessor's set-resolved bit is set, and its waiting loads are released in the next cycle,
* a store drops its predecessor at the end of the first cycle in which it sees the predecessor's
  set-resolved bit, because the predecessor's slot may be dispatched again after that.

Reused slots cannot confuse a chain. A flush that squashes a store squashes every younger store and load
too, so a squashed predecessor only ever has squashed successors. A store
commits in order and at least one cycle after its address wake, so by induction along the chain it is
set-resolved by the cycle in which it commits, and its slot is dispatched again one cycle later at the
earliest. Its successor and every load that waits on it therefore see its set-resolved bit for at least
one cycle before the slot is reused.

For example, stores A and B of set 0 are dispatched into STQ slots 12 and 15 with no other store of the
set in flight, and a load L of set 0 follows them.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - dispatch
     - A finds LFST entry 0 empty and takes no predecessor, and entry 0 names slot 12. B takes slot 12 as
       its predecessor, and entry 0 names slot 15. L depends on slot 15.
   * - 127
     - B's address wake. B's predecessor is not set-resolved, so B is not, and L stays parked.
   * - 133
     - A's address wake. A has no predecessor, so it is set-resolved at once.
   * - 134
     - B sees A's set-resolved bit and its own address, and becomes set-resolved at the end of the cycle.
   * - 135
     - B's set-resolved bit is set. L's dependence clears at the end of the cycle and LFST entry 0 is
       cleared with it.

Under the last-store rule L would have been released at the end of cycle 127 and would have run ahead of A.
When the addresses come in program order, a store has usually dropped its predecessor before its own
address wake and is released in that cycle, as under the last-store rule. It takes one cycle more only when
its predecessor became set-resolved in the cycle before, and a chain whose addresses come out of order
takes one cycle per store after the last address.

Flushes
~~~~~~~

A flush squashes the young end of a chain. Take stores S1, S2 and S3 of one set in flight and a flush
that squashes S2 and S3. The LFST entry named S3 and is cleared with it, but S1 is still in flight, and a
load or a store S2' of the set dispatched again after the flush must wait for S1 as well. So we put the
entry back on S1, the youngest store of the chain that survived.

In the flush cycle every slot whose ROB id the flush squashes is compared with the predecessor of every
other slot. A slot that is not squashed and not set-resolved, and that is the predecessor of a squashed
slot whose predecessor valid bit is set, holds the youngest surviving store of its chain, and its relink
bit is set. For every slot it squashes, the flush clears the predecessor valid bit and the relink bit
and sets the set-resolved bit. A relink bit is also cleared in every cycle in which the slot's
set-resolved bit is set, and when the slot is dispatched. The comparison uses every slot's ROB id, also
of slots whose store has left the queue, and such a slot may look squashed. It has no predecessor and is
set-resolved, so it sets no relink bit.

Clearing the predecessor of a squashed slot matters when the core does not dispatch into that slot
again soon. Its stale predecessor slot may hold a new store by the time of a later flush, and the
comparison would then mark that store.

In every later cycle without a flush, the lowest slot whose relink bit is set and whose set-resolved bit
is clear is taken, and its relink bit is cleared. The LFST entry of the set that the slot's store was
dispatched with is written with the slot and its ROB id at the end of the cycle, which makes it live
again, if:

* the store is not set-resolved in that cycle,
* the entry is not valid, and
* no store of that set is dispatched in that cycle.

Otherwise nothing is written, because the store has resolved or a store dispatched after the flush has
taken the entry. An entry put back carries the surviving store's own ROB id, so a later flush clears it
only if it squashes that store.

For example, S1, S2 and S3 sit in slots 4, 9 and 11 and a flush squashes S2 and S3 in cycle f. Slot 9 is
squashed and names slot 4 as its predecessor, so slot 4 sets its relink bit, and the set's LFST entry is
cleared with S3. In f+1 slot 4 is taken and the entry names it at the end of f+1. S2' and a load of the
set dispatched in f+1 find slot 4 through its relink bit, and from f+2 on through the entry, so both wait
for S1.

The rewind reads only the state of the flush cycle, when every squashed slot still holds its
predecessor, so a squashed slot that the core dispatches again right after the flush cannot mislead it.
No store or load waits on a squashed slot, because an entry naming a squashed store is cleared, and the
predecessors of surviving stores and the stores that surviving loads wait on are older than any squashed
store.

One entry is put back per cycle, the first at the end of the cycle after the flush, so several sets with
squashed stores in one flush take one cycle each. Until a set's entry is back, dispatch finds the survivor
directly. A load or store of a set without a live LFST entry takes the lowest slot whose relink bit is
set, whose dispatch set has the same SSID and which is not shown set-resolved in that cycle, as if the
entry named it. A relink bit stays set through the cycle in which its entry is written, so there is no
gap between the two. A store that takes the survivor this way writes the entry itself, and the relink
then finds the entry valid and writes nothing. Only one chain of a set is in flight, so a set has at most
one marked survivor.

For example, a flush squashes the young ends of the chains of sets 0 and 1 in cycle f, and their
survivors sit in slots 2 and 3. In f+1 a load of set 1 waits on slot 3 through its relink bit, while slot
2 is put back. In f+2 slot 3 is put back, and a load of set 1 dispatched in f+2 also waits on slot 3.

We compare the SSID of each of the three dispatch lanes with the dispatch set of all 48 slots, beside the
LFST read. Holding dispatch during the rewind would save the compares, but it would cost a dispatch cycle
per set after a flush and a new input to the queues' ready outputs.

The unit bench covers the survivor taken at dispatch (``rewind_dispatch``, ``rewind`` and
``rewind_reuse`` in ``make unit-mdp``). No top-level test reaches it. The core model of the testbench
decodes nothing in the flush cycle and dispatches three cycles after decode, so its first dispatch after
a flush comes in f+4, when the entries of up to three sets are already back.

``ss_flush`` runs the ``ss_once`` loop with a 13-cycle ALU and a branch flush in 1% of cycles, so that a
flush often leaves older stores of the set in flight. The load violates exactly once, in the iteration
that trains the pair (``make test``).

Waiting
~~~~~~~

A load with a dependence goes through the pipe when the core issues it, like any other. If the dependence
is still there when the load leaves LS2, it parks in LS3 with WAIT_ST_ADDR and the STQ slot, without
writing back (row 7 of the LS3 outcome in ``spec_pipeline.rst``). The named store becoming set-resolved
clears the entry's dependence, and the load is ready for replay once it is clear, also when that happened
while the load was still in the pipe. The LDQ reads the set-resolved bits of gl_mdp as a level, together
with the address wake of a store that has no predecessor, so a store that resolved while the load was in
the pipe is not missed. The replay sees every store of the chain in the forwarding match, so the pair
cannot violate again. To the core, a waiting load is one that cancelled its wakeup (``o_wb_cancel``) and
writes back later, like a load that waits for store data.

Training
~~~~~~~~

A store-load violation trains the store whose search found it and the oldest load that the search flagged.
The LDQ reports their STQ and LDQ slots one cycle after the search, and gl_mdp keeps the SSIT index of
every queued store and load by slot, written at dispatch. The store's dispatch set is read from its slot
in the cycle of the report. Both instructions then join one set:

* if neither has a valid SSIT entry, both join the set that the store was dispatched with, or, if the
  store was dispatched with no set, get a new SSID from a counter that starts at 0 after reset, counts up
  by one for every new set and wraps at 64,
* if one has, the other joins its set,
* if both have, both take the smaller SSID.

The dispatch set is the decode answer that the store was dispatched with (``i_disp_st_dec_tag``), as
recorded in its slot, and not a later lookup of its PC. An answer without its valid bit is no set, also
when the SSIT entry has become valid since.

The LDQ reports a violation in cycle v = s+1 only for a load that was still in the queue at the end of
the search cycle s, so a flush in s that squashes the load drops the report. In v gl_mdp reads the SSIT
index of both slots and the store's dispatch set, before any dispatch of v is written, and keeps them
until the training ends. A flush in v or later that squashes the pair, after which the slots are
dispatched again with other instructions, leaves the training on the instructions that violated. The
pair did violate, so training it is wanted.

Training reads the id rows, because the new id depends on both old ones, and writes whole rows back. For
a violation reported in cycle v, it reads the store's entry in v+1 and the load's in v+2. It writes both
at the end of v+3 when they share a row, or else the store's at the end of v+3 and the load's at the end
of v+4. Each entry's valid bit is set with its row write. A violation reported in cycles v+1 to v+3, or in
v+4 when there are two writes, is not trained. Violations are rare, and the next violation of that pair
trains it.

The id rows sit behind the 1R1W RAM wrapper, whose read data is undefined for a row written at the same
edge (``interface.rst``, Where requests meet). A decode lookup can read a row at the end of v+3 or v+4,
while training writes it. Each lookup lane therefore compares its row with the write row, and a lane that
matches takes the row from training's own registers, which hold it as training read it in v+1 (the
store's row) or v+2 (the load's row). No write comes between those reads and v+3, so this is the entry as
it stood at the start of the lookup's cycle, the same answer that a lookup one cycle earlier gets from
the macro. Training keeps the load's row as read and the new id beside it until v+4 and merges the two on
the way to the macro. Training's own reads of the id rows never meet a write. They come in v+1 and v+2,
ahead of its own writes, and the next violation is accepted in v+4 at the earliest and reads from v+5.
The assertions ``a_lookup_reads_old_id`` and ``a_train_read_not_written`` in gl_mdp check this in every
simulation, and at the end of a simulation gl_mdp prints how many of its lookups met a training write.

The SSIT indices kept by slot are in flops and not behind the wrapper. gl_mdp accepts a report in the
cycle that dispatches a new instruction into one of its slots (unit bench ``train_flush``), and training
must then read the index from before that dispatch, which a flop gives and the wrapper leaves undefined.

For example, a store at PC 0x1000 (index 0x002) and a load at PC 0x1004 (index 0x000) violate while neither
has a set, and the store was dispatched with no set. Both entries are in row 0, so both get SSID 0 at the
end of v+3. The next time the store is dispatched it makes LFST entry 0 live, and the load that follows it
waits for the store's address. If a store at PC 0x2400 (index 0x204) with SSID 1 later violates with the
same load, the store moves to SSID 0, and the load then waits for whichever of the two stores was dispatched
last.

Periodic clear
~~~~~~~~~~~~~~

All SSIT valid bits are cleared at the end of every cycle n with n mod 2^20 = 2^20 - 1, where n counts from
0 in the first cycle after reset. A lookup in that cycle still sees the old entries, and a lookup in the
next cycle finds none. A training write in the same cycle stands. The LFST and the store chains are not
cleared, and they empty as their stores resolve.

A pair that violated before the clear violates again after it, because the load's lookup after the clear
finds no set. The store of that violation was usually dispatched before the clear, so the training puts
both back into the store's old set, in which the stores of the pair dispatched before the clear are still
chained. The load dispatched again after the training waits for all of them. A store of the pair
dispatched between the clear and the training is in no set, and a load can still run ahead of it. In
``ss_clear`` the load violates once before the clear and once after it (``make test``). Had the pair
been given a new set, the older stores in flight would be in no chain of that set, and the load would
pass each of them once.

The period is the ``MDP_CLEAR_PERIOD`` parameter of gl_lsu, which sets ``CLEAR_PERIOD`` of gl_mdp. The
product keeps the default of 2^20 cycles. Testbenches shorten it, because 2^20 cycles take minutes in the
harness. The unit testbench builds gl_mdp with a period of 256 cycles, and the top-level clear test
(``ss_clear``) runs on a harness built with 16,384. No test runs a period of 2^20 cycles.

What the core sees
~~~~~~~~~~~~~~~~~~

Store sets have no port of their own. The core sees loads that wait for an older store's address and
write back later, fewer flush requests from repeated violations, the violation counter, and predictions
withheld from loads that depend on a store in flight. For the last, gl_mdp tells the address table in cycle
D+2 whether the load looked up in D is blocked. It is blocked when its SSIT entry was valid at the lookup
and the LFST entry of its set has its valid bit set at the start of D+2. The address table then gives no
prediction for that lookup (``spec_predictor.rst``).

Clearing bit 2 of CTRL makes gl_mdp name no dependence and block no prediction, and nothing else
changes. Stores still take predecessors and write the LFST, chains still resolve, and the SSIT still
trains and clears. A load that was already waiting stays parked until the store it names is
set-resolved, which needs no help from the enable. When the bit is set again, a load dispatched in that
cycle waits on the LFST as it stands, which has followed every store in the meantime. In a build without
``MDP_EN`` there is no gl_mdp, loads never wait, and violations still flush and are counted.

Reduced sizes
~~~~~~~~~~~~~

gl_mdp has three size parameters for layouts that cannot take the whole unit: ``SSIT_DEPTH`` (a power
of two from 8 to 1,024), ``LFST_DEPTH`` (a power of two from 2 to 64) and ``STQ_SLOTS`` (2 to 48). They
default to the sizes above, and the ports stay the same. With a smaller SSIT the index is the low bits of
the hash above, and the id rows keep their macros, of which only the first ``SSIT_DEPTH`` / 8 rows are
used. With a smaller LFST new SSIDs wrap at ``LFST_DEPTH``. With fewer STQ slots only the slots below
``STQ_SLOTS`` keep a chain, the others always read as set-resolved, and a store dispatched into one of
them writes no LFST entry and a violation that names one is not trained, so the STQ beside it must use
only the lower slots. ``make test`` simulates the default sizes only. ``make unit-mdp-reduced`` runs the
unit testbench at the size of the reduced layout, with its model built at the same size.

Atomics
-------

An atomic (LR, SC or AMO) takes an LDQ entry and an STQ entry under one ROB id. Its address arrives on the
store-address port and, for SC and AMO, its data on the store-data port. Translation checks R for LR and
W for SC and AMO, and the exception is reported on ``o_st_cmpl_exc`` once the address is translated.
The store-address pipe checks an atomic's alignment to its size with the other address checks, so an
atomic that is not aligned to its size raises address-misaligned ahead of any page or access fault and
starts no walk (``spec_translation.rst``). The STQ adds one check of its own when the address arrives: an
atomic to an I/O region raises an access fault. LR reports the load causes (4, 5 and 13) and SC and AMO
the store causes. Without an exception an atomic completes only on the head port.

The STQ keeps no virtual address once a store is translated, but the exception value of an atomic that
fails at the head must be its virtual address (``interface.rst``). One register is enough, because the
head engine runs one atomic at a time, in program order. The STQ takes an atomic's translation only while
no older atomic in the STQ is still waiting for the head engine to take it, and keeps the 64-bit
effective address of that one atomic in the register. The engine copies the register in the cycle it
takes the atomic (the cycle in which it leaves its idle state for it) and reports the copy on
``o_head_cmpl_tval`` if the ownership request fails.

An atomic whose address arrives behind such an older atomic, and that would translate without an
exception, is parked like a DTLB miss with its virtual address in its entry. In the cycle after the head
engine takes an atomic, an atomic leaves the STQ or a flush squashes entries, every parked atomic is
replayed through the store-address pipe, and one that is still behind an older atomic is parked again.
An exception found on the first pass is taken at once, because its exception value comes from the entry.
For example, in an LR/SC loop the SC's address usually arrives while the LR is still in the STQ, so the SC
is parked. When the engine takes the LR, the SC is replayed, so that its replay overlaps the LR's own
access. The cost of the parking is given in the README's known issues. Loads that wait for a parked atomic's address wait until the replay,
and loads that ran ahead of it are checked by the store-load search when the replayed address arrives,
as for a DTLB miss.

An atomic runs in ``gl_sbuf_amo`` when it is at the ROB head, is the head of both the LDQ and the STQ,
has its data (except LR), and the store buffer, its input stage, the I/O store queue and the uncached
port are all empty. The store buffer then has no line, so the atomic borrows the drain's lookup,
ownership and bank ports and the pin of line 0. We take the head entries into a register, so an atomic
starts at the earliest two cycles after it reaches the head.

#. The line is looked up on the write-side tag copy. Unless it is held in E or M, ownership is requested
   with ReadUnique, or with Upgrade of a pinned S copy, under the withdrawal rules of the drain
   (``spec_store.rst``), and the line is looked up again after the fill. LR asks for ownership too, so
   that its SC needs no upgrade. A line found in E or M is pinned until the atomic is done. From the
   ownership fill, or from the lookup that finds the line in E or M, a snoop to the line waits in the
   check stage (the head hold, see below).
#. ``o_head_started`` is raised for one cycle. A flush in that cycle or earlier cancels the atomic, and
   nothing irreversible has happened yet. A lookup already granted is still answered before the head
   port goes idle.
#. The doubleword is read. Its data is registered, the 64-bit add and compare run in the next cycle from
   registers, and the result is selected and merged into the doubleword in the cycle after that. A word
   operation works on the word at PA[2] and leaves the other word as read. AMO.W and LR.W return the old
   word sign-extended.
#. An AMO writes the doubleword, and an SC writes its data only if the reservation is set for its line
   at that point. The write is the first irreversible step. It is checked against the line state in its
   own cycle like a drain write, and a refused write sends the atomic back to step 1 to read again, so
   the read and the write always see one owned copy. The write drives ``o_vt_update_amo`` with the
   doubleword and the byte mask of the access.
#. The old value (AMO and LR) or the SC result (0 on success, 1 on failure) is written back on a load
   pipe whose LS3 has no wakeup to resolve, and the atomic completes on ``o_head_cmpl_valid`` in the same
   cycle. The completion waits for the writeback, so the writeback never comes after it. The LDQ entry
   is marked performed and the STQ entry is marked done. An error on the ownership fill completes the
   atomic with an access fault instead, and nothing is written.

An SC that finds no reservation for its line when it reaches the head raises ``o_head_started`` and
completes with 1 without looking the line up. In ``prog_atomics``, whose lines stay in the cache, 2,913
atomics and 10,738 other instructions commit in 49,602 cycles (``make test``).

The atomic stays unperformed in the LDQ until it completes, so an acquire AMO or LR holds younger loads
by the exposed-load check, and its release side is met because the store path is empty before it
starts. At commit the atomic leaves the LDQ and the STQ, and it does not enter the store buffer.

A younger load that overlaps an AMO or SC in the STQ cannot forward from it, because the value written is
not the store data. The STQ reports such an atomic as a store whose data is pending, also after the
atomic's data has arrived, so the load parks with WAIT_ST_DATA on its index. When the atomic completes,
the STQ drops it from forwarding and sends a data wake for its index in the next cycle in which no store
data arrives, and the load replays and reads the cache. The load therefore gets the value that the
atomic left in memory (the old value for an SC that failed), and it writes back after the atomic's
``o_head_cmpl_valid``. A load that executed before the atomic's address reached the STQ is flushed by
the store-load check. An LR takes no part in forwarding.

LR reservation
~~~~~~~~~~~~~~

LR sets a reservation on its physical line when it reads the doubleword. Any SC clears it as it
completes, and so does a snoop invalidation or an eviction of the line, seen as a line-left event. An SC
succeeds only if the reservation is set for its line when it is about to write.

When an LR sets the reservation it also starts a hold-off of 64 cycles, during which gl_mshr keeps a
snoop to that line in its check stage (``i_resv_hold``, ``i_resv_line``), so that a constrained LR/SC
loop gets through. The LR sets the reservation in the cycle after its bank read is granted, and the 64
cycles are counted from the next cycle. Without a wait for the bank, the first held cycle is the third
after ``o_head_started`` and the last is the 66th.

While a snoop to the line is in the check stage, an LR neither starts nor restarts the hold-off. A
hold-off that an earlier LR started on the same line keeps counting down and is not cut short, so a
spin loop on LR holds another hart's snoop for at most one hold-off. A held snoop keeps the snoops
behind it waiting too.

The hold-off ends early when the reservation is cleared. Every SC clears it as it completes, whether it
succeeds or fails and whatever its line, so from the cycle after the SC's ``o_head_cmpl_valid`` no snoop
is held by the hold-off. A line-left event for the reserved line clears it too.

While the hold-off runs, the reserved way (``o_resv_set``, ``o_resv_way`` of the store buffer) is never
taken as a victim, so our own younger loads cannot evict the line between the LR and its SC. A miss to
that set takes another way, or waits until the hold-off ends (``spec_cache.rst``, Replacement).

A snoop to the line that waits in the link buffer behind a snoop to another line is not yet in the check
stage, so an LR in that time may still start a hold-off. The snoop then waits one more hold-off at most.

Head hold
~~~~~~~~~

An atomic also holds snoops to its own line for the few cycles between getting the line and using it.
The hold starts with the ownership fill of the atomic, or with the lookup that finds the line in E or M,
and ends when an AMO or SC has written the doubleword, when an LR has read it, or when the atomic is
cancelled or has to ask for ownership again. It uses the same check-stage stall as the hold-off
(``i_head_hold``, ``i_head_line``), but it does not depend on waiting snoops. The store buffer drives the
same ports for its drain hold while its lines hold data (``spec_store.rst``).

We need it because the L2 may send a snoop for the line right after our GrantAck, when another hart has
asked for the line in the meantime. Without the hold such a snoop takes the line before the lookup after
the fill has pinned it, the atomic asks for ownership again, and under steady contention it never gets
to run (``prog_amo_ops_agent``). The hold lasts the atomic's own steps from the lookup to the write,
about eight cycles plus short waits for the lookup and bank ports, where the head access goes ahead of
loads. For an LR the hold-off takes over in the next cycle, unless a snoop to the line is waiting.

I/O accesses
------------

A load to an I/O region parks with WAIT_HEAD and keeps its physical address in its LDQ entry. When it is at
the ROB head and the store buffer, the I/O store queue and the uncached port are empty, the LSU raises
``o_head_started`` and, from the next cycle, sends one ReadNC with the byte address and size. A flush in
the cycle of ``o_head_started`` cancels the load before the ReadNC goes out. The NcData carries the
aligned doubleword, from which the load's bytes are taken and extended. The load writes back on a free
load pipe without a wakeup and completes on ``o_head_cmpl_valid``. If the NcData carries an error, the
load completes with a load access fault instead, whose exception value is the effective address.

A store to an I/O region completes and commits like any store. In the store buffer it skips the lines and
waits in a queue of four I/O stores, which send one WriteNC at a time in commit order. An error on the
NcAck is imprecise and is logged in the error registers with ``o_err_irq`` (``registers.rst``). I/O loads
and stores are never forwarded, predicted or prefetched.
