Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing test or a weakness found by a test, a model or by reading the design. A release has none of the features missing below and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - consequence
   * - relocating policy at reset
     - The reset policy stays classic, so software must commit the relocating policy before replacement stops back-invalidating held lines.
   * - maintenance walkers (``sol_maint``)
     - Commands by address and by set and way, the way-retirement walk, the walker jobs and the full quiesce around them are built. Each slice runs one internal request at a time (design-review row M2), so a job on a full slice of dirty lines lasts millions of cycles (chapter on maintenance, section Walker jobs), and every core request waits at its port for that time.
   * - lines the retirement walk leaves
     - A quarantined way, and a line whose home entry is quarantined so that no request by address reaches it, are left in a retired way when the walk completes (rows W4 and W15). The walk does not log them.
   * - quarantine release
     - Invalidate and clean-and-invalidate by set and way release a quarantined tag entry, but refuse with the error flag while the set's directory row holds an entry of that set at home that matches no tag (row W2). Marked directory sets are cleared only by reset.
   * - marks cleared by whole-cache clean-and-invalidate
     - The marks of the directory sets are cleared only by reset. Clearing them needs a clear path into the marked-set records of ``sol_dir``, a rule for marks raised during the job, and, in the non-inclusive policy, a way to reach lines whose absent entry was lost (design-review row J4).
   * - marked directory sets
     - A request that finds no entry in a marked set invalidates every other core instead of rebuilding the entry from downgrade answers. A WriteBack in a marked set does not snoop its sender (design-review case S3). It is kept only while the LLC copy is still marked private, which ``err_dir_marked_writeback`` covers.
   * - coverage
     - ``make coverage`` does not exist yet, so the RTL's line and branch coverage against the 90% target has not been collected. A top-level testbench build with Verilator's line coverage was started but did not complete beside the other builds on the shared machine. ``make formal`` exists and runs in CI (chapter on verification, section Formal). Its lock and wait-chain proofs are bounded and at reduced sizes.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - read hit first beat within 16 cycles
     - 15 cycles, met (``make test``, test ``hit_latency``). The plan's budget of 14 is exceeded by one cycle, because the ingress registers the slice's return messages and the data array distributes its request over the macro groups in a stage of its own.
   * - 0.45 hit lines per cycle per slice
     - 0.453, and 0.454 with one core stalled, met with little margin (``make test``, tests ``r8_hit_rate`` and ``r9_hit_rate_stall``). The release before the read queue measured 0.458 and 0.454.
   * - 0.4 streaming miss lines per cycle per slice
     - missed after three designs. The best figures are 0.359 with clean victims (the design before the eviction share) and 0.225 with dirty victims. This release measures 0.343 and 0.225 (``make test``, tests ``r12_stream`` and ``r10_dirty_stream``), with read lookups in every cycle, the read queue in the data array, the two-stage allocation and the early free of Evict and WriteBack trackers. The chapter on performance gives the phases and the sizing they imply (``make perf-stream``, measured on the release before these changes). The clean stream is limited by credits: a miss holds its tracker about 109 cycles and an eviction its credit about 14, where 47 credits at 0.4 lines per cycle allow 117.5 for both, and the eviction share leaves reads 43 of them. Credits of their own for Evict and WriteBack (design-review row E1) are the remaining fix. The dirty stream is limited to 0.25 by the data array's single write port (row Q7).
   * - at least 60% of a slice's throughput during a retirement walk
     - not measured. ``make dv-retire-rate`` builds the testbench at 1,024 sets per slice and runs ``r17_retire_rate``, which prints the throughput before and during the walk and fails below 60%. It has not been run yet, because its build did not fit beside the other builds of this release.
   * - 575 MHz on ASAP7
     - not met. One full ``make synth`` of the RTL with the relocation unit and maintenance by address gives -745.7 ps worst setup slack for the whole design, on the path from the fill tracker index of the AXI R channel to the write enables of the tracker line buffers, and -719.4 ps into the tag pipeline's decision stage, which the move operations lengthened from -30.6 ps (the chapter on timing lists each block and the fix each path needs). The changes of this release (two-stage allocation compare, registered credit, acknowledgement queue, AR queue, read queue of the data array, non-inclusive policy, maintenance walker and its row scans) have not been synthesized.

Failing tests
-------------

The tests below are in the suite and run in ``make test`` as known failures (``DV_KNOWN`` in ``dv/dv.mk``), which report without failing the target.

.. list-table::
   :header-rows: 1

   * - test and seed
     - first failure
     - status
   * - ``r10_dirty_stream.1``, ``r12_stream.1``
     - measured throughput below the target (see the targets above)
     - missed target
   * - ``policy_cycle.1``, ``policy_cycle.2``
     - relocated lines present before switch 1 (case not exercised), in the first version of the test
     - In the first version every relocated line had returned home during the 1,500 cycles of classic traffic, so the switches back to relocating had no relocated line in place. Core 15 now holds the lines found before each switch, and the cycle now passes through the non-inclusive policy. This version has not completed a run (see the chapter on verification, section Results)
   * - ``slices_8_2_8.1``, ``reset_mid_quiesce.1``, ``maint_whole_cache.1``
     - on the RTL before the full quiesce, ``commit of 8 to 4 slices refused`` and ``whole-cache MAINT_CLEAN refused with PSLVERR``
     - new tests of the full quiesce. On the RTL with the full quiesce they have not completed a run yet

Checks
------

* The CI run is beyond its aim of ten minutes for lint, test and elab and of half an hour in all. ``bash .ci/run`` on a clean clone of this release took about 20 minutes with its compiler cache warm (128 checks passed). A run with a cold cache on the shared machine had not finished its top-level tests after 36 minutes. The top-level testbench build alone takes 20 to 30 minutes cold, and ``make elab`` about eight minutes on one core.
* The mutant table holds 25 rows against the 30 that the requirements ask for. Rows 16 and 20 left it because their lines are gone (row 20 when the snoop-to-writeback condition of the tracker entry gained the non-inclusive case), and no rows have been drawn yet for the units added since the table was drawn (the maintenance walker, the acknowledgement queue and the read queue of the data array).
* ``make pnr`` is set up (``syn/``) for slice 0 at 128 sets with its ingress and registers, but has not run to completion. With 48 trackers and 16 core ports fixed in the package, that top is about a million cells, far above the size at which the flow runs in reasonable time, so a routed result needs smaller tracker and core counts or a unit-by-unit run.
* ``make gate-reset`` (the synthesized netlist from X in Icarus) is written but has not run on a netlist of this release. The project's macro models do not compile in Icarus 13, so the gate-level testbench brings its own.
* The read queue of the data array ran at the top level in ``hit_latency``, ``smoke``, ``r12_stream``, ``r10_dirty_stream``, ``r8_hit_rate``, ``r9_hit_rate_stall``, ``reloc_pointer_hit`` and ``race_evict`` (seed 1 each), on a build whose queue could also start a younger queued read, which the start rule of the data array chapter shows never happens. The other top-level tests have not run on it.

* The message model lets a miss whose only candidates are relocated lines take one as its victim, where the RTL never chooses a relocated way and replays. It invalidates a relocated line by address through a take after the answers, as the chapter on maintenance specifies, while the RTL still ends such a command with an error. The pipeline model has no move operations.

Weaknesses
----------

* Eight of the 2,556 double-bit error patterns of a data word decode as the poison mark, so such a word is returned poisoned but no uncorrectable error is logged. A poisoned word that takes a further single-bit error in 16 of its 72 bits decodes as corrected and loses its poison. The tag and directory codes have the same property for their quarantine mark (25 of 1,596 and 12 of 2,850 double-bit patterns).
* Only one error per tag pipeline operation is reported. Further errors in the same row are corrected or quarantined without a log entry.
* A queued Evict or WriteBack acknowledgement keeps its credit until it is sent once 16 are queued. A core that holds rsp ready low while it keeps evicting can thus hold up to 47 credits of a slice and stop the requests of every core there until it accepts. A limit per core would need the ingress to keep that core's evictions in its own queue.
* One tracker per slice is kept out of the credits for internal requests (design-review row M1). A credit recall from the ingress would keep all 48 trackers for core requests. The completion bound of a command by address in the chapter on the interface does not count the requests ahead of it on its line (row M3), and the chapters on the ingress and the interface still state the credit limits of 48 offered trackers (row M4).
* An Evict or WriteBack can reach its slice ahead of an earlier read of the same core to another line, because evictions have their own queue at each port.
* A write of a line whose data array read still waits in the read queue is refused until that read starts, which can take 16 cycles behind a full queue. The tracker's write stage and the slot turn are in order, so the writes behind it wait as well. Such a refusal does not count towards ``wr_wait_o``.
* The data array accepts one write beat per cycle. A dirty streaming miss writes four beats (its fill and the core's WriteBack) and reads two, so the write port alone limits dirty streaming to 0.25 lines per cycle per slice. A second write port on another sub-bank, with a second write stage in the tracker unit, is needed for 0.4.
* ``tb_sol_mem`` holds ``wb_pend_i`` low, so the writeback buffer's wait for queued array beats is exercised only by the slice and top-level tests.
* A relocating miss whose held victim has lost its directory entry in a marked set replays, and replays again for as long as the replacement policy picks that victim and no other way frees.
* In the non-inclusive policy every ``TP_WRITEBACK`` reserves a writeback entry at issue and obeys the data-read spacing of the issue rules, because the issue stage cannot see whether its line is LLC-absent (design-review row N10). Dirty streaming has not been measured in that policy.
* In the non-inclusive policy a WriteBack from the owner of a line whose tag is quarantined is still discarded (row N4), absent drops are not counted by any counter (row N13), and a dirty held victim is chosen as readily as a clean one (row N5).
* The message model still writes a WriteBack of an LLC-absent line to memory and chooses non-inclusive victims as in the classic policy (row N8). The re-allocation by WriteBack and the preference for ways without holders have not been model-checked.
* The slice unit test and every top-level test of ``make test`` ran on the integrated RTL of this release in ``bash .ci/run``. The tag pipeline unit test still drives the classic policy only.
* Walker jobs skip quarantined tag and directory entries and set the job error for them. A relocated line whose home entry was lost cannot be reached by address, so a whole-cache command or a flush leaves it in its way. The job error is set for it only while the home row still holds the quarantined entry (design-review case S3).
* The walker jobs have been run only through their row scans in the tag pipeline unit test. No top-level test has started a job yet.
* The rules of the non-inclusive policy for marked directory sets (rows N1 and N2) and the replay of a WriteBack whose only way is held by a line with a lost entry have no directed test.
* An uncorrectable error in the directory entry of a line on the move (between its hand-over and its pointer operation) is a double fault. The pointer operation leaves the quarantined entry as it is, so the moved line is reachable from neither its home set nor a pointer until reset.
* The tag pipeline testbench runs the classic policy only and drives no move operation. The move operations, pointer hits and returns are exercised by the slice test (seeds 5 to 8, relocating policy, against its own model of the line values) and by the top-level tests.
* Isolation of a partition (use case 4) holds only while relocations stay within their mask. After RELOC_LIMIT failed placements a relocation may take a way of another partition and evict a line of it that no core holds, so a partition that relocates often can lower another partition's hit rate. ``uc4_partition`` does not reach this case.
* The partition rule of a placement (one way of every partition's mask kept free of relocated lines) sits in the lookup stage, and the lookup and decision stages with the move operations added have not been synthesized and timed.
* A retired mask that leaves a partition some ways of its mask can still leave it no usable way in a set whose remaining ways all hold relocated lines that cores keep (design-review row F2). That partition's misses in the set then replay until a holder evicts one of them. The same happens after a repartition. The commit cannot see the rows, and the walk that would evacuate one relocated line of such a set is not built.
* Writeback beats and releases of the slots wait behind those of the trackers instead of taking turns, because neither side has a ready. The two slots send at most four beats and two releases before their next moves, which the queues of four hold, but a long run of tracker beats could in principle delay the queue past that. An assertion in ``sol_slice`` flags an overflow.
