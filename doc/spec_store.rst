Store queue and store buffer
============================

A store lives in two places. From dispatch to commit it is an STQ entry, where younger loads can forward
from it and where a flush can remove it. At commit it moves into the store buffer, which holds committed
bytes by physical line until they are written into the cache under ownership.

Store queue
-----------

The STQ holds 48 stores in program order between a head and a tail pointer, each with a wrap bit. One
store enters per cycle, in the slot named by ``o_disp_stq_idx``. An entry holds the ROB id, size, atomic
kind and operation, PC, virtual and physical address, the byte mask within the doubleword, the data placed
at PA[2:0], and flags for address known, data known, exception and I/O region.

The address comes from the store-address pipe in LS2 and the data from the store-data port, which is ready
whenever the LSU is out of reset. A store completes (``o_st_cmpl_valid``) once both are in and it has no
exception, or with its exception as soon as its address is translated.

At commit the head store moves into the store buffer, one per cycle, while ``o_commit_st_ready`` is high.
Committed stores are never flushed. A flush squashes STQ entries in the flushed range like LDQ entries and
moves the tail back.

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
     - Deliver the byte mask and the bytes, whether any byte came from the STQ, and, if a selected store
       has no data yet, that the data is pending and the store's index.

A store whose address is not known yet is not matched, and the load goes ahead. If that store turns out to
overlap, the ordering check flushes the load (``spec_ordering.rst``), unless the store-set predictor made
the load wait for the address in the first place. A store with an exception takes no part in forwarding.

If the youngest older writer of any of the load's bytes has no data, the load parks with WAIT_ST_DATA on
that store's index and checks again on its replay. Only the selected writer matters: an older store whose
bytes are all overwritten by a younger store with data does not hold the load.

The bytes read in LS3 are those of the selected store, also when that store commits while the load is in
LS2 or LS3. Its data stays in the STQ array until a later store's data overwrites the slot. From commit on,
a store is forwarded in every cycle either from the STQ or from the store buffer, with no gap between the
two.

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
address, the colour of its first store, its drain state and the time it has waited.

Coalescing
~~~~~~~~~~

A committed store joins the valid line with the same physical line address, or takes a free line. Its
bytes overwrite older bytes of that line, so program order is kept within a line. A later store to the same
physical line under another colour joins the line too, because the colour only selects the set for the
lookup and goes with the ownership request. The store buffer accepts a committed store while at least one
line is free, whether or not the store would coalesce, and store commit stalls when every line is in use.

Every store updates the value table as it enters the store buffer (``spec_predictor.rst``).

Forwarding from the store buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In LS2 the load's physical line is compared with every valid line, and the mask and bytes of the load's
doubleword are registered into LS3. STQ bytes win over store-buffer bytes, which win over cache bytes.

A byte that the drain writes into a bank at the end of cycle w stays forwardable through cycle w+1. A load
whose LS1 is cycle w read that bank in cycle w-1, before the write, and compares with the store buffer in
its LS2, cycle w+1. The store buffer therefore keeps a mask of the bytes written in the previous cycle and
frees a line one cycle after its last byte is written.

Drain
~~~~~

Lines drain in any order, because RVWMO lets stores to different addresses become visible in any order.
The store buffer takes the oldest line that is ready. A line is written only while the cache holds it in E
or M.

#. The line is looked up on the write-side tag copy in cycle c. The lookup is granted when no fill, snoop
   or read engine uses that copy. The tags are compared in c+1, and the answer (hit, way and current
   state) comes in c+2. A hit also needs the line to be valid in c+2.
#. On a hit in E or M the line is pinned to its set and way, so no victim choice takes it.
#. On a hit in S the store buffer asks the MSHRs for an Upgrade for that way. On a miss it asks for a
   ReadUnique. If an MSHR already holds the line, the store buffer waits on that MSHR instead. In every
   case it waits for the fill of the MSHR id it was given and then looks up again.
#. Each doubleword with bytes is written to its own bank in any cycle that bank is granted. A doubleword
   with all eight bytes is written directly. A partial doubleword is read, merged with the line's bytes and
   written (read-merge-write).
#. The line is freed one cycle after its last byte is written.

Every write re-checks the line state in its own cycle. It is performed only if the state flops show E or M
for that set and way in that cycle and no snoop to that set is taken in that cycle or is in its compare
cycle (``spec_cache.rst``).
The first write turns E into M. A byte is cleared only when a write that holds it is performed. Bytes of a
refused write stay in the line, and if the line has left the cache the store buffer asks for ownership
again. Bytes that join a doubleword between its read and its write are merged at write time, and only the
bytes written are cleared.

A lookup can go stale before its ownership request is taken. If the pinned or S way leaves the cache, the
line is unpinned and looked up again. If the MSHR allocator finds the request stale, it accepts it without
sending anything to the L2 and answers with a fill of MSHR id 0 (``spec_cache.rst``), so the store buffer
looks up again.

The load-pipe model states this as one rule, that the pin holds from the cycle of the lookup, so a victim
chosen in that cycle cannot be the way the lookup hits (``protocol_models.rst``, rule 22). The RTL
splits it. A victim taken in c or c+1 is no longer valid in c+2, so the lookup misses. A change after
that is kept off by the pin of an E or M line, and for a line that needs ownership it makes the allocator
answer the request as stale.

Drain priority
~~~~~~~~~~~~~~

The drain normally uses a bank only when no load wants it. It becomes urgent, and goes ahead of loads,
while 12 or more lines are in use or while a line has waited 64 cycles. The age limit keeps polling loads
on the bank of a committed store from starving the drain, which would hold the store back from another hart
forever.

Ownership errors
~~~~~~~~~~~~~~~~

If the fill for a line's ownership request comes back with its error flag, the line can never be written
under ownership. The store buffer discards that line's bytes, releases its pin, invalidates matching
value-table entries, logs the line address as an imprecise error and frees the line. A failed Upgrade
leaves the cache's copy in S. Without this rule
the store buffer would never empty and every FENCE would wait forever.

Store path status
~~~~~~~~~~~~~~~~~

``o_store_path_empty`` is high when the STQ and the store buffer, including a store accepted at commit and
not yet merged into a line, hold nothing.
