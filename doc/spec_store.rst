Store queue and store buffer
============================

A store lives in two places. From dispatch to commit it is an STQ entry, where younger loads can forward
from it and where a flush can remove it. At commit it moves into the store buffer, which holds committed
bytes by physical line until they are written into the cache under ownership.

Store queue
-----------

The STQ holds 48 stores in program order between a head and a tail pointer, each with a wrap bit. One
store enters per cycle, in the slot named by ``o_disp_stq_idx``. An entry holds the ROB id, size, atomic
kind and operation, one address field (the virtual address until the store is translated, the physical
address after), the colour, the byte mask within the doubleword, the data placed at PA[2:0], bits 63:48 of
the effective address for the exception value, and flags for address known, data known, exception and
I/O region. It holds no PC.

The address comes from the store-address pipe in LS2 and the data from the store-data port, which is ready
whenever the LSU is out of reset. Data that arrives before the address is shifted into place when the
address arrives. The cycle after an address arrives the STQ pulses an address wake for loads waiting on
the store (only when the store was translated or faulted, not on a DTLB miss) and starts the search for
younger loads (``spec_ordering.rst``). The cycle after data arrives it pulses a data wake with the
store's index. When both are in, or the store has faulted, the store completes with the timing given in
``interface.rst``, picking the lowest-numbered ready slot when several are ready.

A store that misses the DTLB waits in its entry for a walk response. A miss that reaches the STQ in the
same cycle as ``o_tlb_wake`` counts as woken. Woken stores are replayed through the store-address pipe
from a register, lowest-numbered slot first. A replay is held on its port until the pipe takes it and is
withdrawn in the cycle after its store is squashed.

At commit the head store moves into the store buffer, one per cycle, while ``o_commit_st_ready`` is high,
which is the store buffer's own ready. Committed stores are never flushed. A flush squashes STQ entries in
the flushed range like LDQ entries and moves the tail back, and store dispatch stays closed for two cycles
after it (``interface.rst``).

The queue size is the ``ENTRIES`` parameter of ``gl_stq``. It defaults to the 48 of ``STQ_DEPTH`` and
may be set anywhere from 2 to 48, so that ``make pnr`` can lay the unit out alone at a reduced size. The
ring then wraps at ``ENTRIES``, the slots above it hold no flops and read as empty, and the ports keep
their 48-slot widths. The load queue and ``gl_lsu`` count STQ positions over 48 slots, so the LSU always
builds the full queue, and no simulation runs a smaller one. ``make formal`` proves the forwarding
properties at 12 entries as well (``gl_stq_fwd:youngest_small`` and ``gl_stq_fwd:older_small``).

Forwarding
----------

A load takes each of its bytes from the youngest older store in the STQ that writes that byte, else from
the store buffer, else from the cache. Older means before the load's STQ boundary. The match runs over
three stages:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - LS1
     - Compare the load's VA[11:3] and byte mask with every older store that has an address. Page-offset
       bits are the same in VA and PA, so this starts the match before translation.
   * - LS2
     - Compare PA[55:3] of those candidates. For each byte, select the youngest older store that writes
       it.
   * - LS3
     - Deliver the byte mask and the bytes, and, if a selected store has no data yet, that the data is
       pending and the store's index. The mask covers only the load's bytes and includes bytes whose store
       has no data. A load counts as having taken a byte from the STQ when this mask is not zero.

Data is taken if it was written into the entry by the end of the load's LS2 cycle. Data that arrives in
the load's LS3 cycle is reported as pending, and its data wake, one cycle later, wakes the load that has
just parked on it (``spec_pipeline.rst``). For a load that is not valid in LS3 or missed the DTLB every
output is zero.

A store takes part in a load's forwarding if its address arrived before the load's LS1 cycle. A store
whose address is not known by then is not matched, and the load goes ahead. If that store turns out to
overlap, the ordering check flushes the load (``spec_ordering.rst``), unless the store-set predictor made
the load wait for the address in the first place. A store with an exception takes no part in forwarding.

If the youngest older writer of any of the load's bytes has no data, the load parks with WAIT_ST_DATA on
a store's index and checks again on its replay. When several selected stores lack data, the index is the
lowest-numbered of them, so the load may wait again after its replay. Only the selected writers matter. An
older store whose bytes are all overwritten by a younger store with data does not hold the load.

The bytes read in LS3 are those of the selected store, also when that store commits while the load is in
LS2 or LS3. Its data stays in the STQ array until a later store's data overwrites the slot. A store
committed in cycle c enters the store buffer's lines at the end of c+1, and a load sees it there from an
LS2 in c+2. Until then the STQ forwards it, so from commit on a store is forwarded in every cycle either
from the STQ or from the store buffer, with no gap between the two.

The examples use memory that holds ``00`` in every byte and stores in program order, oldest first.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Older stores
     - Load
     - Result
   * - ``sd`` of ``0x8877665544332211`` to 0x1000, then ``sb`` of ``0xaa`` to 0x1003
     - ``lwu`` from 0x1000
     - ``0xaa332211``. Bytes 0 to 2 come from the ``sd`` and byte 3 from the ``sb``.
   * - ``sw`` of ``0xddccbbaa`` to 0x1004
     - ``ld`` from 0x1000
     - ``0xddccbbaa00000000``. Bytes 4 to 7 come from the ``sw`` and bytes 0 to 3 from the store buffer
       or the cache.
   * - ``sh`` to 0x1002 whose data has not arrived
     - ``lbu`` from 0x1003
     - The load waits for the ``sh`` data. An ``lbu`` from 0x1001 would not wait.
   * - ``sh`` to 0x1002 without data, then ``sd`` with data to 0x1000
     - ``lbu`` from 0x1003
     - Byte 3 comes from the ``sd``. The load does not wait.

Store buffer
------------

The store buffer holds 16 lines of 64 bytes with a byte mask each. A line also holds its physical line
address, the colour of its first store, its drain state and the number of cycles since it was allocated
or last written.

The line count is the ``LINES`` parameter of ``gl_sbuf``. It defaults to the 16 of ``SBUF_LINES`` and
may be set anywhere from 2 to 16 for a reduced layout of the unit alone. Lines at or above it hold no
flops and are never allocated, the ports keep their 16-line widths, and the urgent threshold of the drain
becomes three quarters of ``LINES``, rounded up (12 at 16 lines). The head engine and the I/O store
queue do not depend on it. No simulation runs the store buffer with fewer than 16 lines.

Coalescing
~~~~~~~~~~

A committed store is held for one cycle in an input stage and then joins the valid line with the same
physical line address, or takes a free line. Its bytes overwrite older bytes of that line, so program order
is kept within a line. A later store to the same physical line under another colour joins the line too,
because the colour only selects the set for the lookup and goes with the ownership request. The store
buffer accepts a committed store while at least one line is free, or two while its input stage holds a
store, whether or not the store would coalesce. Store commit stalls otherwise.

Every store updates the value table as it enters the lines, in the cycle after its commit
(``spec_predictor.rst``).

Forwarding from the store buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In LS2 the load's physical line is compared with every valid line, and the mask and bytes of the load's
doubleword are registered into LS3. STQ bytes win over store-buffer bytes, which win over cache bytes.

A byte that the drain writes into a bank at the end of cycle w stays forwardable through cycle w+1. A load
whose LS1 is cycle w read that bank in cycle w-1, before the write, and compares with the store buffer in
its LS2, cycle w+1. The store buffer therefore forwards every valid byte of the doubleword together with
the bytes it wrote to the cache in the previous cycle. A line is freed at the end of the first cycle in
which its mask reads zero, which is the cycle after its last byte was written, unless a store joins it in
that cycle.

Drain
~~~~~

Lines drain in any order, because RVWMO lets stores to different addresses become visible in any order. A
line is written only while the cache holds it in E or M. Lookups, ownership requests and bank operations
each serve the oldest line that is eligible for them, and within a line the full doublewords go first, in
index order.

#. The line is looked up on the write-side tag copy in cycle c. The request is registered and held until
   it is granted, which happens when no fill, snoop or read engine uses that copy. The tags are compared
   in c+1, and the answer (hit, way and current state) comes in c+2. A hit also needs the line to be
   valid in c+2. The answer is discarded, and the line looked up again, if the line gets a line-left event
   or a tag write from the grant through the answer cycle.
#. On a hit in E or M the line is pinned to its set and way, so no victim choice takes it, and its
   doublewords are written.
#. On a hit in S the line is pinned too, and the store buffer asks the MSHRs for an Upgrade of that way.
   On a miss it asks for a ReadUnique. The request is registered and held until the allocator takes it.
   The line that will follow it on the port is shown one cycle ahead, so that the allocator can compare
   it before it decides (``spec_cache.rst``).
   It is withdrawn, and the line looked up again, if the pinned S way gets a line-left event, or if a fill
   installs the line while a ReadUnique waits. If the allocator takes the request in that same cycle, the
   acceptance stands. If an MSHR already holds the line, the store buffer waits on that MSHR instead,
   and the line claims its physical line unless another claim stands, so that no load or prefetch takes
   a new MSHR for it until the line is freed (``spec_cache.rst``, Ownership claims). In every case it waits for the fill of the MSHR
   id it was given and then looks up again.
#. The drain makes one bank operation per cycle, chosen in the cycle before and held until its bank is
   granted. A doubleword with all eight bytes is written directly. A partial doubleword is read, its data
   comes one cycle after the read is granted, and the merged doubleword is written two or more cycles
   after the read. There is one merge buffer.
#. The line is freed as described above, one cycle after its last byte is written.

A pin is released in the cycle after the line's Upgrade is accepted, because the MSHR's reservation of the
way takes over, after a line-left event for the pinned set and way, in the cycle after a refused write,
and when the line is freed.

Every write re-checks the line state in its own cycle. It is performed only if the state flops show E or M
for that set and way in that cycle and no snoop to that set is taken in that cycle or is in its compare
cycle (``spec_cache.rst``). The first write turns E into M. When a write is granted and performed, the
bytes cleared are those that the line's mask holds for that doubleword in the write cycle. A store that
joins the doubleword in the same cycle keeps its bytes, and bytes that joined between the read and the
write of a partial doubleword are merged into the write. Any refused write leaves its bytes in the line
and sends the line back to lookup, so the store buffer asks for ownership again if the line has left the
cache. The line goes back one cycle after the refusal, because the refusal comes late in its cycle from
the line-state flops and we register it before the line state and the drain hold use it. A bank
operation of the line in the cycle between is re-checked like any other. For example, when a write of
doubleword 0 is refused in cycle c, the drain may still present doubleword 1 of the same line in c+1, and
the line is in the lookup state from c+2.

A lookup can go stale before its ownership request is taken. Apart from the withdrawals above, the MSHR
allocator checks every request, and if it finds the request stale it accepts it without sending anything
to the L2 and answers with a fill of MSHR id 0 (``spec_cache.rst``), so the store buffer looks up again.
A stale answer claims the line as a wait does.

The load-pipe model states this as one rule, that the pin holds from the cycle of the lookup, so a victim
chosen in that cycle cannot be the way the lookup hits (``protocol_models.rst``, rule 22). The RTL
splits it. A victim taken in c or c+1 is no longer valid in c+2, so the lookup misses. A victim proposed
in c+1 would be taken in c+2, while the answer still reads the line as valid, so the allocator drops a
proposal whose way the lookup answers as a hit in its own cycle or in the cycle before
(``spec_cache.rst``). A change after that is kept off by the pin of an E or M line, and for a line that
needs ownership it makes the request withdrawn or stale.

Drain hold
~~~~~~~~~~

A line that has just got ownership must reach the banks before a snoop can take it back. Otherwise a
hart that reads the line every few cycles snoops it back to S between each grant and our write, the
write is refused, the drain asks for ownership again, and the store never drains (``lit_sb_tight``). So
from the clean ownership fill of a line, or from a lookup that finds the line in E or M, gl_mshr keeps
snoops to that line in its check stage. This drain hold uses the stall of the head hold
(``spec_ordering.rst``) and its ports, which are free because the head engine runs only while the lines are
empty.

From the cycle after a snoop to the held line reaches the check stage, the held line is looked up ahead
of the other lines, its doublewords go ahead of theirs (a merge already under way finishes first), and the
drain's bank operations go ahead of loads like an urgent drain. Before that the drain runs as usual, so
that a store stream without snoops keeps the bank order that loads need (``perf_bank_stream``). One line is held at a time. A line that gets ownership while another line is held is not
held then, but a later lookup that finds it in E or M can start a hold for it.

The hold ends at the end of the first cycle in which one of these holds:

* the line had no bytes left at the start of the cycle, so the hold outlasts the line's last write by one
  cycle,
* the line leaves the path to the banks, that is a write was refused in the cycle before, the line gets a
  line-left event, a lookup answer is stale or the lookup finds the line without ownership,
* the hold has lasted 32 cycles.

The first two rules look at the write of a cycle only from the next cycle on, because the write's outcome
comes too late in its cycle for the hold register.

The first held cycle is the one after the fill or the lookup answer, so a snoop waits at most 32 cycles
for a drain hold. A hold does not start on a line while a snoop to that line is in the check stage, so a
hold that has run out cannot start again on that line ahead of the snoop, and a snoop waits for one drain
hold at most. The 32 cycles cover a lookup, a few cycles of waiting for the tag and bank ports, and a line
of eight partial doublewords that are each read, merged and written in about three cycles. A line that
keeps taking stores can use the whole 32 cycles, after which the snoop goes ahead.

The hold cannot deadlock, because while it lasts the drain waits only for the write-side tag port and the
bank port and never for the link. A held snoop sits in the check stage and uses neither port. It does not
keep victims out of its set, and it takes no write-back entry. Fills and write-backs go on while it waits,
because every response is consumed on arrival and write-back beats and snoop responses have separate
credit pools. The snoops queued behind the held one wait in gl_l2if's buffer, but the drain never waits
for a snoop or for a snoop credit. The L2 takes no read for the held line while its snoop is out. A load
of the line under the line's own colour hits. A load under another colour misses, and unless the line
holds a claim it may send a ReadShared, which waits in the L2 behind the held snoop. The drain never
waits for that read, because the hold ends in the cycle in which the line needs ownership again, before
any ownership request for the line is made. If the line leaves by eviction before the lookup pins it, its
line-left event ends the hold. The 32-cycle limit applies whatever the drain is doing, so a dependence
that this argument has missed would cost time but could not hang the link. The load-pipe model leaves the
drain hold out (``protocol_models.rst``).

Drain priority
~~~~~~~~~~~~~~

The drain normally uses a bank only when no load wants it. It becomes urgent, and goes ahead of loads,
when the store buffer is nearly full or a line has gone too long without a write. The thresholds are
given in ``interface.rst``, and the urgent flag is registered, so it follows the condition by one cycle.
The age limit keeps polling loads on the bank of a committed store from starving the drain, which would
hold the store back from another hart forever.

Polling loads can also hold a store back through its ownership request when they read the line through
other mappings. A line that needs ownership waits on any MSHR of its physical line, and loads under two
colours other than the line's would each take a new MSHR after the previous fill, for as long as they
come. The claim stops this. Once the line has waited on one such read, or has been answered stale, it
holds the claim, and no load or prefetch gets a new MSHR for the line until the line is freed. The line
then waits for at most one fill of a load before its own request goes out (``spec_cache.rst``,
Ownership claims). One line or atomic holds the claim at a time, and a line that waits while another
holds it makes its claim at its next wait after that. For example, a thread that stores a flag through
one mapping and polls it through two others lets the store out after the first load's fill.

Ownership errors
~~~~~~~~~~~~~~~~

If the fill for a line's ownership request comes back with its error flag, the line can never be written
under ownership. In the cycle of that fill the store buffer discards every byte of the line except those
of a store joining it in that cycle, releases its pin and clears the value table
(``spec_predictor.rst``). The line is freed in the next cycle unless a store joined it, and the line address is reported as an imprecise
error in the cycles that ``registers.rst`` (Error log) gives. A failed Upgrade leaves the cache's copy in S. Without this rule the store
buffer would never empty and every FENCE would wait forever.

The error counts only on an MSHR that asked for ownership. An ownership request that finds a load's or a
prefetch's ReadShared MSHR for its line waits on that MSHR and claims the line. If that fill carries an
error, the line keeps its bytes, looks the line up again and sends its own request, whose answer decides.
A stale request is handled the same way. It is told MSHR id 0 (``spec_cache.rst``), and MSHR 0 is also a
real MSHR, so the fill of MSHR 0 for some other line can reach the store buffer before the stale
completion does. The line then looks up again and ignores that fill's error. gl_mshr flags both cases with
``o_own_waits`` beside ``o_own_ready``. The reverse also happens, when a stale completion ends a line's
wait on MSHR 0 before that MSHR's own fill comes back. The line does not take that fill's error. It keeps
its bytes and asks again, and only the MSHRs report the error. A request that waits on another ownership
request of its line, such as that of an atomic that a flush cancelled, takes that fill's error as its own.
The head engine of atomics follows the same rule, so an atomic that waited on a load's failed fill, or was
stale, is not given an access fault for it.

One weakness of this rule is known. Loads may already have forwarded the discarded bytes from the store
buffer, so they can commit a value that memory never held, and only the imprecise error reports it.

Store path status
~~~~~~~~~~~~~~~~~

``o_store_path_empty`` is high when the STQ holds nothing, and the store buffer holds nothing in its lines,
its input stage or its I/O store queue, and no WriteNC waits for its NcAck.

I/O stores
~~~~~~~~~~

A committed store to an I/O region leaves the input stage into a queue of four I/O stores instead of a
line, so it never coalesces and is never forwarded to a load. The oldest queued store is sent as one
WriteNC with its byte address, size, doubleword-aligned data and byte mask, and the next one goes only
after the NcAck of the one before, so I/O stores reach the device one at a time in commit order. The
store buffer takes a committed store only while the queue has room for it and for a store in the input
stage. An error on the NcAck is logged as an imprecise error.

Atomics and the head engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Atomics and I/O loads run in ``gl_sbuf_amo`` at the ROB head (``spec_ordering.rst``). They start only when
the lines, the input stage and the I/O store queue are empty and no WriteNC is outstanding, so they use
the drain's lookup, ownership and bank ports and the pin of line 0 while the drain has no work. A store
cannot join the lines while they run, because no younger store commits before the access at the head
completes. An atomic whose ownership request waits on another MSHR of its line, or is stale, claims the
line like a store-buffer line and keeps the claim until the access completes or a flush cancels it, so
younger loads of the line under other colours cannot hold it off. The engine's bank operations go ahead
of loads like an urgent drain, because younger loads may be polling its bank. The lookup answers are told apart by who was granted, so a late answer to a
cancelled lookup never reaches a line. An atomic's STQ entry leaves at commit without entering the store
buffer.

A flush that squashes the access at the head cancels its engine state in the cycle of the flush, as long
as the access has not started. The engine's ownership request is the exception. It is driven from the
engine's state register alone and is not withdrawn in the flush cycle, because the flush compare and the
allocator do not both fit in one cycle. If the allocator takes the request in that cycle, the MSHR sends its
ReadUnique or Upgrade and installs the line in E or M like any other fill, and nothing waits for it. This is
harmless, because fetching a line with ownership writes nothing. An error on that fill, or on the fill of
a request whose atomic a flush cancelled while it waited, is logged as an imprecise ownership error,
because no access takes it. The engine tells the MSHRs in the cycle after the fill's completion whether it
took the error, so such an error is reported three cycles later than the error of a store-buffer line,
and another imprecise error whose response arrives up to two cycles after it is logged first. When the
atomic comes back to the head, its lookup finds the line owned, or its request waits on that MSHR while
the fill is still on its way and then takes the error itself. For example, an AMO whose ownership
request has been on the port since cycle c-1, and is decided from its second cycle (``spec_cache.rst``),
meets an inclusive flush of its ROB id in c. The allocator grants the request in c, the engine goes idle
in c+1, and the line arrives later in E or M with no access behind it.
