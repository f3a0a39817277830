Interface
=========

Gladiolus-LSU has one clock, ``i_clk``, and one synchronous active-low reset, ``i_rst_n``. Every input
is sampled at the rising edge of ``i_clk`` and every output changes only after it. A transfer on a
valid/ready pair happens in a cycle in which both are high. Widths below use the names of ``gl_pkg``
(``VA_WIDTH`` 48, ``PA_WIDTH`` 56, ``ROB_ID_WIDTH`` 8, ``PTAG_WIDTH`` 8, ``LDQ_IDX_WIDTH`` 6,
``STQ_IDX_WIDTH`` 6, ``DEC_TAG_WIDTH`` 5). Per-lane and per-pipe signals are unpacked arrays indexed by
lane or pipe. Access sizes are encoded 0 byte, 1 halfword, 2 word, 3 doubleword.

Reset
-----

While ``i_rst_n`` is low, every ready output (``o_disp_ld_ready``, ``o_disp_st_ready``,
``o_ld_issue_ready``, ``o_st_issue_ready``, ``o_st_data_ready``, ``o_commit_st_ready``, ``o_reg_ready``)
is low, every valid output is low and no link credit is returned. The first cycle after reset is the first
cycle in which ``i_rst_n`` is high. In it only ``o_reg_ready`` is high, and every other ready output rises
in the next cycle. A transfer offered while its ready is low is not taken. An access offered in the first
cycle in which its ready is high is taken normally.

Inputs without a ready are ignored while ``i_rst_n`` is low. These are the load commits, ``i_flush_valid``,
the decode lookups, ``i_sfence_valid``, L2 responses, snoops and credits, and walk responses. The core, the
L2 and the L2 TLB need not hold them low. A message that the L2 or the L2 TLB sends in that time is lost,
which is one reason why both must be reset with the LSU.

Reset invalidates every cache line (dirty data is lost), empties every queue and the store buffer, cancels
walks and prefetches, and clears the predictor tables. The address table is cleared by a sweep in the
128 cycles after reset, and ``o_pred_valid`` stays low for the lookups made before it ends. The credits
that the LSU holds on the L2 link are zero during reset. After reset the LSU returns 4 response credits
and 2 snoop credits to the L2, one pulse per cycle on each from the second cycle after reset, and the L2
returns its request and data credits once it leaves its own reset. The core, the L2 and the L2 TLB must be
reset together with the LSU (``specification.rst``, Reset).

Decode lookup and prediction
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_dec_ld_valid``
     - in
     - 2
     - Lookup for a decoded load in lane 0 or 1.
   * - ``i_dec_ld_pc``
     - in
     - 48 x 2
     - The load's PC.
   * - ``i_dec_ld_size``, ``i_dec_ld_signed``
     - in
     - 2 x 2, 2
     - Access size and sign extension of the load.
   * - ``i_dec_ld_tag``
     - in
     - 5 x 2
     - Decode tag chosen by the core, from one tag space shared with stores. It comes back with the
       prediction and at dispatch.
   * - ``i_dec_st_valid``, ``i_dec_st_pc``, ``i_dec_st_tag``
     - in
     - 1, 48, 5
     - Lookup for a decoded store (store-set table).
   * - ``o_pred_valid``
     - out
     - 2
     - A prediction that the core may use for the lookup made in the same lane three cycles earlier.
   * - ``o_pred_tag``
     - out
     - 5 x 2
     - The decode tag of that lookup.
   * - ``o_pred_value``
     - out
     - 64 x 2
     - The predicted value, already sized and sign- or zero-extended. Late output (below).

A lookup in cycle D is answered in cycle D+3, on the same lane and with the lookup's decode tag.
``o_pred_valid`` is high only for a confident prediction whose value-table entry hit, whose access fits
in one doubleword, for which the store-set predictor names no store in flight, and which no store or
atomic in the STQ withholds (the use rule in ``spec_predictor.rst``). A load dispatched before its
prediction arrives gets no prediction, and dispatch is never held for one. Without a value table in the build, ``o_pred_valid`` is always low.

``o_pred_valid`` and ``o_pred_tag`` come from flops. ``o_pred_value`` comes from the value table's data
macro through the byte select and sign extension, so it is a late output, valid no later than 0.7 ns
after the edge that starts D+3 at the WC corner, and the core must not sample it earlier. The SDC gives
it a maximum output delay of 2,353 - 700 = 1,653 ps, against 706 ps for the other outputs. The value
holds until the end of D+3, so a load dispatched in D+3 still takes it. Such a load returns the value
and its used flag on ``i_disp_ld_pred_value`` and ``i_disp_ld_pred_used`` in the same cycle, so these
two inputs may arrive as late as 700 + 471 = 1,171 ps after the edge, and the SDC gives them that
maximum input delay instead of the common 471 ps.

The decode tag of a load must not be reused while that load is looked up but not dispatched. The LSU
counts such loads as older instances, so the core must dispatch, or flush, every load it looked up, in
program order. A lookup in the cycle of ``i_flush_valid`` is answered but not counted. A load that the
core dispatches before D+3 still runs, but its commit trains the address table as if it had not been
predicted.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lookups that meet
     - Outcome
   * - Two lookups whose PCs have equal bits 3:2
     - Lane 1 makes no prediction.
   * - A lookup and an address-table update on one bank
     - The lookup reads, unless 4 or more updates are queued. Then the update reads and the lookup makes
       no prediction.
   * - A lookup and an older instance of the same load still in flight
     - The predicted address moves on by one stride per older instance (``spec_predictor.rst``).
   * - A lookup and an address-table update that writes the lookup's entry in its decode cycle (D)
     - The lookup is answered from the written entry, and the load that the update trained no longer
       counts as an older instance.
   * - A lookup and a value-table write in its P2 cycle (D+2): a store entering the store buffer or an
       atomic's write to the entry it hits, or a fill offered to its set
     - The lookup makes no prediction, also when the fill is not written or takes another way. A lookup
       one cycle later sees the written value.
   * - A lookup and a clear of the value table in its P2 cycle. The clear comes in the cycle in which
       ``i_sfence_valid`` is high or ``i_satp`` or ``i_priv`` first differs from its value in the cycle
       before.
     - The lookup makes no prediction, and a lookup with a later P2 cycle finds none of the entries from
       before the clear. A lookup with an earlier P2 cycle is answered from the old entries, in the clear
       cycle at the latest, and a load that uses that value has it checked like any other prediction.
   * - Two lookups that both find a confident entry
     - Both are prefetch candidates. The prefetch engine takes up to two candidates a cycle and issues at
       most one prefetch a cycle (``spec_predictor.rst``).

The store-set answer of a lookup is kept under its decode tag until dispatch (``spec_ordering.rst``). A
load or store must be looked up with its decode tag at least one cycle before it is dispatched, and the tag
must not be used for another lookup in between. An instruction dispatched without that lookup is handled
with whatever set its tag last held. This can make a load wait for an older store, or not wait, and
nothing else. An atomic can be looked up on a load lane, on the store lane, or on both in one cycle, under
one decode tag or one for each lane, and is dispatched with the same tags. The core must not use a
prediction for an atomic (``i_disp_ld_pred_used`` low), because an atomic's value is never checked
against it.

Dispatch
--------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_disp_ld_ready``
     - out
     - 1
     - At least two LDQ entries are free after this cycle's dispatches, commits and flush.
   * - ``o_disp_ldq_idx``
     - out
     - 6 x 2
     - The LDQ slots that load lanes 0 and 1 take if dispatched this cycle.
   * - ``i_disp_ld_valid``
     - in
     - 2
     - A load in lane 0 or 1. Lane 1 is used only together with lane 0, and lane 0 is older.
   * - ``i_disp_ld_rob_id``
     - in
     - 8 x 2
     - ROB id.
   * - ``i_disp_ld_has_dest``, ``i_disp_ld_ptag``
     - in
     - 2, 8 x 2
     - The load writes a register, and its physical register tag.
   * - ``i_disp_ld_size``, ``i_disp_ld_signed``
     - in
     - 2 x 2, 2
     - Access size and sign extension.
   * - ``i_disp_ld_atomic``, ``i_disp_ld_amo_op``, ``i_disp_ld_aq``, ``i_disp_ld_rl``
     - in
     - 2 x 2, 4 x 2, 2, 2
     - Kind (0 plain load, 1 LR, 2 SC, 3 AMO), the AMO operation (0 SWAP, 1 ADD, 2 XOR, 3 AND, 4 OR,
       5 MIN, 6 MAX, 7 MINU, 8 MAXU), and the acquire and release bits.
   * - ``i_disp_ld_pc``, ``i_disp_ld_dec_tag``
     - in
     - 48 x 2, 5 x 2
     - PC and decode tag.
   * - ``i_disp_ld_pred_used``, ``i_disp_ld_pred_value``
     - in
     - 2, 64 x 2
     - The core used the prediction, and the value it used.
   * - ``o_disp_st_ready``
     - out
     - 1
     - At least one STQ entry is free. Low in the two cycles after a flush.
   * - ``o_disp_stq_idx``
     - out
     - 6
     - The STQ slot the store takes if dispatched this cycle.
   * - ``i_disp_st_valid``
     - in
     - 1
     - A store (or the store part of an atomic).
   * - ``i_disp_st_older``
     - in
     - 2
     - Bit k is set when the store is older in program order than load lane k.
   * - ``i_disp_st_rob_id``, ``i_disp_st_size``, ``i_disp_st_atomic``, ``i_disp_st_amo_op``,
       ``i_disp_st_aq``, ``i_disp_st_rl``, ``i_disp_st_pc``, ``i_disp_st_dec_tag``
     - in
     - 8, 2, 2, 4, 1, 1, 48, 5
     - As for loads.

Dispatch is in program order. The core dispatches loads only while ``o_disp_ld_ready`` is high and a store
only while ``o_disp_st_ready`` is high. Both readies come from flops and count this cycle's dispatches and
commits, so they are exact for the next cycle. A dispatch in the cycle of ``i_flush_valid`` is dropped,
because it is younger than any flush point. A valid without its ready is a protocol error, caught by an
assertion. The slots named by ``o_disp_ldq_idx`` and ``o_disp_stq_idx`` are recorded by the core and used at
issue. An atomic (LR, SC or AMO) is dispatched as load lane k and the store lane in one group with one ROB
id, with ``i_disp_st_older[k]`` low.

Load and store issue
--------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_ld_issue_valid``, ``o_ld_issue_ready``
     - in, out
     - 2, 2
     - Load issue handshake, one per load pipe.
   * - ``i_ld_issue_ldq_idx``
     - in
     - 6 x 2
     - LDQ slot of the load.
   * - ``i_ld_issue_base``, ``i_ld_issue_imm``, ``i_ld_issue_size``
     - in
     - 64 x 2, 12 x 2, 2 x 2
     - Base register value, signed immediate and access size.
   * - ``i_st_issue_valid``, ``o_st_issue_ready``
     - in, out
     - 1, 1
     - Store-address handshake.
   * - ``i_st_issue_stq_idx``, ``i_st_issue_base``, ``i_st_issue_imm``, ``i_st_issue_size``
     - in
     - 6, 64, 12, 2
     - STQ slot, base, immediate and size.
   * - ``i_st_data_valid``, ``o_st_data_ready``
     - in, out
     - 1, 1
     - Store-data handshake.
   * - ``i_st_data_stq_idx``, ``i_st_data``
     - in
     - 6, 64
     - STQ slot and data (the low bytes are used, per the store's size).

A load can be issued, and a store's address and data sent, from the cycle after its dispatch, because its
LDQ or STQ entry is written at the end of the dispatch cycle.

The effective address is base plus the sign-extended immediate. In Bare mode and in M-mode the address is
not translated, the physical address is VA[47:0] zero-extended, and an address with any of bits 63:48 set
takes an access fault. A load pipe drops ``o_ld_issue_ready`` in a cycle in which the LSU replays a parked
load through it. Both load pipes drop it in a cycle in which the last beat of a fill with data is written
into the cache, because no load can get a tag port in that cycle. A store's address and data arrive on their
own ports in either order. After the cycle of a flush the core must not issue the address or the data of a
store that the flush squashed, and the LSU ignores an address or data for an STQ slot that holds no store.
Loads differ. A load issued in the cycle of the flush that squashes it is dropped, but from the next cycle on
the core must not issue a squashed load, also while its LDQ slot is still free. Such an issue is a protocol
error, caught by an assertion, because the slot can be dispatched again from that cycle on and the issue
would then run as the new load. A load is issued once. If it cannot finish it parks in the LDQ and the LSU
replays it by itself. An atomic is issued only on the store-address port and, for SC and AMO, the
store-data port.

``o_st_issue_ready`` is low in a cycle in which the STQ replays a store through the store-address pipe
(after a DTLB miss, or an atomic parked behind an older atomic). ``o_st_data_ready`` is high whenever the
LSU is out of reset.

Writeback
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_wakeup_valid``, ``o_wakeup_ptag``
     - out
     - 2, 8 x 2
     - Speculative wakeup, two cycles before the data.
   * - ``o_wb_valid``
     - out
     - 2
     - Register writeback of a load.
   * - ``o_wb_cancel``
     - out
     - 2
     - The wakeup two cycles earlier on this pipe produced no data.
   * - ``o_wb_ptag``, ``o_wb_rob_id``, ``o_wb_data``
     - out
     - 8 x 2, 8 x 2, 64 x 2
     - Destination, ROB id and the sized, extended value.

A load issued in cycle t raises ``o_wakeup_valid`` on its pipe in t+1 if it has a destination, also when the
core used a prediction for it. An atomic raises no wakeup, and neither does the replay that completes a load
with the access fault of a failed fill. An atomic or I/O load with a destination writes back, without a
wakeup, in the cycle of its ``o_head_cmpl_valid``, on a pipe that has no wakeup to resolve in that
cycle. The completion waits for that pipe, so the writeback is never later than the completion. An
access that completes with an exception does not write back. In t+3 after a wakeup exactly one of ``o_wb_valid`` and
``o_wb_cancel`` is high on that pipe, and ``o_wb_ptag`` names the load's destination in both cases. A
cancelled load writes back later, on either pipe, when its replay completes. Its replay raises its own
wakeup, and a writeback is valid also without a wakeup. A dependent of a load that writes back in t+3 can
issue in t+4, which is the load-to-use latency of 4 cycles.

Completion
----------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_ld_cmpl_valid``, ``o_ld_cmpl_rob_id``
     - out
     - 2, 8 x 2
     - A load completed.
   * - ``o_ld_cmpl_exc``, ``o_ld_cmpl_cause``, ``o_ld_cmpl_tval``
     - out
     - 2, 5 x 2, 64 x 2
     - With an exception, its RISC-V cause code and the full 64-bit effective address.
   * - ``o_ld_cmpl_flush_younger``
     - out
     - 2
     - The load used a prediction whose 64-bit value differs from the value it wrote back, and the
       core must flush every younger instruction. Only a completion with data raises it.
   * - ``o_st_cmpl_valid``, ``o_st_cmpl_rob_id``, ``o_st_cmpl_exc``, ``o_st_cmpl_cause``,
       ``o_st_cmpl_tval``
     - out
     - 1, 8, 1, 5, 64
     - A store completed. Without an exception the cause and tval are zero.
   * - ``o_head_cmpl_valid``, ``o_head_cmpl_rob_id``, ``o_head_cmpl_exc``, ``o_head_cmpl_cause``,
       ``o_head_cmpl_tval``
     - out
     - 1, 8, 1, 5, 64
     - Completion of an access executed at the ROB head (atomic, I/O).
   * - ``o_head_started``, ``o_head_started_rob_id``
     - out
     - 1, 8
     - One-cycle pulse. The access at the ROB head will take its first irreversible step.

A store completes three cycles after the later of its address arriving in the STQ and its data being taken
on the store-data port. The address arrives two cycles after ``i_st_issue_valid`` is taken, or two cycles
after the store's replay following a DTLB miss enters the pipe. A store that faults completes three cycles
after its address arrives, without waiting for data. Completions come one per cycle, in any order, so a
store completes later when others are ready in the same cycle. Stores that a flush in cycle c squashes can
still take the slots of c, c+1 and c+2, one slot each, and such a slot shows no completion. A store
that survives the flush can therefore complete up to three cycles later than the completions seen at the
port would allow.

An atomic without an exception completes only on ``o_head_cmpl_valid``, and an I/O load only there as
well. An exception found when the atomic's address is translated is reported on ``o_st_cmpl_exc``. An
atomic that is not aligned to its size raises address-misaligned, and an atomic to an I/O region raises an
access fault. An error on the ownership request of an atomic and an error on the NcData of an I/O load
complete the access on the head port with an access fault.

The exception value rule below holds on the head port as on the other two completion ports. An atomic
whose ownership request fails reports its own 64-bit effective address, never the physical address.
Under Sv39 or Sv48 that is the virtual address, whose bits 63:48 equal bit 47 for any address that
translated. Without translation (Bare mode, or M-mode) it is the physical address zero-extended, which is
the same value. For example, an ``amoadd.d`` to virtual address 0xffff_ffc0_0000_1008, mapped under Sv39
to physical address 0x8004_3008, whose ReadUnique comes back with an error completes with cause 7 and
tval 0xffff_ffc0_0000_1008. The same access in M-mode to 0x8004_3008 completes with cause 7 and tval
0x0000_0000_8004_3008. An ``lr.d`` in the same case reports cause 5 with the same tval, and an SC that
holds its reservation but must ask for ownership reports cause 7 with its own address. The head port
never reports a page fault.

Cause codes are 4 (load address misaligned), 5 (load access fault), 13 (load page fault), and 6, 7 and 15
for stores and AMOs. An atomic reports the store and AMO causes, except LR, which reports the load causes.
The exception value (tval) is the whole 64-bit effective address, including an address that is non-canonical
or above the 48-bit range. Exceptions are precise. The core takes the trap when the instruction reaches the
ROB head and flushes it with an inclusive flush. ``o_head_started`` is a one-cycle pulse, at least one
cycle before the first irreversible step of an access at the head (the write of an AMO or SC, the ReadNC
of an I/O load). It is raised once for each start. From ``o_head_started`` until the matching completion
the core must not flush that instruction, because the access cannot be undone, so an interrupt waits for
the completion. A flush in the same cycle as ``o_head_started`` or earlier cancels the access, which
starts again, with a new pulse, when the instruction is back at the head. An access whose line is taken
away after its start looks the line up again without a new pulse. An SC without a reservation also
raises ``o_head_started``. An atomic whose ownership request fails before its start completes with the
access fault and without a pulse. Every other completion on the head port follows an ``o_head_started``.

Flush
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_flush_req_valid``, ``o_flush_req_rob_id``
     - out
     - 1, 8
     - The LSU asks the core to flush from this load, inclusive, and to execute it again.
   * - ``i_flush_valid``, ``i_flush_rob_id``, ``i_flush_inclusive``
     - in
     - 1, 8, 1
     - The core flushes everything younger than the ROB id, and the id itself when inclusive.

ROB ids are ordered by their distance from ``i_rob_head`` modulo 256. For a flush presented in cycle c the
LSU squashes every LDQ and STQ entry and every pipe operation in the flushed range, so from cycle c+1 on no
output refers to a squashed instruction. Outputs in cycle c itself come from flops and may still name one,
and the core ignores them. The freed slots are dispatched again in order once the ready outputs allow it.
That is from c+1 for the LDQ and from c+3 for the STQ. A store address issued in cycle c reaches the STQ two
cycles later, and ``o_disp_st_ready`` stays low until then, so that the result of a squashed store is
dropped before its slot is given to a new store. Committed stores in the store buffer are never flushed.
Walks, fills and prefetches in flight continue, and a fill for a squashed load is still installed. So is
the fill of an ownership request that an atomic at the head made in cycle c (``spec_store.rst``), which
brings its line in E or M without writing it. A flush
request is answered by the core some cycles later, and the LSU may repeat it until the flush arrives. The
request is a level that names the oldest load found so far. It is replaced only by an older load and drops
when that load is squashed or committed. In a cycle in which it names a load, the core must not commit that
load, and flushes it instead. A request that names an instruction no longer in the ROB (an older flush
removed it) is ignored by the core.

Commit and ROB head
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_commit_ld_valid``
     - in
     - 2
     - One or two loads commit from the LDQ head (bit 1 only with bit 0).
   * - ``i_commit_st_valid``, ``o_commit_st_ready``
     - in, out
     - 1, 1
     - The STQ head store commits into the store buffer, allowed only while ready is high.
   * - ``i_rob_head``
     - in
     - 8
     - ROB id of the oldest instruction in the ROB.

The core commits a load only after its completion without exception, and a store only after its
completion without exception. An atomic commits in one cycle on both ports, with one bit of
``i_commit_ld_valid`` for its LDQ entry and with ``i_commit_st_valid`` for its STQ entry, which leaves
without entering the store buffer. Its commit therefore also waits for ``o_commit_st_ready``.

Translation and control
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_satp``
     - in
     - 64
     - RISC-V satp: MODE[63:60] (0 Bare, 8 Sv39, 9 Sv48), ASID[59:44], PPN[43:0].
   * - ``i_priv``
     - in
     - 2
     - Effective privilege of loads and stores (the core applies mstatus.MPRV): 0 U, 1 S, 3 M. M-mode
       accesses are not translated.
   * - ``i_sum``, ``i_mxr``
     - in
     - 1, 1
     - mstatus.SUM and mstatus.MXR.
   * - ``i_sfence_valid``, ``i_sfence_rs1_valid``, ``i_sfence_vaddr``, ``i_sfence_rs2_valid``,
       ``i_sfence_asid``
     - in
     - 1, 1, 48, 1, 16
     - SFENCE.VMA, by address when rs1 is given and by ASID when rs2 is given.
   * - ``o_store_path_empty``
     - out
     - 1
     - The STQ, the store buffer and its I/O store queue are empty, and no WriteNC waits for its NcAck.
   * - ``o_err_irq``
     - out
     - 1
     - Level. The error log holds an imprecise error or the sticky protocol error bit is set.

The core holds FENCE and SFENCE.VMA until ``o_store_path_empty`` is high and dispatches nothing younger
until they commit. It changes ``i_satp`` and ``i_priv`` only when the LSU holds no uncommitted access, as
after such a fence. SFENCE.VMA and a change of ``i_satp`` make every walk in flight stale, so its result
is not installed. This includes a walk response in the cycle of ``i_sfence_valid`` or of the new ``i_satp``
value, and a response in the cycle before, whose install would fall in that cycle. Such a response is neither
installed nor recorded as a fault, whatever the fence's address and ASID, and the accesses waiting for it
miss again and start a new walk (``spec_translation.rst``).

L2 TLB port
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_ptw_req_valid``, ``i_ptw_req_ready``
     - out, in
     - 1, 1
     - Walk request handshake.
   * - ``o_ptw_req_id``, ``o_ptw_req_vpn``
     - out
     - 1, 36
     - Walk slot (two walks may be outstanding) and VA[47:12].
   * - ``i_ptw_rsp_valid``, ``i_ptw_rsp_id``
     - in
     - 1, 1
     - Walk response for that slot, in any order and at any later cycle.
   * - ``i_ptw_rsp_page_fault``, ``i_ptw_rsp_access_fault``
     - in
     - 1, 1
     - The walk found no valid leaf, or a walk access failed.
   * - ``i_ptw_rsp_ppn``, ``i_ptw_rsp_level``, ``i_ptw_rsp_perm``
     - in
     - 44, 2, 8
     - Leaf PPN, leaf level (0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB in Sv48) and the leaf PTE bits
       [7:0] (V R W X U G A D).

The walker uses the current ``i_satp``. A DTLB miss to a page that is already being walked joins that walk
and sends no request, and a miss that finds both slots busy waits for the next response
(``spec_translation.rst``). A response presented while ``i_rst_n`` is low is ignored. The LSU does its own
permission checks: read needs R (or X with
MXR), write needs W and D, every access needs A, U-mode needs U, and S-mode reaches U pages only with SUM.
A clear A or D bit is a page fault, because the LSU never sets them. A superpage's low PPN bits are ignored.

Register access
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_reg_valid``, ``o_reg_ready``
     - in, out
     - 1, 1
     - Register access handshake.
   * - ``i_reg_write``, ``i_reg_addr``, ``i_reg_wdata``
     - in
     - 1, 12, 64
     - Write, byte address (8-byte aligned), write data.
   * - ``o_reg_rvalid``, ``o_reg_rdata``
     - out
     - 1, 64
     - Read data, in the cycle after the read.

The write bit, address and write data are ignored while ``i_reg_valid`` is low, and ``i_reg_wdata`` is
ignored on a read.

The registers are listed in ``doc/registers.rst`` and in ``sw/gl_lsu_regs.h``. That document also gives
what a read or a write includes when it meets the events of a counter or an error in the same cycle
(Access, Error log and Event counters).

L2 link
-------

The link has four channels. Each is credited: the sender holds one credit per message buffer of the
receiver, spends one per message (a GrantData, WriteBack or snoop-data beat is one message), and the
receiver returns each credit as a one-cycle pulse.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_l2_req_valid``
     - out
     - 1
     - Request message.
   * - ``o_l2_req_op``
     - out
     - 3
     - 0 ReadShared, 1 ReadUnique, 2 Upgrade, 3 WriteBack, 4 ReadNC, 5 WriteNC, 6 GrantAck.
   * - ``o_l2_req_id``
     - out
     - 5
     - 0 to 15 an MSHR, 16 to 23 a write-back entry, 24 an uncached access.
   * - ``o_l2_req_addr``
     - out
     - 56
     - Line address (low 6 bits zero), or the byte address of a ReadNC or WriteNC. Zero for a
       GrantAck.
   * - ``o_l2_req_colour``
     - out
     - 2
     - VA[13:12] of the access behind the request. Zero for a GrantAck, which names only its MSHR.
   * - ``o_l2_req_size``, ``o_l2_req_wdata``, ``o_l2_req_wmask``
     - out
     - 2, 64, 8
     - Size of an uncached access, and WriteNC data and byte mask, doubleword aligned.
   * - ``i_l2_req_credit``
     - in
     - 1
     - Returns one request credit.
   * - ``i_l2_rsp_valid``
     - in
     - 1
     - Response message.
   * - ``i_l2_rsp_op``
     - in
     - 3
     - 0 Grant, 1 GrantData, 2 WriteBackAck, 3 NcData, 4 NcAck.
   * - ``i_l2_rsp_id``
     - in
     - 5
     - The request's id.
   * - ``i_l2_rsp_state``
     - in
     - 2
     - State granted: 1 S, 2 E, 3 M.
   * - ``i_l2_rsp_error``
     - in
     - 1
     - The request failed.
   * - ``i_l2_rsp_beat``, ``i_l2_rsp_data``
     - in
     - 1, 256
     - GrantData beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63. NcData carries the
       aligned doubleword in bits 63:0.
   * - ``o_l2_rsp_credit``
     - out
     - 1
     - Returns one response credit.
   * - ``i_l2_snp_valid``, ``i_l2_snp_op``, ``i_l2_snp_id``
     - in
     - 1, 1, 4
     - Snoop: 0 SnpShared, 1 SnpInvalid, and the snoop's id.
   * - ``i_l2_snp_line``, ``i_l2_snp_colour``
     - in
     - 50, 2
     - PA[55:6] and the colour under which the L2 believes the L1 holds the line.
   * - ``o_l2_snp_credit``
     - out
     - 1
     - Returns one snoop credit.
   * - ``o_l2_dat_valid``, ``o_l2_dat_op``, ``o_l2_dat_id``
     - out
     - 1, 2, 5
     - Data message: 0 WriteBack data (id of the write-back entry), 1 snoop response without data,
       2 snoop response with data (id of the snoop).
   * - ``o_l2_dat_state``, ``o_l2_dat_beat``, ``o_l2_dat_data``
     - out
     - 2, 1, 256
     - State the snoop found (0 I, 1 S, 2 E, 3 M), beat number and data.
   * - ``i_l2_dat_wb_credit``, ``i_l2_dat_snp_credit``
     - in
     - 1, 1
     - Return one credit for WriteBack data and one for snoop responses. The two pools are separate,
       so a snoop response never waits behind write-back data.

Every response is taken in the cycle it arrives. A WriteBack request is followed by its two data beats
on the data channel. A GrantAck follows the last beat of every GrantData and every Grant, also when it
carries an error. Clean lines are evicted silently. The L2 answers an Upgrade with a Grant only while its
directory shows the L1 holding the line in S under the Upgrade's colour, and with GrantData otherwise
(``spec_link.rst``). The LSU takes GrantData as the answer to any Upgrade.

When several messages are ready for one channel in a cycle, the request channel sends a GrantAck first,
then a WriteBack, then a ReadNC or WriteNC, then new reads round-robin over the MSHRs, so the GrantAck of
an MSHR id always goes out before any later request on that id. On the data channel a snoop response goes
ahead of write-back beats, and the beats of a WriteBack and of a snoop response may interleave. Snoops are
answered one at a time, in the order they arrive.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Load and older store to overlapping bytes
     - Each byte comes from the youngest older store in the STQ that writes it, then from the store
       buffer, then from the cache. If that store has no data yet, the load waits for it. A store takes
       part only if its address reached the STQ before the load's LS1 cycle. If the address reaches the
       STQ while a younger overlapping load is in LS2, in the cycle that load completes with data, or
       later, the LSU requests a flush from that load. A load in LS2 that then parks may get a needless
       flush, unless it parks on a store-set dependence. A load in LS1 at that time is not flushed. It
       replays and sees the store.
   * - Load and younger store
     - Never forwarded. The load reads memory as if the store did not exist.
   * - Load and fill of its line
     - A load that missed waits for the fill by MSHR id. It either takes its doubleword from the fill
       beat that carries it, or replays after the tags are written. A load whose tag read came before
       the fill's tag write and which reaches LS3 around the fill's end replays without allocating or
       merging.
   * - Two loads to one missing line
     - Both wait on one MSHR, whether in the same cycle on both pipes or in neighbouring cycles.
   * - Misses and the store buffer's ownership request in one cycle
     - At most one MSHR is allocated per cycle, for the store buffer first, then pipe 0, then pipe 1,
       then a value prefetch. A load miss to the winner's line shares its MSHR, and a load miss to
       another line replays.
   * - Value prefetch and a demand load to one line
     - A demand miss merges into an MSHR that a prefetch allocated, as into any MSHR of its line and
       colour that has not taken its first fill beat. A prefetch miss never merges. It allocates only
       while fewer than four MSHRs are busy and only if it wins the allocation slot, and is dropped
       otherwise, so a prefetch to a line that a demand miss holds sends no request.
   * - Fill beat and loads
     - A fill beat writes four banks of one way. Loads to the other four banks go ahead in that cycle,
       except in the cycle of a last beat with data, in which no load is granted. A load to the beat's
       banks replays if its tags hit, and goes on as a miss if they miss.
   * - Two loads to one bank in one cycle
     - If both read one row (same set and bank), one read serves both. Otherwise pipe 0 reads. Pipe 1
       replays if its tags hit, and goes on as a miss if they miss.
   * - Load and store-buffer drain on one bank
     - The load goes first unless the drain is urgent. The drain is urgent from the cycle after 12 or
       more store-buffer lines are valid, or after a line has gone more than 64 cycles since it was
       allocated or last written, until that no longer holds. A byte drained from the store buffer
       stays visible to loads whose bank read came before the write.
   * - Load and a store being committed into the store buffer
     - The STQ forwards a committing store until the store buffer does, with no cycle in between.
   * - Snoop and fill of one line
     - The L2 sends no snoop for a line between its grant and the GrantAck. A snoop for a line whose
       ReadShared or ReadUnique is still outstanding finds the line absent and is answered as a miss.
       A snoop that finds an Upgrade outstanding invalidates the S copy, and the L2 answers the
       Upgrade with GrantData.
   * - Snoop and write-back
     - A snoop that finds the line in the write-back buffer is answered with that data and state I. The
       later WriteBack is acknowledged and dropped by the L2. A second snoop of that line, or any snoop
       after a fill of the line, is answered from the cache or from a newer entry of the line. A miss to a line in the write-back buffer waits for the WriteBackAck. A
       WriteBack that reaches the L2 while the L2's snoop of the line is out is kept by the L2.
   * - Snoop and eviction of one line in one cycle
     - No victim is taken from the snooped set while the snoop is checked or in the cache. A line
       evicted in the cycle its snoop arrives is answered from its write-back entry with data and
       state I.
   * - Drain and snoop
     - A drain write re-checks the line state in its own cycle and is performed only under E or M.
       Bytes not written stay in the store buffer, which asks for ownership again.
   * - Snoop to a store-buffer line that has just got ownership
     - From the line's ownership fill, or from a drain lookup that finds it in E or M, a snoop to the
       line waits until the line's bytes are written, for 32 cycles at most, and so do the snoops behind
       it (``spec_store.rst``, Drain hold).
   * - Ownership error on a store-buffer line and a store joining that line
     - The bytes of a store that joins the line in the cycle of the failed fill stay in the store
       buffer. Every other byte of the line is discarded.
   * - Snoop or eviction and executed loads
     - When a line leaves the cache, the LSU requests a flush from the oldest load that completed with
       data from that line and is younger than the oldest load not yet performed. A load that reaches
       LS3 in the cycle after the line-left event, having read that line, replays instead.
   * - Store-load and load-load checks in one cycle
     - The flush request names the oldest load that either check found, or keeps naming an older one
       already requested.
   * - Load dispatch and the address of the store that its set names, in one cycle
     - The load takes no dependence only if the store is shown set-resolved in that cycle, which is the
       case when the store has no predecessor left in its chain. A store whose predecessor is not yet
       set-resolved is waited on, and the load is released once the chain reaches it
       (``spec_ordering.rst``).
   * - Two store-load violations closer together than their training takes
     - Both flush. The first is trained and the second is not (``spec_ordering.rst``).
   * - Store-set training and a lookup of one of its entries
     - The lookup sees the entry as it stood at the start of its cycle, so a lookup in the cycle of the
       training write finds the old entry.
   * - Periodic clear of the store sets and a training write in one cycle
     - The training write stands.
   * - Periodic clear of the store sets and a lookup in one cycle
     - The lookup sees the entries as they were before the clear. A lookup in the next cycle finds none.
   * - Two load commits in one cycle and a full address-table update queue
     - Both commits are taken. The training record of the second is discarded, and the queued records
       of its load are marked as wrong, so lookups of that load get no prediction until it has
       retrained. A discarded record with no other record of its load in the queue marks nothing
       (``spec_predictor.rst``, "Queue overflow").
   * - A read and a write of one row of a regfile macro at one edge
     - The read data is undefined (X in the RAM wrapper's simulation model), and no user takes it. The
       lookups that meet a write of their row are given under Decode lookup and prediction and, for the
       store sets, in the row on store-set training above. An address-table update never reads its bank
       in the cycle in which the update before it writes the same entry, and training's own reads of the
       store-set id rows never meet a write of their row, so neither trains on such data
       (``spec_predictor.rst``, ``spec_ordering.rst``).
   * - Prefetch fill and store or snoop
     - A value-table fill is dropped if a snoop invalidation or eviction of its cache set, a committed
       store, AMO or SC to its doubleword, or a context change came in the prefetch's LS2 or LS3 cycle or
       in the cycle before its LS2. A store that entered the store buffer earlier drops it through the
       forwarding mask. At the ports a dropped fill shows only as a later lookup that gets no
       prediction.
   * - Load and value prefetch on one bank
     - The load goes first, on either pipe. A prefetch also gives way to a waiting drain on its bank.
       A prefetch enters a load pipe only in a slot that neither a replay nor a core issue wants, so it
       never lowers ``o_ld_issue_ready``.
   * - Two misses to one line under different colours
     - They do not merge. The second waits for the first fill and then misses again, and the L2 snoops
       out the first copy before it grants the second.
   * - Ownership request of a store-buffer line or an atomic, and load misses of its line
     - A store-buffer line or an atomic at the ROB head whose ownership request had to wait on another
       read of its line, or was stale, claims the line, one line or atomic at a time. Until the
       store-buffer line is freed, or the atomic completes or a flush cancels it, a load miss of the line
       that needs a new MSHR waits and a value prefetch of the line is dropped, under any colour. So no
       load or prefetch holds the store or atomic off for more than one fill of its line
       (``spec_cache.rst``, Ownership claims).
   * - Two stores to one line in the store buffer
     - They coalesce into one line. Their bytes keep program order, and lines drain in any order.
   * - Flush and a load in the pipe
     - A pipe operation of a squashed load never writes back or completes, also if its slot was
       dispatched again.
   * - Load and an older AMO or SC to overlapping bytes
     - The load never forwards from it, also once the atomic's data has arrived. Its wakeup, if any,
       is cancelled (``o_wb_cancel``), and it waits until the atomic has completed and then reads the
       cache, which holds the value the atomic left (the old value after a failed SC). It writes back
       after the atomic's ``o_head_cmpl_valid``. A load that executed before the atomic's address reached the STQ is
       flushed by the store-load check. An LR does not hold loads.
   * - Access at the ROB head and the store path
     - An atomic or I/O load starts only when every older store has left the STQ, the store buffer and
       its I/O store queue are empty and no WriteNC is outstanding. I/O stores reach the device in commit
       order, one WriteNC at a time, and an I/O load goes after every older I/O store.
   * - LR and a snoop to its line
     - For 64 cycles after an LR sets its reservation, a snoop to that line waits, and so do the snoops
       behind it. The 64 cycles start in the second cycle after the LR's bank read is granted, which
       is at the earliest the third cycle after its ``o_head_started``. An LR neither starts nor
       restarts the hold-off while a snoop to its line is waiting, and a hold-off already running on the
       line then runs to its end. The hold-off ends when the reservation is cleared, which every SC does
       as it completes (from the cycle after its ``o_head_cmpl_valid``). A snoop invalidation or
       eviction of the line clears the reservation, so a later SC fails.
   * - Atomic and a snoop to its line
     - From the atomic's ownership fill, or from the lookup that finds its line in E or M, until an AMO
       or SC has written the line or an LR has read it, a snoop to the line waits, and so do the snoops
       behind it. This takes a few cycles and keeps a contended atomic from losing its line for ever.
   * - SC and a snoop or eviction of its line
     - The SC writes only if the reservation is set when it is about to write and the write finds the
       line in E or M. A write refused for the line state makes the SC take ownership and check the
       reservation again.
