Registers
=========

Software reaches the register block through the register access port (``doc/interface.rst``). Every
register is 64 bits wide at an 8-byte aligned byte address. ``sw/gl_lsu_regs.h`` gives the same map for C.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - CTRL
     - RW
     - Bit 0 value prediction, bit 1 value prefetch, bit 2 store-set prediction. Each enables its
       feature at run time, resets to 1, and has no effect in a build without the feature.
   * - 0x008
     - ERR_STATUS
     - RW1C
     - Bit 0 an imprecise error is logged, bit 1 a message arrived that no state expects (sticky).
       Writing 1 clears a bit.
   * - 0x010
     - ERR_ADDR
     - RO
     - Physical address of the logged error. Only the first error is kept until bit 0 is cleared.
   * - 0x018
     - ERR_INFO
     - RO
     - Source of the logged error: 1 ownership request of the store buffer, 2 WriteBack, 3 WriteNC.
   * - 0x020
     - BUILD
     - RO
     - The build options: bit 0 VP_EN, bit 1 VPF_EN, bit 2 MDP_EN.
   * - 0x100 to 0x170
     - counters
     - RW
     - Fifteen event counters, one every 8 bytes, in this order: committed loads, committed stores,
       load-pipe cache hits, misses that allocated an MSHR, fill bytes, predictions made, predictions
       used, wrong used predictions, value-table hits, prefetches issued, prefetches dropped,
       prefetches filled, store-load violations, exposed-load flushes and bank conflicts. A write sets
       the counter, and reset clears every counter. A prediction is counted as made when the address
       table and the value table both hit, whether or not it is confident.

Hits, misses and bank conflicts count load-pipe passes, so a replayed load counts once per pass, and
value prefetches count as well. The prefetch counters are defined in ``spec_predictor.rst``. The predictor
and prefetch counters stay at zero in a build without those features. The violation counter counts one
for every store-address search that flags at least one younger load, and the exposed-load counter one for
every line-left event that flags at least one load (``spec_ordering.rst``). Both count checks that found
something, including those whose flush request was merged into an older request that was already raised.

``o_err_irq`` is high while either bit of ERR_STATUS is set.
