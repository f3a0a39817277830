Memory ordering
===============

Gladiolus-LSU implements RVWMO. Loads run out of order and ahead of older stores whose addresses are not
known yet, and dependents of a load can run on a predicted value before the load executes. Two checks
make every such load legal. The store-load check catches a load that missed the data of an older store,
and the exposed-load check catches a load whose value another hart may have overwritten before an older
load was performed. Atomics and I/O accesses do not speculate at all. They run at the ROB head.

Both checks are built in gl_ldq and drive ``o_flush_req_valid``. Store sets, atomics, the LR reservation
with its snoop hold-off and I/O accesses are specified here but not built yet.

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
younger than the store when the store lies before the load's STQ boundary. In s the search is compared with
every younger load that has completed with data, and with the operation in LS3 in s. A younger one whose
doubleword matches and whose byte mask overlaps the store's is flagged. The operation in LS3 is flagged
whether it completes or parks, to keep its outcome off this path, and a parked load flagged in this way gets
a needless flush.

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
#. once store sets are built, the store-set predictor trains on the store and the load, and the
   violation counter counts one.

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
(``spec_pipeline.rst``). The set of loads behind the oldest unperformed load is registered, so the
compare in e+1 uses the set of cycle e. That set can only be larger than the current one, because a
performed load stays performed, so the delay errs toward an extra flush and never misses one.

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

Store sets keep a load from running ahead of a store that it has conflicted with before.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Table
     - Contents
   * - SSIT
     - 1,024 entries indexed by a hash of the PC. Each has a valid bit in flops and a 6-bit store-set id
       (SSID). The ids sit in three regfile-macro copies, one per decode lane (two loads and one store).
   * - LFST
     - 64 entries, one per SSID, each a valid bit and the STQ slot of the last dispatched store of the set.

The SSIT is read at decode for up to two loads and one store, and the result waits under the decode tag
until dispatch. At dispatch a store of a valid set writes its STQ slot into the set's LFST entry. A load of
a valid set whose LFST entry is live depends on the store it names. Within one dispatch group a store
older than the load counts as dispatched first.

A load with a dependence parks with WAIT_ST_ADDR in LS3 while that store has no address, and it wakes when
the address arrives or the store is squashed. A store clears its LFST entry, if the entry still names it,
when its address is written or when it is squashed.

On a store-load violation both instructions join one set:

* if neither has a valid SSIT entry, both get a new SSID from a rotating counter,
* if one has, the other joins its set,
* if both have, both take the smaller SSID.

Every 2^20 cycles all SSIT valid bits are cleared, so stale dependences do not hold loads back for ever. The
LFST is not cleared and empties as its stores execute.

A load that depends on a store in flight is never given a value prediction (``spec_predictor.rst``).

Atomics
-------

An atomic (LR, SC or AMO) takes an LDQ entry and an STQ entry under one ROB id. Its address arrives on the
store-address port and, for SC and AMO, its data on the store-data port. Translation checks R for LR and W
for SC and AMO, and an exception is reported once the address is translated (``o_st_cmpl_exc``). An
atomic whose address is not aligned to its size raises address-misaligned, and an atomic to an I/O region
raises an access fault.

An atomic executes when it is at the ROB head, the STQ holds nothing older than it and the store buffer is
empty. It runs in the store buffer's drain path:

#. The line is looked up and, unless it is held in E or M, ownership is requested with ReadUnique or
   Upgrade. LR asks for ownership too, so that its SC needs no upgrade. The line stays pinned from here
   on.
#. ``o_head_started`` is raised. The first irreversible step comes at the earliest one cycle later, so a
   flush in the same cycle cancels the atomic.
#. The doubleword is read. An AMO computes its result and writes it, and a successful SC writes its data.
   Either write updates matching value-table entries and drops prefetches that read the doubleword, like a
   store entering the store buffer.
#. The old value (AMO and LR) or the SC result (0 on success, 1 on failure) is written back, and the atomic
   completes on ``o_head_cmpl_valid``. An error on the ownership request completes it with an access
   fault instead, and nothing is written.

An atomic stays unperformed until it executes, so an acquire AMO or LR holds younger loads by the
exposed-load check, and its release side is met because the store path is empty before it starts.

LR reservation
~~~~~~~~~~~~~~

Like atomics, the reservation and its hold-off are not built yet. LR sets a reservation on its physical
line. Any SC clears it, and so does a snoop to the line or its eviction. An SC succeeds only if the
reservation is set for its line.

For 64 cycles after an LR, the L1 holds off snoops to the reserved line, so that a constrained LR/SC loop
gets through. The hold-off is never started or restarted while a snoop to that line is waiting, so a spin
loop on LR cannot keep another hart's snoop out for ever. A held snoop waits in the snoop buffer, and
snoops behind it wait with it.

I/O accesses
------------

A load to an I/O region parks with WAIT_HEAD. When it is at the ROB head and the store path is empty, the
LSU raises ``o_head_started`` and sends one ReadNC with the byte address and size. The NcData carries the
aligned doubleword, from which the load's bytes are taken. The load writes back and completes on
``o_head_cmpl_valid``, with a load access fault if the NcData carried an error.

A store to an I/O region completes and commits like any store. In the store buffer it takes a line of its
own and never coalesces, and I/O stores drain one at a time in commit order as WriteNC. An error on the
NcAck is imprecise and is logged. I/O loads and stores are never predicted or prefetched.
