Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing test or a weakness found by a test, a model or by reading the design. A release has none of the features missing below and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - consequence
   * - relocation unit (``sol_reloc``)
     - The relocating policy does not exist, so a victim that cores hold is back-invalidated. The register block refuses a commit of that policy, and the reset policy is classic. The requirement that replacement never invalidates a held line is not met yet.
   * - non-inclusive policy
     - Refused at commit. LLC-absent entries are never created.
   * - maintenance unit (``sol_maint``)
     - There is no clean or invalidate by address, by set and way or of the whole cache, no way-retirement walk, no exit walk from the non-inclusive policy and no change of the active slice count. The maintenance registers answer with PSLVERR. A commit that changes the slice count is refused. Retired ways are excluded from allocation after a commit, but lines already in them stay.
   * - full quiesce
     - The ingress has no input to hold requests and no idle output, which the slice-count change needs.
   * - quarantine release
     - A quarantined tag entry can only be cleared by reset, because invalidation by set and way does not exist. Marked directory sets are also cleared only by reset.
   * - marked directory sets
     - A request that finds no entry in a marked set invalidates every other core instead of rebuilding the entry from downgrade answers. A WriteBack in a marked set does not snoop its sender (design-review case S3).
   * - coverage, formal and layout
     - ``make coverage``, ``make formal`` and ``make pnr`` do not exist yet. They join once relocation and maintenance run at the top level.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - read hit first beat within 16 cycles
     - 13 cycles, met (``make test``, test ``hit_latency``)
   * - 0.45 hit lines per cycle per slice
     - 13 cycles, met (``make test``, test ``hit_latency``)RATE
   * - 0.4 streaming miss lines per cycle per slice
     - 0.359 with clean victims and 0.215 with dirty victims, missed (``make test``, tests ``r12_stream`` and ``r10_dirty_stream``)
   * - 575 MHz on ASAP7
     - not measured yet (``make synth``); the decision stage (design-review finding R11) is not yet timed

Failing tests
-------------

The tests below are in the suite and run in ``make test`` as known failures (``DV_KNOWN`` in ``dv/dv.mk``), which report without failing the target.

.. list-table::
   :header-rows: 1

   * - test and seed
     - first failure
     - status
   * - ``random.1``, ``random.3``, ``reset_traffic.1``, ``r2_victim_race.1``, ``pipe_cancel_forward.1``
     - a SnpInvalidate reaches a core that neither holds the line nor has an eviction of it in flight (``random.1``: cycle 1444, core 6, line 0x00700000029; ``r2_victim_race.1``: cycle 464, core 4, line 0x000110005d5)
     - design fault, cause not found yet; the slice testbench does not show it, so a path across the ingress and the slice is suspected
   * - ``random.2``, ``reset_traffic.2``, ``r2_victim_race.2``, ``pipe_cancel_forward.2``
     - at cycle 1 the testbench sees APB, core-port or AXI outputs that are not quiet while reset is asserted
     - in simulation a flop with an asynchronous reset takes its reset only at an edge, so with random power-up values the outputs are unknown until the first clock edge; the check or the reset sequence of the testbench needs to allow for that, not yet confirmed
   * - ``race_evict.1``, ``race_writeback.1``, ``stale_writeback.1``
     - a directed Evict or WriteBack is issued for a line that the core no longer holds
     - the test assumes a minimum snoop latency that the specification does not give; a snoop can invalidate the line before the directed notice is sent, so the sweep must skip it
   * - ``r8_hit_rate``, ``r9_hit_rate_stall``, ``r10_dirty_stream``, ``r12_stream``
     - measured throughput below the target (see the targets above)
     - not analysed yet

The tag pipeline unit testbench stops with "granted -1" when run with random power-up values (``+verilator+rand+reset+2``). ``make test`` runs it without them, so this is not yet known to be a design fault.

Checks
------

* The CI run is far beyond its ten-minute aim. On this machine under load from other builds, ``make lint`` took about 8 minutes, the top-level testbench build about 15, ``make elab`` about 9, and each mutant needs a rebuild of its unit testbench.
* ``make synth`` is set up (``syn/``) but has produced no timing figure yet.

Weaknesses
----------

* Eight of the 2,556 double-bit error patterns of a data word decode as the poison mark, so such a word is returned poisoned but no uncorrectable error is logged. A poisoned word that takes a further single-bit error in 16 of its 72 bits decodes as corrected and loses its poison. The tag and directory codes have the same property for their quarantine mark (25 of 1,596 and 12 of 2,850 double-bit patterns).
* Only one error per tag pipeline operation is reported. Further errors in the same row are corrected or quarantined without a log entry.
* Mutant 13 (the per-slice request arbiter's pointer never advancing) survives the ingress test, which checks throughput and order but not fairness between cores. It is waived in the mutant table until the test bounds each core's wait.
* A tracker returns an Evict or WriteBack acknowledgement through the same delivery path as data, so a core that holds rsp ready low keeps the line locked longer. This costs throughput only.
