Gladiolus-LSU documentation
===========================

Gladiolus-LSU is the load-store unit of a 4-wide out-of-order RV64 core, with a 64 KiB L1 data cache, a
credited link to a private L2, store sets and an address-first, value-next load value predictor. Every
unit is built: the memory path, the value predictor with its prefetch engine, store sets, and atomics,
LR/SC and I/O accesses at the ROB head. Build options leave the predictor's units or store sets out (see
the specification's build options).

* `Interface <interface.rst>`_: ports, timing and the outcome wherever requests meet
* `Registers <registers.rst>`_: register map, error log and counters
* `Specification <specification.rst>`_: the block, its units, targets, errors, reset and build options

  * `Load pipeline and load queue <spec_pipeline.rst>`_
  * `Store queue and store buffer <spec_store.rst>`_
  * `Data cache and misses <spec_cache.rst>`_
  * `L2 link protocol <spec_link.rst>`_
  * `Memory ordering <spec_ordering.rst>`_
  * `Load value predictor <spec_predictor.rst>`_
  * `Translation <spec_translation.rst>`_

* `Protocol models <protocol_models.rst>`_: the Rumur models of the L2 link and the load pipeline, and
  the rules they found
* `Test plan <test_plan.rst>`_: testbenches, the RVWMO checker and cover points
* `Design review <design_review.rst>`_: faults found in the architecture and their fixes
