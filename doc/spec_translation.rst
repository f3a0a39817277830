Translation
===========

Loads, stores and prefetches are translated in LS1 by a 32-entry fully associative DTLB with three lookup
ports, one per address pipe. A miss asks the L2 TLB, a testbench model that walks the page table, and the
access waits in its queue until the walk answers. Permission, canonical-form and PMA checks run in the same
stage.

Modes
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Mode
     - Translation
   * - satp MODE Sv48, privilege S or U
     - 4-level walk. The effective address must be the sign extension of bit 47.
   * - satp MODE Sv39, privilege S or U
     - 3-level walk. The effective address must be the sign extension of bit 38.
   * - satp MODE Bare, or privilege M
     - None. The physical address and the access fault for bits 63:48 are given in ``interface.rst``.

A non-canonical address raises a page fault. The privilege is the effective data privilege, with MPRV
already applied by the core. LS1 uses satp, the privilege, SUM and MXR as registered in the access's LS0
cycle. A change of satp is found by comparing the whole register, not only its ASID.

DTLB
----

An entry holds a valid bit, the VPN, the leaf PPN, the page size (4 KiB, 2 MiB or 1 GiB, or 512 GiB for a
level-3 leaf in Sv48), the ASID, the global bit and the leaf permissions (R, W, X, U, A and D). It hits a
lookup when it is valid, its VPN matches above its page size, and it is global or its ASID is the current
one. The page offset below the page size comes from the virtual address, and the low PPN bits of a superpage
are ignored.

A walk response is installed into the lowest-numbered invalid entry, else over a round-robin victim. The
install also invalidates every valid entry that covers the same page for the current ASID, so no two
entries ever hit one lookup. The permission checks of ``interface.rst`` are made on every
lookup from the stored bits, so a change of privilege, SUM or MXR needs no DTLB action.

Walks
-----

Two walks can be outstanding, in slots 0 and 1. A request names its slot and VA[47:12], and the walker uses
the current satp. Responses may come in any order.

Misses are handled in LS2, in port order (load pipe 0, load pipe 1, store pipe):

* a miss to a page already being walked joins that walk and sends no request,
* a miss to a new page takes a free slot, so up to two walks can start in one cycle,
* a miss with both slots busy sends nothing, waits like any other miss and is replayed by the next wake,
* a prefetch never starts a walk and is dropped on a miss.

A slot stays busy for one cycle after its install. A request that the L2 TLB does not take at once keeps
its slot and VPN until it is taken.

Every response pulses ``o_tlb_wake``, installed or not, and wakes every access waiting on a DTLB miss
(loads parked with WAIT_TLB, stores waiting in the STQ). The install is made in the cycle after the
response arrives, and the wake comes exactly 3 cycles after the install cycle. By then every access that
missed before the install has passed LS3 and parked. A woken load replays, and a woken store is replayed
by the STQ through the store-address pipe.

A response with a page fault or access fault is not installed. Its slot records the fault for that page
until the next faulting response on the same slot overwrites it, and an access that misses on that page
takes the fault instead of starting a new walk. A walk access fault is reported as an access fault of the
load or store. Keeping an invalid translation until the next SFENCE.VMA is allowed by the RISC-V
privileged specification, so a page-fault handler that maps the page must execute SFENCE.VMA before it
retries the access.

Invalidation
------------

SFENCE.VMA invalidates entries as follows, and marks every walk in flight stale.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - rs1 given
     - rs2 given
     - Entries invalidated
   * - no
     - no
     - All.
   * - yes
     - no
     - Every entry whose page covers the address, global or not.
   * - no
     - yes
     - Every non-global entry of the ASID.
   * - yes
     - yes
     - Every non-global entry of the ASID whose page covers the address.

A change of satp invalidates every entry and marks every walk in flight stale. Both SFENCE.VMA and a satp
change also clear every fault record, and a walk allocated in the same cycle counts as in flight. A response
that arrives in the cycle of the SFENCE.VMA or satp change, or whose install cycle is that cycle, is stale as
well, whatever the fence's address and ASID. A stale response is neither installed nor recorded as a fault,
but it still wakes its waiters, which miss again and start a new walk under the current state. Without this,
a wrong-path walk that was in flight across an SFENCE.VMA could install a translation that the fence had
removed.

Reset
-----

Reset invalidates every DTLB entry, clears the fault records and frees both walk slots. The L2 TLB is
reset with the LSU and drops the walks it holds, so no response for a walk of before the reset arrives
after it. A response presented while ``i_rst_n`` is low, such as one that the L2 TLB registered in the
cycle before the reset, is ignored. Every access after reset therefore misses and walks the page tables
as they are then, whatever its ASID and whether the page is global. The page tables may change during
the reset without an SFENCE.VMA or a change of satp.

Exceptions
----------

When several exceptions apply, the first in this order is taken:

#. address misaligned, from an access that crosses a doubleword boundary or an atomic not aligned to its
   size,
#. page fault, from a non-canonical address, a permission failure or a recorded walk page fault,
#. access fault, from a recorded walk access fault, a physical address in no PMA region, or an
   untranslated address with any of bits 63:48 set.

A misaligned access to an unmapped page therefore reports address misaligned. A misaligned or
non-canonical access never starts a walk, and an access that faults is never treated as a DTLB miss. The cause
codes are listed in ``interface.rst``. A load's exception is reported in its LS3 and a store's when its
address is written into the STQ.

PMA
---

The physical address is classed as memory, I/O or nothing by two naturally aligned power-of-two regions,
given as parameters of gl_lsu.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Parameter
     - Default
     - Meaning
   * - PMA_MEM_BASE, PMA_MEM_MASK
     - 0x0, 0x3f_ffff_ffff
     - Cacheable memory, 256 GiB from address 0.
   * - PMA_IO_BASE, PMA_IO_MASK
     - 0x40_0000_0000, 0x3fff_ffff
     - I/O, 1 GiB.

An address in neither region raises an access fault. The regions must not overlap.
