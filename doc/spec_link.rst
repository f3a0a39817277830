L2 link protocol
================

The LSU talks to its private L2 over four channels. Requests and data (write-back beats and snoop
responses) go from the L1 to the L2, and responses and snoops come back. Every channel is credited, so no
message is ever refused at the receiver. The signals and encodings are listed in ``interface.rst``. The L2
is a testbench model, so the rules marked as the L2's are a contract that the model must keep.

Messages
--------

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Channel
     - Message
     - Use
   * - request
     - ReadShared
     - Line for a load or prefetch miss, by MSHR id.
   * -
     - ReadUnique
     - Line in M for the store buffer or an atomic, when the line is absent.
   * -
     - Upgrade
     - Ownership of a line held in S.
   * -
     - WriteBack
     - A dirty victim, by write-back entry id. Its two beats follow on the data channel.
   * -
     - ReadNC, WriteNC
     - One uncached access to an I/O region, id 24. WriteNC carries its data and byte mask.
   * -
     - GrantAck
     - Sent after the last beat of every GrantData and after every Grant, also with an error. It names
       the MSHR and nothing else (``interface.rst``).
   * - response
     - Grant
     - Ownership for an Upgrade whose S copy the L2 still records, without data, state M.
   * -
     - GrantData
     - Two beats of 256 bits, beat 0 (bytes 0 to 31) first, with the granted state S, E or M.
   * -
     - WriteBackAck
     - Frees a write-back entry.
   * -
     - NcData, NcAck
     - Ends a ReadNC or WriteNC.
   * - snoop
     - SnpShared, SnpInvalid
     - Line address and the colour under which the L2 believes the L1 holds it.
   * - data
     - WriteBack data
     - Two beats of a WriteBack, by write-back entry id.
   * -
     - Snoop response
     - The state the snoop found, by snoop id, without data, or with two beats when the cache held the
       line in M or the write-back buffer held it.

Every response carries an error flag. The beats of one
GrantData come in order, beat 0 first, with gaps allowed, and the beats of GrantData messages to different
MSHRs may interleave. Beats of a WriteBack and of snoop responses may interleave on the data channel.

Credits
-------

The sender of a message holds one credit per buffer of the receiver and spends one per message. A
GrantData beat, a WriteBack beat and a snoop-response beat each count as one message. Credits come back as
one-cycle pulses, one credit per pulse. The LSU's counters are 4 bits wide, so no pool may be larger than
15 credits.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Pool
     - Held by
     - Returned
   * - Request
     - LSU
     - By the L2 as it takes requests. The number is the L2's choice.
   * - WriteBack data
     - LSU
     - By the L2 as it takes WriteBack beats.
   * - Snoop response
     - LSU
     - By the L2 as it takes snoop-response messages. The pool is separate, so a snoop response never
       waits behind write-back data.
   * - Response
     - L2
     - By the LSU, which takes every response in the cycle it arrives and returns one credit per message.
   * - Snoop
     - L2
     - By the LSU when it takes a snoop out of its buffer.

The sizes of the response and snoop pools, and how the credits come back after reset, are given in
``interface.rst``. Both sides start with no credits while in reset.

Rules of the L1
---------------

* Requests go out in this order of priority: GrantAck, WriteBack, ReadNC or WriteNC, then new reads
  round-robin over the MSHRs. The L2 holds a new request for a line until that line's GrantAck, so a
  GrantAck queued behind such a request would deadlock the channel. The GrantAck of an MSHR id always
  goes out before any new request on that id.
* A WriteBack request goes out once the victim's data is in its entry. Its two beats follow, beat 0
  first, and beat 0 is on the link in the cycle after the request at the earliest.
* On the data channel snoop responses go ahead of write-back beats.
* Every link output comes from a flop. A request or data message accepted in cycle c is on the link in
  c+1.
* Clean lines are evicted silently. Only a dirty victim sends a WriteBack.
* A miss to a line in the write-back buffer is not sent until the WriteBackAck, also when the line was
  evicted after the miss's MSHR was allocated. A request sent before its line was evicted may still
  reach the L2 ahead of the WriteBack.
* Two misses to one line under different colours are never outstanding together.
* Snoops are answered one at a time, in order, and never wait behind requests. A snoop is delayed only
  by the LR hold-off and the head hold of an atomic (``spec_ordering.rst``), by the drain hold of a
  store-buffer line that has just got ownership, for at most 32 cycles (``spec_store.rst``), and by a
  dirty eviction in its set whose data and tag have not yet reached the write-back buffer
  (``spec_cache.rst``).
* The L1 takes GrantData as the answer to any Upgrade. It cannot rely on knowing that it lost the S copy,
  because a snoop that invalidates that copy in the cycle the Upgrade's MSHR is allocated is not seen by
  the MSHR.
* A snoop response carries the state that the cache held under the snooped colour, I when the line is
  absent. It carries data when that state was M, or when the line was found in the write-back buffer,
  which is reported as I with data. A write-back entry answers at most one snoop, and none once a fill
  has installed its line again, and such snoops go to the cache or to a newer entry of the line
  (``spec_cache.rst``).

Rules of the L2
---------------

* The L2 serves one request per line at a time. A read request for a busy line stays at the head of the
  request channel until the line is free.
* It sends no snoop for a line from the first beat of its GrantData (or its Grant) until the GrantAck,
  and it takes no read for a line while a snoop to that line is outstanding. A snoop held back for one
  line's GrantAck does not hold back snoops of other lines. Otherwise a read at the head of the request
  channel could wait for a snoop-out that waits behind such a snoop, while the GrantAck that the held
  snoop needs sits behind the read.
* Before it grants a line under one colour it snoops out (SnpInvalid) a copy that the L1 holds under
  another colour, and it records the colour under which the L1 holds each line. A request for a line that
  it already records the L1 holding under the same colour is granted without a snoop.
* It answers ReadShared with E when no other agent holds the line and with S otherwise, and ReadUnique
  and Upgrade with M.
* It answers an Upgrade with a Grant without data only while its directory shows the L1 holding the line
  in S under the Upgrade's colour, and with GrantData otherwise.
* It takes WriteBack beats only after it has taken their WriteBack request. When the last beat arrives it
  keeps the data only if its directory still shows the L1 as owner (E or M) under the WriteBack's
  colour, and it sends WriteBackAck in every case. A WriteBackAck therefore means that the entry may be
  freed, not that its data was written.
* A WriteBack that arrives while the L2's snoop of that line is out is kept, because the directory still
  shows the L1 as owner. Dropping it would lose the line if the WriteBackAck overtook the snoop and the
  snoop then found nothing.
* It takes the data of a snoop response when both beats have arrived, and only while its directory shows
  the L1 as owner (E or M). A snoop answered from the write-back buffer therefore writes the line, and the
  later WriteBack is dropped. After a WriteBack kept in that way the directory shows I, and the snoop's
  data is dropped.
* It sets the same error flag on both beats of a GrantData. The L1 relies on this without checking it,
  because loads complete from the first beat before the second arrives (``spec_cache.rst``).
* An error on a ReadShared leaves the directory unchanged.
* It has no more snoops out than it has snoop-response buffers, and it does not share those buffers with
  write-back beats.
* It returns its credits once it leaves reset.

Races
-----

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - Race
     - Settled by
     - Outcome
   * - Snoop for a line whose ReadShared or ReadUnique is outstanding
     - L1 and L2
     - The victim was evicted at allocation and the new line is not installed yet, so the L1 answers as a
       miss. The L2 sends no snoop after its grant until the GrantAck.
   * - Snoop for a line with an Upgrade outstanding
     - L2
     - The L1 invalidates its S copy and answers with the state it found. The L2's directory no longer
       shows the S copy, so it answers the Upgrade with GrantData, which fills the reserved way.
   * - Snoop for a line in the write-back buffer
     - L1 and L2
     - The L1 answers from the entry with data and state I. The later WriteBack is acknowledged and its
       data dropped by the L2. A second snoop of that line goes to the cache.
   * - WriteBack that reaches the L2 while its snoop of the line is out
     - L2
     - The L2 keeps the data and acknowledges it. The snoop may then be answered as a miss.
   * - Snoop for a line evicted in the cycle the snoop is taken
     - L1
     - No victim is taken from the snooped set while the snoop is checked or in the cache. A line evicted
       in the cycle the snoop arrives is answered from its write-back entry, with data and state I.
   * - Miss to a line in the write-back buffer
     - L1
     - The miss waits for the WriteBackAck.
   * - Miss to a line the L1 holds under another colour
     - L2
     - The L2 snoops out the old copy, which raises a line-left event, and then grants the new one.
   * - Two misses to one line under different colours
     - L1
     - They do not merge. The second waits for the first fill and misses again.
   * - Snoop and drain write to one line
     - L1
     - The write re-checks the line state in its own cycle and is refused without E or M
       (``spec_store.rst``).
   * - Snoop and value-prefetch fill
     - L1
     - The prefetch is dropped (``spec_predictor.rst``).
   * - GrantAck and a request for the same line
     - L1
     - The GrantAck goes first.

A message that no state expects fires an assertion in simulation and sets the sticky protocol error bit in
ERR_STATUS. These are protocol errors:

* a Grant or GrantData for a free MSHR or in the wrong phase, two beat 0s in a row for one MSHR, or beat 1
  first,
* a Grant for a request other than an Upgrade, or for an Upgrade whose S copy was lost,
* a WriteBackAck before the WriteBack request and both beats were sent,
* an NcData or NcAck with no uncached access outstanding,
* an id that does not fit its message,
* a snoop for a line that has been granted and not yet acknowledged with a GrantAck,
* a response or snoop that arrives without a credit, or a credit return that would take a pool beyond 15.

Model checking
--------------

The message protocol is model-checked with Rumur (``model/gl_l1l2_protocol.m``, run by ``make model``
outside CI), and the load pipeline with its snoop and drain interaction cycle by cycle
(``model/gl_load_pipe.m``). The models, their configurations, what each configuration leaves out, the
results and the rules they found are described in `protocol_models.rst <protocol_models.rst>`__.

The message model runs in four configurations of one L1 with one credit per channel (two in one of them),
two lines, two cache frames and two MSHRs, one store-buffer line, one write-back entry, one prefetch and
one value-table entry. One configuration has a second colour and one has uncached accesses. Each of these
leaves out error responses, because errors together with a second colour or with uncached accesses ran
past five minutes. The other two configurations have errors but one colour and no uncached access. The
model checks that a line is in at most one frame, that the L1 holds a line in E or M only while the second
hart has no copy, that no frame, value-table entry or write-back returns data older than the last write,
and that all outstanding work can always finish.

The rules of this document that came from the models are the GrantAck ordering, the L2's directory rules
for Upgrade and WriteBack, the advance notice of fill beats, the per-way hit, and the wakes seen at park.
Two rules are met differently in the RTL than in the models, and the models do not check the RTL's form:
the write-back entry that answers at most one snoop (model rule 14) and the stale-request history of
the MSHR allocator (model rule 22), both described in ``spec_cache.rst``.
