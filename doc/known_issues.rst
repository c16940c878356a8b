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
     - Commands by address and by set and way, the way-retirement walk, the walker jobs and the full quiesce around them are built. A walker job keeps up to 48 internal requests in flight per slice, while commands and the retirement walk run one at a time on the kept tracker (design-review row M2).
   * - lines the retirement walk leaves
     - A quarantined way, and a line whose home entry is quarantined so that no request by address reaches it, are left in a retired way when the walk completes (rows W4 and W15). The walk does not log them.
   * - marks in the non-inclusive policy
     - A whole-cache invalidation clears the marks of the directory sets only in the relocating and classic policies (design-review row J4). In the non-inclusive policy they are cleared only by reset, because no scan can reach a held line whose LLC-absent entry was lost.
   * - marked directory sets
     - A request that finds no entry in a marked set invalidates every other core instead of rebuilding the entry from downgrade answers. The walk that restores the pointers of relocated lines homed in a marked set (design-review case S3) is not built, so a read of such a line misses at home and is served from memory, which may be older than the relocated copy or than its holder's copy (row H4). ``err_marked_reloc_read`` fails on it.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - read hit first beat within 16 cycles
     - 15 cycles, met (``make test``, test ``hit_latency``). The plan's budget of 14 is exceeded by one cycle, because the ingress registers the slice's return messages and the data array distributes its request over the macro groups in a stage of its own.
   * - 0.45 hit lines per cycle per slice
     - 0.456, and 0.454 with one core stalled, met with little margin (tests ``r8_hit_rate`` and ``r9_hit_rate_stall``, seed 1, run with ``make build/dv/run/<test>.1.pass`` on the integrated RTL of this release). The registered slice outputs measured 0.459 and 0.454. The RTL before them measured 0.455 and 0.455, the release before the eviction trackers measured 0.453 and 0.454, and the release before the read queue 0.458 and 0.454.
   * - 0.4 streaming miss lines per cycle per slice
     - met with clean victims, missed with dirty victims. The integrated RTL of this release measures 0.418 with clean victims (test ``r12_stream``, seed 1). In the dirty stream of the tests every core reads sequential lines for ownership and stores to each, keeps 32 of them and writes the oldest back. That stream measures 0.3815, and 0.3803 in the non-inclusive policy (tests ``r10_dirty_stream`` and ``r10_dirty_stream_noninc``, seed 1, ``make test``). Both tests are among the tests that must pass. A rate below the 0.4 target is printed as the known miss, and a rate below the floor of the test fails it, 0.3815 for ``r10_dirty_stream`` and 0.3803 for ``r10_dirty_stream_noninc``. When every core writes each line back right after its grant instead, the same RTL measures 0.326 (``r10_dirty_stream``, seed 1, with ``+STREAM_WRITEBACK_AT_GRANT``, in ``make perf-stream``). No test holds that order to a floor. ``make perf-stream`` prints the tables of the clean stream and of both dirty orders. The clean stream is still limited by the 47 general credits, which allow 0.42 at a miss hold of 108 cycles, so its margin is small. The dirty stream was limited to 0.25 by the data array's single write port (design-review row Q7), which accepted 0.91 beats per cycle in that test. With a write port per sub-bank in the data array and two write stages in the tracker unit (rows B1 to B3) the dirty stream rose from 0.226 to 0.378. The tables of ``make perf-stream`` on the RTL with one unsent WriteBack per port showed no slice resource at its limit (chapter on performance, section Where the cycles go). That stream was held at the core ports, where a WriteBack waited while an earlier WriteBack of the same port was unsent to its slice (row R1). A core port now holds two unsent WriteBacks with a four-beat data buffer (design-review rows X1 to X3), which raised the stream to 0.3815. A core still presents a WriteBack that its port does not take in 61% of core cycles, and which condition of the port refuses it is not measured. The tables of the run show the slice's credits of both kinds near their limits. A WriteBack holds its eviction tracker for 28.2 cycles (24.2 before), 25.8 of them from its lookup issue to its acknowledgement, and at that hold the 12 eviction credits allow 0.37 WriteBacks per cycle against the 0.4 needed. 8% of the evictions took a general credit, the ingress had no eviction credit in 8% of cycles and no general credit in 8% (3% and 5% before), and misses hold 41.8 of the 47 general trackers. The next limit is therefore the tracker hold of a WriteBack, while the array write ports refuse 0.35 port cycles per cycle.
   * - at least 60% of a slice's throughput during a retirement walk
     - met, 97.4% (``make dv-retire-rate``, test ``r17_retire_rate``, seed 1). In a build of 1,024 sets per slice the slice carries 0.452 lines per cycle before the walk and 0.440 during its 93,834 cycles. The run was made on the RTL of this release before its registered slice outputs, in the relocating reset policy, because the test commits no policy of its own.
   * - 575 MHz on ASAP7
     - not met. A full ``make synth`` of the RTL with the dataless response stages and the second array write stage gives -445.3 ps worst setup slack for the whole design and +31.4 ps hold, with the ingress at -16.5 ps and the registers at +214.6 ps (chapter on timing, section Whole design with the dataless response stages). The RTL of this release differs from it only in the tracker modules, which are split with no change of behaviour. These paths fail:

       * the second array write stage of the tracker, -445.3 ps from the count of a write queue through the write arbiter and the line buffer read multiplexer into the storage of a write queue. It was added with the write port per sub-bank and had never been synthesized. The fix it needs is a registered grant of the write arbiter, with the line buffer read in the next cycle, which moves each array write beat one cycle later and needs a review before its RTL. No attempt has been made on this path.
       * the open-request counters of the ports in the tracker, -154.6 ps from ``deliver_i`` into ``owed_q`` in the slice alone. The fix it needs is a registered copy of the delivery, which lowers a counter one cycle later and keeps the limit safe. No attempt has been made on this path.
       * the memory interface at -124.3 ps inside the slice on a path the run did not list, after the staged writeback pick took it from -227.4 ps (``make synth-unit-sol_mem`` alone meets the clock with +212.1 ps).
       * the ingress at -16.5 ps in the whole design on a path the run did not list (+145.7 ps alone), and ``quiesce_i`` to ``walk_grant_o`` at -15.0 ps in the slice alone against the port budgets.
       * the data response loader of the tracker's output unit, -318.0 ps in ``make synth-unit-sol_tracker_out`` from ``trk_i`` through the round-robin pick of a core over 60 trackers, the load arbiter over the cores and the index multiplexer into ``held_q``, against the 30% budget of a unit alone. Inside the slice the path starts at the entry registers with the whole period, and the slice run did not list it. The fix it would need is registered data response candidates per core, as the dataless stages have. ``make synth-unit-sol_tracker`` has never finished.

       The acknowledgement pick and the dataless response (-416.5 ps on the RTL before their stages), the data array (-158.2 ps) and the tag pipeline (-109.8 ps, and -245.3 ps from ``cfg_i`` to ``walk_grant_o``) meet the clock in this run. The issue stage of the tag pipeline still fails alone, by -272.7 ps from ``move_i`` to ``grant_op_o`` in ``make synth-unit-sol_tagpipe_issue`` against the 30% budget of a unit alone. A change that judges waiting operations from registers was reviewed (design-review rows V1 to V6) and built, but it is not in this release, because the top-level tests of the RTL that held it together with two other changes failed and were not traced to one change in time.

Failing tests
-------------

The tests below are in the suite and run in ``make test`` as known failures (``DV_KNOWN`` in ``dv/dv.mk``), which report without failing the target.

.. list-table::
   :header-rows: 1

   * - test and seed
     - first failure
     - status
   * - ``err_marked_reloc_read.1``
     - ``relocated line 0x00043000036 (pa 0x0010c0000d80) at slice 2 set 0 way 0 not reached through exactly one pointer`` at cycle 667, with the line present at home and relocated, then ``core 10 REQ_READ_SHARED of line 0x00043000007 (pa 0x0010c00001c0): word 3 expected 0x5c00000000000002, seen 0xa300000043000007`` at cycle 1061 (22 failed checks). The read of the line whose pointer was lost fills from memory at home beside the relocated copy
     - data loss, the weakness below on a relocated line whose pointer was lost (design-review row H4)
   * - ``err_marked_writeback_no_way_reloc.1``
     - ``relocated line 0x0004500004a (pa 0x001140001280) at slice 6 set 0 way 0 not reached through exactly one pointer`` at cycle 2651, with the line present at home and relocated (8 failed checks). The WriteBack of the line whose pointer was lost reaches memory and every read returns its data, but the older relocated copy stays in its way with no pointer
     - the weakness of a relocated line whose pointer was lost (design-review row H4)

Checks
------

* The CI run is beyond its aim of half an hour. ``bash .ci/run`` on a clean clone of the integrated RTL of this release with an empty HOME passed 188 runs with none failed in 43 minutes on eight cores. ``make lint`` alone took 7.7 minutes in a run of its own.
* ``make dv-lint`` is not clean. It stops on eleven warnings in ``dv/tests/sol_tests.sv``: nine width warnings in the arguments and compares of tests, and two local ``seed`` variables that hide the one of the testbench package. ``make lint`` of the RTL is clean, and ``make dv-lint`` is not part of the CI run.
* ``make elab`` can find a combinational loop that runs through the ports of the slice, the ingress and the register block only at the layout sizes, where the whole design is elaborated flat. At full size each part and the top are checked alone, so such a loop that exists only at the full sizes would not be found.
* ``make coverage`` gives 98.7% of the line points and 98.3% of the branch points of the RTL (4,196 of 4,250 and 1,410 of 1,434) in that run. Every cover bin is hit except the six request bins excluded with their reasons in the chapter on verification.
* The mutant table holds the 30 rows that the requirements ask for. 28 are killed and rows 23 and 27 survive and are waived. Rows 28 to 34, drawn for the full quiesce, the maintenance controller and walker, the read queue of the data array, the acknowledgement queue and the eviction credits, are killed. A full ``make -j2 mutants`` on this release took about 49 minutes of wall time on the shared machine with the first builds of its unit testbenches, most of it in the four rows of the slice testbench, so the target alone is beyond the half hour that CI aims at. Row 35 replaces row 12, whose line went with the port that holds two unsent WriteBacks, and is killed. Rows 16 and 20 left the table because their lines are gone (row 20 when the snoop-to-writeback condition of the tracker entry gained the non-inclusive case), and rows 8 and 11 when the SRRIP victim choice of the lookup stage was rewritten to pick per RRPV level.
* ``make pnr`` has not completed. The layout top is laid out unit by unit (chapter on timing, section Layout unit by unit), and of the 21 units in ``PNR_UNITS`` only the ten in the results table of that section have been laid out, all on the current RTL and SDC, and a layout of the whole top does not exist. ``sol_quiesce``, ``sol_snoop``, ``sol_tracker_out``, ``sol_tagpipe_lock``, ``sol_tracker_entry``, ``sol_reloc``, ``sol_csr``, ``sol_tagpipe_lookup`` and ``sol_tagpipe_decide_move`` meet every figure, recovery and removal included, the last two with the port delays of their place in the tag pipeline. ``sol_tagpipe_issue`` routes with no violation but fails setup at WC by 124.0 ps (total -8,935.6 ps), on paths from an input to an output, the worst from ``move_i`` to ``grant_op_o``. The other units were not laid out, because the shared machine seldom had the 8 GB free that a unit is started with and gave each run little processor time, so ``make pnr-report`` fails for them with a missing report. ``sol_tracker_lbuf`` (75,284 cells) stays past 40,000 cells at the layout sizes, because it is one flat array of flops, and was not started.
* The port delays of ``sol_tagpipe_lookup`` and ``sol_tagpipe_decide_move`` come from a synthesis of ``sol_tagpipe`` without wires (``make pnr-budget``), with 50 ps added for the wires. Their inputs that start at ``cfg_i`` or ``slot_free_i`` carry the 30% budget of the tag pipeline's own ports, which has not been measured in the slice, and the lookup meets WC with 14.9 ps to spare. A path through either unit is timed whole only in synthesis.
* Before placement the reset net of a unit is not buffered, so the recovery slack of ``make synth`` and ``make synth-unit-*`` is that of one driving cell with the whole fanout (-7,094.5 ps for the 2,509 clear pins of ``sol_csr`` in ``make synth-unit-sol_csr``). Only a layout shows whether recovery is met. ``make synth`` has not been run with the recovery and removal checks, and its figures in the chapter on timing are of earlier RTL.
* The logic of the ingress, the tracker, the tag pipeline and the slice outside the sub-units that ``make pnr`` lays out is not laid out, among it the return crossbars of the ingress and the arbiters and queues of the tracker. The paths between units are timed only in synthesis.
* ``make gate-reset`` runs on the synthesized netlist of the layout top (``1_2_yosys.v``), not on a routed one, because the layout is made unit by unit and no routed netlist of the whole top exists. Its one test is a directed read miss, eviction and read hit written in the gate-level testbench. No test of the top-level testbench (``tb_top``) has been run on a netlist, because that testbench drives the full ``sol_llc`` with eight slices.


* The message model invalidates a relocated line by address through a take after the answers, as the chapter on maintenance specifies, while the RTL still ends such a command with an error. The pipeline model has no move operations.

Weaknesses
----------

* A poisoned data word or a quarantined tag or directory entry that takes two flipped bits has the syndrome of a triple error and decodes as a corrected word in most patterns (1,326 of 2,556 data, 1,440 of 1,596 tag and 1,614 of 2,850 directory patterns), so it loses its mark. Every odd syndrome that could serve as a mark is the sum of three columns of its code, and an even mark would be reached by double-bit errors of intact words, so no other mark avoids this.
* Only one error per tag pipeline operation is reported. Further errors in the same row are corrected or quarantined without a log entry.
* ``r1_credit_writeback`` no longer reaches a WriteBack that waits without a credit, because its reads take only general credits and the WriteBack finds an eviction credit. That case is now exercised only by the ingress unit test (uncredited WriteBack).
* A core that holds rdata or rsp ready low can still stop other cores' requests to a slice through their requests that wait for lines on which it has an open request, because each of those holds a general tracker (design-review row G1). The limit of 16 open requests per port and slice bounds only the core's own requests.
* One tracker per slice is kept out of the credits for internal requests (design-review row M1). A credit recall from the ingress would keep all 48 trackers for core requests. The completion bound of a command by address in the chapter on the interface does not count the requests ahead of it on its line (row M3), and the chapters on the ingress and the interface still state the credit limits of 48 offered trackers (row M4).
* An Evict or WriteBack can reach its slice ahead of an earlier read of the same core to another line, because evictions have their own queue at each port.
* A write of a line whose data array read still waits in the read queue is refused until that read starts, which can take 16 cycles behind a full queue. The tracker's queue and the slot turn of that sub-bank are in order, so the writes behind it for the same sub-bank wait as well, while the other sub-banks go on. Such a refusal does not count towards ``wr_wait_o``.
* Each array write port carries one sub-bank, so a stream whose sets fall on one sub-bank is still limited to one write beat per cycle. The tracker unit moves at most two beats per cycle into the port queues, one for the even and one for the odd sub-banks.
* The second array write stage of the tracker unit (its arbiter, the line buffer read port ``LBUF_PORT_ARRAY_ODD`` and the four port queues) has not been synthesized, because ``make synth-unit-sol_tracker`` does not finish (design-review row B3). Its read port has the depth of the first one.
* ``sol_perf_mon`` prints the write beats and refusals summed over the four ports, not one row per port as design-review row B2 asked.
* ``tb_sol_mem`` holds ``wb_pend_i`` low, so the writeback buffer's wait for queued array beats is exercised only by the slice and top-level tests.
* In the non-inclusive policy every ``TP_WRITEBACK`` reserves a writeback entry at issue and obeys the data-read spacing of the issue rules, because the issue stage cannot see whether its line is LLC-absent (design-review row N10). Dirty streaming in that policy measures 0.380 lines per cycle per slice (``r10_dirty_stream_noninc``, below the target).
* In the non-inclusive policy a WriteBack from the owner of a line whose tag is quarantined is still discarded (row N4), absent drops are not counted by any counter (row N13), and a dirty held victim is chosen as readily as a clean one (row N5).
* The APB bus-functional model of the top-level testbench accepts one wait state on every transfer, while the chapter on registers (section Access) allows wait states only to a transfer whose setup phase ends before the third clock edge after reset. A wait state added in normal operation would therefore pass every top-level test.
* The tag pipeline unit test drives the classic policy only.
* The maintenance unit test (``tb_maint``) runs retirement walks and walker jobs only between commands, never beside them, and checks the order of the scan reads only through the lines they find and the start of the tag scan after the last directory request. No test starts a job while a retirement step has its request in flight (design-review row J7).
* The full-quiesce bound of the top-level testbench (``full_quiesce_bound`` in ``dv/tb/sol_tb_pkg.sv``) charges every row and every way a serial read and request, so it is far above the job bound J. Only ``whole_clean_rate`` and ``k1_absent_bound`` check a job against J, and they take M and S from the testbench's worst-case figures, which include queueing behind 48 reads, so J is loose there as well (1,073 cycles against 16,184 in ``k1_absent_bound``).
* The formal proof of the directory decision checks the grant of a read only in sets that are not marked. In a marked set it checks only that no exclusive entry lists two cores.
* The cycle bound proved for ``sol_quiesce`` is the sequencer's own share of a full quiesce, with a cache that drains at once and jobs of at most four cycles. The drain, the jobs and the write responses of a real cache are bounded only by the completion bound of the chapter on maintenance, which no proof covers.
* Walker jobs skip quarantined tag and directory entries and set the job error for them. A relocated line whose home entry was lost cannot be reached by address, so a whole-cache command or a flush leaves it in its way. The job error is set for it only while the home row still holds the quarantined entry (design-review case S3).
* A WriteBack that goes to memory because its only way is held by a line with a lost entry, or holds a quarantined tag, has no directed test. The rules of the non-inclusive policy for marked directory sets (rows N1 and N2) are tested by ``noninc_marked_writeback``, which passes.
* After an uncorrectable error in the directory entry of a line on the move, the slice drops the line and keeps its marked sets and quarantined directory entries until reset (design-review rows G3 and G10). Every later whole-cache command ends with MAINT_STATUS.ERROR set and clears no marks in any slice, a commit that changes the slice count or leaves the non-inclusive policy is refused, and every quarantined directory entry of that slice keeps its row one entry short until reset. Software can tell the loss from other errors only by the address in ERR_ADDR of its DIR_UE record, which reads as zero for a line at address 0. No test runs a whole-cache command or a slice count change after the loss (row G12), and the case is tested by the slice and relocation unit tests only, not by a top-level test of this branch.
* In every policy a read in a marked directory set that finds neither an entry nor a tag snoops every other core and waits for the answers before its fill (design-review row G3), so misses in a marked set are slower until reset or a cache walk clears the mark.
* A WriteBack from the owner of a line whose home tag is quarantined, while its entry is at home without a tag, is dropped as stale in every policy (chapter on the tag pipeline, section ECC and quarantine), so memory keeps the older value. A command by address or a set/way release that reaches the line first writes the owner's data to memory, but an eviction ahead of them loses it. The fix is for ``TP_WRITEBACK`` to place such a line in another way of the set, or to write it to memory through a writeback entry as a WriteBack that finds no way does, which needs an entry reserved at issue for every WriteBack in the relocating and classic policies as well. It was found by reading the design and has no test.
* An entry at home without a tag that is chosen as directory victim by a miss of the other LLC set of its directory row loses a dirty answer of its holders, because ``TP_DIR_RELEASE`` finds no way for it and only an LLC-absent victim takes a writeback entry. The fix needs the release of the victim to take a writeback entry for such an entry. It was found by reading the design and has no test.
* A set/way release is refused with the error flag when a tag of the set became quarantined, with its line held, after the walker's pointer read of the home row. The command can then be repeated.
* The tag pipeline testbench runs the classic policy only and drives no move operation. The move operations, pointer hits and returns are exercised by the slice test (seeds 5 to 8, relocating policy, against its own model of the line values) and by the top-level tests.
* Isolation of a partition (use case 4) holds only while relocations stay within their mask. After RELOC_LIMIT failed placements a relocation may take a way of another partition, its last usable way in the set included, and evict a line of it that no core holds, so a partition that relocates often can lower another partition's hit rate and make its misses move lines on. Neither ``uc4_partition`` nor ``uc4_isolation`` forces this case, because their streaming partition rarely has a victim with holders.
* The bound P_max of a relocation (chapter on the interface, section Completion bound) holds only while the quarantined tag entries of a slice outside the two sets its search excludes number at most (16 - K)(L - 2) - 16 D - T - 3, which is 5 in the reduced build. Nothing refuses or reports the case beyond it, in which a holding slot keeps every new request of its slice waiting until software releases quarantined ways by set and way, which the hold does not stop.
* No slice or top-level test reaches the hold of a slot (chapter on relocation, section Forward progress). The hold, the skip record and the retry of a set are covered by the relocation unit test, which drives the cancels and failures itself, but the parking of trackers during a hold is checked only by the assertions of the tracker entry, and the lock of skipped ways only by the formal proof of the lock merge. The turn of the relocating slot and the reservation of a move-on's way are exercised only by the top-level relocation and move-on tests that pass through them, and no test makes a placement past the limit want a reserved way. The message model of ``make model`` has neither the turn, the reservations nor the hold, and was not run on this change.
* A move-on whose home pass finds neither an entry nor a home tag of the moved line writes the relocated copy to memory. After a lost entry, a WriteBack kept after a snoop of its sender can have placed a newer copy at home that was then evicted to memory, and the older relocated copy then overwrites it (design-review rows I4 and H4). The second pass of such a WriteBack can also write the newer copy to memory itself when it finds no way to take, with the same outcome (design-review row Y5). Beside a home tag or an entry the relocated copy is dropped without a write. No test loses an entry beside a home copy.
* ``make synth-unit-sol_tagpipe`` on the RTL with the row decode in the output stage meets the clock between registers with +140.0 ps (``dec_q`` to ``chk_q`` through the read decision), where the lookup stage alone failed by -678.5 ps before the split of its way classes. The unit's port paths fail against the 30% budget of ``syn/constraint.sdc``: -306.4 ps from ``op_i`` through the issue arbiter to ``op_grant_o``, and -115.6 ps from ``op_i`` to ``walk_spend_o``. Inside the slice (``make synth-slice`` on this RTL) the tag pipeline's worst slack is -109.8 ps on a path that the run did not list. The issue stage has since been shortened without a new stage, and whether that closes these paths has not been shown (design-review row U3). If it does not, the spacing compares of operations that were already valid in the cycle before can be taken from registers, leaving only a rising operation on the same-cycle path.
