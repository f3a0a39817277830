Data cache and misses
=====================

The L1 data cache holds 64 KiB in 4 ways of 256 sets with 64-byte lines. It is indexed with virtual
address bits and tagged with physical ones (VIPT). Data sits in eight banks, so two loads and one
store-buffer write can use the cache in the same cycle whenever they fall in different banks. Misses are
handled by 16 MSHRs, and dirty victims leave through an 8-entry write-back buffer.

Geometry
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Set index, colour, tag
     - VA[13:6], VA[13:12], PA[55:12] (44 bits)
   * - Data banks
     - 8, interleaved on VA[5:3]. Bank b holds doubleword b of every line.
   * - Data macros
     - One 256 x 64 one-port macro per way and bank, 32 in all. A row is one doubleword of one way and is
       always written whole.
   * - Tag copies
     - 3, each 4 ways of 256 x 44 bits in one-port macros. Copy 0 serves load pipe 0, copy 1 load pipe 1
       and copy 2 the write side (drain lookups, snoops).
   * - Line state
     - Valid, exclusive and dirty flops per line, giving I, S, E and M.
   * - Replacement
     - Tree PLRU, three flops per set.

Because the state and PLRU bits are flops, snoops, E to M transitions and reset need no SRAM write and no
sweep. Tags are written only by the last beat of a fill, which writes all three copies in one cycle.

gl_dc has a parameter ``SETS`` (a power of two from 4 to 256, 256 by default) that exists only for the
reduced layout of ``make pnr``. It shrinks the line state and PLRU flops to ``SETS`` sets, while the tag
and data macros keep their 256 rows and leave the upper ones unused. The row index of a reduced cache is
the colour above the lowest bits of PA[11:6], so sets that differ only in the dropped bits share a row,
while a snoop by colour still reads a row of its own colour. No test simulates the cache below 256 sets,
and the assertion ``a_set_held`` fails any access that sets a dropped bit.

Bank arbitration
----------------

A data macro serves one access per cycle, and the arbiter grants in the cycle the requests are presented.
A load reads its bank in all four ways, so it asks for every macro of that bank, and it asks for its own
pipe's tag copy. In priority order:

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Order
     - Requester
     - Uses
   * - 1
     - Fill beat
     - One way of four banks: beat 0 writes banks 0 to 3, beat 1 banks 4 to 7. A last beat with data also
       takes every tag port, so no load is granted in that cycle.
   * - 2
     - Read engine (victim and snoop data)
     - One way of all eight banks in one cycle. It shares a cycle with a fill beat to another way.
   * - 3
     - Store-buffer drain, when urgent
     - One bank, read or write.
   * - 4
     - Loads
     - The load's bank and its pipe's tag copy. Two loads to one bank and one set share a single read of
       the row and are both served. For one bank and different sets pipe 0 wins, unless pipe 0 carries a
       value prefetch and pipe 1 a load.
   * - 5
     - Store-buffer drain
     - One bank, read or write.
   * - 6
     - Value prefetch in a load pipe
     - Its bank and its pipe's tag copy. It gives way to a waiting drain on its bank even when the drain
       is not urgent.

The write-side tag copy has its own order: the last fill beat, then a snoop lookup, then a tag read of the
read engine, then a drain lookup.

A load that loses is not stalled. It continues down the pipe, and what it reports in LS3 depends on what
it lost:

* A load without its tag port (in the cycle of a last beat with data) reports that it was not granted,
  and the LDQ replays it in the next cycle (WAIT_BANK).
* A load that has its tag port but lost its bank (to a fill beat, the read engine, the other pipe's read
  of another row or an urgent drain) still compares its tags. If they hit it reports that it was not
  granted and replays (WAIT_BANK). If they miss it reports granted with a miss, so it can merge into or
  allocate an MSHR like any miss. Such a tag-only miss is subject to the fill-race rule and does not
  count as a bank conflict.

A fill beat occupies only half of the banks, so loads to the other half go ahead in the same cycle, except
in the cycle of a last beat with data.

Loads
-----

The tag macro of a load's pipe is read at the end of LS0, and the registered tags of the four ways are
compared with the load's PA[55:12] in LS2. The hit of each way is its tag match ANDed with that way's valid
flop in LS2, and only then is a way selected. An invalid way can still hold the tag of the line, for example
after the line was snooped out and filled again into another way, so picking one matching way before the
valid bits are applied would miss a line that is present. A hit selects the way's doubleword and reads the
line state from the flops. The result registered into LS3 is valid, granted, hit, way, state, the doubleword
and the fill race flag. A load that missed the DTLB or took an exception reports no hit, and a miss reports
state I.

Fill race
~~~~~~~~~

A granted load reports ``fill_race`` when the last beat of a fill writes the tags of its set in its LS1,
LS2 or LS3 cycle. Its hit or miss is then out of date, and it replays without merging into or allocating
an MSHR. Without this rule a load that read the tags just before the fill could reach the allocator after
the MSHR was freed and either allocate a second copy of the line or merge into an MSHR whose waiters were
already woken. A Grant without data writes no tags and raises no fill race.

In the same way, a load whose line left the cache in the cycle before its LS3 replays, because its LS2 hit
was read from state that had just changed.

Loads completed from a fill beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load waiting for a fill need not wait for the tag write and replay against the cache. The LDQ sends up
to two loads waiting on the announced beat's MSHR into LS0 in the cycle that beat is written, with the
from-fill flag (``spec_pipeline.rst``). Such a load asks for no bank and no tag port. In its LS0 cycle the
cache takes the load's doubleword (VA[5:3]) from the beat, provided the beat is for set VA[13:6] and its
beat number equals VA[5]. In LS3 the load reports granted and hit, with the fill's way, state S and no fill
race, when its LS2 physical tag PA[55:12] equals the fill's tag and it had no DTLB miss or exception.
Otherwise it reports that it was not granted and replays normally. A load served from the beat is merged
with STQ and store-buffer bytes, recorded for the ordering checks and counted like any hit. It does not
touch the PLRU state.

This is legal because of three rules that hold elsewhere:

* the L2 sets the same error flag on both beats of a GrantData, and a beat with an error is never
  presented, so a load never takes data from a fill that fails,
* the L2 sends no snoop for a line between its grant and the GrantAck, so the line cannot be taken away
  while its beats are written,
* stores committed to the line are in the store buffer and are forwarded in LS2 like any other load's.

Replacement
~~~~~~~~~~~

The PLRU state of a set is touched by fills and by granted LS3 hits without a fill race (pipe 0 first when
both pipes hit one set), and not by drains or snoops.

The cache proposes a victim one cycle before it can be taken. In every cycle it picks one for the set of
each load pipe's LS3 operation and one for the set of the store buffer's ownership request, from the
set's state in that cycle: the lowest-numbered invalid way that is allowed first, else the tree-PLRU way
with the ways that are pinned by the store buffer, reserved by an MSHR or held by an LR hold-off masked
out. The proposal is registered, and in the next cycle, when the allocator may take it, it is dropped if
its way

* is pinned by the store buffer now,
* is the way that a drain lookup answered as a hit in this cycle or in the cycle before, because that
  line's pin shows only from the cycle after the answer, and the answer in this cycle still reads the
  line as valid,
* has its tag written by a fill in this cycle.

For the store buffer the set is chosen one request ahead. Once the request on the ownership port has
its proposal, or is an Upgrade that needs none, the cache proposes for the set of the line that the
store buffer will show after it. When the store buffer takes requests back to back, each one can then
allocate in the cycle it appears, and a burst of ownership requests keeps one allocation per cycle. A
request that shows without a proposal for its set waits one cycle for it. This happens to a request of
the head engine, and to a request that stays on the port for more than a cycle, which gets its proposal
every other cycle. The proposal belongs to the set and not to the line, so the checks above and the
allocation rules are the same for a proposal made ahead.

The way of the LR reservation is masked while its hold-off runs (``i_resv_hold``, ``i_resv_set``,
``i_resv_way``), and only in the proposal. The LR pins the line until the cycle in which it sets the
reservation, and the hold-off starts in the next cycle, so a proposal that was made before the hold-off
started still saw the pin. A miss whose set has no other allowed way gets MISS_FULL or MISS_RETRY as
below until another way frees up or the hold-off ends.

The way taken by the previous cycle's allocation is kept off by a stricter rule under allocation. If every
way is pinned or reserved, or the proposal was dropped, there is no victim, and the miss is answered with
MISS_FULL or MISS_RETRY as described under allocation.

A way that a fill wrote in the last 16 cycles is not taken as a victim. When the chosen victim is such a
way, nothing is allocated in that cycle. A load miss gets MISS_RETRY, because the wait ends with time
and not with a wake, and the store buffer's request is held. The rule gives the loads that waited for a
fill time to replay and hit before their line can be evicted again.

Eviction
~~~~~~~~

The victim is evicted in the cycle c of the allocation. Its state flops are cleared at the end of c, so
lookups from then on miss. A dirty victim has taken a write-back buffer entry, and allocation waits while
no entry is free, so a grant never waits for buffer space. The read engine reads victims one line at a
time, in allocation order, from c+1. The line-left event of the victim, and for a dirty victim its data
and tag, come out in c+3, or in c+4 if a fill beat to the same way splits the read. In between, the line
is already invalid in the cache while other units may still hold it (``specification.rst``, open
points). The way stays reserved by its MSHR until the fill completes.

Snoops
------

A snoop carries the colour under which the L2 believes the L1 holds the line, so it is looked up directly in
set {colour, PA[11:6]} on the write-side tag copy. The cache takes a snoop only when no other snoop is in
flight, no dirty eviction of the same set has yet to deliver its data and tag to the write-back buffer, and
no last fill beat uses the tag ports in that cycle. If the snoop is taken in cycle s, its state is sampled
in s and compared in s+1, and the state changes at the end of s+1:

* SnpShared turns M or E into S,
* SnpInvalid turns any state into I.

Neither touches the store buffer. Its bytes for the line stay, and its drain asks for ownership again.

The response reports the state found, at s+4 or later. It carries the line's two beats only if the line
was in M, read by the read engine. A SnpInvalid that found the line raises its line-left event together
with the response. A snoop to an absent line is answered as a miss with state I.

A drain write to the snooped set is refused in the cycle the snoop is taken and in its compare cycle.

No victim is taken from a set from the cycle its snoop is checked against the write-back buffer until the
cache has answered, so a line is never evicted in the cycle the cache takes its snoop. A line evicted in
the cycle its snoop arrives from the link leaves a write-back entry still waiting for its tag, and the
snoop waits for the tag and is answered from that entry.

Line-left events
----------------

Every snoop invalidation and every eviction raises one line-left event, at most one per cycle, naming the
line address, set and way. The event always comes at least two cycles after the last cycle in which the
line was valid, so every load that hit the line has reached LS3 first. It is used by:

* the LDQ, for the exposed-load check (``spec_ordering.rst``),
* the store buffer, whose pinned line or S way may have gone,
* the LR reservation, which a snoop or eviction of its line clears.

The event can come many cycles after the line became invalid, because a snoop waits for the line engine
and an eviction waits in the eviction queue. The cache therefore also raises ``o_line_leave_pending``
from the compare cycle of every snoop, and from the cycle after every eviction's allocation, until that
snoop or eviction has been through the line engine and its event, if any, has been raised. The LDQ uses
it to keep the loads that a leaving line may expose (``spec_ordering.rst``).

The value table does not wait for this event. It invalidates on the snoop's acceptance and on the
allocation's eviction, which come no later than the state change (``spec_predictor.rst``).

MSHRs
-----

An MSHR holds one line address and colour, its request type (ReadShared, ReadUnique or Upgrade) and its
reserved way. Up to 8 loads can merge into it. The store buffer's ownership wait and a prefetch also wait
on it but do not count against that limit.

gl_mshr has two parameters for the reduced layout of ``make pnr``, ``MSHRS`` (2 to 16) and ``WBB_ENTRIES``
(1 to 8), which default to the full counts. The entries above them have no flops, look free and idle to
every search and are never handed out by the allocator, so the ports keep their full widths. No test
simulates gl_mshr below the full counts.

Allocation
~~~~~~~~~~

A load miss is decided one stage after LS3. In LS3 each pipe's line and colour are compared with every
MSHR and every write-back entry, and the result is registered together with the miss and the cache's
victim proposal. In LS4 a single allocator decides for both pipes and the store buffer's ownership
request from these registers, with at most one new MSHR per cycle. Every request of the cycle is compared
by line with every other and with the allocation of the previous cycle, which the LS3 compare did not
see, so two loads to one missing line always share one MSHR, whether they miss in the same cycle or in
neighbouring ones, and a load miss to the line of an ownership request taken in the same cycle joins it.
The allocation slot goes to the ownership request first, then to demand misses (pipe 0 before pipe 1),
then to prefetches. A request to another line than the winner's gets MISS_RETRY. Each pipe's outcome is
presented at gl_mshr's outputs in LS4 with a valid flag, also for a prefetch, and an MSHR id handed out
always has its fill still to come:

For example, pipe 0 misses line X and pipe 1 misses line Y of the same set in cycle t (LS3). Both get
the same victim proposal, because both read the same set state. In t+1 pipe 0 allocates X into that way
and pipe 1 gets MISS_RETRY. Its replay reaches LS4 no earlier than t+6, when the cache proposes a way from
a state that shows the reservation of X.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Result
     - When
     - Load waits for
   * - MISS_MERGE
     - An MSHR that has not yet taken its first fill beat holds the same line and colour and fewer than
       8 merged loads. This includes a line that another request allocates in this cycle or that was
       allocated in the previous cycle.
     - The fill of that MSHR id (WAIT_FILL).
   * - MISS_ALLOC
     - A new MSHR was allocated for the miss.
     - The fill of that MSHR id (WAIT_FILL).
   * - MISS_LINE_BUSY
     - The line is held by an MSHR under another colour, or by one with 8 merged loads. When both pipes
       would merge into an MSHR with 7, pipe 0 merges and pipe 1 gets this result.
     - The fill of that MSHR id (WAIT_LINE_BUSY).
   * - MISS_FULL
     - The line is in the write-back buffer, the line is claimed by an ownership request, no MSHR is
       free, there is no victim, or the victim is dirty and no write-back entry is free. It is given
       only while some MSHR or write-back entry is busy or a claim stands.
     - The miss wake (WAIT_MSHR_FULL).
   * - MISS_RETRY
     - Any of the cases below.
     - The next cycle (WAIT_REPLAY).

A miss gets MISS_RETRY when:

* it lost the allocation slot,
* the victim chosen for it was filled in the last 16 cycles,
* an allocation in its set (an eviction or an Upgrade's reservation) happened in the previous cycle,
* a snoop to its set is being resolved,
* the MSHR it matched in LS3 has taken its first fill beat or has been freed, so that no load joins an
  MSHR whose waiters may already have been woken,
* the line is held by an MSHR under another colour that has taken its first fill beat,
* a write-back entry in its set still waits for its tag,
* no victim way is allowed because every way of the set is pinned or reserved and no MSHR or write-back
  entry is busy.

Because MISS_FULL is given only while an MSHR or write-back entry is busy or a claim stands, a later miss
wake is certain and a load never waits for a wake that cannot come. An MSHR raises the miss wake when it
takes its last beat and is free two cycles later, so an MSHR still busy at the park took its last beat in
the park cycle, in one of the two cycles before, which the LDQ counts as seen, or not yet. A miss to a line
in the write-back buffer waits in this way for the WriteBackAck, and a miss to a claimed line for the
cycle after the claim drops, in which the allocator raises the miss wake. Two misses to one line under different colours never merge. The second waits for the
first fill and then misses again, and the L2 snoops out the first copy before it grants the second.

A prefetch miss never merges. It allocates only while fewer than four MSHRs are busy, only if it wins
the allocation slot and only if its line is not claimed, and otherwise it is answered with MISS_FULL and
dropped.

The store buffer's request is accepted with an MSHR id (``o_own_ready``, ``o_own_mshr_id``). Like a load
miss, it is compared in the cycle before it is decided, and the allocator decides from registers. Besides
the request on the port, the store buffer shows the line that it will put on the port once that request is
taken (``o_own_next_valid`` and the line, colour, Upgrade flag and way). In every cycle the allocator
compares both with every MSHR, every write-back entry, the line-event history and the LS3 and LS4 lines,
and registers the one that the port will show in the next cycle: the request on the port if it is not
taken now, else the next line. In the next cycle it corrects the registered match for the allocation
made in between, as it does for loads. The store buffer raises ``o_own_held`` while the request on the
port is the registered one, and the allocator decides only then, so it never acts on a copy of a request
that was withdrawn or replaced.

Every store-buffer line is shown as the next line in the cycle before it reaches the port, so it is
compared then and can be taken in its first cycle on the port, and back-to-back requests are still taken
one per cycle. The head engine shows no next line, so its request is decided from its second cycle on the
port. That is the one cycle that registering the request adds. For example, the head engine shows a
ReadUnique for line X in cycle c, and its victim is proposed for X's set in c. The allocator compares X in
c and decides it in c+1, and a load miss to X whose LS4 is c+1 joins the new MSHR. The register keeps the
store buffer's pick of the oldest line and its 16-to-1 line select off the path through the allocator
into the LDQ.

A ReadUnique takes a victim like a load miss. An Upgrade takes no victim and reserves the way that holds the line in S.
If any MSHR already holds the same line, under any colour and for any request, the store buffer waits on
that MSHR, no request is sent, and the requester claims the line (Ownership claims, below). A request for a line in the write-back buffer is held until the
WriteBackAck, and a ReadUnique is also held in the cases in which a load miss would retry for its set (an
eviction in the previous cycle, a snoop being resolved).

The store buffer may have looked its line up long before it presents the request, so the lookup can be
stale. The allocator keeps a history of the last 16 line events (tag writes, including the state change
of a granted Upgrade, and lines lost to snoops) and of the last 16 (set, way) pairs taken as victims. An
event pushed out of a full history sets a spill bit for its set instead, and the next request to that set
counts as stale (for the victim history, the next Upgrade). A request that is presented but not yet
accepted stays marked stale once an event has hit it. A request is stale when:

* its line was installed or lost to a snoop since the lookup, or its MSHR is completing,
* for an Upgrade, the S way it names was taken as a victim or is reserved by another MSHR.

An MSHR is completing from the cycle in which it takes its last fill beat until it is freed. The
allocator compares a request with the MSHRs one cycle before it decides it. With the last beat taken in
cycle f, a request compared in f is decided in f+1 while the MSHR is done but still valid, and is stale.
One compared earlier waits on the MSHR and sees its ``fill_done``, which comes after the decision. So no
request waits on a fill that has already gone (``own_at_last_beat`` in the cache-cluster bench, at f-2 to
f+2).

A stale request is accepted with MSHR id 0 without sending anything to the L2, and a fill of id 0
without error follows, so the store buffer looks the line up again. The fill of a real MSHR 0 can arrive
first and ends the wait just as well, but its error is not the request's (``spec_store.rst``, Ownership
errors). Only one stale request is outstanding at a time. Loads and a prefetch waiting on MSHR 0 wake on
that fill too. They replay, and a load whose line is still missing waits again.

The load-pipe model checks a simpler form of this rule, that the drain's pin holds from the cycle of its
lookup (``protocol_models.rst``, rule 22). The RTL meets the same case in two parts: a drain lookup hit
also needs the line valid two cycles after the lookup (``spec_store.rst``), and the history above catches
every later change. The model does not check the history.

Ownership claims
~~~~~~~~~~~~~~~~

One physical page can be mapped under several colours, and the L1 holds a line under one colour at a
time. An ownership request that waits on a load's ReadShared MSHR looks its line up again after that
fill, under its own colour. When the fill came under another colour, that lookup misses, and a younger
load of the line under a third colour may have taken a new MSHR by then, so the request waits again.
Loads that keep coming under two other colours would hold the request off for as long as they come.
Behind an atomic at the ROB head they never stop, because the exposed-load check flushes them each time
the line moves and they miss again.

To bound this, a waiting requester claims its line. The allocator keeps one claim, a valid flag and a
line address. A request of the store buffer or of the head engine makes the claim when it is accepted
with a wait on another MSHR of its line, or as stale, and no live claim stands. The allocator says so on
``o_own_claimed`` beside ``o_own_ready``, and every later acceptance of a request for the claimed line
keeps the claim. While the claim stands, a load or prefetch miss to the claimed line that would need a
new MSHR gets none, under any colour. A load gets MISS_FULL and a prefetch is dropped. A miss that finds
an MSHR for the line merges or waits on it as before, and a load under a colour in which the line is
cached hits.

The requester keeps the claim while it still needs the line:

* a store-buffer line until it is freed, after its last write or an ownership error,
* the head engine until its access completes, or until a flush cancels the access.

The store buffer reports a live claimant on ``o_own_claim_live``, an OR of flops. In the first cycle in
which it is low, the allocator drops the claim, and in the next cycle it raises the miss wake for the
misses that the claim turned away. A request that waited while another line held the claim makes its own
claim at its next wait once the first has dropped.

The allocator gives a line at most one MSHR, so a claim made on a wait names the only MSHR of its line,
and no load or prefetch adds another until the claim drops. After that fill the
requester looks the line up under its own colour. If the fill brought the line under that colour, the
lookup hits, and a line found in S asks for an Upgrade. Otherwise the requester asks again and takes its
own MSHR as soon as an MSHR, a victim and any write-back of the line allow. That request can still be
answered stale, once for the line events recorded before the claim, and again only when events of other
lines overflow the 16-entry history or a snoop from the L2 takes the line. So the requester waits for at
most one fill of another request of its line, and no load or prefetch of the LSU can hold it off beyond
that.

The claim cannot deadlock. It turns away only misses that need a new MSHR, so the MSHR that the
requester waits on, and the loads that merge into it or wait on it, go on as before. It holds no MSHR or
way. While every MSHR is busy the requester waits for one to free like any request, and its request
comes first in the allocation slot. The store buffer and the head engine never wait for a load, and a
load turned away by the claim is younger than the atomic, or waits behind a store-buffer line that drains
without it. Reset clears the claim and every claimant flag.

For example, an ``amoadd.d`` at the ROB head asks for line L under colour 3, while younger loads read L
under colours 1 and 2. The AMO's request finds the ReadShared MSHR of the colour-1 load, waits on it and
claims L. The colour-2 load misses and gets MISS_FULL. After the colour-1 fill the AMO looks L up under
colour 3 and misses, its ReadUnique takes an MSHR, and the L2 snoops out the colour-1 copy before the
grant. When the AMO completes the claim drops, the colour-2 load replays and its ReadShared goes out.

Requests
~~~~~~~~

A new MSHR sends its request on the request channel with the line address and colour: ReadShared for loads
and prefetches, ReadUnique for the store buffer when the line is absent, and Upgrade when the line is
present in S. An MSHR with a dirty victim sends its request only after the victim's data and tag have
reached the write-back buffer.

An MSHR also holds its request while any write-back entry of its line waits for its WriteBackAck,
including an entry made after the MSHR when another miss evicts the line from under another colour.
Each MSHR keeps one wait bit per write-back entry, set in the cycle after the later of the two is made
(on PA[11:6] alone until the entry's tag has arrived) and cleared by that entry's WriteBackAck.

Fill sequencing
~~~~~~~~~~~~~~~

The two GrantData beats arrive one per message, possibly with gaps, beat 0 first. Each beat is presented to
the cache from a register, one beat per cycle, at top bank priority, so a fill is never stalled. The last
beat also writes the tag into all three copies, sets the state flops to the granted state (S, E or M) and
updates the PLRU state. One cycle ahead of each beat the MSHRs announce it (``o_fill_next`` with its MSHR
id, beat number, last flag and whether it carries data). From this notice the bank arbiter reserves the
beat's banks, and for a last beat with data the tag ports, from a flop, the load pipes close core issue in
the cycle of a last beat with data, and the LDQ sends the loads waiting for the beat to meet it. The
load-pipe model relies on the same advance notice (``protocol_models.rst``, rule 18).

A Grant answers an Upgrade without data. It is presented as a last beat that writes no bank and no tag,
does not hold back loads, raises no fill race, and sets the state and PLRU of the reserved way. If a snoop
took the S copy while the Upgrade was outstanding, the MSHR marks the Upgrade as lost, the L2 must answer
with GrantData, and the line is filled into the reserved way like a ReadUnique. The MSHR takes GrantData
for any Upgrade, also one it has not marked as lost, because a snoop that invalidates the S copy in the
cycle the Upgrade's MSHR is allocated is not seen by that MSHR.

The timeline of a beat that arrives on the link in cycle a:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - a
     - The response arrives and is registered by gl_l2if. The MSHRs decode its header in the same cycle.
   * - a+1
     - The MSHR takes the beat and announces it on ``o_fill_next``, from flops.
   * - f = a+2
     - The beat is written into its banks from a register. For the last beat the tags and state are
       written at the end of f.
   * - f+1
     - After the last beat, ``fill_done`` with the MSHR id, and every waiter on that id wakes. The
       GrantAck may go out. The MSHR is freed at the end of the cycle.
   * - f+2
     - The MSHR can be allocated again.

For the last beat the miss wake is raised in a+1, so that loads refused an MSHR replay into LS4 at f+5,
soon after the MSHR is free (``spec_pipeline.rst``). A write-back entry raises the miss wake in the cycle
after its WriteBackAck.

The notice drives the LDQ's replay pick and the bank arbiter in a+1, so it must leave a flop. We therefore
decode the response in cycle a, as gl_l2if registers it, against the MSHR state of a+1. The one change in
that state that a legal response can meet is a beat taken in cycle a for the same MSHR, and that beat is
forwarded into the decode: beat 0 makes the MSHR's phase FILL and carries its error flag, a last beat
makes it DONE, so a third beat is an unexpected message. An Upgrade marked lost in cycle a counts as lost.
Every other state change (allocation, request sent, free) cannot meet a legal response to the same MSHR in
that cycle, and a response that meets one is reported as unexpected. In simulation an assertion in
gl_mshr checks every decode against the state the response meets in a+1.

Fill errors
~~~~~~~~~~~

A beat with its error flag set is not written, and with an error on either beat no tag is written.
``fill_done`` carries the error, the way's reservation is released (the evicted way stays invalid), and
the GrantAck is still sent. Loads waiting on that id complete with a load access fault. A request of the
drain logs an imprecise error, and one of the head engine does so only if no atomic takes the error
(``spec_store.rst``). An Upgrade that fails leaves the line in S. A prefetch waiting on the MSHR is
dropped.

Write-back buffer
-----------------

The write-back buffer has 8 entries. An entry is taken when a dirty victim is chosen at allocation and
filled from the victim read. It sends a WriteBack request and then its two data beats on the data channel,
and it is freed by the WriteBackAck, which also pulses the miss wake.

A snoop that finds its line in the write-back buffer is answered with the entry's data (two beats) and
state I, because the line has left the cache. The entry stays until its WriteBackAck, which the L2 sends
for the later WriteBack even when it drops the data. A miss to a line in the write-back buffer gets
MISS_FULL and waits for that WriteBackAck, because MISS_LINE_BUSY always names an MSHR id.

An entry no longer counts as a copy of its line once a snoop has taken its data or a fill has installed the
line again, under any colour. Later snoops of that line skip the entry, because the L2 or the cache then
holds a newer copy. For example, a line evicted from colour 1 answers the L2's colour snoop from its entry,
and is then granted under colour 2, stored to and evicted into a second entry, all before the first
entry's WriteBackAck. The next snoop must be answered from the second entry, with the store, and never from
the first one. At most one entry of a line answers snoops at any time. The message model meets the same
case by another rule, under which a dirty line is never taken as a victim while an MSHR for it is
outstanding under another colour (``protocol_models.rst``, rule 14). The RTL follows the rule of this
paragraph instead, which the model does not check.

Snoop handling
--------------

Snoops are taken one at a time, in arrival order, from the snoop buffer of gl_l2if. Each is checked
against the write-back buffer and otherwise looked up in the cache, and the answer goes out on the data
channel ahead of any write-back beat. A snoop waits while a write-back entry in its set has no tag yet,
and no victim is taken from the snooped set until the cache has answered. Snoops never wait behind
requests. The other delays are the LR hold-off and the head hold of an atomic on its line
(``spec_ordering.rst``) and the drain hold of a store-buffer line (``spec_store.rst``).
