Registers
=========

The register block (gl_regs) holds the run-time enables of the three predictor features, the log of
imprecise errors, a read-only word naming the build options and fifteen 64-bit event counters. Software
reaches it through the register access port (``interface.rst``). Every register is 64 bits wide at an
8-byte aligned byte address, and ``sw/gl_lsu_regs.h`` gives the same map for C.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - CTRL
     - RW
     - Run-time enables (below). Resets to 0x7.
   * - 0x008
     - ERR_STATUS
     - RW1C
     - Error flags (below). Resets to 0.
   * - 0x010
     - ERR_ADDR
     - RO
     - Physical address of the logged imprecise error. Resets to 0.
   * - 0x018
     - ERR_INFO
     - RO
     - Source of the logged imprecise error. Resets to 0.
   * - 0x020
     - BUILD
     - RO
     - Build options (below).
   * - 0x100 to 0x170
     - counters
     - RW
     - Event counters, one every 8 bytes (below). Reset to 0.

Bits not listed read as 0 and ignore writes. A read of an address that holds no register returns 0, and
a write to it, or to a read-only register, has no effect.

.. list-table:: CTRL, ERR_STATUS, ERR_INFO and BUILD fields
   :header-rows: 1
   :widths: 16 8 16 60

   * - Register
     - Bit
     - Field
     - Meaning
   * - CTRL
     - 0
     - VP
     - Value prediction enable.
   * - CTRL
     - 1
     - VPF
     - Value prefetch enable.
   * - CTRL
     - 2
     - MDP
     - Store-set prediction enable.
   * - ERR_STATUS
     - 0
     - VALID
     - An imprecise error is logged in ERR_ADDR and ERR_INFO.
   * - ERR_STATUS
     - 1
     - PROTOCOL
     - A message arrived on the L2 link that no state expects.
   * - ERR_INFO
     - 2:0
     - SOURCE
     - 1 ownership request of the store buffer (ReadUnique or Upgrade), 2 WriteBack, 3 WriteNC.
   * - BUILD
     - 0
     - VP_EN
     - The build has the value table and value prediction.
   * - BUILD
     - 1
     - VPF_EN
     - The build has the value prefetch engine.
   * - BUILD
     - 2
     - MDP_EN
     - The build has the store-set predictor.

Access
------

A transfer happens in a cycle in which ``i_reg_valid`` and ``o_reg_ready`` are both high. A write takes
effect at the end of that cycle. A read returns ``o_reg_rvalid`` and ``o_reg_rdata`` in the next cycle,
with the register's value at the start of the cycle of the read. A counter lags its events by one cycle
(below), so a read sees the events of every cycle up to two cycles before the cycle of the read and
misses those of the last two. Every transfer is answered in this way, and the port never holds one back.

``o_reg_ready`` is low in every cycle in which ``i_rst_n`` is low and high in every other cycle. The
register block is reset by ``i_rst_n`` alone and has no state that takes longer to clear, so an access
in the first cycle after reset is taken and sees the reset values. A read taken in the last cycle before
reset returns no data, because ``o_reg_rvalid`` is low in the first reset cycle.

Run-time enables
----------------

The three CTRL bits reset to 1 in every build and can be written in every build, but a bit has no effect
when BUILD says that its feature was left out. A write to CTRL takes effect from the cycle after the
write. The features can be switched in the middle of traffic, and each one's state stays correct while it
is off, so switching it on again needs nothing else.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Bit
     - Clearing it
     - Setting it again
   * - VP
     - P2 gives no prediction, so ``o_pred_valid`` stays low for every lookup whose P2 cycle is the
       cycle after the write or later. A prediction already registered for the core is given, and if the
       core uses it, it is verified as usual. Nothing is cleared. The address table still looks up and
       trains, the value table still looks up, follows stores and snoops and is filled, and
       prefetch candidates still come from confident lookups.
     - Predictions are given again from the current table contents.
   * - VPF
     - Every prefetch in the engine is cancelled in the cycle after the write, as on a satp
       change (``spec_predictor.rst``). Slots still in a load pipe are ignored, an MSHR that one has
       already allocated completes as a plain line fill, and every cancelled prefetch that was issued
       counts as dropped. While the bit is clear, no candidate is taken, and in a build with VP_EN demand
       loads fill the value table as in a build without the engine.
     - Candidates are taken again, and demand fills stop.
   * - MDP
     - gl_mdp names no store for a newly dispatched load and blocks no prediction. A load that already
       waits keeps waiting, as it would with the bit set, until the store it names is set-resolved
       (``spec_ordering.rst``) or the load is squashed. That needs only the addresses of older stores,
       so the wait ends. The SSIT, the LFST and the store chains still train and clear.
     - Loads dispatched from the cycle after the write can wait again.

Error log
---------

An imprecise error is an error response to a request that no instruction waits for: an ownership request
of the store buffer, a WriteBack or a WriteNC of a committed I/O store. The ownership request of an atomic
at the ROB head is logged only if a flush cancelled the atomic before it took the error, because otherwise
the atomic takes the error as a precise access fault (``interface.rst``). The first imprecise error sets
ERR_STATUS.VALID and records its address and source. Later errors are not recorded until software clears
VALID. An error reported in the same cycle as the write that clears VALID is recorded. The MSHRs report an
error two cycles after the response that carries it is on the link, which is the WriteBackAck of a
WriteBack, the NcAck of a WriteNC, and the Grant or last GrantData beat of an ownership request. For
example, a WriteBackAck with its error flag in cycle 10 is reported in cycle 12, and a read of ERR_STATUS
from cycle 13 on sees VALID. The store buffer reports its own ownership errors a second time, four cycles
after the response, except for a line whose wait on MSHR 0 a stale completion ended (``spec_store.rst``,
Ownership errors), which the MSHRs alone report. So a write that clears VALID in the third or fourth cycle
after the response logs the error again. The ownership error of an atomic that a flush cancelled is
reported five cycles after its response. ERR_ADDR holds the line's base address for an ownership request
or a WriteBack and the byte address of the store for a WriteNC. If the store buffer and the MSHRs report
an error in the same cycle, the store buffer's is recorded.

ERR_STATUS.PROTOCOL is set by any message that no state of gl_mshr or gl_l2if expects, and stays set
until it is cleared. Writing 1 to a bit of ERR_STATUS clears it, writing 0 leaves it. If a bit is set
and cleared in the same cycle, it ends set. ``o_err_irq`` is high while either bit is set.

Event counters
--------------

The events of a cycle are registered at the end of that cycle and added to the counter at the end of
the next one. We pay this cycle of lag because several events are only known late in their cycle, and
the 64-bit add would not fit behind them. A counter wraps at 2\ :sup:`64`. A write sets the counter to
the written value, and the events of the cycle before the write are lost. Reset clears every counter,
and no event is counted in a cycle in which ``i_rst_n`` is low.
Counters of a feature that the build lacks read 0.

Once the events stop, every counter is exact two cycles later. For example, a load committed in cycle 10
is in the LOADS counter from cycle 12, and a read taken in cycle 12 returns it in cycle 13.

Port events can be counted by a monitor on the ports alone. Internal events are defined by the load
pipeline stages of ``spec_pipeline.rst``. A load-pipe pass is one trip of a load, a replay of a load or
a value prefetch through LS0 to LS3. Passes of a load that is squashed later are counted as well.

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 64

   * - Address
     - Counter
     - Kind
     - One count for each
   * - 0x100
     - LOADS
     - port
     - Bit of ``i_commit_ld_valid`` that is high, so up to 2 per cycle. Atomics that the core commits on
       this port count as well.
   * - 0x108
     - STORES
     - port
     - Cycle with ``i_commit_st_valid`` and ``o_commit_st_ready`` high.
   * - 0x110
     - HITS
     - internal
     - Load-pipe pass that is granted its data bank and hits in the tag compare of LS2, counted in LS3.
   * - 0x118
     - MISSES
     - port
     - ReadShared, ReadUnique or Upgrade request sent on the L2 request channel. Each allocated MSHR
       sends one, for a load miss, a prefetch miss or an ownership request of the store buffer.
   * - 0x120
     - FILL_BYTES
     - port
     - Byte of GrantData data written into the cache: 32 for every GrantData beat received on the
       response channel, except a beat with the error flag, the second beat of a GrantData whose first
       beat had the error flag, and a beat that no MSHR expects. A beat is counted in the cycle in which
       it is written into the data banks, two cycles after it arrives.
   * - 0x128
     - PRED_MADE
     - port
     - Bit of ``o_pred_valid`` that is high.
   * - 0x130
     - PRED_USED
     - port
     - Load dispatched with ``i_disp_ld_pred_used`` set: a high bit of ``i_disp_ld_valid`` in a cycle with
       ``o_disp_ld_ready`` high and ``i_flush_valid`` low. Zero without VP_EN.
   * - 0x138
     - PRED_WRONG
     - port
     - Bit of ``o_ld_cmpl_flush_younger`` that is high, that is, a used prediction found wrong in LS3.
   * - 0x140
     - VT_HITS
     - internal
     - Value-table lookup that hits, up to 2 per cycle. A lookup is made in P2 for every address-table
       hit at confidence 7, whether or not the VP bit of CTRL is set, and it does not hit in a cycle
       that clears the value table.
   * - 0x148
     - PF_ISSUED
     - internal
     - Prefetch that enters a load pipe for the first time. A second pass of the same prefetch is not
       counted.
   * - 0x150
     - PF_DROPPED
     - internal
     - Issued prefetch that ends without a fill, including one cancelled by a context change or by
       clearing the VPF bit of CTRL. A candidate turned away before issue is not counted.
   * - 0x158
     - PF_FILLED
     - internal
     - Issued prefetch that ends by writing the value table, or, in a build without VP_EN, that ends with
       its line in the L1D (a hit in LS3, or the fill of the MSHR it allocated). A hit and another
       prefetch's fill that end in the same cycle count as two.
   * - 0x160
     - VIOLATIONS
     - internal
     - Store-address search that flags at least one younger load (``spec_ordering.rst``).
   * - 0x168
     - EXPOSED_FLUSHES
     - internal
     - Line-left event (snoop invalidation or eviction) that flags at least one load
       (``spec_ordering.rst``).
   * - 0x170
     - BANK_CONFLICTS
     - internal
     - Load-pipe pass that reaches LS3 without its data bank grant and is sent again.

Every issued prefetch ends as exactly one of filled or dropped, so PF_ISSUED minus PF_FILLED minus
PF_DROPPED is the number in flight, and it is 0 once the LSU is idle. VIOLATIONS and EXPOSED_FLUSHES count checks
that found something, including those whose flush request was merged into an older request that was
already raised, so neither can be compared with ``o_flush_req_valid`` one for one.

For example, two loads committed together and a store committed in the same cycle add 2 to LOADS and 1
to STORES. A miss of a load that shares its line with a load of the other pipe in the same cycle adds 1
to MISSES, because the two share one MSHR, and 64 to FILL_BYTES when the line arrives without error.
Both loads add 1 each to HITS when they replay after the fill and hit.

Builds
------

Without VP_EN the counters PRED_MADE, PRED_USED, PRED_WRONG and VT_HITS read 0. Without VPF_EN the three
prefetch counters read 0. Without MDP_EN VIOLATIONS still counts, because violations still flush. BUILD
holds the options of the build, for example 0x3 in ``gl_lsu_vp1_vpf1_mdp0``.
