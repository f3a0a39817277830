Test plan
=========

We verify Gladiolus-LSU on a top-level bench and three unit benches, and ``make test`` runs them all.
The top-level bench (``make tb-tests``) drives the Verilated ``gl_lsu`` from a trace-driven core model, or
from a directed driver that sends lists of accesses straight at the ports. Behind the LSU sit an L2 model
with a second-hart agent and an L2 TLB model. The core model replays the commit trace that QEMU writes
for each test program in ``dv/tests/cases/`` and checks every committed load value against it. Directed
runs check each access at commit against the transaction-level reference model. The cache-cluster bench
(``make unit-dc``) drives ``gl_dc``, ``gl_mshr`` and ``gl_l2if`` directly and reaches cases that are hard
to time from the core ports. The value-predictor bench (``make unit-vp``) drives ``gl_vt`` and ``gl_vpf``
with the real address pipes and MSHR allocator (``spec_predictor.rst``), and the store-set bench (``make
unit-mdp``) drives ``gl_mdp`` against a C++ model.

Every run also checks the port rules of ``doc/interface.rst`` as they happen: wakeup in t+1 and exactly one
of writeback or cancel in t+3, completions only for instructions in the ROB, readies and valids low in
every ready low in every reset cycle and every valid from the second, the link credits and message order in
the L2 model, and the RTL assertions. At the end of a run the L2 snoops every line it granted to the L1
(newest first in each L1 set, stopping in a set once four lines were found there). It lists the lines
again for those granted later, until it lists none and no prefetch is in flight by the prefetch counters,
and then compares the whole memory with the reference model. It then reads the error log and
every counter through the register port and checks them as described under `Counters and registers`_.

Tests and results
-----------------

``dv/tests/tests.list`` names the top-level tests with their program, seed and options, and
``dv/unit/dc/unit.mk``, ``dv/unit/mdp/unit.mk`` and ``dv/unit/vp/unit.mk`` name the unit tests. A test
whose options include ``--tb NAME`` runs on a harness of its own build: ``mdp0`` is
``rtl/builds/gl_lsu_vp1_vpf1_mdp0.f``, ``vpf0`` is ``rtl/builds/gl_lsu_vp1_vpf0_mdp1.f``, ``clear`` is the
default build with a short store-set clear period, and the other five builds go by their file names (for
example ``--tb vp0_vpf1_mdp0``). Only the harnesses that the selected tests name are built, and the
runner fails before it starts when a test names a harness that is missing. Tests of all benches run
in parallel. A test passes when it exits with status 0 and prints its ``PASS`` line. Before its result
line a failing top-level run prints one ``CHECK-FAILED`` line for each check that failed, with the test
name, the check (``target:FIGURE`` for a target that was missed or not measured, else the source of the
check, such as ``scoreboard``, ``rvwmo``, ``vp`` or ``counters``) and its failure count.
``dv/tests/known_failures.txt`` names each test that fails today with the figures it misses and the
reason. The runner reports a listed test as XFAIL, which does not fail ``make test``, only when every
failing check of the run is the target of one of its listed figures and the counts add up to the failure
count of the result line. Any other failing check fails the run, and so does a crash, a time-out or a
missing result line. For example, ``vp_stride_nest_w8`` is listed for ``vp_coverage`` and
``vp_accuracy``, so a wrong committed value in that run fails ``make test``. The unit benches print no
such lines, so none of their tests can be an expected failure. A listed test that passes is reported as
XPASS, and a listed figure that the run meets is reported, so that the list gets updated. ``make test-summary`` then prints the counts of
the top-level, cache-cluster and store-set benches and each measured target next to its requirement, and
says when a figure is below its target.

A subset runs with ``make tb-tests TB_TESTS="dir_smoke prog_misaligned"``. Logs are in
``$(BUILD_DIR)/tests``, ``$(BUILD_DIR)/unit_dc/logs``, ``$(BUILD_DIR)/unit_mdp/logs`` and
``$(BUILD_DIR)/unit_vp/logs``. The closing summary leaves the ``unit-vp`` counts out, and ``make test``
stops before it if a ``unit-vp`` test fails.

Core model
----------

Loads issue as soon as their base register is ready. With ``--early-loads P`` a load is allowed, with
probability P, to issue ahead of older stores whose addresses have not been sent, and the others wait for
those addresses. P defaults to 0.5 in trace runs and in the ``random`` and ``alias`` directed lists, and
to 0 in the other directed lists, whose figures and corner cases assume in-order addresses. So loads
overtake stores at random, violations happen, and the store-load check runs at the top level.

The core model honours every flush request. A load that ``o_flush_req_rob_id`` names is not committed in
that cycle, and the core flushes from it, inclusive, one to four cycles later and executes it again. Each
new request is counted once: as a violation when an older store that overlaps the load sent its address in
the cycle before the load issued or later, and as an exposed-load flush otherwise. The result line of a
trace run prints both counts (``violations=``, ``exposed=``), and ``--target violations>=1`` or
``--target exposed>=1`` fails a run in which they do not happen. The register block's two counters of
these events are checked against the flush requests seen at the port (`Counters and registers`_). The
core model's split between the two is a guess from the port timing, so only their sum is compared.

An SC that fails where QEMU's succeeded runs the LR/SC loop again from its LR. The core model accepts
this only if the L2 model saw a snoop or WriteBack of the SC's line, or a fill of another line into the
same L1 set ({colour, PA[11:6]}), since 128 cycles before the LR. The fill stands for a clean eviction,
which clears the reservation and has no message of its own. The figure ``sc_retries`` counts the loops
run again.

An instruction dispatches no earlier than three cycles after its decode, so a load can dispatch in D+3
with the prediction of that cycle. ``--dispatch-delay MIN:MAX`` draws each instruction's wait from MIN to
MAX cycles instead (3 by default), and dispatch stays in program order, so a load with a short draw waits
for an older one with a long draw. The core model takes ``o_pred_valid`` and ``o_pred_tag`` as the cycle
starts, but ``o_pred_value`` is a late output, so it reads the value only once the inputs of D+3 have
settled. A load dispatched in D+3 first drives a placeholder on ``i_disp_ld_pred_value``, and the harness
then drives the late value and settles the inputs again before the clock edge. A load dispatched later
takes the copy that the core model kept at the end of D+3. The run fails if ``o_pred_value`` changes when
the dispatch that takes it is driven, because the value must not depend on the inputs of its own cycle.
A cycle-based simulation cannot tell when in the cycle the value settles, so the 0.7 ns budget itself is
left to the output delay in the SDC and ``make synth``.

The page-fault handler of the core model maps the page and then executes SFENCE.VMA for the faulting
address, once the store path is empty, before it executes the instruction again. The LSU may keep the fault
of a walk until an SFENCE.VMA, as the RISC-V privileged specification allows without Svvptc. A page that
faults again after its SFENCE.VMA fails the test.

Value predictor checks
----------------------

Every trace run carries a model of the predictor (``dv/harness/vp_model.cpp``) that watches the core-side
ports. It follows each load from its decode lookup to its commit, keeps an address-table entry for every
load PC, trained from the commit stream with the table of ``spec_predictor.rst``, and keeps the committed
memory image of this hart. The design trains its table some cycles after commit, at a time the
specification leaves open, so the model checks only what follows from the commit stream and from the port
timing.

The model's confidence is an upper bound on the design's. It applies every rule of the training table
except the one for a load that took a byte from the STQ, because whether a byte came from the STQ depends
on when the older store committed relative to the load's last pass. The model also trains on loads that
commit during the address table's sweep after reset, whose bank writes the design drops, keeping only the
entries that its write-through buffer holds when the sweep ends. Both can only lower the design's
confidence. The model computes the address-table index and the 12-bit in-flight key of
every load PC as ``spec_predictor.rst`` gives them. Two PCs that share a key add to each other's in-flight
counts in ways the model does not follow, so the predictions of such PCs are not checked, and the run
reports how many were skipped. A key can be shared by PCs 8,064 bytes apart (``spec_predictor.rst``), so a
program's own loads can collide, and so can the handler of misaligned accesses, which runs at its own PCs.
Two PCs that share only the index, which can be 1,040 bytes apart, replace each other's entry at commit.
That can only lower the design's confidence, so their predictions are checked as usual.

A full AT update queue discards the second training record of a cycle (``spec_predictor.rst``, "Queue
overflow"). The model cannot see the queue, so it keeps an upper bound of its records: up to two in per
cycle, none out below four records and one out from four up. When the bound is at 8 at the start of a cycle
with two load commits, the second record may be lost. A discard that marks its load's queued records only
lowers the design's confidence. One that marks nothing leaves the entry one instance behind and drops the
instance from the in-flight count, so the design may predict one stride short for each such record after
the version it predicts from. The model accepts those shorter addresses as well, for the versions older
than a possibly lost record. The bound is loose and allows discards where the design has none, for example
4,091 in ``vp_record_four``, whose queue never holds more than 4 records. In ``vp_queue_overflow``,
``vp_record_four`` and ``vp_tight_loop`` no prediction matched only a shorter address (``make tb-tests``).
Every run reports both counts on its model line.

For every ``o_pred_valid`` in cycle t the model checks the following:

* The lookup of the same decode tag on the same lane was made in cycle t-3 (DR-13).
* The lookup was not made in the address table's sweep, the 128 cycles from the first cycle with
  ``i_rst_n`` high after any reset (``interface.rst``).
* The entry could be at confidence 7. Let p be the number of older instances of the PC since reset, counted
  at the lookup, committed or still in flight (in the LDQ, or looked up and not yet dispatched). For each
  of the entry's last 64 versions j (the state after commit j) whose confidence is 7, the predicted address
  is last_j + stride_j x (p - j + 1). Without such a version the prediction fails.
* The access at one of those addresses fits in a doubleword, and the value, sized and extended as the
  lookup asked, equals the committed image after the commits of cycle t-3 or of cycle t-2. A store updates
  the value table in the cycle after its commit and the lookup reads it in cycle t-1, so a store committed
  in t-2 may or may not be seen. A value that matches only an older image fails (correctness rule 3).
  While an AMO or SC is under way at the ROB head, the value it writes is accepted as well.
* No atomic (AMO, LR or SC) that was dispatched in or before the lookup cycle is still uncommitted, because
  an atomic in the STQ withholds every prediction.

At dispatch the model also checks that a load with ``i_disp_ld_pred_used`` carries exactly the value that
``o_pred_value`` gave for its decode tag in D+3, the value checked above, whether the load is dispatched in
D+3 or later. It counts the used predictions that proved right by the cycle of their dispatch, as the
figures ``vp_correct_d3`` and ``vp_correct_later``.

Any recent version is accepted because the design counts the instances whose updates it cannot see yet, so
all versions of a steady stride give the same address, and after a change of stride an older version
legally gives an address that the newer one would not. Such a prediction is wrong and the LDQ check
catches it. Sixty-four versions is a bound of the model, not of the specification. The committed image is
kept by physical address. It holds this hart's committed stores and every write of a second-hart agent
(the L2 model tells the predictor model of each one before it changes memory), over the L2 model's memory,
and it is read through the current translation. An agent writes only while it holds the line unique, so
the L1 and the value table have given the line up and the write is the latest value of its bytes.

``make vp-model-check``, part of ``make test``, feeds the model hand-made port sequences and confirms
that it accepts a confident prediction of the committed value, of a value just stored and of a value the
second hart wrote, and that it
rejects a prediction from the wrong address, one below confidence 7, one older than a committed store, one
that returns this hart's store after the second hart overwrote it, and one that comes two cycles after its
lookup. Another sequence commits an older store to the predicted doubleword between a load's dispatch and
its writeback, and checks that the model counts one store race and one wrong prediction made with a store
in flight. Two more dispatch an AMO before a lookup, and the model must reject the prediction while the
AMO is in flight and accept it once the AMO has committed. Two more look up a load of the same index and
another key just before a confident load, and the model must check the confident load's prediction,
accepting the right address and rejecting the one that counts the other load. Two more make a
prediction of a lookup in the sweep, which must be rejected, and of one after it, which must be accepted.
The last two commit six pairs of loads, the confident load on lane 1, either a pair a cycle, which fills
the queue bound, or a load a cycle, and then predict one stride short. The model must accept the
prediction after the pairs and reject it after the single commits.

The core model checks the rest of the recovery: that a wrong used prediction completes with
``o_ld_cmpl_flush_younger``, and that no instruction that consumed a wrong value commits.

Coverage is the share of committed plain loads (atomics excluded) that carried a used prediction. Accuracy
is the share of those used predictions whose value equals the value the load wrote back. The core uses
every prediction that arrives. Each trace run prints both on its result line, and ``make test-summary``
reports the coverage of each ``vp_stride_`` test and of ``vp_tight_loop`` against the 40% target, and the
accuracy over the used predictions of all trace runs against the 99.5% target. The strided-array kernels
and ``vp_tight_loop`` also carry both targets themselves, and ``vp_record_fields`` carries a stricter
coverage floor (see the cover points).

Two tests check that a prefetch held back by gl_agu costs one cycle and does not hold back the engine.
``vp_pf_stall`` runs a strided loop whose last confident lookups prefetch past the end of its array into
lines that miss, then a loop-invariant load of bank 0 in set 0 at one instance a cycle with the other
load pipe idle. The figure ``vp_coverage_range``, the coverage of the loads whose PCs lie between two
program symbols (``--vp-range``), must reach the 40% of the strided kernels on that loop. ``vp_pf_stride64``
loads a new set of bank 0 at one instance a cycle and must reach 40% over the run. ``vp_pf_stall_alone``
(the invariant loop alone) and ``vp_pf_stride64_slow`` (one iteration in two cycles) run the same loops
without the stall and carry the same targets. The figure ``pf_issued`` gives PF_ISSUED at the end of a
run.

The model does not check the following:

* the rule for a byte from the STQ, the prefetch distance and the prefetch addresses, because none of
  them shows at the ports (a prefetch that misses sends a ReadShared that cannot be told from a load's),
* lookups lost to update reads (DR-11), because no port or counter shows them. The model counts confident
  lookups that got no prediction, which also counts value-table misses and store-set blocks,
* the store-set gate of the use rule, because the model has no store-set predictor,
* the STQ match, the VT-write match and the store-dependent condition of the use rule, because when a
  store's address reaches the STQ and whether a load took a byte from it depend on timing. A prediction
  that one of them should have withheld is still checked against the committed image above, and a wrong
  one made with an older store to its doubleword in flight is counted in the model's report line,
* the value-table clear on SFENCE.VMA, because no test changes a mapping under a running program.

The value-table clear on a satp write and on a privilege change (DR-8) is tested by ``vp_switch``. Once a
marker load has committed and the fence after it holds dispatch, so that no access is in flight, the
testbench moves satp to a second page table that maps every segment to other physical pages, and later
moves the privilege to M, where the physical address is the virtual one. It copies the committed contents
to the new pages first, so the trace stays right. The program then rewrites the array and reads it again.
A value-table entry left over from the old pages would return the value from before the rewrite, because
the stores update only entries of the new physical addresses, and the model reports it as older than the
committed image. The core model itself keeps satp and the privilege constant, so the testbench overrides
both inputs from the switch on.

Counters and registers
----------------------

The testbench reaches the register block only through the register access port, one access at a time,
as software would. Every read is checked as it returns: CTRL must hold the value last written (0x7 after
reset), BUILD the value that ``--build-bits`` names, and a counter must not be lower than the last read or
write of it since the last reset.

At the end of every run, after the final snoops, the testbench reads every register and compares each
of the fifteen counters with a count of its own since the end of the last reset. ``registers.rst`` defines
each counter either by a port event or by an internal event. A port event is counted by a monitor on the
ports and must match exactly. Where the core model, the directed driver or the predictor model keeps its
own count of the same thing, the counter must match that as well, or must not be below it where the
model sees only committed instructions. An internal event cannot be seen from outside, so the ports only
bound it. A counter that breaks its rule fails the run.

With ``--reg-traffic`` the testbench also reads every register in the background while the program
runs. A read of LOADS, STORES, MISSES, PRED_MADE, PRED_USED or PRED_WRONG taken in cycle t must lie
between the monitor's count up to the end of cycle t-3 and its count up to the end of cycle t-1. The
window lets a read miss the events of the two cycles before it, so the check holds for counters that
take their events from a register, and it still catches an event that is lost or counted twice. Reads in
the power-on sequence are left out, because it writes the counters. A run with ``--reg-traffic`` in which
no read was checked this way fails.

The build comes from ``--build-bits``, and a run without it is on the full build, so the zero counters
of a build without a feature are never taken from BUILD. Outside ``--counter-at`` (below), counters are
written only in the power-on sequence of ``--reg-traffic``, before the core starts, so no event is lost to
a write.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Counter
     - Rule
     - Kind
   * - LOADS
     - The high bits of ``i_commit_ld_valid``, and the loads that the core model or directed driver
       committed.
     - Exact
   * - STORES
     - The cycles with ``i_commit_st_valid`` and ``o_commit_st_ready`` high, and the stores that the core
       model or directed driver committed.
     - Exact
   * - MISSES
     - The ReadShared, ReadUnique and Upgrade requests on the link.
     - Exact
   * - FILL_BYTES
     - 32 for every GrantData beat to an MSHR id whose ReadShared, ReadUnique or Upgrade is still
       unanswered, except a beat with the error flag and the second beat after a first beat with it.
     - Exact
   * - PRED_MADE
     - The high bits of ``o_pred_valid``. With the VP bit of CTRL clear this stays at the predictions
       that were already registered, while the value table goes on looking up.
     - Exact
   * - PRED_USED
     - The loads dispatched with ``i_disp_ld_pred_used`` (ready high, no flush), at least the committed
       plain loads that carried a used prediction in the predictor model.
     - Exact
   * - PRED_WRONG
     - The high bits of ``o_ld_cmpl_flush_younger``, at least the predictor model's committed used
       predictions that differed from the value written back, and at most PRED_USED.
     - Exact
   * - VT_HITS
     - From the count of ``o_pred_valid`` to the decode lookups. Every prediction comes from a value-table
       hit, but a hit gives no prediction when CTRL clears VP, the access crosses a doubleword, a store
       set names a store or an older instance of the load holds the entry, and none of that shows at a
       port.
     - Bounded
   * - PF_ISSUED, PF_DROPPED, PF_FILLED
     - Issued equals filled plus dropped, since no prefetch is in flight at the end of a run, and issued
       is at most the decode lookups, because each candidate comes from one confident lookup. Which
       candidates are taken and how each ends depends on the value table, free pipe slots and busy MSHRs.
       A prefetch hit shows at no port, and a prefetch's ReadShared looks like a load's, so no port
       monitor can count the ends one by one.
     - Bounded
   * - HITS, BANK_CONFLICTS
     - Hits, bank conflicts and ReadShared requests together at most two per cycle. A load-pipe pass ends
       as one of them, and only a load or prefetch miss sends a ReadShared (ReadUnique and Upgrade come
       from the store buffer). In a run that dispatches no store, hits at least the load-pipe writebacks
       (a writeback two cycles after a wakeup on the same pipe), because nothing can forward. The tag
       compare and the bank grant are not seen at a port.
     - Bounded
   * - VIOLATIONS
     - At most one per store address taken on the store-address port. The search and its result are
       internal.
     - Bounded
   * - EXPOSED_FLUSHES
     - At most one per ReadShared, ReadUnique, Upgrade or SnpInvalid, the messages behind every eviction
       and snoop invalidation.
     - Bounded
   * - VIOLATIONS and EXPOSED_FLUSHES together
     - At least the distinct flush requests. A request counts once per load it names, and again for the
       same ROB id only after a flush squashed that load. Both counters also count checks whose request
       merged into one already raised, so the requests are only a lower bound.
     - Bounded

In a build without the value predictor the four prediction counters must read zero, and in a build
without the prefetch engine the three prefetch counters. Directed runs make no decode lookups, so there
the rules above hold the value-table hits and the prefetch counters at zero as well.

Counter writes and reads in mid-traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``--counter-at CYCLE:NAME:VALUE`` writes LOADS, STORES, MISSES or PRED_MADE through the port at a cycle
counted from the end of the power-on reset, while loads and stores commit. ``--counter-reads`` keeps a
read of one of these four counters pending in every cycle of the run, queues eight more behind the CTRL
read at the mid-run reset, and drives ``i_commit_ld_valid`` and ``i_commit_st_valid`` high in every reset
cycle.

The port monitor keeps its count of each of the four port events for every cycle. A read taken in cycle r
must return the events of the cycles from the end of the last reset to r - 2. After a write of V taken in
cycle w it must return V plus the events of w to r - 2, because ``registers.rst`` drops the events of the
cycle before w and counts those of w. Every read is compared exactly, the final ones too, and the
end-of-run rules above see a written counter as if its write had set it to the monitor's count up to the
cycle before w. Commits offered during reset must not be counted, so a read in the first two cycles after
the reset must return zero. A run fails if a planned write was not taken, if no read was checked, or,
with ``--reset-at``, if no counter read was taken in the first three cycles after the reset. The exact
check takes the place of the window check that reads in the run otherwise get, because a written counter
lies outside that window. ``--counter-at`` therefore needs ``--counter-reads``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``reg_counter_write``
     - ``mixed_sizes`` with LOADS written twice, then STORES, MISSES (to zero) and PRED_MADE, 400 cycles
       apart.
   * - ``reg_counter_write_reset``
     - The ``random`` directed list with three writes before a reset at cycle 1,500 and two after it.

Run-time enables
~~~~~~~~~~~~~~~~

``--ctrl-at CYCLE:VALUE`` writes CTRL through the port at a cycle counted from the end of the power-on
reset, in mid-traffic, with every other check of the run in place. The specification does not say how
soon a write takes effect, so we allow 8 cycles (the write, the three prediction stages and a margin) and
check the following:

* From 8 cycles after a write that clears bit 0 until bit 0 is set again, ``o_pred_valid`` stays low.
* 8 cycles after a write that clears bit 1 the testbench reads the prefetches-issued counter, and again
  right before the write that sets the bit (or at the end of the run). The two reads must be equal.
* Each violation the core model counts is credited to store sets enabled or disabled by the CTRL value at
  the time. Violations in the 256 cycles after a change of bit 2 are left out, because a load dispatched
  before the change keeps its old store-set answer until its store's address arrives, which in
  ``ss_clear`` takes twelve 13-cycle ALU operations. The figures ``mdp_on_violations`` and
  ``mdp_off_violations`` take a ``--target``, and so does ``mdp_off_violation_pct``, the disabled
  violations per hundred loads committed while store sets were disabled.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``ctrl_vp_off``
     - ``stride_sum_d8`` with the writing agent and value prediction disabled from the start. No
       prediction may be used.
   * - ``ctrl_vpf_off``
     - ``vp_invariant_store`` with the prefetch engine disabled from the start. Demand loads must fill the
       value table instead, so at least one prediction is used, and no prefetch is issued.
   * - ``ctrl_mdp_off``
     - ``ss_once`` with store sets disabled from the start. Loads never wait, so at least 150 of the 200
       iterations violate, as in ``ss_once_mdp0``.
   * - ``ctrl_vp_toggle``, ``ctrl_vpf_toggle``
     - ``stride_sum_d8`` with the writing agent and branch flushes, the feature switched off and on again
       three times.
   * - ``ctrl_mdp_toggle``
     - ``ss_clear`` on the default harness (no clear in the run), store sets switched off and on twice.
       With store sets enabled at most the first violation may happen, because the tables keep training
       while the bit is clear. With them disabled at least 75 of every 100 iterations must violate, the
       share that ``ss_once_mdp0`` requires.
   * - ``ctrl_all_toggle``
     - ``prefix_sum`` with the writing agent, shuffled issue and late responses, with the three bits
       changed together and one at a time.

Register access and reset
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``--reg-traffic`` the core waits after every reset until a check sequence has run on the port. After
power-on the sequence reads CTRL, the error registers, BUILD and every counter (all zero), then writes each
counter with a 64-bit pattern and reads it back, and writes and reads it back as zero. After a mid-run
reset the first access is a CTRL write of zero that was offered in every cycle of the reset. It must be
taken only once the reset has ended, and the read after it must return zero. The error registers and the
counters must read zero again, and CTRL is written back to 0x7 before the core starts. Outside the
sequences the port reads every register in turn and writes zero to ERR_STATUS, which clears nothing, so
accesses are pending when the mid-run reset comes. ``--ctrl-at`` goes without ``--reg-traffic`` and
``--reset-at``.

``interface.rst`` asks for every ready output to be low while ``i_rst_n`` is low, and also says that
inputs are sampled at the rising edge and outputs change only after it. We take the two together to mean
that a reset takes effect at the first rising edge at which ``i_rst_n`` is low. A read taken in the cycle
before that edge therefore still returns its data in the first reset cycle, and the testbench checks that
data. From the second reset cycle on ``o_reg_ready`` and ``o_reg_rvalid`` must be low, like every ready and
valid output, so a read that a high ready let in during the first reset cycle would show as read data in
the second and fail the run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``reg_reset_directed``
     - The ``random`` directed list with the snoop agent and a reset at cycle 1,500.
   * - ``reg_reset_short``
     - The same with branch flushes and a reset of two cycles.
   * - ``reg_reset_trace``
     - ``mixed_sizes`` with a reset at cycle 3,000.
   * - ``reg_reset_predictor``
     - ``stride_scale_w24`` with predictions and prefetches in flight, branch flushes and backpressure,
       and a reset at cycle 9,000.

Error log and the idle payload
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``--err-poll`` the testbench reads ERR_STATUS whenever the port is free. When VALID is set it reads
ERR_ADDR and ERR_INFO and then writes the bits it read back to ERR_STATUS, which clears them. Each entry
must be the first imprecise error reported since the clear before it, with its address and source.

``--err-other-writes`` holds each logged error a little longer. After ERR_ADDR and ERR_INFO are read, CTRL
is written with the value it holds, and ERR_ADDR, ERR_INFO, BUILD and one unlisted address are written
with all ones (the unlisted address is 0x028, 0x0f8, 0x178, 0x208, 0x408, 0x808 or 0xff8, in turn). Each
of these writes has bit 0 set and must change nothing, because a later error is not recorded until VALID
is cleared. ERR_STATUS, ERR_ADDR and ERR_INFO are then read again, and the run fails unless VALID is still
set and the address and source are unchanged. The figure ``error_log_holds`` counts these checks.

``--reg-junk`` drives random write data in every cycle that carries no write, and a random write bit and
address in every cycle in which ``i_reg_valid`` is low. Half of those addresses name a listed register, so
an idle cycle often looks like a write to it. ``interface.rst`` has the register block ignore all of it.
The figure ``reg_junk_writes`` counts the idle cycles shaped as a write to a listed register, and
``error_log_junk_cycles`` counts the cycles with write data bit 0 set and no write between a read that
found VALID and the clear. Junk that cleared VALID would lose the logged error, and the next entry would
then fail the first-error check.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``audit_errlog_other_writes``
     - The ``random`` directed list with an error on about 20% of the WriteBackAcks and ``--err-other-writes``,
       with at least 100 entries and 100 holds.
   * - ``audit_errlog_idle_payload``
     - The same with an error on about half of the WriteBackAcks and ``--reg-junk`` instead, with at least 200
       entries and 200 junk cycles while an error was held.
   * - ``audit_reg_probe_junk``
     - ``audit_reg_probe`` with ``--reg-junk``. CTRL and the counters are read at the end of the run as in
       every run, after at least 300 idle cycles shaped as writes.

Translation across reset
~~~~~~~~~~~~~~~~~~~~~~~~

A mid-run reset restores the memory image of the start of the run, page tables included, so by default
every page keeps its frame. In a directed run with ``--satp``, ``--reset-remap`` moves every page of the
list to a frame 1 GiB higher during the reset and fills the new frames with fresh random data, and
``--reset-invalid-pages N`` clears the valid bit of N of its pages. The reference model walks the changed
tables. A load that still uses a translation from before the reset reads the old frame and fails its value
check, and an access to an invalidated page that completes without its page fault fails as well.
``--asid N`` sets the ASID in satp (1 by default) and ``--global`` sets the G bit of every leaf. Both
matter, because an entry left over with ASID 0 never matches an access under ASID 1 unless it is global.

``--reset-on-walk`` holds the reset from ``--reset-at`` on until the L2 TLB model has a walk in flight.
With ``--tlb-answer-at-reset`` the model then presents that walk's response, walked on the old tables, in
the first reset cycle, as a response register reset at the same edge would. The LSU must ignore it, and the
run fails if no walk was in flight to answer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``dir_reset_walk_remap_asid0``
     - Sv39 with 4 KiB pages under ASID 0. The list touches eight pages, which the DTLB holds at once. The
       reset comes at cycle 100 or later with a walk in flight, which is answered in the first reset
       cycle, and every page moves.
   * - ``dir_reset_walk_remap_global``
     - The same in Sv48 and S-mode with global pages under ASID 1, and two pages made invalid.
   * - ``dir_random_reset_walk_early``, ``_mid``, ``_late``
     - 40 pages, more than the DTLB holds, so walks go on through the run. Walks take 30 to 120 cycles and
       half the requests are held, with branch flushes and backpressure. The reset comes from cycle 500,
       1,500 or 3,000 with a walk in flight, every page moves and three are made invalid. They run under
       ASID 0, ASID 1 and global pages in turn, and the first and last answer the walk in the first reset
       cycle.

Atomics, I/O accesses and the ROB head
--------------------------------------

The core model dispatches an atomic as a load lane and the store lane in one group, sends its address and
(for SC and AMO) its data on the store ports, and waits for ``o_head_started`` and ``o_head_cmpl_valid``. It
never flushes an access from its ``o_head_started`` until it commits, so an access runs once. With
``--interrupt-sweep N`` the n-th atomic or I/O load to reach the ROB head gets an interrupt (n mod N) cycles
after it got there. Before or in the cycle of ``o_head_started`` the interrupt flushes the access, which runs
again, and after it the interrupt waits until the access commits. The run fails unless the sweep hit all three
cases, because a sweep that never reaches the start checks nothing.

Each committed value is checked against the trace, which QEMU cannot give for everything these tests do. The
core model then follows the program's own loop instead of failing:

* An LR or AMO that returns a value which the release agent replaced only after the atomic's
  ``o_head_started`` runs again, as the program's spin loop would. An old value read after the agent's write
  fails the run. An AMO runs again only when its write leaves memory unchanged (``amoswap`` of 1 onto 1, ``amoor``
  with 0), so a second execution is harmless.
* An SC that fails where QEMU's succeeded sends the loop back to its LR, but only if the L2 answered a snoop or
  took a WriteBack of the line since the LR. Otherwise the run fails, and so it does after 16 failures in a row
  among the attempts that took no trap between the LR and the SC.
* An atomic to the I/O region faults, and the handler skips it. The programs give such atomics operands that
  leave memory as it was, so the trace stays right.

``--error-own N,N,...`` sets the error flag on the ownership grants with those numbers, counting every
Grant or GrantData for a ReadUnique or Upgrade from 0 over the run. ``amo_own_error`` runs eight atomics
(AMOs of both widths and an LR/SC pair) on lines that nothing has read, and a fence keeps the loads that read
them back until the end, so each attempt of an atomic sends exactly one ownership request. The
``atomic_own_error`` tests put the error on every other grant. Each atomic must then complete on the head
port with the access fault of its kind (7, or 5 for LR) and with its effective address as tval, which
under Sv39 and Sv48 differs from the physical address. The handler runs it again and the next grant
succeeds. The scoreboard accepts such a fault only against an ownership error on the atomic's line that no
other fault has taken, and the figure ``ownership_error_faults`` counts them, exactly 8 in these tests. An
error taken this way is precise, so it loses no store and ERR_STATUS must not log it (``registers.rst``).

``atomic_own_error_interrupt`` adds interrupts at the ROB head, so some atomics are flushed while their
ReadUnique is out and the error reaches no access. The scoreboard takes an ownership error that no fault
explains as the head engine's when no plain store to its line has committed before the error, because the
engine runs only while the store buffer is empty. Such an error must follow an interrupt of an atomic to
that line, it drops no store, and the line's final contents are compared with the reference model like any
other line, so the atomic's later run must have written it. The figure ``flushed_atomic_errors`` counts
these errors. Every other ownership error is a store-buffer line's, whose line must keep its old contents.

The error log must hold the imprecise error that the specification reports first. Errors are ordered by the
cycle of their first response message, and a flushed atomic's error counts three cycles late
(``spec_store.rst``). When an atomic's error and an error that arrives exactly three cycles after it tie,
the log may hold either, because the order of that tie is not stated.

The L2 model has a device at the base of the I/O region (``dv/harness/io_device.h``). Its doubleword at
0x40_0000_0100 is a FIFO, and every ReadNC of it pops one entry, whatever the size. A ReadNC answered with an
error pops nothing. The reference model numbers the entries by the FIFO reads committed before, so an I/O load
that runs twice, or a ReadNC that a flush should have cancelled, shows up as a wrong value, and at the end of
the run the device's reads must equal the committed ones. The rest of the region reads and writes as memory.
Every ReadNC must also follow an ``o_head_started`` of an I/O load by at least one cycle, one ReadNC per start.
An AMO that ran twice shows up in the old value of the next AMO to its doubleword and in the final memory
compare.

Two second-hart agents serve these tests. The snoop agent of the other tests takes lines and gives them back
unchanged, and ``--agent-symbols`` limits it to the lines of the named symbols. The release agent
(``--release-agent OLD``, ``dv/harness/release_agent.h``) works through rounds named by the symbols
``agent_flag_N`` and, optionally, ``agent_data_N``. Memory starts with OLD in each flag and zero in each data
doubleword. Once the L1 has owned a flag's line for 10 to 90 cycles, the agent writes the data and then the
flag, each under unique ownership, with the values the program saw under QEMU.

The checks and their bounds are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule
   * - Snoop latency (``--check-holdoff``)
     - Every snoop is answered within 96 cycles of being sent: the 64-cycle hold-off and 32 cycles for the
       snoop ahead of it and the answer.
   * - LR hold-off (``--check-holdoff``)
     - A snoop sent 4 or more cycles after an LR's ``o_head_started``, when no other snoop of the line was
       waiting, is not answered before 60 cycles after that start or the next SC to the line, whichever is
       first, unless the reserved line has left the L1 (a WriteBack of it, or an answer without the line
       after a fetch into its set).
   * - Spin release
     - The agent gets a flag line within 200 cycles of asking, and no atomic returns the old value more than
       200 cycles after the agent's write.
   * - Store path
     - When a FENCE commits, and when an atomic starts, every doubleword written before it is owned by the L1
       (E or M in the L2's directory) or holds the reference value in the L2.
   * - Ownership
     - When an AMO or LR starts, the L2's directory lists its line as E or M for the L1.

The store-path check cannot see a store that waits in the store buffer while its line is already owned, so
it catches only a store path that reports empty before it has asked for ownership. Acquire ordering is
checked by value in ``prog_acquire_litmus``, whose loads must not return data from before the agent's write.
Whether the racing interleaving happens in a run is not counted, and the full check of outcomes against the
RVWMO-legal set is not part of these tests.

Second hart and RVWMO checker
-----------------------------

The second hart is an agent in the L2 model. The original agent (``--agent``) takes lines and gives them
back unchanged. The writing agent changes the data that the program reads, so a load may legally return
a value that QEMU never saw, and the loads of the doublewords it writes are decided by an RVWMO checker
instead of the exact comparison with the trace.

With ``--agent-write`` the agent chooses up to 16 lines (``--agent-lines``) that the program reads,
preferring lines it also writes. About every ``--agent-period`` cycles it takes one of them, in half the
cases the one most recently granted to the L1. It also takes a line in the cycles right after its grant
whenever other fills are still outstanding, because younger loads of that line may then have completed
ahead of older loads that wait for their fills, which is what the exposed-load check must catch. In 70% of
the steps it takes the line unique and writes one to three doublewords with fresh values (their top bytes
are 0xa6a6), otherwise it only snoops, shared in one of five cases. A line touched by an access that crosses a
doubleword or by an atomic is never chosen, because the core model emulates the first with byte accesses
and the second runs at the ROB head, both outside the checker. With ``--agent-litmus NAME`` the agent
instead repeats a script on the doublewords ``litmus_x`` and ``litmus_y`` of a litmus program, waiting up to
``--agent-gap`` cycles between steps. The agent's writes go into the L2's memory in the cycle in which the
line is granted to it, and the L2's order of writes is the coherence order.

Own stores
~~~~~~~~~~

A store of this hart cannot be seen by the L2 until it is written into the L1 under E or M. The harness
does not see that write, so the agent only writes a doubleword when every own store to it committed
before a cycle in which ``o_store_path_empty`` was high. Such a store was in the cache under ownership
before the agent's snoop, which takes it along, so it comes before the agent's write. A store that commits
later cannot be written before the agent lets the line go, so it comes after. The checker therefore puts
each own store into the coherence order of its doubleword at its commit. The price is that the agent holds
back writes to doublewords with recent stores while the store path stays busy. The result line of every
trace run reports how many.

How a load is decided
~~~~~~~~~~~~~~~~~~~~~

The checker sees every committed instruction in program order. It gives each load a place in the global
memory order, counted as the number of agent writes before it. The value of a doubleword at place n is
its initial value overwritten, in coherence order, by every own store older than the load and by the
first n agent writes. The load takes the earliest place that gives its value and is no earlier than:

* the place of every load before a FENCE whose predecessor and successor sets both hold r,
* the place of the load that produced its base register, through any chain of register operations, also
  when that load's value was predicted (address dependency),
* just after the agent write that an earlier load of the same byte returned, unless an own store to that
  byte came between them (read-read coherence),
* just after every agent write to the doubleword that ended more than two cycles before the load issued.

The place must also come before the first agent write to the doubleword after the load's writeback. When
no place fits, the run fails with the value seen and the values the allowed places give. Every bound is a
lower bound set by earlier loads, so the earliest place is the best choice for every later load, and the
checker accepts a value only when some global memory order gives it. Write-read coherence is part of the
value rule, and read-write coherence follows from the time bounds, because a store commits after the
older load wrote back.

When the agent reads a doubleword (the store-buffering and load-buffering tests), the value it finds must
hold every own store committed before the last cycle with an empty store path, and may hold any later
committed one, in program order.

The checker refuses some values that RVWMO allows. The two time bounds, and the rule that an agent read
sees the stores written under ownership, describe what an invalidation protocol must deliver, not RVWMO:
a load that returns a value overwritten before it issued, or one written after its writeback, fails
although some order would allow it. Atomics are built, but the checker leaves them out. The writing
agent never chooses a line that an atomic touches, and the checker has no rule for the aq and rl bits or
for the order of an atomic against other accesses. Acquire ordering is checked by value in
``prog_acquire_litmus`` instead (see above). The checker also does not cover a load ordered behind a
store that depends on an earlier load (a dependency through memory). In both cases it can accept a value
that only such a rule forbids. The byte loads
that emulate a misaligned load do not carry the address dependency of the instruction they replace.
The dependents of a watched load use the trace's value in the core model, because QEMU ran without the
agent. RVWMO dependencies are syntactic, so their ordering is still checked, but a dependent's address
does not follow the agent's value. The pointer test masks the version bits that the agent adds, so there
the address is the same either way.

Every other load is compared exactly with the reference model. At the end of the run the reference
model takes the coherence-last value of every doubleword that the checker holds before it is compared
with the L2's memory.

Ordering tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it runs
   * - ``lit_mp``, ``lit_mp_fence``
     - Message passing: the agent writes x and then y, the program reads y and then x, without and
       with FENCE r,r.
   * - ``lit_mp_ptr``
     - Message passing through a pointer in y to x, with the version in its low six bits. The read of x
       depends on the read of y through its address, and the read of y can be predicted. Whether a
       prediction was used in the run is not counted.
   * - ``lit_corr``
     - Two reads of x in a row, and a word read of its upper half, while the agent writes x.
   * - ``lit_sb``, ``lit_sb_tight``
     - Store buffering with FENCE rw,rw: the program writes x and reads y, the agent writes y and reads
       x, with up to 40 and up to 6 cycles between its steps.
   * - ``lit_lb``
     - Load buffering: the program reads x and writes y from it, the agent reads y and writes x.
   * - ``rnd_*``
     - The strided kernels and ``prefix_sum``, ``spill_reload``, ``forward_partial``, ``mixed_sizes`` and
       ``pointer_chase``, with the writing agent on 256 lines every 25 cycles, loads issued early and in
       shuffled order (``--issue-shuffle 0.5``), and L2 responses delayed by up to 40 cycles in 30% of
       the cases, so that fills return out of order. Every run must have exposed-load flushes. The
       kernels in which a load reads a doubleword stored a few instructions before (``prefix_sum``,
       ``spill_reload``, ``forward_partial``) must also have violations. The strided kernels store an
       array and read it back a pass later, and ``mixed_sizes`` computes its store and load addresses
       from one chain, so they have no store that a load can overtake. Every run must also return agent
       values, except ``spill_reload`` and the ``stride_scale`` kernels, which store in every iteration:
       the store path never empties, so the agent holds back its writes to the doublewords they stored
       (``Own stores`` above).
   * - ``ss_once``, ``ss_once_mdp0``
     - A store whose address comes twelve ALU operations late, then a load of its doubleword, 200 times.
       With store sets the load violates once and then waits, so the run must have exactly one
       violation. Without them (``--tb mdp0``) it must have at least 150.
   * - ``ss_merge``
     - Two stores and two loads in one loop body whose addresses change in three phases, so that two
       store sets form and then merge. Exactly three violations are allowed.
   * - ``ss_late_0`` to ``ss_late_100``, ``ss_late_mdp0``
     - A store whose address comes from a load, and a load of its doubleword behind it, with loads issued
       early at rates 0, 0.25, 0.5, 0.75 and 1. At most one violation is allowed with store sets, and
       none at rate 0. The stores of several iterations are in flight and their addresses can come out of
       order, so these tests depend on the store chains of ``spec_ordering.rst``.
   * - ``ss_clear``
     - ``ss_once`` 1,000 times with a 13-cycle ALU, on a harness whose store-set table clears every
       16,384 cycles (``--tb clear``). The run takes 24,635 cycles (``make test``), so the clear falls
       between its first and last iteration, and it must violate exactly twice, once before the clear
       and once after. The cycle limit of 32,000 keeps a second clear out of the run.
   * - ``ss_flush``
     - ``ss_once`` with a 13-cycle ALU and a branch flush in 1% of cycles. Flushes often squash the
       young end of the set's chain while older stores stay in flight, and the LFST entry must go back
       to the youngest survivor, so exactly one violation is allowed.

The tests that end in ``_mdp0`` run on the harness built from
``rtl/builds/gl_lsu_vp1_vpf1_mdp0.f`` (``--tb mdp0`` in ``tests.list``) and check that BUILD reads 3.
``ss_clear`` runs on a harness of its own, the default build with ``-GMDP_CLEAR_PERIOD=16384``
(``TB_CLEAR_PERIOD`` in ``dv/harness/harness.mk``), because the product period of 2\ :sup:`20` cycles
takes minutes in the harness. No test runs that period.

Stress tests
~~~~~~~~~~~~

The ``stress_*`` tests combine options that the other tests keep apart. Their seeds were taken from a
sweep of the same option sets over longer runs, on the plain harnesses of all eight builds, which is
not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it runs
   * - ``stress_dir_flush_agent_regs``
     - Directed random accesses to 256 lines with a branch flush in 8% of cycles, backpressure, the
       snoop agent every 10 cycles on every line and register traffic.
   * - ``stress_dir_hot_lines``
     - The same on four lines with a 64-entry window and 90% of loads issued ahead of older store
       addresses, so nearly every load meets a store or a snoop of its line.
   * - ``stress_dir_walk_reset_agent``
     - Sv39 with six pages invalid, walks of 2 to 120 cycles with half the requests held, flushes, the
       snoop agent and register traffic, and a reset with a walk in flight that moves every page.
   * - ``stress_kern_credit1_agent_write``
     - ``stride_sum2_h24`` with one credit per channel, delayed responses, gaps between beats, shared
       and modified grants, the writing agent every 10 cycles, flushes and a late dispatch.
   * - ``stress_kern_reset_sv39_credit1``
     - ``stride_sum2_d16`` under Sv39 with invalid pages, one credit, flushes, the snoop agent and a
       one-cycle reset in mid-run with register traffic.
   * - ``stress_kern_atomic_agent_write``
     - ``vt_set_churn``, whose atomics start while the writing agent changes other lines of the
       program. The store-path check leaves the doublewords that the agent writes to the RVWMO checker.
   * - ``stress_fill_error_store_line``, ``stress_fill_error_regs``
     - Directed random accesses with an error on 5% of the GrantData of ReadShared requests, the second
       with register traffic, which holds the core after reset.
   * - ``stress_fill_error_store_line_trace``
     - ``forward_partial`` with an error on 3% of the GrantData of ReadShared requests, the snoop agent
       and flushes.
   * - ``stress_amo_load_fill_error``
     - ``vt_store_stream`` with an error on every ReadShared fill of line 0x17600, which an AMO of the
       program writes, with the snoop agent and flushes.
   * - ``stress_lrsc_interrupt_snoop``
     - ``vp_amo_counter`` with an interrupt at every arrival of an atomic at the ROB head and the snoop
       agent every 20 cycles.
   * - ``stress_final_flush_late_prefetch``
     - ``stride_sum_bu72`` with one credit, delayed responses, flushes, modified grants and a late
       dispatch, so that prefetches wait long for an MSHR.
   * - ``stress_holdoff_evict_snoop``
     - ``lrsc_evict`` with the snoop agent every 20 cycles and the hold-off monitor.

Lines under several colours
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss to a line in the write-back buffer must wait for the WriteBackAck (``spec_link.rst``), and the L2
model checks this in every run. A ReadShared, ReadUnique or Upgrade (prefetches included) of a line whose
WriteBack the L2 has taken and not yet acknowledged fails the run, and so does one that the LSU drives in
the cycle of the line's WriteBackAck, because it was decided before the LSU could see the
acknowledgement. Two L2 options make an early read easier to meet. ``--wback-ack-delay N`` sends every
WriteBackAck N cycles later than usual, and ``--credit-hold N`` returns the request credit of the first
request for a line that the directed list names N cycles late.

Trace runs reach one line under several colours through ``--alias-groups SYMBOL:N``. From the symbol on,
each group of four pages is mapped onto the frame of its first page, so page k of a group has colour k.
QEMU runs the four copies as separate memory, so the programs that use this (``colour.inc`` in
``dv/tests/cases``) read a doubleword only through the colour that last wrote it, and copy every
written doubleword to all four pages before they end. The harness fails the run if the copies differ in
the program image.

The specification gives no bound on the time an atomic or a store buffer line may wait for ownership.
The tests below take 2,000 cycles. That is well above a miss at the longest L2 latency they use (22
cycles) plus the fill, GrantAck and drain, so a pass has margin, while a line that keeps losing to loads
under other colours stays unowned for as long as the loads keep coming. For atomics the bound is the
core's watchdog (``--watchdog 2000``, no commit for 2,000 cycles), because nothing younger commits
before the atomic. For a store it is the figure ``store_drain_max``, the longest time from a store's
commit to the next cycle with ``o_store_path_empty`` high, counted from the oldest waiting store. Every
run prints this figure when a store committed.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it runs
   * - ``col_wbb_alias``
     - Sv39 with one page mapped under colours 1 and 2, one request credit and WriteBackAcks 400 cycles
       late. A store makes L dirty under colour 1 and three loads fill the other ways of its set. A load
       of another line takes the credit, which comes back 200 cycles late. A load of L under colour 2
       misses, and a fourth line of the colour-1 set evicts L. Then a store to L under colour 2, a write
       of another doubleword of L by the second hart, and loads of both doublewords under both colours.
       Every load and the final memory are checked against the reference model.
   * - ``col_alias_random_*``
     - Random loads and stores on eight pages, each mapped under all four colours, two lines a page, so
       that every set used holds eight tags. The L2 runs as usual (``_plain``), with WriteBackAcks 400
       cycles late, the same with the snoop agent and flushes, and with one credit per channel and
       delayed responses.
   * - ``col_amo_*``, ``col_lrsc_*``
     - ``colour_amo`` and ``colour_lrsc``: an ``amoadd.d`` or an LR/SC increment of line L under one
       colour, and younger loads of L under the two other colours, in 128 rounds on new lines. The
       colours turn with the round, and four variants move the loads against the atomic (an older miss,
       ALU operations between). L2 latencies 4, 8, 13, 17, 19 and 22 cycles are spread over the tests.
   * - ``col_store_amo_*``
     - ``colour_store_amo``: a store to L, an AMO to a line of its own, and younger loads of L under the
       two other colours. The AMO starts only after the store has drained.
   * - ``col_poll_*``
     - ``colour_poll``: a store to L, then 600 loads of L alternating between two other colours, eight
       rounds, with ``store_drain_max`` at most 2,000 cycles. ``col_poll_same_lat8`` gives the first of
       the two loads the store's colour, for comparison.
   * - ``col_set_churn_*``
     - 6,000 loads to three sets with twelve tags each, so that every miss evicts, from a 64-entry
       window with every load issued early. The L2 answers after 2 cycles, and 10% of its messages
       wait up to 10 cycles more. The snoop agent takes a line of those sets, shared or unique, about
       every 10 cycles and gives it back within 2 cycles. One seed runs on ``gl_lsu_vp0_vpf0_mdp0``. No
       RTL assertion may fire, and every load and the final memory are checked.

Code coverage
-------------

Every simulation of ``make test`` carries Verilator's line, branch and user coverage points
(``--coverage-line --coverage-user``), so the top-level list runs once and serves both the tests and the
coverage figures. The nine harnesses and the three unit benches are built with the points, the exclusions
and the cover checkers of ``dv/coverage``, and every test writes its own data file under
``$(BUILD_DIR)/cov/data``. ``make coverage`` runs ``make test`` and then ``make cov-report``, which merges
the data files of the tests that passed with ``verilator_coverage``. Expected failures add nothing.
``make ci`` runs ``make coverage`` in place of ``make test``. Verilator gives each block of statements,
each arm of an ``if``/``else if`` chain and each ``case`` item a line point, and the two arms of every
other ``if`` and of every ``?:`` in a procedural block a branch point each. It keeps a point for every
instance and parameter set of a module, so ``dv/coverage/report.awk`` merges the points by their place in
the source, and a place counts as hit when any instance in any bench hit it. Only files under ``rtl/``
are counted, so the harness, the testbench modules and the checkers stay out of the figure.

Code that synthesis leaves out is excluded through ``dv/coverage/exclusions.txt``, where every rule
carries its reason. It holds one rule: the ```ifndef SYNTHESIS`` region at the end of each module, with
the assertions, their helper state and the simulation statistics. The RAM wrappers need no rule, because
their macro branch is not elaborated without ``GL_ASAP7_MACROS``, and Verilator gives a branch that only
calls ``$error`` no point.

The report prints the share of places hit for each file, each unit folder and the whole RTL, then every
cover point with its count. It fails when the line or the branch total is below 90%, when a bench left no
results, when a passing test left no data file, and on the cover points as described below. The
annotated sources are written to ``$(BUILD_DIR)/cov/annotated``, where ``%000000`` marks a point that no
test reached. ``make unit-dc cov-report`` runs one bench again and reports over the data that the others
left.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measured by ``make coverage``
     - Lines
     - Branches
   * - ``rtl/agu``
     - 100.0% (79 of 79)
     - 97.7% (84 of 86)
   * - ``rtl/common``
     - 100.0% (15 of 15)
     - 100.0% (34 of 34)
   * - ``rtl/dc``
     - 100.0% (92 of 92)
     - 100.0% (104 of 104)
   * - ``rtl/l2if``
     - 100.0% (8 of 8)
     - 100.0% (20 of 20)
   * - ``rtl/ldq``
     - 94.4% (136 of 144)
     - 100.0% (82 of 82)
   * - ``rtl/mdp``
     - 100.0% (69 of 69)
     - 100.0% (84 of 84)
   * - ``rtl/mshr``
     - 99.3% (133 of 134)
     - 99.4% (175 of 176)
   * - ``rtl/sbuf``
     - 99.4% (179 of 180)
     - 98.3% (238 of 242)
   * - ``rtl/stq``
     - 98.5% (65 of 66)
     - 100.0% (76 of 76)
   * - ``rtl/top``
     - 100.0% (23 of 23)
     - 92.1% (35 of 38)
   * - ``rtl/vp``
     - 98.2% (214 of 218)
     - 100.0% (146 of 146)
   * - All of ``rtl/``
     - 98.5% (1,013 of 1,028)
     - 99.1% (1,078 of 1,088)

The figures come from one run of ``make coverage`` on the RTL of c242ff7, in which the tests of ``make test``
ran once on benches built with the points: the whole list on the nine harnesses (216 passing tests and
13 expected failures, which add nothing) and the 84 tests of the three unit benches. The same run
reached 212 of the 221 cover points, and the other nine are listed in
``dv/coverage/known_uncovered.txt``. Three points of the store-set checker were added afterwards, and
``make unit-mdp cov-report`` then reached 215 of 224 over the new store-set data and the data of the
other benches from that run. The ``make coverage`` stage of ``.ci/run`` on the release commit b46c388
reached 98.8% of the line points (1,034 of 1,047), 99.8% of the branch points (1,112 of 1,114) and 229 of
the 231 cover properties, with the other two in ``dv/coverage/known_uncovered.txt``. Its figures per unit
are not recorded here, so the table above and the list below are those of c242ff7. The places that no test reaches are listed below, so
that tests can be written for them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Not reached
   * - ``gl_regs.sv``
     - A write that clears ERR_STATUS (its valid bit and its protocol bit), and a protocol error
   * - ``gl_sbuf_amo.sv``
     - An atomic whose ownership request ends in a fill error, and a pin event in HEAD_READ
   * - ``gl_agu_check.sv``
     - A translated access whose walk ends in an access fault
   * - ``gl_agu_dtlb.sv``
     - An SFENCE.VMA and a TLB install in one cycle
   * - ``gl_mshr.sv``
     - The default arm of the uncached state machine, which no state encoding reaches
   * - ``gl_stq.sv``
     - An LR that takes a page fault (its cause turned into a load page fault)
   * - ``gl_at_update.sv``
     - The shifts of the write-through buffer past its first two slots. With two entries (WTB_DEPTH)
       their loops have no iteration, so their two line points cannot be reached.

Two kinds of miss are not the tests' fault. Verilator 5.052 never counts a ``case`` item whose statement
is a ``return``, so the eight items of ``wait_met`` in ``gl_ldq_replay.sv`` read 0 although every wakeup
passes through them (a ``case`` that assigns a variable and returns it afterwards is counted). The
constant function ``csa_levels`` in ``gl_at.sv`` runs only at elaboration. Both stay in the figure as
misses.

Cover points
------------

The tables list what must be hit in each area, the tests that hit it and the cover properties that count
it. The properties sit in one checker per unit in ``dv/coverage`` (``gl_dc_cover.sv`` and so on), which
is bound to the unit's module with ``bind`` and reads its ports and internal signals by name, so the RTL
is not touched. A unit whose case lives in a submodule binds a second small checker there (``gl_stq_fwd``,
``gl_ldq_ls3``, ``gl_at_update``). The checkers import no package, because the unit benches read them
ahead of the RTL, so they carry the few encodings they compare against as local parameters, and
the bind statements pass the widths. A bench that lacks a unit leaves its checker out.

Each property is a named ``cover property`` on the rising clock, mostly with ``disable iff`` on the
reset, and Verilator counts it by name in the data file. ``dv/coverage/cover.awk`` reads the names from the
checker sources and sums each one over all instances and benches. A point fails ``make coverage`` when
no test reaches it, unless ``dv/coverage/known_uncovered.txt`` lists it with its reason. The report also
fails when a name is declared twice, when a ``cover property`` has no name of its own, when a declared
point is in no data file at all, and when the known list names a point that does not exist. A listed point
that is reached is reported so that its line can go.

Besides the points of the tables the checkers count a few that show a test reached its queue limits and
wait reasons: every wait reason of a parked load (``c_park_*``), a full load queue, store queue and store
buffer (``c_load_queue_full``, ``c_store_queue_full``, ``c_store_buffer_full``), store replays, the
prefetch engine's own events (``c_prefetch_*``, among them the four-MSHR gate of ``unit-vp``'s
``mshr_gate`` as ``c_prefetch_mshr_gate``) and the register writes (``c_ctrl_write``,
``c_counter_write``, and ``c_err_status_write``, the write that clears a logged error).

Some points are not written as properties. The row then says why: the event is a value or an outcome
that a model checks, it lies in the program rather than in time, or it belongs to a testbench model.
"Stimulated" means the test creates the case and nothing counts it.

Pipelines and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Two hits per cycle, one on each pipe
     - ``hit_both_pipes``, ``dir_bank_stream``, ``perf_bank_stream``

       Properties ``c_two_hits``, ``c_hits_both_pipes``.
   * - Two loads to one bank in one cycle, same row and different rows
     - ``bank_conflict``, ``bank_same_row``

       Properties ``c_bank_same_row``, ``c_bank_conflict``.
   * - Dependent load issued 4 cycles after its producer
     - ``perf_load_to_use``, ``dir_chain``, ``prog_pointer_chase_sv39_2m``

       No property. The ports carry no source registers, so only the core model knows which load
       depends on which.
   * - Wakeup cancelled and the load written back later
     - Every run with misses (the core model counts the cancels)

       Property ``c_wakeup_cancel``. The later writeback is the core model's check.
   * - Forwarding from several stores with partial overlap, and a load waiting for store data
     - ``prog_forward_partial``, ``dir_smoke``, ``dir_random``

       Properties ``c_forward_several_stores``, ``c_forward_partial``, ``c_forward_whole``,
       ``c_load_waits_store_data``.
   * - Every size, signed and unsigned, unaligned inside a doubleword
     - ``prog_mixed_sizes``, ``dir_smoke``, ``dir_random``

       Properties ``c_load_byte``, ``c_load_half``, ``c_load_word``, ``c_load_double``,
       ``c_load_signed``, ``c_load_unsigned``, ``c_load_unaligned_in_dw``.
   * - Branch flush with loads in the pipes, and a flushed slot dispatched again
     - ``dir_random_flush``, ``prog_forward_partial``, ``prog_stride_nest_b24_agent``,
       ``dir_random_miss_flush``

       Properties ``c_flush_load_in_pipe``, and ``c_flushed_slot_dispatched`` for a load queue slot
       dispatched again while its flushed load is still in LS2, LS3 or LS4 (reached by
       ``dir_random_flush``, ``dir_random_miss_flush`` and ``dir_alias_sv39``).
   * - Backpressure on decode, dispatch, issue and commit
     - ``dir_random_flush``, ``prog_forward_partial``, ``prog_prefix_sum_credit1``

       Properties ``c_backpressure_ld_dispatch``, ``c_backpressure_st_dispatch``,
       ``c_backpressure_issue``, ``c_backpressure_commit``. Decode has no ready signal, so its
       backpressure is the core model's own.
   * - Store data before and after the store address
     - Stimulated by every trace run with stores (the core model sends address and data on their own)

       Properties ``c_store_data_before_address``, ``c_store_data_after_address``,
       ``c_store_address_after_data``, ``c_store_addr_data_same_cycle``.

Cache and MSHRs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Two loads to one missing line in one cycle, and in neighbouring cycles (DR-1)
     - ``dr1_same_cycle``, ``dr1_back_to_back``, ``dir_dual_miss``

       Properties ``c_two_misses_one_line``, ``c_miss_line_next_cycle``.
   * - A fill race (tag read before the fill's tag write)
     - ``fill_race``

       Property ``c_fill_race``.
   * - Two misses to two lines of one set in one LS4 cycle, and an ownership request and a load miss to
       one line in one cycle (DR-14)
     - ``dr14_one_allocation``, and ``make formal`` (``gl_mshr_alloc:lines``, ``:outcome``, ``:victim``)

       Properties ``c_two_lines_one_set``, ``c_own_and_miss_one_line``.
   * - A victim proposal for the way that a drain lookup answers in the LS3 or LS4 cycle (DR-15)
     - ``dr15_lookup_victim``, and ``make formal`` (``gl_mshr_alloc:victim``) for the allocator's side

       Property ``c_victim_on_drain_way``, in the cycle of the drain lookup's answer.
   * - A miss reaching LS4 at every cycle around the first and the last fill beat of its line's MSHR
       (DR-16)
     - ``dr16_merge_at_last_beat``, and ``make formal`` (``gl_mshr_alloc:outcome``)

       Property ``c_merge_at_last_beat``, a merge in the cycle of the last beat. The sweep over the
       other cycles is the test's.
   * - A store's ownership request for line X registered by the allocator at every cycle from two
       before to two after the cycle f in which an MSHR writes its last fill beat, for X in E, for X in
       S and for another line of X's set, both on the port alone and shown a cycle ahead as the next
       line. The request is taken in the cycle after it is registered, with the filling MSHR when it is
       decided before f and with the stale id 0 from f on. The L2 sees one ReadShared for X and no
       ownership request (E), one Upgrade (S), or one ReadUnique for X (other line), and the stored
       bytes reach the cache. In S the first Upgrade is taken as stale too, because the fill's own
       allocation left X's way in the victim history
     - ``own_at_last_beat``
   * - Ownership requests shown a cycle ahead as the next line and taken in their first cycle on the
       port, in random traffic with snoops and agent writes (the test fails if none is)
     - ``random_mixed_next``
   * - A miss refused with every MSHR busy and woken by the last beat (DR-17)
     - ``dr17_full_wake``, ``bw_stream_miss``, and ``make formal`` (``gl_mshr_alloc:outcome``) for FULL
       only while something is busy

       Properties ``c_every_mshr_busy``, ``c_full_woken``.
   * - Loads completed from a fill beat, on both pipes, and one that finds no match and replays
     - Stimulated by ``dir_miss_stream``, ``perf_fill_bw_rotate`` and ``bw_stream_miss``. The
       cache-cluster bench prints how many loads ``bw_stream_miss`` served from the beat, and
       ``miss_fill_replay`` accepts either kind of replay. The top level has no counter for it.

       Properties ``c_replay_to_fill_beat``, ``c_replay_to_fill_beat_both``, and
       ``c_fill_beat_no_match`` for a load that reaches LS2 from the fill path without a match. Of
       the tests run for it, only ``colour_alias`` (``make unit-dc``) reaches it, once, and
       ``dir_miss_stream``, ``perf_fill_bw_rotate``, ``bw_stream_miss`` and ``miss_fill_replay`` do
       not.
   * - A load that loses its bank with a tag miss and allocates from its tags alone
     - Stimulated by ``dir_miss_stream`` and ``perf_fill_bw_rotate``. No counter confirms it.

       Property ``c_tags_without_bank`` (tags granted without the bank). The allocation that follows is
       not part of it.
   * - Secondary misses merged into one MSHR
     - ``dir_dual_miss``, ``perf_fill_bw_unit``, ``bw_unit_stride``

       Property ``c_secondary_merge``.
   * - Every MSHR busy (MISS_FULL), and a miss that must retry
     - ``bw_stream_miss``, ``dir_miss_stream``, ``perf_fill_bw_rotate``

       Properties ``c_every_mshr_busy``, ``c_miss_full``, ``c_miss_retry``.
   * - Dirty victims with the write-back buffer full at one credit per channel (DR-6)
     - ``dirty_victims_min_credit``, ``dir_store_stream_credit1``, ``prog_copy_dirty_credit1``

       Properties ``c_dirty_victim_wbb_full``, ``c_writeback_last_credit``.
   * - A snoop between two drain writes of one line (DR-2)
     - ``dr2_snoop_between_writes``

       Property ``c_snoop_between_drain_writes``, which matches the snoop by cache set and the writes
       by set and way.
   * - A SnpInvalid or SnpShared sent from 8 cycles before to 4 after the drain write of a line taken in
       E, alone (held) and behind a held full line (not held), every byte checked in the L2 memory
       (AR-4). The bench sees neither the snoop's acceptance nor the hold
     - ``snoop_around_drain_write``

       Properties ``c_drain_write_held``, ``c_drain_holds_snoop``. The sweep of snoop times is the
       test's.
   * - A snoop that hits the write-back buffer, and a load to a line in it
     - ``snoop_hits_wbb``

       Properties ``c_snoop_hits_wbb``, ``c_load_to_wbb_line``.
   * - A miss whose line is evicted from under another colour after its MSHR is allocated, with the
       WriteBackAck held back, for a load and for a store, and the same orders in random traffic with
       every access under a random colour. The bench's L2 fails any read that arrives between a
       WriteBack of its line and that WriteBack's ack
     - ``alias_read_waits_wb_ack``, ``random_alias``

       No property. Assertions ``a_read_clear_of_wbb`` and ``a_read_clear_of_new_wbb`` in gl_mshr.
   * - A second snoop of a line whose write-back entry already answered one, after the line was granted
       again. A dirty line under colour 1 is evicted at 25 offsets, one cycle apart, around the L2's colour
       snoop for a colour-2 ReadShared, then granted under colour 2, stored to and evicted into a second
       entry while the first still waits for its WriteBackAck, and another hart's write snoops it. The
       bench's L2 fails a snoop answered without data while its copy is stale, and the sweep must answer
       at least one colour snoop from the write-back buffer
     - ``wbb_snoop_after_regrant``

       Property ``c_snoop_wbb_answered_before``. Assertions ``a_answer_not_refilled``,
       ``a_no_fill_before_tag`` and ``a_unique_line`` in gl_mshr_wbb, ``a_no_victim_under_snoop`` in
       gl_mshr.
   * - A victim held back because its way was filled in the last 16 cycles
     - Not covered by a counter. No directed test yet.

       Property ``c_fresh_victim_held``.
   * - A store to a line in the write-back buffer
     - Stimulated by ``random_mixed`` and ``dir_evict_dirty``

       Property ``c_own_to_wbb_line`` (an ownership request for a line in the buffer).
   * - An Upgrade lost to a snoop, answered with GrantData
     - ``upgrade_lost``

       Property ``c_upgrade_lost``.
   * - Tree-PLRU victims after hits in random order, checked against a PLRU model
     - ``plru_hit_touch``

       No property. The point is the comparison with the bench's PLRU model.
   * - Urgent drain ahead of loads
     - ``urgent_drain``

       Properties ``c_urgent_drain``, ``c_urgent_drain_over_load``.
   * - Drain pin against an allocation in the same set, and a held ownership request
     - ``pin_alloc_race``, ``own_request_held``

       Properties ``c_pin_meets_alloc``, ``c_own_request_held``.
   * - One line under two colours
     - ``colour_alias``, ``dir_alias_sv39``

       No property. Whether a line is held under a second colour depends on tag contents that no signal
       shows.
   * - An AMO or LR at the ROB head, and a committed store with an AMO to another line behind it, each
       asking for ownership of a line under colour 3 while younger loads read the line under colours 1
       and 2. A request that is never granted stops commit, and the watchdog fails the test
     - ``own_colour_livelock``

       Properties ``c_claim_owned`` (a claimed store-buffer line gets ownership within 256 cycles) and
       ``c_claim_started`` (a claimed atomic starts).
   * - Eviction of a set with 7, 8, 12 and 16 lines in use
     - ``dir_evict_dirty_7lines``, ``dir_evict_dirty_8lines``, ``dir_evict_dirty``,
       ``dir_evict_dirty_16lines``

       Property ``c_dirty_eviction``. The number of lines in use is set by the test's addresses.

Link protocol
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - One credit per channel
     - ``dir_random_credit1``, ``dir_store_stream_credit1``, ``prog_copy_dirty_credit1``,
       ``prog_prefix_sum_credit1``, ``dirty_victims_min_credit``

       Properties ``c_request_last_credit``, ``c_writeback_last_credit``, ``c_snoop_data_last_credit``,
       ``c_request_without_credit``, ``c_data_without_credit``.
   * - Late responses and a gap between the two GrantData beats
     - ``dir_random_credit1``

       Property ``c_grant_data_beat_gap``. Response latency is the L2 model's.
   * - Grants in S, E and M
     - ``dir_random_grants``

       Properties ``c_grant_s``, ``c_grant_e``, ``c_grant_m``.
   * - Snoops from the second hart on lines the L1 holds
     - ``dir_random_agent``, ``dir_random_agent_written``, ``dir_evict_dirty_agent``,
       ``prog_mixed_sizes_sv39_agent``, ``prog_spill_reload_agent``, ``prog_stride_nest_b24_agent``

       Properties ``c_snoop_shared_held_line``, ``c_snoop_invalid_held_line``, ``c_snoop_arrives``,
       ``c_snoop_waits_for_cache``.
   * - A snoop to a line the L1 does not hold
     - ``prog_mixed_sizes_sv39_agent``, and the final snoops of every run

       Property ``c_snoop_absent_line``.
   * - Colour snoop before a grant under a new colour
     - ``dir_alias_sv39``, ``colour_alias``

       Property ``c_colour_snoop_before_grant`` (a snoop checked while an MSHR for its line waits for
       a grant under another colour), reached by both tests.
   * - A protocol error setting the sticky error bit
     - ``upgrade_bare_grant`` raises gl_mshr's protocol error with a Grant for an Upgrade whose S copy
       was snooped out. The sticky bit in ERR_STATUS is not covered, because the top-level L2 model sends
       only legal messages. Every other run checks that the bit stays clear.

       Properties ``c_mshr_protocol_error``, ``c_protocol_error`` (top level),
       ``c_protocol_error_logged``.

Translation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Every page size: 4 KiB, 2 MiB, 1 GiB
     - ``dir_random_sv39_4k``, ``dir_random_sv48_2m``, ``dir_random_sv39_1g``,
       ``prog_pointer_chase_sv39_2m``, ``prog_stride_sum_d8_sv48_1g``

       Properties ``c_page_4k``, ``c_page_2m``, ``c_page_1g``.
   * - Sv39 and Sv48, U-mode and S-mode
     - ``dir_random_sv39_4k`` (U), ``dir_random_sv48_2m`` (S), ``prog_page_cross_sv48``

       Properties ``c_sv39_user``, ``c_sv39_supervisor``, ``c_sv48_user``, ``c_sv48_supervisor``.
   * - Slow walks, walk requests held, responses out of order
     - ``dir_random_sv39_4k``, ``prog_page_cross_pagefault_sv48``

       Properties ``c_walk_request_held``, ``c_two_walks``, ``c_walk_response_other_pending``. The last
       is a response while the other walk is outstanding, whichever is older.
   * - Invalid leaf, page fault, handler and SFENCE.VMA
     - ``prog_mixed_sizes_pagefault``, ``prog_pointer_chase_pagefault_2m``,
       ``prog_page_cross_pagefault_sv48``, ``dir_random_pagefault``

       Properties ``c_walk_page_fault``, ``c_sfence``.
   * - A or D clear
     - ``prog_mixed_sizes_clear_ad``

       Properties ``c_pte_accessed_clear``, ``c_pte_dirty_clear``.
   * - Accesses on both sides of a page boundary
     - ``prog_page_cross_sv48``

       No property. The two accesses are neighbours in the program, not in time.
   * - SUM and MXR
     - ``audit_sum1_sv39``, ``audit_sum0_sv48``, ``audit_mxr1_sv39``, ``audit_mxr0_sv48``

       Properties ``c_sum_in_supervisor``, ``c_mxr``.
   * - Non-canonical address
     - ``audit_noncanonical_bare``, ``audit_noncanonical_sv39``, ``audit_noncanonical_sv48``

       Property ``c_non_canonical``.
   * - Misaligned atomics on faulting, unmapped and good pages and at non-canonical addresses
     - ``atomic_misaligned_sv39``, ``atomic_misaligned_recorded_sv39``

       Word AMO, SC and LR aligned to 1, 2 or 3 bytes inside one doubleword, one at a time, each checked
       against the reference model, which takes address misaligned ahead of every page and access fault
       (cause 6, or 4 for LR). The first test must start no walk (``walks<=0``). The second loads from
       each page first, so the translation or the walk's fault is held when the atomics come, and only
       those four loads may walk (``walks<=4``).
   * - ASID 0 and global pages
     - ``dir_reset_walk_remap_asid0``, ``dir_reset_walk_remap_global``, ``dir_random_reset_walk_early``,
       ``dir_random_reset_walk_late``

       Properties ``c_asid_zero``, ``c_global_page``.
   * - Mid-run reset with a walk in flight, a response in the first reset cycle, and pages moved or made
       invalid during the reset
     - ``dir_reset_walk_remap_asid0``, ``dir_reset_walk_remap_global`` and the ``dir_random_reset_walk_``
       tests (see `Translation across reset`_)

       Properties ``c_reset_walk_in_flight``, ``c_walk_response_in_reset``. Moving the pages is the L2
       TLB model's.
   * - satp change and SFENCE.VMA with a walk in flight (DR-8)
     - Stimulated by ``prog_page_cross_pagefault_sv48`` for SFENCE.VMA. In ``audit_satp_switch_sv39``
       every satp change comes just after a wrong-path load to a page that no round touches, which the
       driver flushes four cycles after its issue, so its walk of 30 to 120 cycles may still be in
       flight. The test asks for at least one such change (``satp_switch_walks>=1``).

       Properties ``c_satp_change_walk_in_flight``, ``c_sfence_walk_in_flight``.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Cause 4, load address misaligned
     - ``prog_misaligned``, ``dir_smoke``, ``dir_random``

       Property ``c_cause_load_misaligned``.
   * - Cause 6, store address misaligned
     - ``prog_misaligned``, ``dir_smoke``, ``dir_random``

       Property ``c_cause_store_misaligned``.
   * - Cause 5, load access fault, from no PMA region and from a GrantData error
     - ``dir_pma_fault``, ``dir_fill_error``, ``prog_stride_sum_w16_fillerr``, ``fill_error_by_id``,
       ``random_errors``

       Property ``c_cause_load_access``.
   * - Cause 7, store access fault
     - ``dir_pma_fault``

       Property ``c_cause_store_access``.
   * - Cause 13, load page fault
     - ``prog_mixed_sizes_pagefault``, ``prog_mixed_sizes_clear_ad``, ``dir_random_pagefault``

       Property ``c_cause_load_page``.
   * - Cause 15, store page fault
     - ``prog_mixed_sizes_clear_ad``, ``dir_random_pagefault``

       Property ``c_cause_store_page``.
   * - Imprecise error on an ownership request, logged with its address
     - ``dir_ownership_error``, ``ownership_error``

       Properties ``c_error_ownership``, ``c_error_interrupt``.
   * - Imprecise error on a WriteBackAck
     - ``dir_random_wb_error``, ``prog_stride_scale_hu72_wberr``

       Property ``c_error_writeback``.
   * - Imprecise error on a WriteNC, logged with its address
     - ``prog_io_writenc_error``

       Property ``c_error_write_nc``.
   * - Precise load access fault on a ReadNC error, with the load run again
     - ``prog_io_readnc_error``

       Property ``c_error_read_nc``.
   * - Access fault of an atomic to the I/O region (causes 5 and 7)
     - ``prog_amo_io``
   * - Precise access fault of an atomic on an error on its ownership grant (cause 7 for AMO, 5 for LR),
       with the effective address as tval, translation off and on
     - ``atomic_own_error_bare``, ``atomic_own_error_sv39``, ``atomic_own_error_sv48``
   * - Ownership error of an atomic that an interrupt flushed before it took the error, logged as
       imprecise
     - ``atomic_own_error_interrupt``

       Property ``c_atomic_access_fault``.

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Readies, valids and credits low in reset, transfers offered in reset not taken
     - Every top-level run (power-on reset), ``dir_random_reset``, ``prog_mixed_sizes_reset``

       Properties ``c_transfer_offered_in_reset``, ``c_register_held_in_reset``.
   * - Reset in mid-traffic
     - ``dir_random_reset``, ``prog_mixed_sizes_reset``, ``reset_mid_traffic``

       Property ``c_reset_mid_traffic``.
   * - An access in the first cycle after reset
     - Every top-level run (a register read is offered across the end of reset), ``reset_mid_traffic``

       Property ``c_register_access_after_reset``.
   * - 4 response and 2 snoop credits returned after reset
     - ``reset_mid_traffic``

       Property ``c_credits_after_reset``.
   * - Counters restart at reset
     - ``dir_random_reset``, ``prog_mixed_sizes_reset``, and the ``reg_reset_`` tests, which read every
       counter as zero after each reset

       No property. A restart shows only in the values that the tests read.
   * - No register access taken in reset, an access pending at a mid-run reset, a read answered in the
       first reset cycle, and a write in the first cycle after reset
     - ``reg_reset_directed``, ``reg_reset_short``, ``reg_reset_trace``, ``reg_reset_predictor``. Each
       fails unless a read was answered in the first cycle of its mid-run reset.

       Properties ``c_register_held_in_reset``, ``c_register_read_in_reset``,
       ``c_register_write_after_reset``.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - FENCE waits for an empty store path, and every older store is in the cache under ownership
     - ``prog_fence_drain_agent`` (store-path check at every FENCE), ``dir_smoke``, ``dir_random``,
       ``dir_bank_stream``, ``dir_ownership_error``

       No property. A FENCE never reaches the LSU's ports.
   * - Stores to different lines drain in any order, bytes of one line in program order
     - Every run with stores (final memory compare)

       No property. The order shows in the final memory image.
   * - Store-load violation flushes the load and the load executes again
     - ``ss_once_mdp0``, ``ss_late_mdp0``, ``rnd_prefix_sum``, ``rnd_spill_reload``, counted by the core
       model. A load in LS2 that replays instead is stimulated by the same runs, and no counter confirms it.

       Property ``c_store_load_violation``.
   * - A line leaving the cache flushes exposed younger loads
     - ``lit_mp``, ``lit_mp_ptr`` and every ``rnd_*`` run, counted by the core model, with the RVWMO
       checker deciding that no required flush was missed

       Properties ``c_line_left``, ``c_exposed_load_flush``, ``c_flush_request``.
   * - Acquire LR and AMO followed by a load of data another hart wrote before the flag (DR-7)
     - ``prog_acquire_litmus``

       No property. The outcome is a value that the test checks.
   * - Second-hart litmus outcomes against the RVWMO-legal set
     - ``lit_mp``, ``lit_mp_fence``, ``lit_mp_ptr``, ``lit_corr``, ``lit_sb``, ``lit_lb``. The acquire
       AMO and LR of DR-7 are checked by value in ``prog_acquire_litmus``, not against the legal set.

       No property. The outcomes are values that the RVWMO checker decides.

Predictor and store sets
~~~~~~~~~~~~~~~~~~~~~~~~

"Counted" means the model's figure of that name must be at least 1 for the test to pass.

The unit bench ``unit-vp`` covers a store entering the store buffer around a prefetch fill, a snoop racing
a prefetch fill, prefetches across 40 cycles of busy pipes, a context change with prefetches outstanding,
the four-MSHR gate, a prefetch held back by a core load of its bank in another set in every cycle while
the entries behind it issue (``held_back_prefetch``, with the cover point
``c_prefetch_passes_held_entry``), the single value-table entry per doubleword of DR-18, and a store
update 2 cycles before to 2 cycles after a prefetch fill of another doubleword takes the value table's
write bus (``update_beside_fill``, AR-1). Two tests cover the data macros, and ``spec_predictor.rst``
describes them. ``update_beside_fill_rows`` (DR-20) puts a store's update beside a fill that replaces the
stored entry's way in some rounds and another way in the others, and ``update_beside_dropped_fill``
(DR-37) puts one beside a demand fill that is offered and then dropped. ``same_row_read_write`` (DR-21) looks up
rows in the cycle a store, a fill or a demand fill writes them. In both, a lookup whose row is written at
the edge that samples its read must miss, so the undefined read data of the macro model never reaches a
hit, and the value of every hit is checked in the next cycle against the memory that the lookup saw. The
bench also runs the AT update queue against a reference queue, and ``update_queue_full`` fills it with two
loads of one bank, as described in ``spec_predictor.rst``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Coverage of at least 40% on every strided-array kernel, accuracy of at least 99.5%
     - ``vp_stride_*`` (one for each ``stride_*`` kernel), accuracy also over every trace run. Ten of
       them are known failures below 40% coverage: the ``stride_nest`` kernels have more instances in
       flight than one row holds, and in the ``stride_sum`` kernels the prefetch engine turns most
       candidates away or cannot get an MSHR and a pipe slot in time.

       No property. These are figures of whole runs.
   * - Prediction exactly three cycles after its lookup (DR-13)
     - Checked on every prediction of every trace run, and measured by ``vp_latency``

       Property ``c_prediction_three_cycles``.
   * - A predicted load dispatched in D+3, with the late value of that cycle, and one dispatched later
       with the core's copy (DR-22)
     - ``vp_dispatch_d3`` (every wait 3 cycles, at least 100 right predictions used in D+3),
       ``vp_dispatch_later`` (waits of 4 to 8 cycles, at least 100 used later and none in D+3) and
       ``vp_dispatch_mixed`` (waits of 3 or 4 cycles with flushes and backpressure, at least 100 of each),
       all with the 99.5% accuracy target. The floors show that each run reached its case in volume.

       Properties ``c_prediction_used_in_d3`` and ``c_prediction_used_later``. A used prediction
       counts as used in D+3 when its decode tag is still on the prediction port in its dispatch cycle.
   * - A one-load tight loop (DR-11)
     - ``vp_tight_loop`` (coverage and accuracy targets). Lookups lost to update reads are not counted.

       Property ``c_update_chain``.
   * - A lookup whose address-table row an update writes at its read edge, and a store-set lookup in
       the cycle of a training write to its row
     - Every run, under the assertions ``a_collided_lookup_unused``, ``a_bypass_takes_written_entry``,
       ``a_write_in_named_slot`` and ``a_lookup_reads_old_id``. The RAM wrapper's Verilator model
       returns a pattern unlike both rows for such a read, so a lookup that used it would lose its
       prediction or predict a wrong address. gl_at's report line counts the lookups that took the
       written entry, 12,267 of 12,288 in ``vp_tight_loop`` (``make tb-tests``), and gl_mdp's report
       line the store-set lookups that met a training write, 843 in 29 of the 192 runs of the default
       build (``make tb-tests``) and 408 to 422 in each ``random`` test of ``make unit-mdp``.

       Properties ``c_lookup_takes_written_entry`` and ``c_lookup_meets_training_write``.
   * - Updates whose entries leave the write-through buffer in the cycle they are needed (DR-11)
     - ``vp_record_four`` and ``vp_record_fields`` (coverage and accuracy targets), four and six loads of
       one record trained in turn, mostly two a cycle. With four loads the two pairs often leave the
       queue with a cycle between them, so an update finds its entry in the buffer in the cycle that the
       other pair in U1 pushes it out, and must read its bank. With six, an update's last write has
       mostly left the buffer already. The RTL assertion ``a_base_without_read_buffered`` checks that
       every update that skipped its read finds its entry in the buffer in U1. The record stays in
       place, so the model has nearly every lookup at confidence 7 (24,510 of 24,576 for six loads) and
       the tests require 90% coverage instead of 40%. They measure 98.77% and 98.98% at 100% accuracy
       (``make tb-tests``). Loads that commit during the address table's reset sweep lose their
       training unless the write-through buffer still holds their entry when the sweep ends, which costs
       about half a percent here (99.54% for six loads before the sweep). An
       update that trains on a wrong entry restarts its confidence, which costs about a third of the
       predictions (mutant m58 in ``dv/mutants/README.md``).

       Properties ``c_update_entry_pushed_out``, and ``c_training_in_sweep`` for a training write
       dropped during the reset sweep.
   * - A full AT update queue: two loads of one bank committing at full rate, records discarded, the
       queued records of their load marked and held
     - ``update_queue_full`` (``make unit-vp``), which checks every write, key and hold against the
       bench's reference queue, and ``vp_queue_overflow`` (accuracy target), which runs the two-load loop
       behind a cache miss every eight iterations with the RTL assertions on the rule
   * - A load that takes bytes from the STQ, in-place prefix sum and spill/reload (DR-4)
     - ``vp_prefix_sum``, ``vp_spill_reload``, ``vp_vpf0_spill_reload``, in the accuracy over all runs

       Properties ``c_forward_partial``, ``c_forward_whole``.
   * - A store commits to a predicted address between prediction and verification
     - ``vp_store_race``, and ``vp_store_race_flush`` with flushes and backpressure (counted as
       ``vp_store_races``). A zero-stride load follows a store to its doubleword in every fourth
       iteration, and its address waits on three ALU results. With ``--alu-latency 16`` the store
       commits after the load's prediction and before the load reads the cache, so the load neither
       forwards from the STQ nor was predicted from the new value. The stored value changes every 64
       iterations, so most raced predictions are right and 15 are wrong and recovered. In
       ``vp_store_race`` 223 of the 256 stores race (``make tb-tests``).

       No property. The prediction and the store's commit can lie any number of cycles apart, so the
       core model counts the race (``vp_store_races``).
   * - A snoop invalidation races a value-prefetch fill
     - Stimulated by ``vp_snoop_prefetch``, ``vp_random_sum2_h24`` and ``vp_random_nest_b24``. No port
       shows the fill.

       Property ``c_snoop_meets_prefetch_fill``, a snoop of the fill's cache set in the fill's cycle or
       the next.
   * - A predicted load faults, or crosses a line
     - ``vp_fault_cross`` (counted as ``vp_used_faulted`` and ``vp_used_crossing``)

       Properties ``c_predicted_load_faults``, ``c_predicted_load_misaligned``.
   * - Several instances of one load in flight across a flush
     - ``vp_flush_instances`` (counted as ``vp_flush_splits``), ``vp_random_*``

       Properties ``c_several_instances``, ``c_flush_with_instances``.
   * - A flush with prefetches outstanding
     - Stimulated by ``vp_flush_prefetch`` and ``vp_random_*``. No port shows an outstanding prefetch.

       Properties ``c_flush_with_prefetches``, ``c_cancel_with_prefetches``.
   * - Reset in mid-traffic with predictions on
     - ``vp_random_nest_b24``, ``vp_random_scale_w24``

       Property ``c_reset_mid_traffic`` in the predictor tests.
   * - A reset in a predicted loop, with lookups in the address table's sweep and predictions after it
     - ``vp_reset_sweep`` (a reset of 6 cycles) and ``vp_reset_sweep_one_cycle`` (one cycle, with
       flushes), both at cycle 6,000 in the second of three passes of a loop that starts at ``main`` on
       data the image already holds, so the program runs the loop again right after the reset. No lookup
       of the sweep may be predicted, which every run checks. ``vp_sweep_confident`` (at least 1) counts
       lookups in the sweep after the mid-run reset at model confidence 7, and ``vp_after_sweep`` (at
       least 1,000) the predictions after it. Both runs measure 52 such lookups, with 6,687 and 8,282
       predictions after the sweep and 99.99% accuracy (``make tb-tests``). Both also pass on a copy of
       the RTL in which update writes go ahead of the sweep, so they do not show whether a loop that
       commits every cycle can hold the sweep off.
   * - Two loads of one address-table index and different in-flight keys, in flight together
     - ``vp_index_pair``, and ``vp_index_pair_flush`` with flushes and backpressure (counted as
       ``vp_index_shared``, at least 32, with the 99.5% accuracy target). Load a walks a row of 128
       doublewords in a four-instruction loop at PC 0x12000, and load b at 0x12410 reads a new line
       once a row. Both PCs have index 288, and their tags are 0x48 and 0x49, so their keys differ in
       the lowest tag bit. The first lookups of a in each row are made while b is in flight, and with a
       key of the index alone b would add one to a's count, so a would predict the next doubleword,
       which the prefetch has already brought into the value table. Each commit of b replaces a's
       entry, so a is predicted only after it has trained again in each row. The two runs check 867
       and 1,036 predictions made beside b and use 2,713 and 3,283, all right (``make tb-tests``). On
       a copy of the RTL with the key cut back to the index alone, both runs failed on predictions of
       the next doubleword, at 95.72% and 98.83% accuracy.
   * - A loop-invariant load with stores to its doubleword, with and without the prefetch engine (DR-18)
     - ``vp_invariant_store``, ``vp_vpf0_invariant_store``. The check that no two valid value-table
       entries hold one physical address is an RTL assertion and not part of these tests.

       Properties ``c_value_table_store_update``, ``c_demand_fill``.
   * - A store's update in the cycle a fill takes the write bus, with the fill replacing the updated
       entry's way and another way (DR-20)
     - ``unit-vp`` ``update_beside_fill_rows``

       Properties ``c_update_alloc_same_way``, ``c_update_alloc_other_way``.
   * - A store's update beside a demand fill that is offered and then dropped (DR-37)
     - ``unit-vp`` ``update_beside_dropped_fill``

       Property ``c_update_beside_dropped_fill``.
   * - A lookup of a data-macro row that a store, a fill or a demand fill writes at the edge that
       samples the read (DR-21)
     - ``unit-vp`` ``same_row_read_write``

       Property ``c_lookup_row_written``. The lookup must miss.
   * - The build without VPF_EN
     - ``vp_vpf0_invariant_store``, ``vp_vpf0_spill_reload``, ``vp_vpf0_stride_nest_w8``, on the harness
       built from ``rtl/builds/gl_lsu_vp1_vpf0_mdp1.f``

       No property. This is a build option.
   * - A counter read by a confident load and updated by AMOADD and by LR/SC (DR-3)
     - ``vp_amo_counter``

       Properties ``c_value_table_atomic_update``, ``c_atomic_update``.
   * - The value table cleared by a satp change or a privilege change (DR-8)
     - ``vp_switch`` (counted as ``vp_mode_changes``, at least 2). SFENCE.VMA is not covered.

       Property ``c_clear``.
   * - A predicted pointer whose target the second hart writes
     - ``lit_mp_ptr`` runs the pattern. Whether a prediction was used there is not counted.

       No property. Only the model knows that the agent wrote a prediction's target.

Store sets are tested by the gl_mdp unit bench (``make unit-mdp``, ``dv/unit/mdp``). It drives gl_mdp's
ports from C++ and compares every output in every cycle with a C++ model of the rules in
``spec_ordering.rst``. The bench is built with a clear period of 256 cycles, and at the top level
``ss_clear`` runs with 16,384. The other ``ss_*`` tests run store sets at the top level with loads
issued ahead of older store addresses. Apart from the model, the random tests check on their own that a
held load is never released before the store it names has an address, and that it is released within 50
cycles once every older store up to that one has an address.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - A violation with no sets makes a new set, and the load waits for that store next time
     - ``alloc``

       Properties ``c_train_new_set``, ``c_load_waits_for_store``.
   * - A violation joins a set, or merges two sets into the smaller id
     - ``merge``, ``random``

       Properties ``c_train_join_set``, ``c_train_merge_sets``.
   * - LFST set at store dispatch, cleared by the address and by a flush that squashes the store, the
       same-group older store, an address arriving in the dispatch cycle
     - ``lfst``, ``random``

       Properties ``c_lfst_cleared_by_address``, ``c_lfst_cleared_by_flush``. The set at dispatch is
       ``c_store_chains``.
   * - The STQ slot named for a waiting load
     - ``alloc``, ``merge``, ``lfst``, and every wait in ``random``

       Property ``c_load_waits_for_store``.
   * - Store chains: two stores of a set whose addresses come in reverse order, and in order
     - ``chain``, and every chained store in ``random`` (at least one resolved through its predecessor)

       Property ``c_store_chains``.
   * - A flush that squashes the middle and last stores of a chain: the LFST entry put back on the first
       store, and the stores dispatched again into the squashed slots chained behind it
     - ``squash``, ``random``, and ``ss_flush`` at the top level

       Property ``c_rewind``.
   * - A load dispatched in the cycle of the rewind, a survivor that has resolved, two sets put back one
       a cycle, a second flush that squashes a marked survivor
     - ``rewind``, ``rewind_sets``, ``random``

       Property ``c_rewind_two_sets``.
   * - Loads and a store dispatched after a flush and before the rewind of their set take the marked
       survivor, in two sets of one flush, and a survivor whose address arrives in the dispatch cycle is
       not waited on
     - ``rewind_dispatch``, ``rewind``, ``rewind_reuse``

       Property ``c_dispatch_before_rewind``.
   * - A violation after the periodic clear trains the pair into the store's dispatch set, and a store
       dispatched with no set still takes a new id
     - ``clear_train``, ``random``, and ``ss_clear`` at the top level

       Property ``c_train_after_clear``.
   * - A predecessor that resolves and whose slot is dispatched again while its successor still waits for
       its own address
     - ``reuse``, ``random``

       Property ``c_predecessor_slot_reused``, reached by both tests.
   * - Periodic clear, in the last cycle of the period and the first of the next
     - ``clear``, ``random``, and ``ss_clear`` at the top level

       Property ``c_periodic_clear``.
   * - Prediction gate in D+2, and no gate or wait while disabled
     - ``gate``, ``disable``

       Property ``c_prediction_gate``.
   * - With the enable low, stores still chain and write the LFST, a waiting load stays parked until its
       store resolves, and the entries written meanwhile hold loads once it is set again
     - ``disable_chain``

       Property ``c_store_chains_disabled``.
   * - A load dispatched in the address cycle of a chained store, and in the cycle the chain reaches it,
       still waits, and a store dispatched as the entry clears takes the entry with no predecessor
     - ``wake_at_dispatch``

       Property ``c_load_waits_in_address_cycle``, for the load dispatched in the address cycle.
   * - After a rewind no load names a squashed slot, a survivor resolving in the flush or rewind cycle is
       not put back and its reused slot takes no predecessor, and a rewound entry keeps its store's ROB id
     - ``rewind_reuse``

       No property. These are invariants that the bench's model checks in every cycle.
   * - A flush in the search or report cycle of a violation, with both slots dispatched again in the next
       cycle: the pair that violated is trained
     - ``train_flush``, and the gl_ldq assertion that a reported load is still in the queue

       Property ``c_flush_during_training``.
   * - Violations during training, entries sharing a row or an entry, reset in mid-traffic
     - ``random``, ``random_reset``

       Property ``c_violation_during_training``.
   * - An atomic looked up on load lane 0 or 1 and on the store lane under one decode tag, among loads
       and stores of its set, dispatched in D+1 to D+3 with that tag on both lanes, and a flush that puts
       the entry back on such an atomic
     - ``atomic_one_tag``, and ``random_atomic`` (seeds 6 and 7, one tag or two per atomic, with resets)

       No property. The bench's model checks every output in every cycle.
   * - A load that violates once and then waits, at the top level, and a build without ``MDP_EN``
     - ``ss_once``, ``ss_merge``, ``ss_late_*``, ``ss_once_mdp0``, ``ss_late_mdp0``

       Properties ``c_store_load_violation``, ``c_load_waits_for_store``.

Value-table writes and head timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the places where two writes of the value table meet in one cycle, where an eviction
meets a lookup of the evicted doubleword, and where a flush meets an ownership request or a miss
allocation. None of these meetings shows at a port, so each test carries floors on figures that show its
traffic was there, and the checks that find a wrong outcome are the ones every trace run has: the value
of every used prediction against the committed image, every committed load value, the RVWMO checker where
an agent writes, the final memory compare and the exact counters.

A store entering the store buffer and an atomic's value-table update never meet (``spec_predictor.rst``),
and the RTL assertion ``a_one_update_source`` checks this in every run. The tests put a store right behind
each atomic, so that an atomic's update that came later than specified would meet that store's update
and fire the assertion.

The figures come from the core model, the predictor model and the link:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Count
   * - ``vp_used_written``
     - Committed loads with a used prediction whose doubleword was written by a store, an atomic or the
       agent in the 256 cycles before the load committed. The value table must have taken that write or
       dropped its entry, or the prediction check fails.
   * - ``stores``, ``atomics``
     - Stores and atomics that the core model committed.
   * - ``flushes``, ``interrupts``
     - Flushes the core model sent for any cause, and those for an interrupt at the ROB head.
   * - ``agent_writes``
     - Doubleword writes of the writing agent.
   * - ``refetches``
     - ReadShared and ReadUnique requests for a line that was requested before since reset, that is, a
       line that was evicted or snooped out and fetched again.
   * - ``head_flush_requests``
     - Pairs of an interrupt that flushes an atomic at the ROB head before its ``o_head_started`` and a
       ReadUnique or Upgrade of the atomic's line, at most 4 cycles apart in either order.
   * - ``flush_misses``
     - ReadShared requests sent in the 3 cycles after a flush, whose allocation in LS4 met the flush or
       came right after it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - A store entering the store buffer while a prefetch fill writes the value table, the store's
       doubleword already prefetched, and AMOs and LR/SC to doublewords of the same value-table sets
     - ``vt_store_stream`` (flushes, backpressure and background register reads),
       ``vt_store_stream_agent`` (an agent that snoops the written lines every 8 cycles on average, so
       that snoops also meet the drain's writes and refuse them). A strided loop writes the element 12
       ahead of its load, which the prefetch has usually fetched, and adds to the element 16 further on,
       which shares its set. Every eighth iteration puts an AMO and every 32nd an LR/SC pair between
       plain stores.

       Property ``c_store_update_beside_fill``.
   * - A store to a doubleword of the value table while a demand fill or a prefetch fill of another
       doubleword of the same set is written, and an AMO with a store right behind it
     - ``vt_set_churn`` (prefetch fills), ``vt_set_churn_demand`` (prefetch engine off in CTRL),
       ``vt_set_churn_vpf0`` (build without the engine). Four loop-invariant loads share one set, a fifth
       load of the set displaces one of them every eighth iteration, and stores and AMOs rewrite them.
       The two runs with demand fills flush in 5% of the cycles, so that some loads are squashed in the
       LS3 cycle of their fill.

       Properties ``c_store_update_beside_fill``, ``c_atomic_update``.
   * - An eviction at MSHR allocation and a lookup of the evicted doubleword, with the agent writing the
       line once it has left the L1
     - ``vt_evict_agent``, ``vt_evict_agent_flush``. Four predicted loop-invariant loads sit on lines that
       a store makes dirty, so their eviction is a WriteBack and the L2 sends no snoop before the agent
       writes them, and four other lines of the same cache set evict them every fourth iteration.

       Property ``c_evict_meets_lookup``, a lookup of the evicted cache set.
   * - A flush of the atomic at the ROB head before, in and after the cycle of its ownership request,
       with the line evicted or taken by the agent
     - ``head_atomic_interrupt``, ``head_atomic_interrupt_agent``, and ``head_atomic_agent`` without
       interrupts. The AMO's line is evicted by four other lines of its set and the store before it
       keeps the store buffer busy, so the AMO waits for the drain. A younger load usually fetches the
       line again before the AMO starts, and with ``--grant-shared 0.7`` it mostly comes back in S, so
       the AMO sends an Upgrade. The sweep interrupts the n-th head access n mod 48 (or 32) cycles after
       it reached the head. The LR/SC line is in a set of its own, so that only the agent takes it
       away.

       Properties ``c_flush_in_ownership_request``, ``c_flush_at_head_start``,
       ``c_flush_after_head_start``.
   * - LR/SC loops whose younger loads miss in the reserved line's set, with and without interrupts
     - ``lrsc_evict``, ``lrsc_evict_interrupt``. The four loads behind each SC, issued early, miss in
       the SC's set during the hold-off and must take the other ways, so no SC may fail more than 16
       times in a row (the core model's limit). Both tests still carry the target ``sc_retries>=40``,
       which they miss because the reservation is no longer lost to these evictions
       (``known_failures.txt``). Assertion ``a_evict_not_reserved``.

       Properties ``c_reservation_lost_to_eviction``, ``c_sc_fails``.
   * - A flush squashing loads that miss in LS4, and counters read in mid-traffic and across a one-cycle
       reset
     - ``ls4_miss_flush`` (every load a new line), ``ls4_miss_flush_reset`` (pointer chase, reset at
       cycle 20,000 for one cycle), both with background register reads, and ``dir_random_miss_flush``
       (directed accesses over 1,024 lines with a flush in 8% of the cycles)

       Properties ``c_counter_read``, and ``c_flush_miss_in_ls4`` for the flush in LS4 (reached by
       ``ls4_miss_flush`` and ``dir_random_miss_flush``).

In ``make tb-tests`` every one of these tests passes except ``lrsc_evict`` and ``lrsc_evict_interrupt``,
which miss their target ``sc_retries>=40`` (``known_failures.txt``).

Atomics and I/O
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - Every AMO operation, word and doubleword, with each of aq and rl, at the ROB head
     - ``prog_amo_ops``, ``prog_atomics``

       Properties ``c_amo_swap`` to ``c_amo_maxu``, ``c_amo_word``, ``c_amo_double``, ``c_amo_aq``,
       ``c_amo_rl``.
   * - The same with the agent taking the line between AMOs
     - ``prog_amo_ops_agent``, ``prog_atomics_agent``

       No property. The agent's timing is the L2 model's.
   * - An atomic looked up on a load lane and the store lane under one decode tag and dispatched with
       that tag on both lanes (``interface.rst``, Decode lookup and prediction)
     - ``prog_amo_ops_one_tag``, ``prog_atomics_one_tag``, and the same with the agent, flushes and
       backpressure (``_agent``). The core model counts the atomics it looked up under one tag
       (``atomics_one_tag``), dispatched under one tag (``atomics_one_tag_dispatched``) and looked up
       under two (``atomics_two_tags``), and an atomic that a flush sends back counts again.
       ``--atomic-one-tag`` gives every atomic one tag, so the first two must reach the atomics of the
       program's QEMU trace (1,152 and 2,913 by ``make programs-check``) and the third must stay 0.
       ``prog_amo_ops_one_tag_mdp0`` and ``prog_amo_ops_one_tag_vp0_vpf0_mdp1`` run ``amo_ops`` the same
       way in the build without the store-set predictor and in the build with only it. All six pass
       (``make tb-tests``).

       No property.
   * - Atomics under one decode tag mixed with atomics under two
     - ``rnd_atomic_one_tag_churn`` (``vt_set_churn`` with agent writes, flushes and loads issued early)
       and ``rnd_atomic_one_tag_head`` (``head_atomic_miss`` with interrupts at the ROB head and the
       agent). With ``--atomic-one-tag-rate 0.5`` each atomic takes one tag or two at even odds, and
       both forms must be seen (``atomics_one_tag``, ``atomics_two_tags``). Both pass (``make
       tb-tests``).

       No property.
   * - LR/SC loops that succeed under snoop traffic, with the hold-off checked
     - ``prog_lrsc_snoop``

       Properties ``c_sc_succeeds``, ``c_snoop_held_off``.
   * - SC without a reservation: after an SC, to another line than the LR's, after a second LR
     - ``prog_lrsc``

       Property ``c_sc_fails``.
   * - Spin on LR and on ``amoswap`` against the agent's release, within the bounds above
     - ``prog_lr_spin``

       Property ``c_lr_completes``. The bounds are the hold-off monitor's.
   * - Interrupt before, in and after the cycle of ``o_head_started``, for AMOs, LR/SC and I/O loads
     - ``prog_amo_interrupt``, ``prog_lrsc_interrupt``, ``prog_io_interrupt``

       Properties ``c_flush_at_head_start``, ``c_flush_after_head_start``.
   * - AMO and SC updating the value table (DR-3)
     - ``vp_amo_counter``. It passes (``make test``).

       Property ``c_value_table_atomic_update``.
   * - I/O loads and stores in program order, uncached, FIFO reads never repeated
     - ``prog_io_fifo``, ``prog_io_interrupt``, ``dir_io``

       Properties ``c_io_load``, ``c_io_store``.

Build options
~~~~~~~~~~~~~

All eight combinations of ``VP_EN``, ``VPF_EN`` and ``MDP_EN`` are linted by ``make lint``, and ``make
elab`` checks that each holds gl_at, gl_vt, gl_vpf and gl_mdp exactly when its options call for them. The
default build runs every test. Every other build runs a smoke set on a harness of its own, and each of
its tests checks that BUILD reads the build's options:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Expectation from the specification
   * - ``kernel_tight_loop_*`` (builds without VP_EN or VPF_EN), ``kernel_stride_sum_b64_*`` and
       ``kernel_stride_sum_d8_*`` (VPF_EN without VP_EN), ``kernel_invariant_store_vp1_vpf0_mdp0``,
       ``vp_tight_loop_mdp0`` and the ``vp_vpf0_`` kernels
     - Without VP_EN no committed load carries a used prediction (``vp_coverage<=0``). With VPF_EN and
       without VP_EN, prefetched lines end as fills (``pf_filled>=1``, from PF_FILLED). In the d8 kernel
       prefetch hits end in the cycle of another prefetch's fill, and issued must still equal filled plus
       dropped at the end. With VP_EN,
       predictions are used and at least 99.5% of them are right, and the tight loop keeps its 40%
       coverage without store sets.
   * - ``ss_once_*`` and ``ss_once_mdp0``
     - With MDP_EN one violation trains the pair and no other follows. Without it loads never wait, so
       most iterations violate (at least 150), and each violation still flushes.
   * - ``lit_mp_*`` and ``lit_mp_mdp0``
     - The message-passing litmus test against the second hart, with exposed-load flushes.
   * - ``prog_amo_ops_*``
     - AMOs at the ROB head, checked against the reference model.
   * - ``dir_random_reset_*``
     - Directed random loads and stores with flushes, backpressure, the second hart and a reset in the
       middle of the run.

Every build without VP_EN or VPF_EN, and the default build, also runs ``counter_probe_*``. With the core
held, the harness writes 0x1234567890abcdef to PRED_MADE, PRED_USED, PRED_WRONG, VT_HITS, PF_ISSUED,
PF_DROPPED and PF_FILLED and reads each in the cycle after its write. A counter of a feature that the
build lacks must read 0, and the others the written value. Zero is written back before the run goes on.

The build with value prediction but without the prefetch engine also runs the three ``vp_vpf0_`` tests,
because only there do demand loads fill the value table, and the build without ``MDP_EN`` runs the
``_mdp0`` store-set tests.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the properties that simulation is least likely to break: order and
integrity of queued entries, exclusive use of a bank or a line state, credit accounting and bounded
waits. Each ``.sby`` file in ``dv/formal/`` reads one unit and its packages through ``read_slang`` with
``FORMAL`` defined, together with a small environment module (``gl_<unit>_env.sv``). The environment
asserts reset in the first cycle, leaves later resets free, and constrains the inputs only as far as
``doc/interface.rst``, the specification or a neighbouring unit's own assertion allows. Every other input
is free in every cycle. Units with parameters run at small sizes, and the others at their product sizes.

Every property sits twice in the unit's assertion section. An immediate assertion inside an ``ifdef
FORMAL`` block is what Yosys reads, because it takes neither implications nor sequences. The same check
as a concurrent assertion sits in the other branch, so every Verilator run of ``make test`` checks it as
well. Where a check needs more than one expression, both forms read the same helper signals. For the
tracked-entry checks the environment decides, through a free input, which push or allocation to follow,
and for the exposed-load check in which cycle its window opens. In simulation the unit follows the next
one whenever it follows none, and opens a window whenever none is open.

Every run uses ``smtbmc`` in ``prove`` mode, which is k-induction, so each result below holds for every
trace and no run is bounded. The depth is the induction length. Where the induction needs a helper
invariant, the helper is an assertion too and is proved like the others. ``make formal`` runs two proofs
at a time (``FORMAL_JOBS``), gives each 600 seconds, prints the table below and fails on any result other
than a pass. A time-out or a run that cannot start fails too. A run listed in
``dv/formal/known_failures.txt`` is reported as XFAIL and does not fail the target, and the list is
empty.

The MSHR allocator's proof is split into runs along a chain of helper invariants. ``free``, ``current``
and ``complete`` prove that new entries are free and that the LS4 line matches registered in LS3, and the
registered ownership request with its line matches, agree with the store buffer and the MSHRs.
``lines`` proves one MSHR per line and takes those as assumptions, ``counts`` takes all of them, and the
last three runs take everything before them. This is sound because no run assumes a property that it
or a later run proves. The allocator's and the load queue's runs use the Bitwuzla solver and the others
Yices. Yices did not close the allocator's helper invariants in 600 seconds and
took 326 seconds for ``gl_ldq_order:store``, which Bitwuzla proves in under a minute.

.. list-table::
   :header-rows: 1
   :widths: 20 44 9 9 9

   * - Run
     - Properties
     - Depth
     - Result
     - Time
   * - ``gl_fifo:depth3``, ``gl_fifo:depth4``
     - A tracked entry stays in its slot with its data until exactly the pushes ahead of it have been
       popped, and then comes out intact (nothing lost, duplicated or reordered). The count never exceeds
       the depth, the pointers agree with the count, and the head entry holds while the reader stalls.
       Three and four entries, four-bit data.
     - 8, 10
     - pass
     - 4 s, 2 s
   * - ``gl_rr_arb:n4``, ``gl_rr_arb:n5``
     - At most one grant, only to a requester. A held request is passed over by at most N-1 advancing
       grants and is granted when it is next in turn. Four and five requesters.
     - 4
     - pass
     - 4 s, 4 s
   * - ``gl_dc_arb``
     - Every bank has one user: two loads share a bank only on one row, and the drain, a fill beat and
       a line-engine read never meet a load or each other on a bank (fill and engine only on different
       ways). The last fill beat takes every tag port but the engine's other ways. An urgent drain gets
       any bank that the fill and engine leave, and a demand load on pipe 0 any bank that they and an
       urgent drain leave. A value prefetch yields to the drain and to a load on the other pipe.
     - 2
     - pass
     - 4 s
   * - ``gl_l2if:pool15``, ``gl_l2if:pool1``
     - No request or data message goes out without a credit, and the LSU's counters equal the credits
       counted from the link's own events, so none wraps. The L2 never holds more than 4 response or 2
       snoop credits, the response and snoop credits are conserved, and no link fault is flagged. The
       L2's request and data pools have 15 and 1 buffers. The snoop buffer's ``gl_fifo`` checks run
       inside this proof too.
     - 8
     - pass
     - 5 s, 6 s
   * - ``gl_mshr_wbb``
     - A tracked entry keeps its set, line and data until it is freed. It sends one WriteBack request,
       only after its data is in and with its line, then beat 0 and beat 1 with the right halves of its
       data, and it is freed only after both. A step that is due is always offered. Eight entries,
       512-bit lines.
     - 6
     - pass
     - 102 s
   * - ``gl_dc_state:encoding``
     - A line is dirty only under E or M, and E or M only while valid. The proof watches one set that the
       solver chooses and holds, because the same invariant over all 256 sets at once did not close in
       600 seconds. Simulation checks all sets in every cycle.
     - 1
     - pass
     - 90 s
   * - ``gl_dc_state:victim``
     - A proposed victim is never a way pinned by the store buffer or reserved by an MSHR.
     - 1
     - pass
     - 87 s
   * - ``gl_stq_fwd:youngest``
     - Each forwarded byte comes from exactly one store that writes it, the nearest one below the load's
       boundary counted back around the ring, which is the youngest older store. 48 entries.
     - 3
     - pass
     - 352 s
   * - ``gl_stq_fwd:older``
     - No store at or after the load's boundary is picked in LS2, judged by the wrap bits of that cycle,
       so a younger store never forwards, also when a slot is committed and dispatched again between LS1
       and LS2. 48 entries.
     - 3
     - pass
     - 286 s
   * - ``gl_stq_fwd:youngest_small``, ``gl_stq_fwd:older_small``
     - The two properties above with the ring at 12 entries, the reduced size of ``gl_stq``'s ``ENTRIES``
       parameter, where the ring wraps at 12 and the forwarding ignores the slots above it.
     - 3
     - pass
     - 14 s, 8 s
   * - ``gl_ldq_order:store``
     - A store search flags every load that took data, and the operation in LS3 unless it still had a
       store-set dependence in LS2, whose doubleword matches and whose bytes overlap the store's when the
       store lies 1 to 48 slots before the load's boundary. The check counts that distance on its own
       instead of using ``stq_older``. 64 entries.
     - 1
     - pass
     - 59 s
   * - ``gl_ldq_order:flush``
     - In the cycle after any load is flagged, the flush request is raised and names a load no younger
       than every load flagged, counted from the head of the flagging cycle. A request that is kept is
       replaced only by an older load.
     - 1
     - pass
     - 19 s
   * - ``gl_ldq_order:exposed``
     - From a cycle that the solver picks, and for as long as the cache reports a leaving line, the loads
       that were behind an unperformed load in that cycle stay in the kept set until they are freed, and a
       line-left event in that time flags every one of them that took data from the line. Which loads are
       behind is found by a running OR in age order, not by the unit's oldest-pick.
     - 1
     - pass
     - 41 s
   * - ``gl_ldq_order:store_4``, ``:flush_4``, ``:exposed_4``
     - The three properties above with ``ENTRIES`` at 4. The inputs of the other 60 slots stay free.
     - 1
     - pass
     - 4 s, 4 s, 7 s (``make formal ONLY=gl_ldq_order``)
   * - ``gl_mshr_alloc:free``
     - Helper invariants: a new MSHR or write-back entry takes a free entry, the previous cycle's
       allocation holds its line and colour in phase SEND, and the ownership request that the allocator
       registered is the copy that the store buffer keeps for it.
     - 1
     - pass
     - 17 s
   * - ``gl_mshr_alloc:current``
     - Helper invariants: an LS4 line match registered in LS3, and a line match registered with the
       ownership request, against an MSHR that is still valid agrees with that MSHR's line (and for LS4
       its colour).
     - 1
     - pass
     - 21 s
   * - ``gl_mshr_alloc:complete``
     - Helper invariants: every valid MSHR that holds an LS4 line was matched in LS3 or is the previous
       cycle's allocation, and every valid MSHR that holds the registered ownership request's line was
       matched when the request was registered or is the previous cycle's allocation by a load pipe.
     - 1
     - pass
     - 45 s
   * - ``gl_mshr_alloc:lines``
     - No two MSHRs hold one line, under any colour, and a new MSHR never takes a line that an MSHR
       holds (DR-1 and DR-14).
     - 1
     - pass
     - 85 s
   * - ``gl_mshr_alloc:counts``
     - No MSHR counts more than 8 merged loads, also when both pipes merge into it in one cycle.
     - 1
     - pass
     - 31 s
   * - ``gl_mshr_alloc:outcome``
     - Every LS4 miss gets an answer whose wait ends. ALLOC names the new MSHR with the miss's line
       and colour, MERGE that one or an MSHR that holds the line and colour and has not taken its first
       fill beat, LINE_BUSY a new or unfilled MSHR that holds the line, and FULL comes only while an MSHR
       or write-back entry is busy (DR-17). A prefetch only allocates or is dropped. No merge reaches an
       MSHR that has taken a fill beat (DR-16), and each new MSHR has exactly one requester that was told
       it allocated it (DR-14).
     - 1
     - pass
     - 27 s
   * - ``gl_mshr_alloc:own``
     - The store buffer's request is accepted with an MSHR that holds its line and is not yet done, with
       the new MSHR for its line and colour, or with the stale id 0. It is accepted only while the store
       buffer shows the registered copy on the port, and a new MSHR for it takes the port's line, colour,
       request type and, for an Upgrade, its way.
     - 1
     - pass
     - 10 s
   * - ``gl_mshr_alloc:victim``
     - An eviction never lands in the set of the previous cycle's allocation (DR-14), and it takes a way
       that the cache checked in that cycle for that set, with a write-back exactly when the way is in M
       (DR-15).
     - 1
     - pass
     - 7 s

The times are from one run of ``make formal`` on eight cores shared with other jobs at a load average of
about 19, with a simulation build and ``make lint`` running beside it, which took 1,023 seconds in all.
At a load of about 8 the runs before the load queue's and the allocator's took 95 seconds together.
The allocator's eight runs were timed again once it registered the ownership request, with
``make formal ONLY=gl_mshr_alloc`` (two at a time) at a load average of about 11, and took 124 seconds in
all. Without the two helper invariants of the registered request, ``gl_mshr_alloc:lines`` timed out at
600 seconds. The two runs at 12 entries were timed with ``make formal
ONLY=gl_stq_fwd:youngest_small,gl_stq_fwd:older_small FORMAL_JOBS=1`` beside other jobs.
``make ci`` runs ``make formal`` after ``make test``.
SymbiYosys, Yosys and the solvers are expected on ``PATH`` like the other Yosys tools, so ``.ci/run``
installs nothing for it, and ``dv/formal/run.sh`` fails when Yices or Bitwuzla is missing.

The environments assume the following:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Assumptions
   * - ``gl_l2if``
     - The L2 returns a request or data credit only while it has a free buffer in that pool, and sends
       a response or snoop only against a credit it holds (``spec_link.rst``). Nothing arrives in reset.
   * - ``gl_mshr_wbb``
     - The MSHRs allocate only free entries, the cache sends victim data only to an entry that waits
       for it, and the L2 acknowledges only a WriteBack whose request and both beats it has taken.
   * - ``gl_dc_state``
     - A drain write comes only under E or M (read through the drain port in the same cycle), never to
       a line that the snoop pipe changes or that is evicted in that cycle, and a fill never lands on
       a line being evicted and always grants S, E or M. These are the guarantees of ``gl_dc``'s drain
       hold and of the neighbouring units' own assertions.
   * - ``gl_stq_fwd:older``, ``gl_stq_fwd:older_small``
     - The head and the wrap bits come from a model of the STQ's pointers. A commit advances the head of
       a queue that is not empty, a dispatch writes the tail slot's wrap bit in a queue that is not full,
       and a flush moves the tail back to any slot from the head on. A store is ready only in a live slot,
       and a load in LS1 has its boundary on one of the 48 slots (12 in ``older_small``), at most a whole
       queue after the head (``spec_ordering.rst``).
   * - ``gl_ldq_order``
     - STQ positions name one of the 48 slots.
   * - ``gl_mshr_alloc``
     - The MSHR state comes from a model of ``gl_mshr``'s entries. An allocation fills the named entry in
       phase SEND with its line, colour, way and count, and the entry then moves through WAIT, FILL
       (first beat), DONE (last beat) and free, at most one step a cycle, in cycles the solver picks.
       Merges add to its count. LS3 shows the line and colour that LS2 showed in the cycle before. While
       the store buffer raises its held flag, the port shows the copy that the allocator registered (the
       request on the port if it was not taken, else the line shown next), and after a request that
       takes a new MSHR the line shown next is another line, because the store buffer keeps one line per
       address. The write-back buffer, victims, snoops and installs are free in every cycle.
   * - ``gl_fifo``, ``gl_rr_arb``, ``gl_dc_arb``, ``gl_stq_fwd:youngest``, ``gl_stq_fwd:youngest_small``
     - None beyond reset.

Each property was also run against a broken copy of its unit, made by hand in a scratch folder and not
kept, and each failed there. The broken copies were:

* the FIFO writing at the read pointer, reading at the write pointer, not wrapping its pointer, counting
  pops as pushes or accepting a push when full,
* the arbiter keeping the winner in its mask, never advancing past requester 0, or granting two,
* the bank arbiter letting pipe 1 read a clashing bank, granting loads during a tag write, granting the
  drain on a busy bank, holding pipe 0 off a clash or letting a prefetch ignore a drain,
* the link swapping its data pools, returning snoop credits on arrival, returning one response credit
  too many or an extra one on errors,
* the write-back buffer sending requests before the data or twice, acknowledging after beat 0, or
  sending the low half twice,
* the line state keeping dirty through a snoop downgrade, or proposing a victim when every way is
  blocked,
* the forwarding ignoring the wrapped part of the age range or misplacing the boundary.

At 12 entries, ``gl_stq_fwd:youngest_small`` failed on a forwarding that searches the slots above the
held ones, and ``gl_stq_fwd:older_small`` on one that takes every slot below the head as older.

The new properties were checked the same way, with SymbiYosys in ``bmc`` mode on copies in a scratch
folder that were not kept, and each broken copy failed: the flush request moving to a younger load
(``f_flush_oldest``), the store search comparing ages the wrong way round (``f_store_flagged``), the kept
set dropping its union while a line is leaving (``f_exposed_kept``), the forwarding taking every slot as
older (``f_no_younger_forward``), the allocator merging into filling MSHRs (``f_merge_unfilled``),
giving FULL with nothing busy (``f_outcome_named``), allocating in the set of the previous cycle's
allocation (``f_set_spaced``), taking pipe 0's victim way for the store buffer (``f_victim_checked``),
letting the store buffer wait on a finished MSHR (``f_own_named``), allocating a line whose MSHR has
taken its first beat, or allocating the store buffer's line while its MSHR is done (``f_alloc_new_line``
both times). For the registered ownership request, deciding it without the held flag failed
``f_own_on_port`` and ``f_own_named``, giving an Upgrade's MSHR the victim way failed ``f_own_on_port``,
and dropping the match against a load pipe's allocation of the previous cycle failed
``f_alloc_new_line``. Two faults survived a bounded run of five cycles, and neither is unsafe. Without the match
against the previous cycle's allocation, a miss to that line is held off by the set rule and retries
instead of merging, and without the join of pipe 1 to pipe 0's new MSHR, pipe 1 retries. Both cost time
only.

Left out of the formal runs:

* The allocator's runs do not prove that a stale or waiting ownership request is accepted in the end,
  and the rule that a way filled in the last 16 cycles is not taken as a victim has no proof. The store
  buffer's side of the held flag is assumed. ``gl_sbuf`` checks it with its own assertion
  (``a_own_held_copy``) in simulation only. The MSHR
  model is not checked against ``gl_mshr`` itself, whose own assertions (``a_unique_line``,
  ``a_count_limit``) run in simulation.
* The exposed-load proof starts from a cycle that the solver picks. That ``gl_dc`` raises
  ``o_line_leave_pending`` from the cycle in which the line becomes invalid until its event is not
  proved, so the proof covers the load queue's half of the rule.
* The store-load proof takes the operation in LS3 from the unit's own copy of the LS2 signals, and the
  forwarding proof trusts the STQ to keep a store unready in a slot that is not live.
* At a load of about 19, ``gl_stq_fwd:youngest`` took about six minutes against the 600-second limit,
  so a machine that is loaded more heavily can time it out.
* The arbiter's bound counts advancing cycles. In cycles without an advance its grant may move, and no
  proof bounds how long the requesters go without an advance.
* The write-back buffer's progress is only that a due step is offered. Entries are served lowest
  number first, so a bound on the wait would depend on the L2 and the MSHRs, and none is proved.

Gate-level runs
---------------

The synthesized netlist of the default build is simulated in two ways, outside ``make ci`` because both
need the netlist of ``make synth``. ``make gls-test`` runs top-level tests on it in Verilator, and ``make
gls-reset`` starts it from unknown state in Icarus. ``make gls`` runs both. They read
``build/synth/results/asap7/gl_lsu/base/1_2_yosys.v`` unless ``GLS_NETLIST`` names another netlist, and
they fail when the netlist, the cell models or a result line is missing.

Both use the flow's ASAP7 cell models (``platforms/asap7/verilog/stdcell``) and our own models of the
SRAM macros in ``dv/gls/``. The flow's own Verilog for these macros cannot be used: its fakeregfile
modules have the one-port pins of a fakeram, and its fakeram ORs the write data into the old word. Our
models have the pins of the macros' Liberty views and the behaviour of the RAM wrappers, and return
unknown data where a macro leaves the result open:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Macro
     - Model
   * - ``fakeram_256x64``
     - One port. With ``ce_in`` high, a write when ``we_in`` is high and otherwise a read, whose data
       appears after the edge and holds until the next read.
   * - ``fakeregfile_128x64``, ``fakeregfile_64x64``
     - One read and one write port, with a bit write mask. Read data appears after the edge and holds
       until the next read. A read of the row written at the same edge returns undefined bits where
       the mask is set (X in Icarus, random in Verilator), and the model prints how often that happened
       at the end of the run.

In Icarus an unknown enable or address makes the whole array unknown.

Netlist harness
~~~~~~~~~~~~~~~

``make gls-test`` builds the harness of ``make tb-tests`` from the same C++ sources, with the netlist in
place of the RTL. The netlist packs each unpacked array port into one vector (lane 0 in the top bits), so
``dv/gls/netlist_wrapper.sh`` writes ``gl_lsu_gate`` from the port list of ``rtl/top/gl_lsu.sv``. It has
the RTL ports and holds the netlist, and Verilator names it ``Vgl_lsu`` so the harness compiles
unchanged. Verilator cannot read the flops of the sequential cell file, which are UDP tables, so the
flow's ``dff.v`` and our ``dv/gls/asap7_flops.sv`` (``DFFHQx4``, the flop that synthesis picks) stand in
for it.

At full size the netlist is too large for one Verilator run on a 24 GB machine shared with other jobs.
Verilator's ``--hierarchical`` does not help, because each of its block runs parses the whole netlist
again. The build therefore works unit by unit:

#. ``dv/gls/netlist_split.sh`` writes every module of the netlist to a file of its own, under a plain
   identifier in place of the name that Yosys gives a kept module (``\gl_dc$gl_lsu.u_dc`` becomes
   ``gl_dc_gl_lsu_u_dc``), and lists the modules that ``gl_lsu`` instantiates. These are the units.
#. Each unit is verilated as a library of its own (``--lib-create``) from its file, the files of the
   modules below it (found with ``-y``), the cell models and the macro models. Its C++ is compiled at
   ``-O0`` with ``GLS_JOBS`` compiler jobs (1 by default). The units are built one after the other, so
   only one unit is ever in memory.
#. The top run reads ``gl_lsu_gate``, the top module of the netlist and the Verilog wrappers of the unit
   libraries, and links the harness with the libraries.

The harness sees each unit through the DPI wrapper that Verilator writes for a library, which evaluates
the unit again whenever one of its inputs or its clock changes. This is also how a hierarchical build
runs. The harness only drives and reads top-level ports, so every check of a normal run also runs on the
netlist, except the following:

* The RTL assertions are not in the netlist, so the per-cycle count of assertion failures stays at zero.
* Verilator has two states, so an X in the netlist shows up as a random value. Only the reset run in
  Icarus looks for X.
* Only the default build is synthesized, so a test that names a harness with ``--tb`` cannot run.
* No coverage is collected.

``GLS_TESTS`` chooses the tests from ``dv/tests/tests.list``, and each keeps its line there under the name
``gls_NAME``. The sign-off test is ``dir_smoke``, a short directed list of loads, stores, misaligned
accesses, fences and misses through the cache and the L2 model. The default list adds
``vp_stride_sum_d8``, a trace run that uses the predictor and its macros.

Reset from X
~~~~~~~~~~~~

``make gls-reset`` compiles ``dv/gls/gl_lsu_reset_tb.sv`` with the netlist, the cell models
(``*_RVT_*.v`` and ``empty.v``) and the macro models in Icarus. Every flop and macro starts at X, and
every input is held at an idle value from time zero: zero, except ``i_priv`` at 3 (M-mode) and
``i_ptw_req_ready`` high. Reset is held low for N cycles and released, and the bench runs 200 more
cycles. From the first reset edge on, every control output must be 0 or 1:

``o_pred_valid``, ``o_disp_ld_ready``, ``o_disp_st_ready``, ``o_ld_issue_ready``, ``o_st_issue_ready``,
``o_st_data_ready``, ``o_wakeup_valid``, ``o_wb_valid``, ``o_wb_cancel``, ``o_ld_cmpl_valid``,
``o_ld_cmpl_flush_younger``, ``o_st_cmpl_valid``, ``o_head_cmpl_valid``, ``o_head_started``,
``o_flush_req_valid``, ``o_commit_st_ready``, ``o_reg_ready``, ``o_reg_rvalid``, ``o_store_path_empty``,
``o_err_irq``, ``o_ptw_req_valid``, ``o_l2_req_valid``, ``o_l2_rsp_credit``, ``o_l2_snp_credit`` and
``o_l2_dat_valid``.

The bench also checks the reset rules of ``doc/interface.rst`` and ``doc/registers.rst``. While
``i_rst_n`` is low, every one of these outputs except ``o_ld_cmpl_flush_younger``, ``o_store_path_empty``
and ``o_err_irq`` is 0. ``o_reg_ready`` is high in every cycle after that, and the LSU returns exactly 4
response credits and 2 snoop credits. The target runs with N = 8 and N = 1, because the specification
says that one reset cycle is enough. Data outputs are not checked.

Results
~~~~~~~

The runs below are on the netlist of ``make synth`` on the RTL of 8d82586, with the harness of f208d95.
The run on the netlist of a later RTL is given at the end of this section. The netlist has 758,186 cells, of which
74,073 are flops (all ``DFFHQx4``), with 44 ``fakeram_256x64``, 12 ``fakeregfile_128x64`` and 2
``fakeregfile_64x64``. The largest units are ``gl_ldq`` (194,885 cells), ``gl_sbuf`` (121,646) and
``gl_dc`` (112,197). Other builds and tests ran on the eight cores beside these runs. Peak memory is the largest resident size of one process of
the target (``/usr/bin/time``).

.. list-table::
   :header-rows: 1
   :widths: 36 12 14 14 24

   * - Run
     - Cycles
     - Wall time
     - Peak memory
     - Result
   * - ``make gls-reset``, Icarus compile
     -
     - 67 s
     -
     -
   * - ``make gls-reset``, reset of 8 cycles
     - 208
     - 75 s
     -
     - pass
   * - ``make gls-reset``, reset of 1 cycle
     - 201
     - 75 s
     -
     - pass
   * - ``make gls-reset``, without reset
     - 200
     -
     -
     - unknown outputs found, as they must be
   * - ``make gls-reset``, whole target
     -
     - 4 min 53 s
     - 7.5 GB
     - pass
   * - ``make gls-test GLS_TESTS=dir_smoke GLS_JOBS=1``, harness build
     -
     - 30 min
     - 4.1 GB
     - built
   * - ``gls_dir_smoke``
     - 147
     - 1 s
     -
     - pass
   * - ``gls_vp_stride_sum_d8`` (``make gls-test``, default list)
     - 23,594
     - 184 s
     -
     - fail, coverage 0.01% against 40% (a known failure at the time)

In ``make gls-test`` the unit libraries took from 19 s (``gl_l2if``) to 406 s (``gl_ldq``) each, and the
top run with the harness 54 s. Sampled every 5 s while the harness was built, the available memory of the machine did not
fall below 12 GB.

To show that the test on the netlist can fail, we tied one flop of the ``gl_l2if`` netlist (bit 5 of
the response data register) to 0, built that unit library again with the commands of ``make gls-test``
and relinked its harness. ``dir_smoke`` then failed with four load values and one final memory
doubleword wrong in bit 5. The faulty netlist was edited by hand and is not part of the target.

Verilator reports circular combinational logic (``UNOPTFLAT``) between the unit wrappers in the top run,
because it cannot see inside a library and so takes every output of a unit to depend on every input.
The loops settle within the evaluation of a cycle, and the warnings are expected.

Before the netlist was at hand, ``make gls-test`` was run with ``GLS_NETLIST`` set to the design of
8d82586 as Yosys elaborates it (``read_slang``, ``proc``, ``bwmuxmap`` and ``write_verilog``, macros as
black boxes), which has the ports and macro instances of the netlist but no cells. It gave the same results as the
netlist:

.. list-table::
   :header-rows: 1
   :widths: 36 14 14 36

   * - Test
     - Cycles
     - Wall time
     - Result
   * - ``gls_dir_smoke``
     - 147
     - 1 s
     - pass
   * - ``gls_vp_stride_sum_d8``
     - 23,594
     - 54 s
     - fail, coverage 0.01% against 40% (a known failure at the time)

In ``gls_vp_stride_sum_d8``, on the netlist and on the elaborated design alike, the address table read a
row in the cycle in which its update stage wrote that row 16,361 times, in bank 1. The RTL wrapper
returned the old data there, and the predictor reached 57.94% coverage on the RTL (``make tb-tests``).
The macro model returns random bits, so the lookups saw corrupt entries and their predictions failed
verification. Committed values stayed correct.

The address table now takes an entry that is written in the cycle of its lookup from the write-through
buffer. On the design of a7c8f29 as Yosys elaborates it, ``make gls-test`` passes both tests, and
``gls_vp_stride_sum_d8`` reaches 74.13% coverage and 99.98% accuracy over 23,608 cycles. The macro model
still counts 16,361 reads of a row written at the same edge, whose data the address table no longer
uses.

The table above is from the netlist of 8d82586. On the netlist of the ``make synth`` run of 59f3b9b
(757,703 cells), ``make gls`` passed in 2,374 s: ``make gls-reset`` with resets of 8 and 1 cycles, and
``make gls-test`` with ``gls_dir_smoke`` (147 cycles) and ``gls_vp_stride_sum_d8`` (23,608 cycles,
74.13% coverage, 99.984% accuracy, as on the RTL), so the latter left the known failures.
