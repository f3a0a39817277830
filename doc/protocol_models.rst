Protocol models
===============

We model-check the L1/L2 message protocol and the load pipeline with Rumur before their RTL is written.
There are two models in ``model/``. ``gl_l1l2_protocol.m`` works at the level of messages and checks
ownership, data, order and deadlock across the four link channels. ``gl_load_pipe.m`` works cycle by cycle
and checks how the two load pipes, the MSHR allocator, fills, snoops and the store-buffer drain read and
write the cache state. ``make model`` runs both through ``model/run.sh``, outside CI. The script lets
Rumur generate C, compiles it with ``cc -O2 -mcx16``, runs every configuration on two threads and fails on
any error, any unhit cover point that the configuration does not list, or a run over five minutes.

Writing the models forced a number of decisions, which the RTL and the L2 testbench model must follow.
They are given as rules under Rules for the specification, and many of them came from a counterexample of
a model.

Message model
-------------

The model holds one L1 with its cache frames, MSHRs, one write-back entry, a one-line store buffer, one
value-table (VT) entry and one value prefetch, and one L2 with a directory and a second hart. Data is
tracked as freshness. Every write to a line (a drain write, an AMO or SC, a write of the second hart)
marks every other copy of that line stale, wherever it is: in a frame, the VT, the prefetch, the
write-back entry, a message on a channel or the L2 itself. A stale copy never becomes fresh again, so any
stale copy that is used is data older than the last store or snoop to that address.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Frames
     - Fully associative, each holding a line and colour in I, S, E or M. A frame holding the missing line
       under another colour is never its victim, because in the cache it sits in another set.
   * - MSHRs
     - ReadShared for a load or prefetch miss, ReadUnique or Upgrade for the store buffer. The victim is
       chosen and evicted at allocation, and a dirty victim takes the write-back entry then. Loads and
       the prefetch merge only under the same colour.
   * - Store buffer
     - One line. A committed store updates a matching VT entry and marks a prefetch in flight. The drain
       writes under E or M, else waits behind any MSHR on its line or asks for Upgrade or ReadUnique. The
       line is pinned from its first lookup to its write.
   * - AMO or SC
     - Writes a line held in E or M while the store buffer is empty, and updates a matching VT entry.
   * - Prefetch and VT
     - A prefetch reads a hit, or allocates an MSHR and reads the line again after the fill. It is dropped
       if the store buffer holds its line. Its return fills the VT unless a snoop, eviction, committed
       store, AMO or SC touched the line since the read.
   * - Channels
     - Request, response, snoop, write-back data and snoop response, each a FIFO with ``CREDITS``
       buffers. Snoop responses have their own buffers, as the data channel's reserved pool.
   * - L2
     - One tracker per line, a directory of the L1 state and colour, and its own memory copy. It snoops
       out another colour before a grant, and it sends no snoop for a line between the grant and the
       GrantAck.
   * - Second hart
     - Takes a line shared (SnpShared if the L1 owns it) and keeps it until it lets go, or takes it
       unique (SnpInvalid), writes it at once and lets go.
   * - Errors
     - Any Grant, GrantData or NC response may carry the error flag.

Each configuration changes only constants at the top of the model.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Configuration
     - Size
     - Left out
   * - protocol_lines
     - 1 credit per channel, 2 lines, 1 colour, 2 frames, 2 MSHRs
     - Uncached accesses
   * - protocol_credits2
     - As protocol_lines with 2 credits per channel
     - Uncached accesses, the value prefetch and VT entry
   * - protocol_credits2_prefetch
     - As protocol_credits2 with the value prefetch and VT entry, without committed stores
     - Uncached accesses, the store buffer and its drain
   * - protocol_alias
     - 1 credit, 2 lines, 2 colours
     - Uncached accesses, error responses, the value prefetch and VT entry
   * - protocol_alias_prefetch
     - As protocol_alias with the value prefetch and VT entry, without committed stores
     - Uncached accesses, error responses, the store buffer and its drain
   * - protocol_uncached
     - As protocol_lines with one ReadNC or WriteNC at a time
     - Error responses, the value prefetch and VT entry

Two lines with two colours and errors together ran past five minutes, and so did uncached accesses with
errors, so both configurations leave errors out. The value prefetch multiplies the states more than any
other part. With it, protocol_credits2 ran past five minutes on the loaded machine, and so did
protocol_alias and protocol_uncached even without errors. So ``PREFETCH`` is off in all three.
protocol_credits2_prefetch and protocol_alias_prefetch put the prefetch back with ``STORES`` off, where
the AMO and the second hart are the only writers. Each pair leaves out a committed store racing a
prefetch, at two credits or under two colours. protocol_lines checks that race with one credit and one
colour. A colour cannot change it, because a committed store poisons the prefetch and updates the VT
entry by line alone, and the race itself sends no message. An uncached access touches no line and meets
the cache traffic only on the request and response channels, where the loads' ReadShared requests do what
the prefetch's would.

The model also leaves out the ways and sets of the real cache, more than one store-buffer line, write-back
entry, prefetch or VT entry, the byte masks of stores (a store writes its whole line), LR/SC
reservations, the ownership request of an AMO (an AMO only runs on a line already held in E or M), the
error flag of WriteBackAck and NC responses beyond their delivery, and reset.

The properties are:

* ownership: a line is in at most one frame, a frame in E or M means the second hart has no copy, and
  the second hart never writes while the L1 holds the line,
* data: no frame, VT entry, load result, drain write, grant or second-hart read uses stale data, and the
  VT entry is valid only while its line is in a frame and holds the store buffer's bytes exactly when the
  store buffer holds that line,
* order: the L2 memory is only ever replaced by fresh data (a WriteBack or snoop response never
  overwrites a newer write), and the write-back entry is the only L1 copy of its line,
* deadlock: Rumur's stuck-state check, and the liveness property that from every reachable state all
  outstanding work (MSHRs, write-back, store buffer, prefetch, NC access, channels, L2 trackers) can
  finish.

A message that its receiver's state does not expect stops the run with an error. Cover points show that
each race is reached, for example a snoop that takes the S copy of an Upgrade, a snoop answered from the
write-back buffer, a WriteBack dropped by the L2 and a GrantAck waiting for the request credit.

Load-pipe model
---------------

The load-pipe model is a single clock rule with the environment's inputs latched between clocks. Every
flop is read at the start of a cycle and written at its end. It holds one set of two ways with three
lines, two doublewords per line in two banks, two MSHRs, two load pipes with stages LS0 to LS4, a small
LDQ, a one-line store buffer with its drain, one write-back entry, one snoop buffer and an LR
reservation with its hold-off. Data is tracked per doubleword as in the message model, together with the
line it belongs to, so a load that reads another line's data is caught as well as a stale one.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work in the model
   * - LS0
     - Replays first (pipe 0, then pipe 1), then new issue. A load gets its bank and its pipe's tag copy
       for the next cycle unless a fill beat written then uses that bank, or the last beat uses the tag
       copies. A loser parks ready for replay.
   * - LS1
     - Reads the tag of every way and the data of every matching way.
   * - LS2
     - Hit is the per-way tag match ANDed with the valid flops of this cycle. Matches the store buffer's
       pending doublewords (forwarding).
   * - LS3
     - Completes a hit or forwarded load and checks its data. A load whose line had its tags written
       since its LS1 replays. A miss is matched against every MSHR and gets a victim proposal from the
       state of this cycle, and goes on to LS4.
   * - LS4
     - A miss merges into the MSHR matched in LS3 if that MSHR has taken no beat yet (else it replays),
       into the previous cycle's allocation or the other pipe's allocation, waits for a WriteBackAck if
       its line is in the write-back buffer, or allocates with its proposed victim if that way is still
       allowed in this cycle (else it replays).

Fill beats arrive one cycle before they are written, beat 0 writes doubleword 0 and the last beat writes
doubleword 1, the tags and the granted state. The MSHR wakes its waiters and is freed in the next cycle.
Loads waiting for an MSHR or a victim wake when the last beat is announced.
Snoops use the write-side tag copy in any cycle without a tag write, and the second hart then writes some
bytes of each doubleword, which makes every L1 copy stale while the L2 still lacks any store of the L1
it never got. The allocator makes at most one allocation per cycle, for pipe 0, then pipe 1, then the
store buffer. The store buffer's ReadUnique takes its victim in the cycle of its request, not from a
proposal of the cycle before as in the RTL, and the model compares the request in the cycle it decides
it, while the RTL compares it one cycle earlier into a register. The drain writes one doubleword per cycle into a bank that no fill and no load uses, and a
line that has waited ``AGE_LIMIT`` cycles (2) takes its banks ahead of loads.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Configuration
     - Size
     - Left out
   * - pipe_loads
     - 3 lines, 2 loads
     - Stores
   * - pipe_drain
     - 3 lines, 1 load, stores
     - A second load, snoops
   * - pipe_snoop
     - 2 lines, 1 load, stores, snoops
     - A second load, a third line
   * - pipe_poll
     - 2 lines, stores, both pipes polling every cycle on the banks the drain needs
     - Tracked loads
   * - pipe_lr
     - 2 lines, 1 load, an LR spin loop on one line
     - Stores

Two loads with stores did not finish in five minutes, even at two lines. One load with stores and snoops
at three lines ran past five minutes on the loaded machine as well. A snoop can take any line at any
point of a miss or a drain, so the snoops multiply the states most. That configuration is therefore split
in two. pipe_drain keeps three lines and has no snoops (``SNOOPS`` off), and pipe_snoop keeps the snoops
at two lines. The races of the drain with the allocator (the pin, the LS4 victim check, the write-back
wake) are checked in pipe_drain, and a snoop that takes the line of a drain write or the S copy of an
Upgrade in pipe_snoop. What the pair leaves out is a snoop in a set that holds three different lines at
once in its two ways and the write-back entry. The model leaves out colours, more sets
and ways, tree-PLRU (the lowest allowed way is the victim), value prefetches, the STQ, partial doublewords
(read-modify-write), the victim and snoop read engine and its bank use, SC, error responses, MSHR merge
limits and reset. For LS4 it also leaves out flushes (a squashed load's dropped outcome), the fill-beat
notice and loads served from the fill beat, the ownership request's own victim proposal, the write-back
buffer entries whose tag is not yet known, and the 16-cycle rule for freshly filled ways. Polling loads
in pipe_poll only take banks and are not checked. The store, the pin and the ownership request
stay as they were before LS4, so pipe_drain and pipe_snoop have one load each, and the rules that need two
loads in LS4 (the other pipe's allocation, a victim taken by the previous cycle's allocation) are checked
only in pipe_loads, without stores.

The model also leaves out the head hold of atomics and the drain hold of a store-buffer line
(``spec_store.rst``), so it does not check that a committed store drains while the second hart keeps
snooping its line, nor that the hold cannot block a fill or a write-back. Its snoops reach the tags
whenever no fill writes them and no LR hold-off applies. Rumur's liveness check would not catch the
livelock that the drain hold removes anyway, because it only asks whether the drain can still finish, and
a run of snoops that happen to come late always lets it. That progress is tested in ``lit_sb_tight`` and
argued in ``spec_store.rst``.

The properties are:

* ownership: no two valid ways hold one line, and no MSHR is allocated for a way that another MSHR fills,
* data: no load completes with data of another line, or with data that was already stale when it read
  the bank (a store or snoop after that read is legal and left to the LDQ's ordering rules),
* no lost wakeup: a load parked on a fill names a busy MSHR, a load parked on a write-back finds the
  write-back entry busy, a load parked for resources finds something busy that will wake it, and the
  store buffer waits only on a busy MSHR,
* progress: from every state each LDQ entry can complete, the store buffer can drain and a waiting snoop
  can be served.

Rumur's liveness means "can still happen", so a later unrelated event can rescue a load that missed its
wake (a reused MSHR id wakes it). That is why lost wakeups are checked as invariants. In pipe_poll and
pipe_lr the environment is forced (polling loads or an LR every cycle), so there the progress checks
hold against that adversary.

Results
-------

The table gives the last ``make model`` run, with two threads per configuration. The machine ran other
builds and simulations all the while, at a load average of 11 to 20 on eight cores (``uptime``, read every
30 s during the run), and ``model/run.sh --counterexamples`` ran beside it. Every configuration passed
inside its five minutes, the longest taking 139 s, and the whole run took 908 s. protocol_lines and
pipe_loads were not cut and are the two closest to half the limit.

Before the cuts, ``make model`` at a load of about 20 ran protocol_alias, protocol_uncached and
pipe_drain past five minutes, and protocol_credits2 passed in one run and ran past five minutes in the
next. Besides the splits given with each model, the load-pipe model drops the data of a way when it is
evicted, because no load can hit the way before its fill writes it again. That shrinks pipe_drain, whose
dirty victims leave many versions of that data behind, while pipe_loads, which has no dirty lines, grows
by a few per cent (1,055,430 states in the ``make model`` run before the cuts). The model keeps the data
of a snooped way, so that a drain write that misses a snoop still shows up as a stale load.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Configuration
     - States
     - Time (s)
     - Result
   * - protocol_lines
     - 873,385
     - 139
     - pass
   * - protocol_credits2
     - 222,057
     - 17
     - pass
   * - protocol_credits2_prefetch
     - 302,431
     - 21
     - pass
   * - protocol_alias
     - 357,481
     - 28
     - pass
   * - protocol_alias_prefetch
     - 481,012
     - 34
     - pass
   * - protocol_uncached
     - 455,306
     - 18
     - pass
   * - pipe_loads
     - 1,102,374
     - 113
     - pass
   * - pipe_drain
     - 431,449
     - 29
     - pass
   * - pipe_snoop
     - 762,070
     - 40
     - pass
   * - pipe_poll
     - 4,087
     - 0
     - pass
   * - pipe_lr
     - 17,263
     - 2
     - pass

A pass means no invariant, assertion, unexpected message, stuck state or liveness property failed, and
every cover point was hit except those that the configuration cannot reach and lists in ``run.sh`` (for
example the error covers where errors are left out).

Rules for the specification
---------------------------

These are the decisions we had to make to write the models. The RTL and the L2 testbench model must
follow them.

Link and L2:

#. Every message, including each GrantData beat and each WriteBack beat, takes one credit. Channels are in
   order.
#. The L2 serves one request per line at a time. A read request whose line is busy stays at the head of
   the request channel until the line is free.
#. The L1 sends a waiting GrantAck ahead of every other request (counterexample grant_ack_first).
#. The L1 sends a GrantAck for every Grant and GrantData, with or without the error flag.
#. The L2 sends no snoop for a line from its Grant or first GrantData beat until the GrantAck
   (no_snoop_before_grant_ack), and it takes no read for a line while a snoop of that line is out.
#. The L2 answers ReadShared with E when no other agent holds the line and with S otherwise, and
   ReadUnique and Upgrade with M. The L1 installs the granted state as given.
#. The L2 answers an Upgrade with a Grant without data only while its directory shows the L1 holding the
   line in S under the Upgrade's colour, and with GrantData otherwise (upgrade_answered_by_directory). The
   L1 must take GrantData for any Upgrade, because a snoop that invalidates the S copy in the cycle its
   Upgrade MSHR is allocated is not seen by that MSHR. A Grant for an Upgrade whose copy the L1 knows it
   lost is a protocol error.
#. The L2 takes WriteBack beats only after their WriteBack request. When the last beat arrives it keeps
   the data only if its directory still shows the L1 as owner (E or M) under the WriteBack's colour, and
   it sends WriteBackAck in every case (write_back_kept_only_for_owner). A WriteBackAck therefore means
   only that the entry may be freed, not that its data was written.
#. A WriteBack that reaches the L2 while the L2's snoop of that line is still out is kept, because the
   directory still shows the L1 as owner. Dropping it loses the line if the WriteBackAck overtakes the
   snoop and the snoop then finds nothing (write_back_kept_while_snooped).
#. A snoop response carries the state the cache held under the snooped colour (I when absent). It
   carries data when that state was M or when the write-back buffer holds the line, which it reports as I
   with data. The write-back entry stays until its WriteBackAck. A snoop of a line that the L1 dropped
   silently is answered as a miss, and a request for a line that the directory already shows the L1
   holding under the same colour is granted without a snoop.
#. SnpShared turns M into S with data and E into S without. SnpInvalid turns any state into I. Neither
   touches the store buffer, whose bytes stay and whose drain asks for ownership again.
#. The L2 has no more snoops out than it has snoop-response buffers, and those buffers are not shared with
   write-back beats.

L1 cache and misses:

13. A miss to a line in the write-back buffer waits for its WriteBackAck (miss_waits_for_write_back).
14. A dirty line is never chosen as a victim while an MSHR for the same line is outstanding under another
    colour (alias_dirty_victim_held). The L2 will snoop that copy out, and as a write-back entry it could
    answer a later snoop, after the line came back under the new colour, with old data. With this rule
    and rule 13 the write-back buffer never holds a line that a frame or an MSHR holds.
15. An error on a ReadShared leaves the line uninstalled and the directory unchanged. Waiting loads
    complete with an access fault and a waiting prefetch is dropped.
16. An error on a ReadUnique or Upgrade of the store buffer discards that line's bytes, releases the pin,
    invalidates the VT entries of the line and logs the error, so the store buffer empties
    (ownership_error_clears_value_entry, ownership_error_frees_store_buffer). An Upgrade that fails keeps
    its S copy.
17. A prefetch that reads the cache while the store buffer holds bytes of its doubleword is dropped
    (prefetch_checks_store_buffer). A snoop invalidation, an eviction, a committed store, an AMO or an SC
    to the doubleword between the prefetch's read and its return drops the return
    (prefetch_dropped_after_snoop, prefetch_dropped_after_store). A SnpShared changes no data and drops
    nothing.

Load pipes and drain:

18. Fill beats are known one cycle before they are written, so LS0 keeps loads off the beat's banks and,
    for the last beat, off the load tag copies.
19. A hit is the tag match of a way from the LS1 read ANDed with that way's valid flop in LS2, per way.
    An invalid way can still hold the tag of the line, so one matched way must not be picked in LS1.
20. A load whose line had its tags written by a fill in its LS1, LS2 or LS3 cycle replays without merging
    or allocating (fill_race_replay). A miss whose MSHR took its first beat before LS4 replays too
    (merge_refused_after_first_beat).
21. The allocator makes one allocation per cycle, in LS4. A miss merges into the MSHR matched in LS3, the
    allocation of the previous cycle (last_allocation_compare) or the other pipe's allocation in the
    same cycle. A miss to another line that loses the slot replays in the next cycle.
22. The drain's pin holds from the cycle of its lookup: a victim chosen in that same cycle must not be the
    way the lookup hits (drain_pin_from_lookup_cycle). A victim proposed in LS3 is checked again in LS4
    against the pins, the reservations and a lookup in the LS4 cycle (victim_recheck_in_ls4).
23. A drain write re-checks the line state in its own cycle and gives way to a snoop that invalidates the
    same line in that cycle. The bytes stay and the drain looks the line up again
    (drain_write_yields_to_snoop).
24. A store-buffer line that has waited a fixed number of cycles takes its banks ahead of loads until it
    has drained (drain_age_priority).
25. An LR on a line that a snoop is waiting for neither starts nor restarts the hold-off
    (lr_holdoff_yields_to_snoop).
26. A load parked for lack of an MSHR, a victim or a write-back entry wakes when a last fill beat is
    announced, a WriteBackAck arrives or the store buffer releases its pin. A load parked on a write-back
    wakes on the WriteBackAck. A load parked on a fill wakes by MSHR id in the cycle the MSHR is freed.
    A miss whose LS3 victim proposal found no way replays instead of parking when nothing is busy any
    more in LS4.
27. A wake is not seen by a load that parks in the same cycle. A miss whose WriteBackAck comes in its LS4
    cycle, or that finds an MSHR past its last beat, replays in the next cycle instead of parking
    (park_sees_same_cycle_wake).

Counterexamples and directed tests
----------------------------------

Each row is a counterexample and the directed test that it calls for. Only two of these tests are in the
test lists under the names given, ``dr15_lookup_victim`` and ``dr16_merge_at_last_beat`` of the
cache-cluster bench (``make unit-dc``). The other names are not in ``dv/tests/tests.list`` or a unit
bench's list, and which listed tests reach their cases has not been checked. "Writing" marks a counterexample the
model reported while we wrote it, before its rule was in. The others are what the model reports when the
rule is taken out. ``model/run.sh --counterexamples`` takes each rule out of a copy of its model (the run
name given with each test), drops the copy's cover points so that nothing hides the failure, and checks that
the copy fails with the message listed for it in ``run.sh``. Before LS4 all 19 such rows failed as
expected, in 633 s in all. Since LS4, taking out rule 20's fill race alone leaves no counterexample
(1,057,278 states explored), because the load that it lets through reaches LS4 after its MSHR took its
beats and is refused there, so ``fill_race_replay`` is no longer run. The RTL keeps both rules. After the
cuts all 20 rows were run again, in batches chosen with ``ONLY`` and beside other runs on the loaded
machine, and each failed with its listed message inside the five-minute limit. The table gives the
configuration each row runs in. The state count of a failing copy varies a little between runs, because
the two threads reach its errors in a different order. drain_write_yields_to_snoop now runs in
pipe_snoop, because pipe_drain has no snoops.

.. list-table::
   :header-rows: 1
   :widths: 40 25 20 15

   * - Run name
     - Configuration
     - States
     - Time (s)
   * - grant_ack_first
     - protocol_lines
     - 950,224
     - 166
   * - miss_waits_for_write_back
     - protocol_lines
     - 48,330
     - 4
   * - write_back_kept_only_for_owner
     - protocol_lines
     - 463,773
     - 30
   * - write_back_kept_while_snooped
     - protocol_lines
     - 392,223
     - 21
   * - upgrade_answered_by_directory
     - protocol_lines
     - 572,030
     - 25
   * - no_snoop_before_grant_ack
     - protocol_lines
     - 19,959
     - 1
   * - ownership_error_clears_value_entry
     - protocol_lines
     - 873,385
     - 61
   * - ownership_error_frees_store_buffer
     - protocol_lines
     - 907,056
     - 118
   * - prefetch_checks_store_buffer
     - protocol_lines
     - 77,373
     - 3
   * - prefetch_dropped_after_snoop
     - protocol_lines
     - 31,022
     - 1
   * - prefetch_dropped_after_store
     - protocol_lines
     - 44,638
     - 2
   * - alias_dirty_victim_held
     - protocol_alias
     - 25,968
     - 2
   * - last_allocation_compare
     - pipe_loads
     - 684,500
     - 98
   * - drain_pin_from_lookup_cycle
     - pipe_drain
     - 428,951
     - 38
   * - victim_recheck_in_ls4
     - pipe_drain
     - 433,105
     - 43
   * - merge_refused_after_first_beat
     - pipe_loads
     - 623,910
     - 74
   * - drain_write_yields_to_snoop
     - pipe_snoop
     - 223,418
     - 10
   * - park_sees_same_cycle_wake
     - pipe_drain
     - 215,497
     - 10
   * - drain_age_priority
     - pipe_poll
     - 220
     - 0
   * - lr_holdoff_yields_to_snoop
     - pipe_lr
     - 18,457
     - 6

.. list-table::
   :header-rows: 1
   :widths: 19 17 29 25 10

   * - Directed test
     - Run name (found)
     - Stimulus
     - Expected outcome
     - Rule
   * - ``l2if_grant_ack_before_request``
     - grant_ack_first (writing)
     - One credit per channel. Line A is filled, a miss to another line takes A's frame as its victim, and a
       load to A misses again before A's GrantAck has gone out.
     - The GrantAck goes out first and both misses complete. Without the rule the new ReadShared holds the
       only request credit while the L2 waits for A's GrantAck, and the link deadlocks.
     - 3
   * - ``l2_no_snoop_before_grant_ack``
     - no_snoop_before_grant_ack
     - The second hart asks for line X right after the L2 sent GrantData for X.
     - The L2 holds the second hart until the GrantAck, and its snoop then finds X in the cache. Without
       the rule the snoop overtakes the GrantData, is answered as a miss, and the L1 installs old data.
     - 5
   * - ``dc_upgrade_snooped_gets_data``
     - upgrade_answered_by_directory
     - The drain sends an Upgrade for line X held in S, and a SnpInvalid for X reaches the L1 first.
     - The S copy is invalidated, the L2 answers with GrantData in M, which fills the pinned way, and the
       drain writes. A Grant here is a protocol error.
     - 7
   * - ``dc_upgrade_snoop_same_cycle``
     - (writing)
     - A SnpInvalid for line X is taken in the cycle the drain's Upgrade MSHR for X is allocated.
     - GrantData fills the way and the drain writes. The load-pipe model first let its L2 answer from the
       MSHR's view, and a Grant then set M on an invalidated way with old data.
     - 7
   * - ``l2_write_back_after_snoop_dropped``
     - write_back_kept_only_for_owner
     - A dirty victim in the write-back buffer answers a SnpInvalid, the second hart writes the line, and
       then the WriteBack beats reach the L2.
     - WriteBackAck, data dropped. A later read returns the second hart's data, not the victim's.
     - 8
   * - ``l2_write_back_during_snoop_kept``
     - write_back_kept_while_snooped
     - The WriteBack of line X reaches the L2 while the L2's snoop of X is out, and the WriteBackAck reaches
       the L1 before the snoop.
     - The L2 keeps the WriteBack data, the snoop is answered as a miss and the second hart reads the L1's
       last data. If the L2 drops the data, the second hart reads stale data.
     - 9
   * - ``dc_miss_to_write_back_line``
     - miss_waits_for_write_back
     - A load misses to a dirty victim still in the write-back buffer.
     - The load waits for the WriteBackAck, then misses and gets the written-back data. Without the rule
       an MSHR and the write-back entry hold the line together, and the grant can overtake the WriteBack.
     - 13
   * - ``dc_alias_dirty_victim_held``
     - alias_dirty_victim_held (writing)
     - Line X in M under colour 1. A load misses X under colour 0, and before the grant a miss to line Y
       under colour 1 needs a victim in X's set.
     - X is not the victim. The L2 snoops X out of colour 1 with its data and grants it under colour 0.
       Without the rule X leaves through the write-back buffer, which answers the alias snoop, and after
       X has come back under colour 0, been written by the second hart and been dropped silently, a later
       snoop is answered from the still busy write-back entry with older data.
     - 14
   * - ``sbuf_ownership_error_clears_vt``
     - ownership_error_clears_value_entry
     - A VT entry holds doubleword D. A store to D commits, and the drain's ReadUnique or Upgrade gets an
       error.
     - The store's bytes are dropped, the VT entry is invalidated and the error is logged. Without the
       rule the VT keeps bytes that memory never got.
     - 16
   * - ``sbuf_ownership_error_drains``
     - ownership_error_frees_store_buffer
     - As above.
     - The store-buffer line is freed and the store path becomes empty. Without the rule the line waits
       for an MSHR that is already free.
     - 16
   * - ``vpf_read_with_store_buffer_bytes``
     - prefetch_checks_store_buffer
     - A committed store to D waits in the store buffer for ownership, and a prefetch hits D in the
       cache.
     - The prefetch is dropped and the VT gets no entry for D.
     - 17
   * - ``vpf_snoop_races_prefetch_return``
     - prefetch_dropped_after_snoop
     - A prefetch reads D, and a SnpInvalid of D's line comes before the prefetch returns.
     - The return is dropped. Without the rule the VT holds a line that left the cache.
     - 17
   * - ``vpf_store_races_prefetch_return``
     - prefetch_dropped_after_store
     - A store to D commits between the prefetch's read and its return.
     - The return is dropped, and the VT keeps only the store's update.
     - 17
   * - ``dc_stale_tag_invalid_way``
     - (writing)
     - Way 1 keeps the old tag of line X but is invalid, and X is refilled into way 0. A load to X follows.
     - The load hits way 0. The model first picked one matching way in LS1, missed on way 1 and filled X
       a second time.
     - 19
   * - ``dc_fill_race_replay``
     - fill_race_replay (before LS4)
     - A load to line X reads the tags in the cycle of the last fill beat of X (or the cycle before) and
       reaches LS3 in the cycle its MSHR is freed.
     - The load replays and hits. Without the rule it merges into the freed MSHR and waits for a wake
       that has already gone.
     - 20
   * - ``dr16_merge_at_last_beat``
     - merge_refused_after_first_beat
     - A load matches line X's MSHR in LS3, and the MSHR takes its last beat before the load's LS4.
     - The load replays and hits. Without the rule it merges into an MSHR that is freed in that cycle
       and waits for a fill that has gone.
     - 20
   * - ``dc_back_to_back_miss_one_mshr``
     - last_allocation_compare
     - Two loads to one missing line, issued in consecutive cycles.
     - One MSHR and one ReadShared, the line in one way, both loads complete. Without the compare the line
       is filled into two ways.
     - 21
   * - ``dc_drain_lookup_victim_same_cycle``
     - drain_pin_from_lookup_cycle (writing)
     - The drain looks up line X, held in S in way 0, in the cycle a load miss to line Y of the same set
       picks its victim.
     - Way 0 is not Y's victim, and the drain's Upgrade goes ahead. Without the rule Y takes way 0, the
       Upgrade reserves way 0 as well, two MSHRs fill one way and a load of Y returns X's data.
     - 22
   * - ``dr15_lookup_victim``
     - victim_recheck_in_ls4
     - The store buffer's ReadUnique is allocated in the LS3 cycle of a load miss to another line of the
       set, and takes the way that the load's victim proposal names.
     - The load's LS4 finds the way reserved and replays. Without the LS4 check both MSHRs fill that way.
       The unit bench test places the load around a drain lookup instead, the other case of the check.
     - 22
   * - ``dc_drain_write_snoop_same_cycle``
     - drain_write_yields_to_snoop
     - The drain holds line X in M and writes a doubleword in the cycle a SnpInvalid for X is taken.
     - The write is not made, its bytes stay, the drain asks for ownership again and writes later. A
       later load sees the store. Without the rule the store lands after the snoop read the line and is
       lost.
     - 23
   * - ``dc_polling_loads_drain_progress``
     - drain_age_priority
     - Both load pipes issue a load every cycle to the banks that a store-buffer line still has to write
       (a spin on a flag in another line).
     - The line drains once it has waited the age limit. Without the rule it never drains.
     - 24
   * - ``dc_lr_spin_snoop_progress``
     - lr_holdoff_yields_to_snoop
     - The hart spins on LR to line X held in M, and a SnpInvalid for X arrives.
     - The snoop is served at the latest one hold-off window after it arrived. Without the rule each LR
       restarts the hold-off and the snoop waits forever.
     - 25
   * - ``dc_miss_park_same_cycle_ack``
     - park_sees_same_cycle_wake (writing)
     - A load misses to line X in the write-back buffer and reaches LS3 in the cycle the WriteBackAck for
       X arrives.
     - The load replays in the next cycle and allocates. Without the rule it parks on a WriteBackAck that
       has already come and waits for an unrelated one.
     - 27

The specification already states most of these rules in ``spec_link.rst``, ``spec_cache.rst``,
``spec_store.rst`` and ``spec_ordering.rst``. Rules 14, 22 and 27 came out of the models, and the
specification's stale-lookup retry for the store buffer's ownership request is an alternative to rule
22 that the model does not check.
