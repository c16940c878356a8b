Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing test or a weakness found by a test, a model or by reading the design. A release has none of the features missing below and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - consequence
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

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - read hit first beat within 16 cycles
     - 15 cycles, met (``make test``, test ``hit_latency``). The plan's budget of 14 is exceeded by one cycle, because the ingress registers the slice's return messages and the data array distributes its request over the macro groups in a stage of its own.
   * - 0.45 hit lines per cycle per slice
     - 0.459, and 0.454 with one core stalled, met with little margin (tests ``r8_hit_rate`` and ``r9_hit_rate_stall``, seed 1, run with ``make build/dv/run/<test>.1.pass`` on the registered slice outputs). The RTL before them measured 0.455 and 0.455, the release before the eviction trackers measured 0.453 and 0.454, and the release before the read queue 0.458 and 0.454.
   * - 0.4 streaming miss lines per cycle per slice
     - met with clean victims, missed with dirty victims. With the eviction trackers this release measures 0.417 with clean victims (0.419 before the registered slice outputs) and 0.226 with dirty victims (on the RTL before them) (tests ``r12_stream`` and ``r10_dirty_stream``, seed 1, whose tables ``make perf-stream`` prints). The clean stream is still limited by the 47 general credits, which allow 0.42 at a miss hold of 108 cycles, so its margin is small. The dirty stream is limited to 0.25 by the data array's single write port (design-review row Q7), which accepts 0.91 beats per cycle in that test.
   * - at least 60% of a slice's throughput during a retirement walk
     - not measured. ``make dv-retire-rate`` builds the testbench at 1,024 sets per slice and runs ``r17_retire_rate``, which prints the throughput before and during the walk and fails below 60%. On this release it was built and started, but its run had not ended after 25 minutes on the shared machine, in a build without C++ optimization. The test commits no policy of its own, so it measures the walk in the relocating reset policy.
   * - 575 MHz on ASAP7
     - not met. One full ``make synth`` of the RTL at the start of this release (streaming redesign, non-inclusive policy, maintenance walker) gives -608.0 ps worst setup slack for the whole design, into ``dec_q`` at the end of the tag pipeline's lookup stage (chapter on timing). The changes made since have been timed only unit by unit or not at all. These paths still fail or are unmeasured:

       * the lookup stage of the tag pipeline, -678.5 ps alone before the split of its way classes and about -340 ps expected after it (see the weaknesses below for the remaining fix),
       * the read data beat on ``rdata_o``, -674.8 ps from the tracker entry state against the output budget of ``sol_slice`` in the full run. Beat 0 now leaves from a stage per core and beat 1 from the line buffer at a registered index (chapter on the tracker and snoop unit), but the new paths have not been timed, because no tracker or slice run has completed on this RTL,
       * ``u_tracker`` at -414.6 ps, ``u_data`` at -113.6 ps and ``u_mem`` at -71.9 ps on paths the full run did not list, and the input paths of the ingress port blocks at -205.4 ps,
       * the tracker with the registered fill beat and the 12 eviction trackers, whose unit runs did not finish, and the full quiesce and walker jobs, which have not been synthesized. The last ``make synth-unit-sol_tracker`` was stopped after an hour in the ABC mapping of the line compare ``u_cam`` (82,042 gates), which got 4.5 minutes of processor time in 46 minutes on the shared machine (chapter on timing). Whether the line compare must be restructured to be mapped in time is not settled.

Failing tests
-------------

The tests below are in the suite and run in ``make test`` as known failures (``DV_KNOWN`` in ``dv/dv.mk``), which report without failing the target.

.. list-table::
   :header-rows: 1

   * - test and seed
     - first failure
     - status
   * - ``r10_dirty_stream.1``
     - measured throughput 0.226 below the target of 0.4 (see the targets above)
     - missed target
   * - ``slices_8_2_8.1``
     - ``lookup of line 0x0060000042d takes a row or a claim from a cancelled operation`` at cycle 22227, an assertion of the design
     - a design failure in the change from 8 to 2 slices and back, not yet analysed. It may be a hang or corruption, so the slice-count change to two slices is not released
   * - ``policy_cycle.1``, ``policy_cycle.2``
     - ``case not exercised: relocated lines released in the classic policy`` (seed 1, cycle 30642) and ``case not exercised: relocated lines present before switch 1`` (seed 2, cycle 22015)
     - Both seeds stop on the test's own precondition, so the cycle through the three policies with relocated lines and LLC-absent entries present has not been shown under traffic. The test needs a way to keep relocated lines in place across the classic phase.

Checks
------

* The registered slice outputs (stages for ``rdata_o`` and ``snp_o``) were run in the slice unit test (seeds 1 to 8), the CSR unit test, ``make lint`` and the top-level tests ``hit_latency.1`` (15 cycles), ``r8_hit_rate.1`` (0.459), ``r9_hit_rate_stall.1`` (0.454), ``r12_stream.1`` (0.417), ``random.1``, ``race_evict.1``, ``err_snoop_timeout.1``, ``uc1_relocating.1`` (97 relocations, no inclusion victim), ``reloc_pointer_hit.1`` (15 cycles), ``err_axi_read.1``, ``err_data.1``, ``smoke.1``, ``reset_traffic.1``, ``first_cycle_after_reset.1``, ``incl_victims.1``, ``dir_victims.1``, ``race_writeback.1``, ``r2_victim_race.1``, ``maint_random.1`` and ``reset_mid_commit.1``, which all pass. The other tests of ``make test``, ``make coverage`` and ``make mutants`` have not been run on this RTL. A data response that misses the early load, such as a miss, a snooped hit or an error response, reaches ``rdata_o`` one cycle later than before.
* The CI run is beyond its aim of ten minutes for lint, test and elab and of half an hour in all. ``bash .ci/run`` on a clean clone of the integrated RTL of this release took about 42 minutes on the shared machine beside other builds. In that run every check passed except ``registers.1`` and ``s2_victim_reread.1``, whose expectations still used the tracker count of 60 where the register holds the 48 general trackers and the write table has 48 entries. After that correction of the two tests both pass on the same RTL, and ``make coverage``, which the failures had held back, gives the figures below from that run's coverage files.
* ``make coverage`` gives 98.4% of the line points and 99.0% of the branch points of the RTL (3,529 of 3,585 and 1,183 of 1,195). Six cover bins of ``cg_req`` were hit by no test: Evict finding another owner, ReadShared and ReadUnique finding the requester as a holder, Upgrade finding no holder, and WriteBack finding no holder or only sharers. The target lists them and does not fail on them, and whether a core that obeys the interface can reach each of them has not been analysed.
* The mutant table holds 23 rows against the 30 that the requirements ask for. Rows 16 and 20 left it because their lines are gone (row 20 when the snoop-to-writeback condition of the tracker entry gained the non-inclusive case), and rows 8 and 11 when the SRRIP victim choice of the lookup stage was rewritten to pick per RRPV level. No rows have been drawn yet for the units added since the table was drawn (the maintenance walker, the full quiesce, the acknowledgement queue and the read queue of the data array). Of the 23, 21 are killed and 2 are waived.
* ``make pnr`` is set up (``syn/``) for slice 0 at 128 sets with its ingress and registers, but has not run to completion. With 48 trackers and 16 core ports fixed in the package, that top is about a million cells, far above the size at which the flow runs in reasonable time, so a routed result needs smaller tracker and core counts or a unit-by-unit run.
* ``make gate-reset`` (the synthesized netlist from X in Icarus) is written but has not run on a netlist of this release. The project's macro models do not compile in Icarus 13, so the gate-level testbench brings its own.


* The message model lets a miss whose only candidates are relocated lines take one as its victim, where the RTL never chooses a relocated way and replays. It invalidates a relocated line by address through a take after the answers, as the chapter on maintenance specifies, while the RTL still ends such a command with an error. The pipeline model has no move operations.

Weaknesses
----------

* Eight of the 2,556 double-bit error patterns of a data word decode as the poison mark, so such a word is returned poisoned but no uncorrectable error is logged. A poisoned word that takes a further single-bit error in 16 of its 72 bits decodes as corrected and loses its poison. The tag and directory codes have the same property for their quarantine mark (25 of 1,596 and 12 of 2,850 double-bit patterns).
* Only one error per tag pipeline operation is reported. Further errors in the same row are corrected or quarantined without a log entry.
* ``r1_credit_writeback`` no longer reaches a WriteBack that waits without a credit, because its reads take only general credits and the WriteBack finds an eviction credit. That case is now exercised only by the ingress unit test (uncredited WriteBack).
* A queued Evict or WriteBack acknowledgement keeps its credit until it is sent once 16 are queued. A core that holds rsp ready low while it keeps evicting can thus hold up to 59 credits of a slice (its 12 eviction credits and 47 general ones) and stop the requests of every core there until it accepts (design-review row C1). A limit per port on the evictions whose acknowledgement the core has not taken would bound this, and is not built.
* One tracker per slice is kept out of the credits for internal requests (design-review row M1). A credit recall from the ingress would keep all 48 trackers for core requests. The completion bound of a command by address in the chapter on the interface does not count the requests ahead of it on its line (row M3), and the chapters on the ingress and the interface still state the credit limits of 48 offered trackers (row M4).
* An Evict or WriteBack can reach its slice ahead of an earlier read of the same core to another line, because evictions have their own queue at each port.
* A write of a line whose data array read still waits in the read queue is refused until that read starts, which can take 16 cycles behind a full queue. The tracker's write stage and the slot turn are in order, so the writes behind it wait as well. Such a refusal does not count towards ``wr_wait_o``.
* The data array accepts one write beat per cycle. A dirty streaming miss writes four beats (its fill and the core's WriteBack) and reads two, so the write port alone limits dirty streaming to 0.25 lines per cycle per slice. A second write port on another sub-bank, with a second write stage in the tracker unit, is needed for 0.4.
* ``tb_sol_mem`` holds ``wb_pend_i`` low, so the writeback buffer's wait for queued array beats is exercised only by the slice and top-level tests.
* A relocating miss whose held victim has lost its directory entry in a marked set replays, and replays again for as long as the replacement policy picks that victim and no other way frees.
* In the non-inclusive policy every ``TP_WRITEBACK`` reserves a writeback entry at issue and obeys the data-read spacing of the issue rules, because the issue stage cannot see whether its line is LLC-absent (design-review row N10). Dirty streaming has not been measured in that policy.
* In the non-inclusive policy a WriteBack from the owner of a line whose tag is quarantined is still discarded (row N4), absent drops are not counted by any counter (row N13), and a dirty held victim is chosen as readily as a clean one (row N5).
* The message model still writes a WriteBack of an LLC-absent line to memory and chooses non-inclusive victims as in the classic policy (row N8). The re-allocation by WriteBack and the preference for ways without holders have not been model-checked.
* The tag pipeline unit test drives the classic policy only.
* Walker jobs skip quarantined tag and directory entries and set the job error for them. A relocated line whose home entry was lost cannot be reached by address, so a whole-cache command or a flush leaves it in its way. The job error is set for it only while the home row still holds the quarantined entry (design-review case S3).
* The rules of the non-inclusive policy for marked directory sets (rows N1 and N2) and the replay of a WriteBack whose only way is held by a line with a lost entry have no directed test.
* An uncorrectable error in the directory entry of a line on the move (between its hand-over and its pointer operation) is a double fault. The pointer operation leaves the quarantined entry as it is, so the moved line is reachable from neither its home set nor a pointer until reset.
* The tag pipeline testbench runs the classic policy only and drives no move operation. The move operations, pointer hits and returns are exercised by the slice test (seeds 5 to 8, relocating policy, against its own model of the line values) and by the top-level tests.
* Isolation of a partition (use case 4) holds only while relocations stay within their mask. After RELOC_LIMIT failed placements a relocation may take a way of another partition and evict a line of it that no core holds, so a partition that relocates often can lower another partition's hit rate. ``uc4_partition`` does not reach this case.
* A retired mask that leaves a partition some ways of its mask can still leave it no usable way in a set whose remaining ways all hold relocated lines that cores keep (design-review row F2). That partition's misses in the set then replay until a holder evicts one of them. The same happens after a repartition. The commit cannot see the rows, and the walk that would evacuate one relocated line of such a set is not built.
* The lookup stage of the tag pipeline does not fit in 1,739 ps. ``make synth-unit-sol_tagpipe`` gives -678.5 ps into ``dec_q`` before the split of the way classes, and the lookup timed alone arrives 339 ps earlier after it, so about -340 ps remain (chapter on timing). The unit run of the split RTL did not finish in this release. Two steps are left. The partition rule of a placement still follows the ECC decode in the lookup and must move into the decision stage, formed from the relocated ways and the candidate vectors registered in ``dec_q``, with the occupant of the placed way read out apart from the miss victim so that the rule stays off the victim path of a miss (the decision had +272.0 ps into ``chk_q``). The bank select of the tag and directory rows, about 400 ps from ``cmp_op_q`` today, must be registered one-hot in the output stage from the operation there.
* Writeback beats and releases of the slots wait behind those of the trackers instead of taking turns, because neither side has a ready. The two slots send at most four beats and two releases before their next moves, which the queues of four hold, but a long run of tracker beats could in principle delay the queue past that. An assertion in ``sol_slice`` flags an overflow.
