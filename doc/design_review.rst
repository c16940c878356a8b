Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases through it. A second reading of the plan against the requirements added the cases S1 to S5. The relocation design (rows L1 to L10) and the tracker kept for internal requests (rows M1 to M4) were reviewed the same way before their RTL and after it respectively, and the non-inclusive policy (rows N1 to N13), the maintenance walker (rows W1 to W18), the commands on a line whose home tag is quarantined with the release of such a way (rows Z1 to Z3), the two-stage allocation of the tracker (rows T1 to T5), the read queue of the data array (rows Q1 to Q9), the early free of Evict and WriteBack trackers (rows E1 to E8) the eviction trackers with credits of their own (rows C1 to C3), the split of the tag pipeline's way choice between the lookup and decision stages (rows D1 to D4), the full quiesce (rows F1 to F7), the walker jobs (rows J1 to J7), the decode of the tag and directory rows in the output stage (rows P1 and P2) the registered first beat and next snoop of every core on the slice's outputs (row O1), the registered acknowledgement candidates with a dataless response stage per core and the split line compare of the tracker (rows A1 to A5), the array write ports for dirty streaming (rows B1 to B3), the timing changes of the memory interface, the tag pipeline's issue stage and the ingress return path (rows U1 to U3), and the limit of open requests per port, the writeback port of the relocation slots and the handling of lost directory entries on and beside a relocation (rows G1 to G9) before their RTL. Two unsent WriteBacks per core port for dirty streaming (rows X1 to X3) were reviewed as a proposal before their RTL. The move-on of a relocated line that mends row F2 (rows I1 to I15) was reviewed as a proposal before its RTL, and so was the memory write of a WriteBack that finds no way for its line, which mends row I6 (rows Y1 to Y9). Walker jobs with several internal requests in flight (rows K1 and K2), and the snoop of a WriteBack's sender in a marked directory set with the clearing of the marks by a whole-cache invalidation (rows H1 to H7), were reviewed as proposals before their RTL. The placement past the search limit without the partition rule, with the limit of retired ways that keeps room for it (rows PL1 to PL8), was reviewed as a proposal before its RTL. Of the changes of rows G1 to G9, the limit of open requests, the writeback port of the slots, the back-invalidation of a held victim whose entry was lost and the handling of a lost entry on the move are built. The rule that keeps the marks of a slice after a lost entry on the move (rows G10 to G12) was reviewed as a proposal before its RTL. The owed relocations, the turn of the relocating slot, the reservation of a move-on's way and the hold of a slot that keeps failing (rows OW1 to OW10) were reviewed as a proposal before their RTL. Each row gives the failing case as found, its severity, the fix now in the design, and the test or run that covers it. A row whose covering test does not exist yet says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A slice has no credit and its trackers wait for snoop data from core 0. Core 0 sends a WriteBack to that slice, whose beats occupy the write-data channel ahead of the snoop data, so no credit ever returns.
     - serious
     - A port holds at most one WriteBack without a credit, with a two-beat buffer, and accepts no further WriteBack until it has been sent on. Write data always has a place.
     - top-level test ``r1_credit_writeback``; ingress unit test (credit case)
   * - R2
     - (a) A directory victim is taken from a line whose fill is still in flight, so a core ends up exclusive without an entry. (b) An older miss relocates a line whose Evict is allocated but not yet looked up, and the moved line becomes unreachable.
     - serious
     - Location locks cover directory entries as well as LLC ways. The lines of the chosen victims are compared with every tracker's line in the cycle after the decision, and a match cancels the operation before its rows are written.
     - top-level test ``r2_victim_race`` (seeds 1 and 2); tag pipeline unit test (line compare and cancels)
   * - R3
     - One line is chosen both as relocation victim and as directory victim, so it is moved with no entry pointing to it.
     - serious
     - Both victims are decided in one pass. A line that is both is back-invalidated as the directory victim and evicted without a move. A slot never takes a line without an entry.
     - top-level tests ``uc1_relocating`` (directory victims and relocations together); no directed test forces both victims onto one line. A relocating miss that needs a directory victim writes nothing until that victim is released, so the two are never the same line in one pass
   * - R4
     - A relocated directory victim reaches its slot before its dirty snoop data, the slot drops it as clean, and the data lands in a reused way.
     - serious
     - A line passes to a slot only after every holder has answered and its data is written, with its final dirty bit. The lock passes in the same cycle.
     - top-level test ``reloc_dir_victim``
   * - R5
     - Outside relocating mode a miss picks a relocated line, whose holders and dirty bit live in its home directory set, and evicts it blind.
     - serious
     - A relocated way is never chosen as a victim in any policy, and placements keep a way of every partition's mask free of relocated lines in every set (row L1), so a relocated line leaves its way only when its last holder leaves and it returns home.
     - top-level tests ``uc1_relocating`` and ``reloc_return``; a policy switch with relocated lines present is not tested
   * - R6
     - Going from 8 to 4 slices, a flushed dirty line's write is still in flight when the hash changes, and the new home slice reads old data through another AXI master.
     - serious
     - The full quiesce waits for every write response, and the flush walks directory rows as well as tags.
     - ``sol_quiesce`` leaves its settle state only when every slice reports ``empty_o``, which includes the writeback buffer and the write table. Top-level tests ``slices_8_4_8`` and ``slices_8_2_8`` (memory checked by backdoor after each commit, with WriteBacks in flight at the commit) and ``reset_mid_quiesce``.
   * - R7
     - An uncorrectable tag or directory entry treated as invalid returns stale data or lets two cores own a line.
     - serious
     - The entry is quarantined. A miss in a set with a quarantined tag returns poison with an error. A directory set with a quarantined entry is marked, and a request there that finds no entry snoops every other core.
     - top-level tests ``err_tag`` and ``err_dir``; tag pipeline unit test (injected tag and directory errors)
   * - R8
     - One request queue per port blocks at its head and caps the request crossbar near 0.79 requests per cycle per slice, below the 0.9 that 0.45 hit lines per cycle need.
     - serious
     - Each port keeps a two-entry queue per slice, and each slice arbitrates over the 16 queue heads.
     - top-level test ``r8_hit_rate`` (0.489 lines per cycle per slice); ingress unit test (request throughput)
   * - R9
     - A slice that loses one core's round-robin holds its beat and sends nothing that cycle, capping the return crossbar near 0.395 lines per cycle.
     - serious
     - Slices offer every core they have work for, and a request-grant-accept match pairs slices and cores every cycle.
     - top-level test ``r9_hit_rate_stall`` (0.486 lines per cycle per slice); ingress unit test (one core stalled)
   * - R10
     - Writeback entries held until the write response cap dirty streaming near 0.17 lines per cycle.
     - serious
     - The 16 data entries are freed once W is sent. A 48-entry write table keeps address and ID until the response and serves the ordering checks.
     - top-level test ``r10_dirty_stream`` (below the target, held to its floor); memory unit test (0.4 writes per cycle at 100-cycle latency)
   * - R11
     - The victim decision (lock mask, class choice, row composition in series) takes at least 2.4 ns against 1,739 ps.
     - serious
     - Lock masks are built in the cycles before the decision, candidate classes one cycle ahead, and the decision only picks among them.
     - not run yet (``make synth`` timing of the tag pipeline)
   * - R12
     - The line and writeback buffers need a read and a write per cycle but would land in single-port macros, capping streaming at 0.25 lines per cycle.
     - serious
     - Both buffers are built from flops.
     - top-level test ``r12_stream`` (fails today, see the known issues)
   * - R13
     - Lines re-enter retired ways through return-home or a move locked before the commit.
     - minor
     - Return-home obeys the retirement mask, and the walk reads each retired way again after every evacuation and moves on only when it reads invalid.
     - top-level test ``retire_walk`` (seeds 1 and 2)
   * - R14
     - A clean exclusive owner of an LLC-absent line answers without data.
     - minor
     - A clean answer means memory is current, so the line is read from memory.
     - top-level test ``noninc_read_absent`` (owner dirty and clean, ReadShared and ReadUnique)
   * - R15
     - The tracker budget for streaming misses is thin.
     - minor
     - The AR issues within four cycles of the decision. Internal requests were to take the next free tracker ahead of core requests, but one tracker per slice is now kept for them (row M1).
     - top-level tests ``r10_dirty_stream`` and ``r12_stream``
   * - R16
     - A retirement walk's share of the pipeline leaks through the line requests and moves it causes.
     - minor
     - Every operation, writeback entry and move a walk causes counts against its share (``walk_spend_o`` of the tag pipeline).
     - ``make dv-retire-rate``
   * - R17
     - Retirement throughput measured at 16 sets per slice is noise.
     - minor
     - It is measured at 1,024 sets per slice. This release cannot change the active slice count, so all eight slices are active.
     - ``make dv-retire-rate`` (test ``r17_retire_rate``)
   * - R18
     - An AXI read error on an LLC-absent line deletes its sharers' directory entry.
     - minor
     - The error path undoes only what its own request added.
     - top-level tests ``err_axi_read`` and ``noninc_axi_read_error`` (sharers keep the absent entry, a clean owner invalidated by a ReadUnique frees it); slice unit test (read errors with undo) in classic mode
   * - R19
     - The dirty data of an LLC-absent directory victim has nowhere to go.
     - minor
     - It is written to memory through the writeback buffer.
     - top-level test ``noninc_dir_victim`` (memory checked by backdoor)
   * - N1
     - In the non-inclusive policy a directory error loses an absent entry whose owner holds the line in M. A read then finds neither entry nor tag and, by the marked-set rule for misses, snoops nobody and returns stale memory data.
     - serious
     - While the policy is non-inclusive, a read in a marked set that finds neither entry nor tag (and no quarantined tag) snoops every other core with SnpInvalidate, fills only after clean answers, grants E and takes a new entry.
     - top-level test ``noninc_marked_writeback``, whose stale round reads the line with neither entry nor tag and takes the owner's data from a WriteBack in flight, (passes), and the miss in a marked set of ``noninc_maint_whole_marks`` (passes)
   * - N2
     - As N1, but the owner sends a WriteBack. It finds neither entry nor tag and is discarded as stale, losing the only copy of the data.
     - serious
     - While the policy is non-inclusive, such a WriteBack is kept and placed in the LLC as a WriteBack of an absent line. A stale sender can reach this case only after a directory victim took its data to memory.
     - top-level test ``noninc_marked_writeback``, dirty round
   * - N3
     - A read of an absent line in a set holding a quarantined tag would return poison, because of the rule for misses in such sets.
     - minor
     - A match on an absent entry comes before the poison rule, since the entry shows that the line is not the quarantined one.
     - no directed test
   * - N4
     - A WriteBack from the owner of a line whose tag is quarantined is still discarded, although a re-allocation could now keep its data.
     - minor
     - Not changed in this release, listed as a known issue.
     - none
   * - N5
     - A dirty held victim is dropped and its memory write fails, so a later reader gets the old value while the holders keep the new one.
     - minor
     - The outcome is stated in the chapter on the interface (section Non-inclusive policy). The preference for clean held victims is not built.
     - none
   * - N6
     - The rules that the testbench checks in this policy were not written down.
     - minor
     - Listed in the chapter on the interface (section Non-inclusive policy). The checker applies them when a test selects the non-inclusive policy.
     - top-level tests ``noninc_*`` and ``uc1_noninclusive``
   * - N7
     - The observable outcomes of a WriteBack of an absent line, a not-held answer from the owner, and requests that meet a drop or the owner's WriteBack were not specified.
     - minor
     - Added to the chapter on the interface.
     - ``uc1_noninclusive`` (random traffic); no directed race test
   * - N8
     - The relocation and overview chapters and the message model still described WriteBacks of absent lines going to memory and victim choice as in the classic policy.
     - minor
     - The chapters and the message model are updated. In the model a WriteBack of an LLC-absent line by its owner is placed in its home set, and a non-inclusive miss takes a way without holders before a held one (chapter on protocol models, section Decisions).
     - ``make model-sol_msg_three_lines_noninclusive``, ``make model-sol_msg_two_ways_noninclusive`` (see the runs in the chapter on protocol models)
   * - N9
     - (a) A WriteBack re-allocation could take a held way whose entry is lost, which needs a back-invalidation that a WriteBack tracker cannot do. (b) A WriteBack whose partition mask is wholly retired would replay without bound.
     - minor
     - (a) Such a WriteBack replays. (b) The way choice of a WriteBack ignores the partition mask and keeps the retired mask.
     - no directed test
   * - N10
     - Every TP_WRITEBACK reserves a writeback entry and obeys the data-read spacing, in every policy.
     - minor
     - The issue stage takes the active policy, and only the non-inclusive policy treats a WriteBack so.
     - tag pipeline unit test (its model of the issue rules, classic policy)
   * - N11
     - Leaving the non-inclusive policy is refused, so the policy cycle of reconfiguration under traffic cannot pass.
     - minor
     - A commit that leaves the policy runs the full quiesce, in which the walker job ``JOB_ABSENT`` removes every LLC-absent entry before the load.
     - CSR unit test (leaving the policy asks for the absent job and loads after it). Top-level test ``policy_cycle`` not run on the sequencer with the walker jobs.
   * - N12
     - A clean by address of an absent line writes nothing and completes with MAINT_STATUS.ERROR, which the chapter on registers defined as a failed memory write only.
     - minor
     - Built: clean downgrades the owner and sends a dirty answer to memory through a writeback entry, and the other commands invalidate every holder and free the entry. ERROR keeps its meaning for absent lines and also covers a relocated line left alone.
     - top-level test ``noninc_maint``
   * - N13
     - The counter events of the absent cases and the ABSENT_DROPS offset were left open.
     - minor
     - A read of an absent line counts as a miss, including a dataless Upgrade, and a WriteBack re-allocation counts nothing. Absent drops are not counted, and offsets 0x418 + 0x20s stay undefined.
     - none
   * - S1
     - Miss A issues at cycle 4 and picks victim Y at 8. B, a hit on another line of the same set, issues at 6 and compares against A's forwarded row. At 9 the line compare cancels A, but B writes back the whole row with A's tag in Y's way, so Y is lost. Sets that share a directory row have the same exposure.
     - serious
     - Operations that share a tag row or a directory row issue at least three cycles apart, so a row is forwarded only after its operation has passed its line compare, and a cancelled operation forwards nothing.
     - top-level test ``pipe_cancel_forward`` (seeds 1 and 2), whose monitor requires cancels followed within three cycles on the same set and on the paired directory set and checks that the follower takes nothing from the cancelled operation; tag pipeline unit test (forwarded-row assertion), and the pipeline model
   * - S2
     - A dirty victim waits for AW while its line is in neither a tracker nor the write table, so a read of it misses and returns old memory data.
     - serious
     - The writeback buffer's lines take part in the line compare from allocation until the write table takes over.
     - top-level test ``s2_victim_reread``, which fills the write table so that dirty victims wait for AW while other cores read them
   * - S3
     - After an uncorrectable directory error, a WriteBack from the real owner is discarded as stale, and a relocated dirty line loses its pointer, so old memory data is returned without poison.
     - serious
     - In a marked set a WriteBack also snoops its sender and keeps the data when it answers dirty. Before misses are served there, the tags are walked for relocated lines of the set and their pointers restored as dirty.
     - top-level test ``err_dir_marked_writeback`` for the owner's WriteBack, which the design keeps without the snoop because the LLC copy is still marked private. The snoop of the sender and the rebuild of relocated pointers are not built yet and are listed as a known issue
   * - S4
     - With partition masks, relocating mode finds no non-private way in the victim's mask within the search limit and back-invalidates, although the directory bounds private lines to half the slice.
     - serious
     - When the search within the mask fails it continues with any unlocked, non-retired way of the slice that is invalid or non-private, and retries while all are locked. Relocating mode never back-invalidates.
     - top-level test ``reloc_partition_full`` (every relocation placed outside a two-way mask, no inclusion victim)
   * - S5
     - A whole-cache clean under traffic misses a dirty line that a relocation moved behind the walker, or an LLC-absent modified line, and reports completion.
     - serious
     - Whole-cache operations run at the full quiesce point and walk the directory rows, LLC-absent entries included, before the tag rows, as the slice flush does. A held line is served through its home entry, which does not move.
     - unit test ``tagpipe`` for the row scans. Top-level tests ``maint_whole_cache`` and ``s5_reloc_behind_walker`` (a whole-cache clean written during a retirement walk that relocates held dirty lines).
   * - L1
     - Placements outside a partition's mask fill the only ways of another partition in a set with relocated lines that cores keep. Relocated ways are never victims, so that partition's misses in the set replay without bound.
     - serious
     - A placement refuses a way when taking it would leave some partition without a way of its mask in the set that is neither relocated nor retired.
     - no directed test forces a set down to its last way without relocated lines; ``reloc_partition_full`` places lines outside the mask
   * - L2
     - A miss replays because both slots are busy. The slots free, no tracker frees afterwards, and the miss is never reissued.
     - serious
     - A slot that frees or drops its location record wakes replaying trackers like a freed tracker.
     - no directed test; the relocating seeds of the slice unit test and the top-level relocation tests run with it
   * - L3
     - The only set with a candidate lies before the search pointer in its group, the pointer does not move on a failed search, and every later search fails the same way.
     - serious
     - The search wraps at both levels and the pointer advances past the searched group when nothing is found.
     - relocation unit test (directed bitmap phases with single bits around the pointer and only the home set)
   * - L4
     - A request waiting behind an Evict that freed a relocated line's entry is released when the line passes to its slot, misses, and fills stale data from memory while the slot places a second copy at home.
     - serious
     - Slot lines join the memory lines of the tracker unit from the hand-over cycle, so allocation, the recheck of released waiters and the victim compare all see them.
     - top-level test ``reloc_race_evict`` (Evict and WriteBack racing a move)
   * - L5
     - The result of a relocating miss either starts back-invalidation snoops (breaking case S4) or hides the victim's line from a request allocated in the result cycle.
     - serious
     - The result carries ``rel_valid`` and the victim's line with ``vic_valid`` clear, and the same-cycle compare uses either flag.
     - top-level tests ``uc1_relocating`` (seeds 1 and 2, no inclusion victim and no unexplained back-invalidation)
   * - L6
     - With many retired ways both slots wait for placements that are cancelled by trackers which in turn wait for a free slot to return a relocated line.
     - serious
     - The last slot never takes a relocation. Returns always finish, so trackers waiting to return a line always progress.
     - relocation unit test (relocations handed only to the first slot) and an assertion in the last slot
   * - L7
     - The victim's directory entry is quarantined before or during its move, so the pointer is lost or never set and a dirty line is stranded.
     - serious
     - A victim whose entry is quarantined is never chosen. A quarantine during the move is a double fault that is logged and listed as a known weakness.
     - not covered, listed as a known weakness
   * - L8
     - Hits through pointers into one sub-bank keep a fill write to that sub-bank waiting without bound, because the issue rule checks only the home bank.
     - minor
     - The check stage tests the write wait of the pointer's sub-bank and replays.
     - no directed test
   * - L9
     - A return placement cancelled on the line compare would search again and move the line away from its home.
     - minor
     - A cancelled home placement is reissued as a drop placement, which only allocates the writeback entry of a dirty line.
     - relocation unit test (cancelled home placements)
   * - L10
     - A take from a quarantined way reads the line's partition from the corrupt tag and can place the line outside its mask.
     - minor
     - Such a take hands the line over for a drop placement.
     - no test reaches a take from a quarantined way
   * - M1
     - One tracker per slice is kept out of the credits for internal requests, so reads hold at most 43 trackers instead of 44, which lowers the streaming ceiling from about 0.346 to about 0.339 lines per cycle.
     - minor
     - Kept in this release, because the plan's rule (an internal request takes the next tracker that frees) hangs in an idle slice. A credit recall from the ingress, which keeps all 48 credits, is the planned fix and is listed as a known issue.
     - streaming tests ``r12_stream`` and ``r10_dirty_stream``
   * - M2
     - Walkers with several internal requests in flight would either keep the credits of every tracker they use or take trackers whose credits the ingress holds.
     - serious once walkers exist
     - Outside a walker job a slice runs at most one internal request, and the controller and the slice's walker take turns on the kept tracker. A walker job, which runs only inside the full quiesce with the ingress held and idle, borrows the 47 credited trackers as well and keeps up to 48 requests in flight. A borrowed tracker is never returned as a credit, and the job ends only after all of them have freed. The tracker's credit assertion counts the borrowed trackers, and an assertion in ``sol_llc`` requires the hold while trackers are lent.
     - top-level tests ``maint_set_way``, ``retire_walk``, ``maint_whole_cache``, ``whole_clean_rate`` and ``k1_absent_bound``; maintenance unit test (jobs with 48 requests in flight)
   * - M3
     - The completion bound of a command by address does not count the requests ahead of it on its line, the wait for an allocation cycle or its own write response.
     - minor
     - Open, listed as a known issue.
     - none
   * - M4
     - The chapters on the ingress and the interface still state the credit limits of 48 offered trackers.
     - minor
     - Open, listed as a known issue.
     - none
   * - W1
     - Releasing a quarantined way can leave a live pointer to it. A relocated line V at (R, t) whose tag is quarantined is released, a miss fills line W there, and V's pointer then reaches W's data.
     - serious
     - Before the release, the walker reads every directory row in pointer mode and runs the command by address on every line whose pointer names the way. Its take invalidates the way and clears the mark. The release follows.
     - top-level test ``maint_quarantine`` for the release without a pointer. No test places a relocated line in a quarantined way.
   * - W2
     - Releasing a quarantined way at home can leave a held line with neither an LLC copy nor ``llc_absent``, and a later read may be served from stale memory.
     - serious
     - The pointer read of the home row returns every entry of the set at home that matches no tag, and the walker runs the command by address on it before the release. That command serves the entry as LLC-absent, invalidates its holders and writes a dirty answer to memory. The release is still refused with the error flag if such an entry is found at that point, and replays while one is locked (rows Z1 to Z3).
     - top-level test ``maint_quarantine_owner``; tag pipeline unit test (pointer reads and releases of quarantined ways)
   * - W3
     - The take of an evacuation would drop a relocated line under the rule that an internal request's take invalidates.
     - serious
     - ``tp_op_t.evacuate`` marks the evacuation. Its take hands the line to a slot that may relocate (never the last slot) with entry e and the dirty bit, and the home pass clears the pointer first so that the slot's pointer operation finds e without one.
     - top-level test ``retire_walk`` (relocating seeds)
   * - W4
     - A line whose entry is quarantined or lost cannot be reached by address, so the walk repeats it for ever or the internal tracker replays for ever.
     - serious
     - A held line without an entry is back-invalidated to every core in every policy. A line read again right after its own evacuation is left in place and the walk moves on, so the walk always ends. Such a line stays in the retired way, which the chapter on maintenance states.
     - no test
   * - W5
     - More than seven retired ways in the relocating policy can leave a slot's search without a target, so the walk and every relocating miss wait.
     - serious
     - A commit whose shadow policy is relocating and whose retired mask has more than seven ways is refused.
     - CSR unit test (eight ways refused, seven accepted)
   * - W6
     - A retired mask that covers a partition's whole mask leaves that partition's misses replaying without bound.
     - serious
     - A commit whose retired mask covers the whole mask of any partition is refused, a mask of zero included (row F7). Row F2 stays open.
     - CSR unit test (a covered mask and a zero mask refused)
   * - W7
     - Evacuation in the non-inclusive policy is not specified.
     - minor
     - The non-inclusive policy cannot be committed in this release. Its evacuation is to drop a held line to an LLC-absent entry, as the policy chapter does for victims.
     - none
   * - W8
     - An evacuation handed over like a relocating miss's victim would send the tracker's own line to the line compare and cancel itself.
     - minor
     - The hand-over sends nothing on ``cam_line_o``. The slot holds the line from the result cycle, as for a take.
     - top-level test ``retire_walk`` (relocating seeds)
   * - W9
     - The budget leaks slot moves after the request completes and over-counts other moves, and the burst claim does not hold.
     - minor
     - Every move operation granted while a walk runs is charged, which over-counts core relocations but misses none of the walk's. The stated burst is the stored budget plus the slots of the request in flight with its replays.
     - ``make dv-retire-rate``
   * - W10
     - The starvation rule masked the trackers for one cycle, in which spacing may still refuse the walker.
     - minor
     - ``walk_urgent`` stays set until the walker is granted, as the issue section of the tag pipeline chapter states.
     - assertion ``walk_dropped_after_grant`` and the set/way tests
   * - W11
     - Completion bounds ignore the shared internal-request port, the single internal tracker and set/way commands and walks.
     - minor
     - A command by address is bounded by 2B, a set/way command by 2B plus 40 cycles and, on a quarantined way, one walker operation per directory row and one request per pointer. The 16-request text is marked as the whole-cache design. No walk bound is given.
     - the set/way tests check every command against 2B + 40 cycles, with the terms of the release on a quarantined way
   * - W12
     - A reset in mid-walk or in a set/way command is not specified.
     - minor
     - The reset section states that the walk and the command end and that no walk resumes.
     - ``reset_mid_walk``
   * - W13
     - The order of a set/way command against a running walk, and the retry of a refused release, are not specified.
     - minor
     - A set/way command takes the next turn after the walk's current step, and the walk then resumes. A release that finds its way locked is issued again at once, without a budget.
     - none
   * - W14
     - Clean of a quarantined way completes without error, and clean-and-invalidate that releases one writes nothing, against what the interface promises for memory.
     - minor
     - Both complete with MAINT_STATUS.ERROR set, as the registers chapter states.
     - top-level test ``maint_quarantine`` (clean)
   * - W15
     - Quarantined ways in retired ways are skipped, so the walk can complete with a line still in a retired way.
     - minor
     - Stated in the chapter on maintenance. The walk does not log it. The message model's property is not changed.
     - none
   * - W16
     - Every commit restarting the walk can keep it from ever completing.
     - minor
     - Only a commit that adds retired ways starts the walk.
     - none
   * - W17
     - A core tracker carried the last command's code, so its return take could drop a relocated line.
     - minor
     - A core tracker sends ``MAINT_NONE``, and an assertion requires that only the internal tracker sends a code. A maintenance take that drops its line never waits for a slot.
     - assertion ``maint_code_only_internal``, top-level tests ``uc1_relocating`` and ``maint_reloc``
   * - W18
     - The registers and interface chapters lack the new fields, the sampling of MAINT_TARGET and the counters of evacuations.
     - minor
     - The registers chapter gives MAINT_TARGET (sampled at the write of MAINT_CMD), STATUS.RETIRE_BUSY and the error cases, and the chapter on maintenance states what a set/way command acts on and that an evacuation that moves a held line to another set counts as a relocation and none as an inclusion victim. The interface chapter is not changed.
     - unit test ``csr`` (header against the RTL)
   * - Z1
     - The owner of a line whose home tag is quarantined and whose entry is at home writes it back before any command. ``TP_WRITEBACK`` frees the entry and drops the data as stale, the set/way release then finds no entry and succeeds without the error flag, and the next read returns memory's older value. The same entry taken as directory victim by a miss of the other set of its row loses a dirty answer at ``TP_DIR_RELEASE``, which finds no way for it.
     - serious
     - Open, listed as known issues. Both fixes lie in the WriteBack and directory-victim decisions, and each needs a writeback entry or a way reserved at issue for an operation that reserves none today in the relocating and classic policies. The commands by address and the release of this change do not depend on them.
     - none
   * - Z2
     - The completion bound of a set/way command on a quarantined way counted one internal request per entry without a tag, but not the extra pointer read per entry or the reads that replay while such an entry is locked.
     - minor
     - The chapter on maintenance (section Completion bounds) adds 33 + T per entry and the replays of at most one lock holder per entry, each bounded by T.
     - top-level test ``maint_quarantine_owner`` (one entry, checked against 2B + 40 plus the terms of the release). No test locks an entry during the pointer read.
   * - Z3
     - The interface specification did not state that invalidate of a line whose LLC copy was lost writes a dirty answer to memory, or that clean and clean-and-invalidate of such a line set ERROR without a dirty answer, so a reference model written from it would flag both.
     - minor
     - The maintenance table of the interface specification and the paragraph under it state both exceptions, and the registers chapter lists the new ERROR case.
     - top-level tests ``maint_quarantine_owner`` and ``maint_clean_quarantined_owner``
   * - J1
     - A dirty line in a quarantined tag entry of slice 5 is skipped by a flush from 8 to 4 slices. After the load its new home misses and returns memory's old value without poison or error. Going up, a quarantined way of a remaining slice does the same.
     - serious
     - ``WALK_TAGS`` flags a row that holds a quarantined way with ``poison_err``, and the walker of a slice that loses lines sets ``job_err_o``. The load of a flush with the job error set must be refused by the full quiesce sequence. A flush that moves no line of a slice ignores its flags.
     - unit test ``tagpipe`` (flag of every scanned row against the model), CSR unit test (a flush with the job error is not loaded)
   * - J2
     - In the non-inclusive policy an LLC-absent entry of a line held in M is quarantined. A flush skips it and the line has no tag, so after the load its new home, whose set is not marked, grants another core E from memory.
     - serious
     - ``WALK_DIR`` flags a row that holds a quarantined entry, and in the non-inclusive policy any marked row, and the job error is set as for J1.
     - unit test ``tagpipe`` for quarantined entries. The testbench runs the classic policy only, so the flag of a marked row in the non-inclusive policy has no test.
   * - J3
     - Without a job error a whole-cache clean whose write fails, or which skips a quarantined dirty line, completes without ERROR.
     - moderate
     - ``sol_maint`` has the output ``job_err_o``, the OR over the walkers of their requests' error flags and of every flagged row, valid when ``job_busy_o`` falls and cleared by the next start.
     - unit test ``tagpipe`` for the flags. The top-level test of whole-cache commands does not exist yet.
   * - J4
     - Clearing the marks after a whole-cache clean-and-invalidate would, in the non-inclusive policy, remove the only protection of a line whose absent entry was lost.
     - minor
     - A whole-cache invalidate or clean-and-invalidate clears the marks only in the relocating and classic policies (chapter on maintenance, section Marked sets). In the non-inclusive policy they are cleared only by reset, which the chapter on known issues lists.
     - top-level tests ``maint_whole_marks`` (relocating policy) and ``noninc_maint_whole_marks`` (non-inclusive policy, passes), quiesce unit test (seeds 1 and 2)
   * - J5
     - The duration estimate of 60 cycles per request is below a dirty line's write round trip, and the scan reads were undercounted.
     - minor
     - The chapter on maintenance states the bound of a job in M and S, with up to 17 reads per row of 33 cycles and one request of 2M + S + 128 cycles per entry or line acted on.
     - not measured at full size
   * - J6
     - Taking the participating slices from ``job_slices_i`` would leave slices 4 to 7 unflushed when going from 8 to 4 slices.
     - minor
     - Participation comes from the active count ``slices_i``, and ``job_slices_i`` is used only in the hash test. The reviewer's assertion that every active slice starts is not added, because the start is the same AND of the pulse and the active mask that such an assertion would check.
     - none
   * - J7
     - A start that arrives while a walker is in a retirement step with its request in flight could be missed.
     - minor
     - The walker latches the start in every state and sets ``job_busy_o`` from the next cycle. The first scan read follows the completion of the current step.
     - assertion ``job_when_free`` in ``sol_maint_walk``. No test starts a job during a retirement walk.
   * - T1
     - Between the compare and the decision stage of the allocation, a new entry waits with no predecessor and looks like a waiter for a memory line, so the round-robin recheck can start it while another tracker owns its line.
     - serious
     - The entry carries a pending bit from the compare to the decision stage. Release, recheck and replay wake-ups skip it, and assertions tie it to the decision stage and to a wait state without wait flags.
     - formal proof ``tracker_cam`` (bounded, depth 7); top-level tests ``race_evict``, ``r2_victim_race``, ``random``
   * - T2
     - The extra allocation stage and the registered credit add two cycles to every tracker hold, which lowers the streaming figure.
     - minor
     - A request that matches nothing in the compare stage starts directly from it. The streaming figures are re-measured in the chapter on performance.
     - top-level tests ``r12_stream`` and ``r10_dirty_stream``
   * - T3
     - With the extra stage the unloaded hit reaches 16 of the 16 allowed cycles.
     - minor
     - The direct start keeps the unloaded hit at 15 cycles.
     - top-level test ``hit_latency``
   * - T4
     - The credit invariant leaves out the request on ``req_i`` and the credit register.
     - minor
     - The tracker counts outstanding credits and asserts that idle trackers equal outstanding credits, owed credits, the credit register and the allocation stage, within 47.
     - assertions in ``sol_tracker_alloc``, every test
   * - T5
     - A tracker freed and taken by an internal request in the next cycle would still return its credit to the ingress.
     - minor
     - A freed internal tracker is left out of the credit count.
     - top-level tests ``maint_random`` (seeds 1 to 3)
   * - Q1
     - A writeback entry can be written out and freed while its array read still waits in the read queue, so the late beats land in a reused entry and one line's data is written to another line's address.
     - serious
     - Every entry with array beats still to come is marked pending (``wb_pend_o``). A pending entry is neither written out nor freed, and ``sol_slice`` asserts that no array beat reaches an entry allocated after its read was queued.
     - data array unit test; slice unit test; top-level tests ``r10_dirty_stream`` and ``incl_victims``
   * - Q2
     - A scrub write and a queued read started in the same cycle on one sub-bank both take its pins in the next cycle.
     - minor
     - The scrub write is decided after the read start and goes only to a sub-bank without a starting or following read.
     - data array unit test (reference scheduler)
   * - Q3
     - Writes first with a strict queue head idle the response bus and can cost more hit throughput than the margin of 0.008.
     - minor
     - Answered differently. The queue head takes priority over writes on its own sub-bank, so no younger read can pass it and the start is made from the head only.
     - top-level tests ``r8_hit_rate`` and ``r9_hit_rate_stall``
   * - Q4
     - A write refused for a queued read of the same way can wait behind the whole queue and stop new reads to its sub-bank through ``wr_wait_o``.
     - minor
     - A same-way refusal does not count towards ``wr_wait_o``. The wait of the in-order write stage behind such a read is listed as a known issue.
     - data array unit test
   * - Q5
     - The hit latency statement is out of date, and a write accepted on the hit's sub-bank could add a cycle.
     - minor
     - The read queue is bypassed when empty and the chapters state 15 cycles, which ``hit_latency`` measures on the combined design.
     - top-level tests ``hit_latency`` and ``reloc_pointer_hit``
   * - Q6
     - One lookup per cycle recovers only about two cycles of the streaming miss, so ``r12_stream`` stays near 0.345.
     - minor
     - Confirmed by measurement. The figure is recorded in the chapter on performance with the phase table.
     - ``make perf-stream``
   * - Q7
     - One write beat per cycle caps dirty streaming at 0.25 lines per cycle, because a dirty streaming miss writes four beats.
     - serious
     - The data array has a write port per sub-bank and the tracker unit two write stages (rows B1 to B3).
     - top-level test ``r10_dirty_stream``; ``make perf-stream``
   * - Q8
     - The new start and write-ready logic sits behind late signals and has not been synthesized.
     - minor
     - Open, listed with the timing results.
     - not synthesized
   * - Q9
     - Several chapters still state the two-cycle read spacing, and the issue rule leaves ``TP_MAINT`` out of the read-capable operations.
     - minor
     - The chapters on the tag pipeline, the data array, the slice interfaces and the tracker are updated, and ``TP_MAINT`` is listed as read-capable.
     - none needed
   * - E1
     - A streamed line holds a read credit for about 105 cycles and an eviction credit for about 14, more than 47 credits allow at 0.4 lines per cycle.
     - serious
     - An Evict or WriteBack returns its credit at the free while fewer than 16 acknowledgements are queued, and at the send otherwise. The 12 eviction trackers with credits of their own (rows C1 to C3) are the second part of the fix.
     - top-level test ``r12_stream`` (known failure), ``make perf-stream``
   * - E2
     - The WriteBack acknowledgement now waits for the array write, so a core waits longer for it when the write port is busy.
     - minor
     - Open. The credit is not held longer while the queue is short.
     - top-level test ``r10_dirty_stream``
   * - E3
     - One core that holds its response ready low can still take every credit of a slice through its queued acknowledgements.
     - minor
     - Open, listed as a known issue. A per-core limit needs the ingress.
     - none
   * - E4
     - A grant always prefers the tracker's response over a queued acknowledgement of the same core.
     - minor
     - The queue and the tracker's dataless responses take turns per core.
     - slice unit test
   * - E5
     - The tracker index 48 of a queued acknowledgement is outside the range the slice interfaces define.
     - minor
     - The slice interfaces chapter specifies index 48 as no delivery report. The ingress has no assertion on it.
     - slice unit test (its ingress model skips index 48)
   * - E6
     - The AR ready still depends on a writeback allocation from the check stage.
     - minor
     - A two-entry AR queue makes ``ar_ready_o`` depend on its count only, and the line-conflict compare acts on the queue head.
     - memory interface unit test
   * - E7
     - The per-core pick over the queue slots and the push arbiter lengthen the grant and free paths.
     - minor
     - The per-core pick is registered one cycle ahead. The tracker has not been synthesized with it.
     - not synthesized
   * - E8
     - Several chapters keep the old free rule, and no test has a core holding rsp ready low while another core's request for the evicted line is served.
     - minor
     - The chapters are updated. The slice testbench holds core 0's response grants in 30% of cycles.
     - slice unit test
   * - C1
     - A core that holds its rsp ready low and keeps evicting to one slice leaves its acknowledgements queued with their credits once 16 are queued. After the 12 eviction credits its evictions spill into the general credits, and after 47 of those every other core's reads to that slice stop until the core accepts. The eviction trackers raise the credits such a core can hold from 47 to 59.
     - moderate
     - Each port accepts a request for a slice only while fewer than 16 of its requests there are open, until the core takes the response, so a stalled core holds at most 16 trackers or credits of a slice (rows G1 and G6 give what this does not cover). The sink modes of the ingress unit test's slice models now answer every request.
     - ingress unit test (seeds 1 and 2); top-level tests ``rsp_stall_evict`` (passes) and ``c1_fairness`` (passes, 0.449 and 0.455 hit lines per cycle per slice for cores 1 to 15 with core 0 taking its responses and holding rsp ready low)
   * - C2
     - The first sizing counted the credit loop for evictions but not for reads. With it, the reads of a 0.4 stream need about 45 of the 47 general credits, and 8 eviction credits at an average load of 7.4 would spill into the general credits often.
     - minor
     - The pool has 12 eviction trackers. The performance monitor prints the occupancy of the eviction trackers and credits, the share of evictions sent on a general credit and the general trackers that evictions hold.
     - ``make perf-stream``
   * - C3
     - The issue arbiter and age matrix of the tag pipeline, the line compare, the victim check and the snoop records grow from 48 to 60 entries. Their timing was not estimated.
     - minor
     - Open, listed with the timing results.
     - not synthesized
   * - D1
     - The way choice is rebuilt for timing, but the tag pipeline testbench drives no move operation and runs the classic policy only, and the slice and top-level tests check data, grants and invariants, never the way a placement takes or the RRPV values it writes. A different legal way or different replacement state passes every test.
     - moderate
     - The former serial choice, with the partition rule in front, is kept as a simulation-only reference in ``sol_tagpipe_lookup``, which has every input of it. Assertions require, for every operation in the lookup stage, that the invalid way, the victim way and the SRRIP state aged from the vector and step handed to the decision equal the reference. The decision ages through the same package function.
     - tag pipeline unit test (seeds 1 and 2), slice unit test (seeds 1 to 8), top-level tests ``uc1_relocating`` (seeds 1 and 2), ``reloc_partition_full``, ``reloc_return``, ``reloc_target_in_flight`` and ``retire_walk``
   * - D2
     - A home placement whose only free way is the last usable way of some partition would find no way if the partition rule applied to it, and the returning line would go to memory or be dropped.
     - minor
     - The rule applies to ``PLACE_MASK`` and ``PLACE_ANY`` only, as before.
     - D1 reference, top-level test ``reloc_return``
   * - D3
     - With the choices of several classes made side by side, ageing the ways of another class than the one the victim came from writes different RRPV values (for example a guarded way aged to 3 that keeps 2 today).
     - minor
     - The lookup hands on the candidate vector and the step of the selected class, and the decision ages exactly those ways. A placement ages its own vector after the partition rule.
     - D1 reference (``aging_matches_reference``)
   * - D4
     - The partition rule follows the ECC decode in series. Forming it one stage earlier from the uncorrected ``relocated`` bits would need a placement to replay whenever its row holds a corrected tag error.
     - minor
     - Not adopted, because an uncorrected bit that reads 1 can also remove the last usable way of a partition and so loosen the rule. The rule stays after the decode but is kept off the miss path (placement classes formed beside the others). Moving it into the decision stage, from the relocated ways and candidate vectors registered at the end of the lookup, is the remaining fix (known issues).
     - ``make synth-unit-sol_tagpipe`` (chapter on timing)
   * - P1
     - Operation A on set S is granted at c, nothing is granted at c+1 (or that operation is cancelled), and B on S is granted at c+4. In B's lookup the history register holds A but the write register is empty. If the history select were gated with the write register's valid bit of the lookup cycle, B would take the stale RAM row and write it back over A's update.
     - minor
     - The write-register select is gated with the write register's valid bit in the lookup. The history select keeps the valid bit of the write register from the cycle in which its match was formed (``fwd_hist_q``), and the claimed ways are gated the same way. The decoded copies follow the same selects as the encoded rows did.
     - tag pipeline unit test (forwarded rows after cancels, seeds 1 and 2); top-level tests ``pipe_cancel_forward`` (seeds 1 and 2)
   * - P2
     - The register and fan-out figures of the proposal used a tag row of 896 bits. A row is 16 x 57 + 32 = 944 bits (``TAG_ROW_W``) and a directory row 1,231 bits, so the net saving is about 1,210 flops on the tag side and 1,550 on the directory side.
     - minor
     - The widths and figures are corrected in the chapter on timing. The estimate of the stage is unchanged.
     - none needed (figures only)
   * - F1
     - A held line of the non-inclusive policy whose LLC-absent entry was quarantined is protected only by the mark of its directory set. JOB_ABSENT cannot read the entry, the classic policy is loaded, a read of the line in the marked set snoops nobody and is granted E from stale memory while the owner still holds it in M.
     - serious
     - A commit that leaves the non-inclusive policy, or changes the slice count while in it, is refused while a directory set of an active slice is marked. The directory reports its marks on ``marked_o`` of the slice.
     - CSR unit test (both refusals with a marked slice). No top-level test marks a set before a commit.
   * - F2
     - In a set whose ways outside a retirement hold relocated lines that cores keep, a partition keeps ways of its mask but none it can use, and its misses there replay until a holder evicts one. The W6 refusal does not see it, and a repartition does the same.
     - serious
     - A miss whose partition has no way of its mask in the set that is neither retired nor relocated moves one relocated line out of a way of its mask (chapter on relocation, section Move-on sequence): relocated elsewhere by the relocating slot in the relocating policy, back-invalidated and returned home in the classic policy, dropped to an LLC-absent entry in the non-inclusive policy. The commit still cannot see the rows and needs not. Rows I1 to I15 give the review of the change.
     - top-level tests ``partition_relocated_ways`` and ``partition_relocated_ways_classic`` (seed 1, pass); ``retire_relocated_ways`` (seed 1, pass); slice unit test (move-on phase, every seed)
   * - F3
     - A whole-cache clean skips a quarantined tag that held a dirty line and ends with ERROR clear, so memory does not hold the line's value at DONE.
     - moderate
     - ERROR is set from the error output of the walker jobs (``job_err_o``) and from the AXI_WRITE reports of the slices while the command runs.
     - CSR unit test (a job error and an AXI_WRITE report each set ERROR). No top-level test quarantines a dirty line before a whole-cache clean.
   * - F4
     - A flush cannot move a line whose tag is quarantined or whose LLC-absent entry was lost, and after the hash change the line is read from memory at its new home without poison or snoop.
     - serious
     - The load of a commit whose JOB_FLUSH reported an error is refused. The lost absent entry is covered by the refusal of row F1.
     - CSR unit test (a flush with a job error is not loaded). No top-level test quarantines a tag entry before a slice count change.
   * - F5
     - The drain waited for a whole retirement walk, which the completion bound of a full quiesce does not contain.
     - minor
     - The drain waits only until no internal request waits at a slice and every slice is empty. The walker pauses the retirement walk while a job runs.
     - none (no test starts a full quiesce during a retirement walk)
   * - F6
     - With a register on the ``job_busy_o`` path the sequencer would see it low in the first cycle of the walk and load before any line moved.
     - minor
     - The walk state is left only after ``job_busy_i`` has been seen set, and an assertion requires it set in the cycle after the start.
     - assertion ``job_busy_after_start`` in ``sol_quiesce``
   * - F7
     - A partition mask of zero leaves that partition's misses without a way, so they replay without bound.
     - minor
     - A commit with a zero partition mask is refused like a wholly retired one.
     - CSR unit test (zero mask refused)
   * - K1
     - With up to 48 requests of a walker job in flight, the job bound assumed that each completes within one request bound T (2M + S + 128). A ``JOB_ABSENT`` on 48 LLC-absent entries held in M by cores that answer after S cycles needs one of the 16 writeback entries per request from its first ``TP_MAINT`` until the answer is written out, so the requests run in three waves and the last one is in flight about 3S + M + 60 cycles (about 650 cycles at M = 86 and S = 200, against T = 500). The job bound, and the full-quiesce bound built on it, would not hold.
     - serious
     - The job bound counts the requests that progress together, at least min(48, ``WB_ENTRIES``) = 16 per window of T, which gives J = 15 N_r + (ceil(N_q / 16) + 3) T for N_r scan reads and N_q requests of a slice (chapter on maintenance, section Walker jobs, Duration).
     - top-level test ``k1_absent_bound`` (48 LLC-absent entries of one slice held in M, snoop answers 200 cycles late, whole-cache clean-and-invalidate checked against J)
   * - K2
     - A whole-slice clean of the reduced build (256 dirty lines without holders) measured from the start to the end of the job cannot reach 0.35 lines per cycle at an 86-cycle memory, because the first and the last tracker hold of about 120 cycles each weigh heavily on so short a job (about 0.33 expected).
     - minor
     - The test measures the rate of each slice in steady state, from the first completion of the job to its last request taken, against 0.35 lines per cycle, and compares the whole job with the bound of row K1.
     - top-level tests ``whole_clean_rate`` (0.433 lines per cycle per slice) and ``k2_walker_clean``
   * - O1
     - Loading each of the 16 snoop stages from its own core's pick builds 16 record multiplexers of about 43 bits by 60 inputs, about 40,600 two-input multiplexer equivalents, close to the size of the whole snoop unit, although a stage can take a pick only in the grant cycle of its core and so at most one core per cycle.
     - minor
     - One record multiplexer, selected by the pick of the granted core, loads that core's stage in its grant cycle. An empty stage is loaded directly from a request that targets its core. An assertion requires a stage to be empty only while its core has no unsent snoop.
     - assertion ``stage_empty_only_when_idle`` in ``sol_snoop``; slice unit test; top-level tests ``err_snoop_timeout`` and ``random``; ``make synth-unit-sol_snoop``
   * - G1
     - Core 0 reads three hot lines of slice 0 and holds its rdata ready low. Cores 1 to 15 each read the three lines, and their 45 requests wait in the lines' chains on general trackers. With core 0's three requests and the rest of the traffic, slice 0 runs out of general credits, and every core whose next request goes to slice 0 stops until core 0 takes its data. The limit of open requests per port does not bound this.
     - moderate
     - Open. The interface specification states the exception: a core that holds ready low can stop other cores' requests to a slice through requests that wait on lines for which it has an open request. A fix needs waiters that hold no credit.
     - none (listed in the known issues)
   * - G2
     - A WriteBack that waits at the ingress without a credit is made stale by another core's ReadUnique, that core writes the line back, and the line leaves the LLC. Under the proposed rule that a WriteBack finding neither entry nor tag in a marked set is placed in the LLC, the stale data would be kept and the newer write lost.
     - serious
     - The proposed rule is not taken. A WriteBack in a marked set that no entry names snoops its sender and keeps the data only on a dirty answer, in every policy.
     - top-level tests ``err_dir_marked_writeback_snoop``, ``err_dir_marked_writeback_stale`` and ``noninc_marked_writeback``, which passed before the change of row G3 and have not been run on it
   * - G3
     - After the slot drops a moved line whose entry was lost, a read of the line in the relocating or classic policy snoops nobody, fills from memory and is granted E while the former holder still has the line, possibly written silently from E to M.
     - serious
     - A read in a marked set that finds neither entry nor tag, and no quarantined tag, sends SnpInvalidate to every other core before its fill in every policy, as in the non-inclusive policy. A dirty answer supplies the data and becomes the LLC value. After a lost pointer the slot invalidates its placed way and writes a dirty line to memory.
     - slice unit test, seeds 5 to 7 (a holder in E writes silently before another core reads, and a dirty moved line with a clean holder); relocation unit test (lost entries of clean and dirty lines)
   * - G4
     - A pointer operation that finds the double-bit error itself and writes no row leaves the quarantine mark out of the RAM and out of the marked-set records, so the next operation logs the error again.
     - minor
     - The pointer operation writes its rows back with the entry quarantined and no pointer fields set, and reports the loss as DIR_UE with the moved line in ``line``.
     - slice unit test, seeds 5 to 7 (one record per loss, found by the pointer operation or by an earlier read); assertion ``lost_pointer_counts_nothing`` in ``sol_tagpipe_decide_move``
   * - G5
     - A pointer operation that finds the entry lost would still count a relocation.
     - minor
     - A pointer operation that finds its entry lost counts no relocation.
     - assertion ``lost_pointer_counts_nothing``; slice unit test, seeds 5 to 7 (relocation count unchanged by the loss)
   * - G6
     - The bound of 16 open requests counts requests whose response the core has not taken. A read miss's tracker finishes its array writes after the delivery, so a core can hold up to 32 trackers of a slice for about 60 cycles.
     - minor
     - The interface specification states the bound as requests whose response has not been taken and adds that trackers still finishing their array writes free without the core.
     - top-level test ``rsp_stall_evict`` (passes, 0.453 hit lines per cycle per slice for cores 1 to 15 and at most 16 open requests of core 0 at slice 0)
   * - G7
     - A pass mark of 0.45 x 15/16 for the other cores' hit rate is looser than the requirement supports, because the slice and not the cores limits the hit rate.
     - minor
     - ``rsp_stall_evict`` checks at least 0.45 hit lines per cycle per slice.
     - top-level test ``rsp_stall_evict`` (passes, 0.453 hit lines per cycle per slice for cores 1 to 15 and at most 16 open requests of core 0 at slice 0)
   * - G8
     - Reading the port's own counter in the test takes an expected value from the design.
     - minor
     - The test counts core 0's open requests per slice from the core model's own transfers, from the request transfer to the last rdata beat or the rsp transfer.
     - top-level test ``rsp_stall_evict`` (passes, 0.453 hit lines per cycle per slice for cores 1 to 15 and at most 16 open requests of core 0 at slice 0)
   * - G9
     - The limit caps one core's miss bandwidth, to 32 requests open with two active slices, which the specification does not say.
     - minor
     - The interface specification states the cap next to the limit. The required figures use 16 requesters, about 3.3 open requests per core and slice at 0.4 lines per cycle, so they are not affected.
     - top-level tests ``r12_stream`` (passes, 0.418 lines per cycle per slice) and ``r8_hit_rate`` (passes, 0.456), run with the limit
   * - G10
     - After the fix of row G3 a line dropped by a slot has neither tag nor entry, and its holder keeps it. A whole-cache invalidate in the relocating or classic policy releases the quarantined entry, reaches nothing of the line and clears the mark, so a later read misses in an unmarked set and is granted E while the holder still has the line. A flush of a slice count change after such a release ends clean as well.
     - serious
     - The first pointer operation that finds its entry lost sets a flag of the tag pipeline that only reset clears. While it is set, a whole-cache command of that slice is no cache walk: no quarantined entry is released, the directory scans flag their rows, the job ends with its error, and no marks are cleared. A flush then reports its error and the commit is refused.
     - assertion ``lost_only_from_quarantined_pointer`` in ``sol_tagpipe``. No test runs a whole-cache command or a slice count change after such a loss (listed in the known issues)
   * - G11
     - The cost of row G10 can be seen by software: every later whole-cache command ends with ERROR set, no marks of any slice are cleared until reset, a commit that leaves the non-inclusive policy or changes the slice count is refused, and quarantined directory entries are never released. None of this was stated at the registers, and an ordinary job error could not be told from it.
     - minor
     - The interface specification states these effects. The DIR_UE record of the loss carries the moved line in ERR_ADDR, which no other tag pipeline record does. No status bit was added.
     - none
   * - G12
     - No test would notice a flag of row G10 that is never set, or one set by a pointer operation on a clean entry.
     - minor
     - An assertion requires the flag to rise only with a pointer operation whose entry is quarantined. The top-level test that runs a whole-cache invalidate and a slice count change after the loss is not written.
     - assertion ``lost_only_from_quarantined_pointer``
   * - B1
     - With two write ports that each serve two sub-banks from one queue in order, each port carries 0.8 beats per cycle at 0.4 lines per cycle and loses 0.1 to 0.16 more to writes refused for a read on the head's sub-bank, while the writes to its other sub-bank wait behind. At 0.9 to 0.96 of its cycles the wait per beat passes the 5.7 cycles that the miss hold can spend (47 general credits at 0.4 allow at most 113.5 cycles, against 107.8 for a clean miss), so the stream settles below 0.4.
     - serious
     - Each sub-bank drains on its own. ``sol_data`` has one write port per sub-bank with the ready rules of the single port, and the tracker unit loads a two-entry queue per sub-bank from two write stages (even and odd sub-banks), each with its own arbiter and line buffer read port. A tracker competes only while its sub-bank's queue has room, so a refused write holds back only its own sub-bank. Each port then carries 0.4 beats per cycle at the target.
     - ``tb_sol_data`` streaming phase (``make unit-data``, seeds 1 and 6); top-level test ``r10_dirty_stream`` (0.378, below the target); ``make perf-stream`` on this RTL (1.51 write beats per cycle over the four ports and 0.33 refused port cycles per cycle, no slice resource at its limit)
   * - B2
     - The performance monitor reads the write handshake of ``u_data`` as one port, so it would count at most one beat per cycle.
     - minor
     - ``sol_perf_mon`` counts the accepted beats and the refusals of all four ports and prints their sums. A row per port is not printed.
     - ``make perf-stream``, run on this RTL (sums only)
   * - B3
     - The second write stage adds a 60-way arbiter, a line buffer read port of 260-bit beats and queues to the tracker unit, whose synthesis alone has never finished, so nothing times the new path.
     - minor
     - Open. The new read port has the depth of the existing array read port, and the path is recorded as untimed in the chapter on timing.
     - not synthesized
   * - H1
     - The second pass of a WriteBack in a marked set may take a way with a dirty victim, which needs a data read and a writeback entry, but the issue stage reserved neither for ``TP_WRITEBACK`` outside the non-inclusive policy. With the last entry reserved by a read granted a cycle earlier, the victim's dirty data would be overwritten, or the data read queue would overflow.
     - serious
     - The issue rules count a ``TP_WRITEBACK`` with ``op.snooped`` set as an operation that reads data and reserves a writeback entry in every policy (``reads_data`` and ``reserves`` in ``sol_tagpipe_pkg``).
     - assertions ``data_queue_room`` and ``writeback_reserved`` of ``sol_tagpipe_issue``; top-level test ``err_dir_marked_writeback_snoop``. The tag pipeline unit test (seeds 1 and 2) issues the second pass only after a clean answer, and its arbiter reference counts that pass as an operation that reads data.
   * - H2
     - In the relocating and classic policies the second pass replayed while every way it could take held a line that cores keep, so a WriteBack in a set of held lines could wait for ever.
     - serious
     - When no way can be taken and no way outside the retired ones is locked, the second pass writes the data to memory through the writeback entry reserved at issue (row Y2). A later read of the line returns poison while the set holds the quarantined tag, and the written data after it. Ways without holders are chosen first in every policy.
     - top-level tests ``err_dir_marked_writeback_held_set`` and ``err_marked_writeback_no_way``, and ``err_marked_writeback_no_way_reloc``, which fails only on row H4
   * - H3
     - In the non-inclusive policy a WriteBack in a marked set with neither tag nor entry was kept without a snoop. A stale WriteBack that waited in its eviction queue while a ReadUnique took its data and the new owner wrote the line back would overwrite the newer value.
     - serious
     - Such a WriteBack snoops its sender like any WriteBack in a marked set that no entry names, and is kept only on a dirty answer.
     - top-level test ``noninc_marked_writeback``, dirty and stale rounds
   * - H4
     - A relocated line whose pointer was lost in a marked set can be read before its holder writes it back. The read misses at home, snoops nobody and fills from memory, and the walk that restores pointers would then call the relocated copy older and drop it.
     - serious
     - Open for the walk that restores pointers, which is not built. The chapter on maintenance states that a relocated copy is dropped only when the home copy was placed by a kept WriteBack, and that misses in a marked set should wait for that walk. Reads are still served from memory there, which the chapter on known issues lists.
     - none (not built)
   * - H5
     - The proposal said that a snoop timeout ends the WriteBack's snoop as stale, but the snoop unit keeps waiting after it reports the timeout.
     - minor
     - The WriteBack waits for its sender's answer like every snoop. No change to the snoop unit.
     - none
   * - H6
     - The planned race variant of ``err_dir_marked_writeback_snoop`` cannot reach a sender that answers not held, because a read in a set holding a quarantined tag returns poison and snoops nobody.
     - minor
     - The variant is left out. A stale WriteBack in a marked set needs a set marked through another entry and a ReadUnique that snoops the sender while its WriteBack waits at the ingress.
     - top-level test ``err_dir_marked_writeback_stale`` (passes)
   * - H7
     - A directory entry that becomes quarantined after the directory scan of a cache walk has read its row is not released, so the rule that the job releases every quarantined entry does not hold.
     - minor
     - The rule covers only entries quarantined before the scan read their row. A later one stays and keeps its row marked through its own contents.
     - top-level test ``maint_whole_marks`` for entries quarantined before the job
   * - A1
     - Closing the three tracker paths of ``make synth-slice`` (-416.5, -352.7 and -311.5 ps) leaves the slice short of 575 MHz, because the same run fails on ``cfg_i`` to ``walk_grant_o`` (-245.3 ps), in ``u_mem`` (-227.4 ps), in ``u_data`` (-158.2 ps) and on a port path of the tag pipeline (-109.8 ps). An acceptance on the three paths alone would hide them.
     - moderate
     - The change is judged on every path group and unit of ``make synth-slice`` before and after, and the other failures stay in the known issues with their figures.
     - ``make synth-slice``, not completed on this RTL (chapter on timing)
   * - A2
     - The per-core loaders of the dataless stages cost about 42,000 two-input gates (19,400 two-input multiplexer equivalents) and 2,160 candidate flops, about the size that row O1 rejected for the snoop stages.
     - minor
     - The tracker candidates cover only the 48 general trackers, because eviction trackers acknowledge only through the queue. That brings the loaders to about 36,000 gates and the candidate flops to 1,968. One loader per core is kept, because a shared loader for the reload in the grant cycle would put the grant ahead of the record multiplexer.
     - assertion ``evict_tracker_no_rsp`` in ``sol_tracker_out``; slice unit test, seeds 1 to 8. The area has not been measured by synthesis
   * - A3
     - The split of the line compare rests on the stalled ABC run of ``u_cam``, which got 4.5 minutes of processor time in 46 minutes on the shared machine. If the load stalled it, the split alone does not make ``make synth-unit-sol_tracker`` finish.
     - minor
     - The split is kept, because it changes no cycle. Whether the unit run finishes is stated from a run of the split RTL, not claimed in advance.
     - ``make synth-unit-sol_tracker``, stopped before it finished (chapter on timing)
   * - A4
     - The new match module must be in the file list of the formal task ``tracker_cam`` and of the lint and elaboration builds, and the one-hot recheck key is line 0 when no tracker is granted.
     - minor
     - The module is in every file list. The recheck result is used only with the grant's valid bit, and an assertion requires a one-hot grant vector that agrees with it.
     - ``make formal-tracker_cam`` (PASS), the five steps of ``make lint``, assertion ``recheck_key_onehot`` in ``sol_tracker_cam``; ``make elab`` not run
   * - A5
     - The chapter on the tracker still describes the acknowledgement pick in the grant cycle, the turns at the grant and a dataless Upgrade grant offered in the cycle its tracker enters ``OUT_OFFER``.
     - minor
     - The chapters on the tracker and on timing and the known issues describe the stages, the turns at the stage load and the latency of one more cycle for the dataless Upgrade grant.
     - none (documents)
   * - U1
     - Registering ``init_done_i`` for the whole ingress would make the ports ready one cycle after it rises, against the ingress chapter (requests accepted in its first cycle) and the initialization case of the ingress unit test.
     - minor
     - Only the three return matchers take the registered copy. The ports keep ``init_done_i``, so their ready rises as before. No slice offers before a request was accepted, so the lag drops no return.
     - ingress unit test (initialization case, seeds 1 and 2)
   * - U2
     - The whole-design miss of the ingress (-310.9 ps) is not addressed by the change, because the slice's offers leave from registers and the likely start is a slice output formed from tracker state (``rsp_o``), and the change runs only unit synthesis.
     - minor
     - None in this change. The ingress's own share is measured alone, and a whole-design run was not made on this RTL, so the whole-design figure stays unshown (known issues).
     - ``make synth-unit-sol_ingress``; the whole design not run
   * - U3
     - No delay estimate showed that ``op_i`` to ``op_grant_o`` (-306.4 ps alone) closes. Only the row compare without the row multiplexer and the walker term shorten it, and the candidate's eligibility, the 60-way age reduction and the grant remain.
     - minor
     - Open. The unit run of the issue stage after the change did not finish its mapping on the shared machine, so the closure is not shown (known issues). Taking the spacing compares of operations already valid in the cycle before from registers is the next step and is not built.
     - ``make synth-unit-sol_tagpipe_issue`` (not finished)
   * - X1
     - In the proposed port, a send takes the sent WriteBack's held beats off the count, but a beat of that WriteBack that arrives in the same cycle is added as held after it. Its beat 1 then stays in the port buffer with no WriteBack unsent, the slice's tracker waits for it and a full quiesce never completes.
     - serious
     - The send subtracts the sent WriteBack's beats from the count that includes a beat held in the same cycle, so the count is zero whenever no WriteBack is unsent, which an assertion checks.
     - ingress unit test (WriteBack sent in the cycle of an arriving beat, which meets beat 0 behind 0 and 2 held beats and beat 1 behind 1 and 3, because beat 0 never follows a single held beat), passing on seeds 1 and 2; proof ``ingress_port``
   * - X2
     - The rule of one WriteBack without a tracker per port (row R1) is stated in the interface specification, for the LLC and for the core, and in the chapter on the ingress. A core model or checker written from those pages would flag the second unsent WriteBack.
     - minor
     - Both rules of the interface specification, the ingress chapter's WriteBack data section, assertion table and test list state two unsent WriteBacks per port. The top-level core model and checker do not encode the old rule and are unchanged.
     - ingress unit test (uncredited WriteBack, with two WriteBacks held and the third refused); top-level tests ``r1_credit_writeback``, ``random``, ``reset_traffic`` and ``smoke`` (seed 1, pass on this RTL). ``r10_dirty_stream`` measures 0.3815, below the target and held to its floor
   * - X3
     - The proof ``fv_ingress_credit`` covers only the request crossbar, so no proof checks the held beats of the port, whose accounting has an exact-cycle corner (row X1).
     - minor
     - The proof ``fv_ingress_credit`` is not counted as evidence for the port change. The harness ``fv_ingress_port`` checks the held beats against the beats of unsent WriteBacks counted from the port's inputs and outputs, that no beat is held while no WriteBack is unsent, that no beat leaves before the cycle after its request, and that a WriteBack beat is refused only while the buffer holds a beat that can leave.
     - ``make formal-ingress_port`` (complete proof by PDR); the same properties as concurrent assertions in ``make unit-formal``
   * - I1
     - A move-on whose home pass finds the entry of the relocated line lost drops the line without setting the flag that keeps the marks until reset, so a later whole-cache invalidation clears the mark while the holders keep the line, and a read then fills stale data from memory.
     - serious
     - The home pass reports the loss as a pointer operation does, an ``ERR_DIR_UE`` record with the line in ``line``, and sets the same flag. The line is then dropped and written to memory. The back-invalidation to every core of row W4 was not taken, because the drop keeps the relocating policy free of back-invalidations.
     - slice unit test (move-on phase with a lost entry, every seed)
   * - I2
     - Relocating the moved line in the classic and non-inclusive policies depends on a placement, and with RETIRE = 0xFFFE (accepted outside the relocating policy) or with one-way masks no placement exists, so the relocating slot and the line are held for ever, and a full quiesce with them.
     - serious
     - The classic policy back-invalidates the moved line through the directory-victim sequence and returns it home or to memory, and the non-inclusive policy drops it to an LLC-absent entry, so neither needs a placement. In the relocating policy a commit is refused when every way outside RETIRE is the only such way of some PART_MASK.
     - slice unit test (move-on phase in both policies of its seeds); CSR unit test (the new refusal)
   * - I3
     - A miss whose only non-relocated way is locked moved a relocated line out in normal operation, and the line could be placed back into the way it left, so the move repeated for as long as the lock lasted.
     - moderate
     - A miss moves a line out only when its partition has no way of its mask that is neither retired nor relocated, locked and quarantined ways counting as present. The hand-over names the set the line leaves, and the relocating slot's search excludes it besides the home set.
     - slice unit test (move-on phase); the bitmap exclusion by the assertion ``found_not_source`` of ``sol_reloc_bitmap``
   * - I4
     - After a lost entry a home copy of the line can exist (row H4). A move-on then finds an entry that does not point at the relocated way and replays for ever, or finds no entry and writes the older relocated copy over newer memory.
     - serious
     - A home pass that finds an entry without that pointer, or a home tag of the line, drops the relocated copy without a write. The case of neither an entry nor a home tag after a kept WriteBack was evicted still writes the older copy, and is listed with row H4 in the chapter on known issues.
     - none (no test loses an entry beside a home copy)
   * - I5
     - The tracker record seemed unable to lock an entry of another directory row, leaving the moved line's entry at home without a tag and unlocked between the home pass and the slot's record, where the pointer walk of a set/way release would act on it.
     - serious
     - ``loc_rec_t`` carries the entry's directory set, which for a move-on is that of the secondary line, and the registered stand-in of a take names the line's home directory set. The pointer walk replays on a locked entry at home without a tag. The chapters on slice interfaces and relocation state it.
     - none (no test releases a quarantined way during a move-on)
   * - I6
     - A WriteBack of an LLC-absent line, or the snooped second pass in a marked set, that finds every way relocated still replays without bound.
     - serious
     - Such a WriteBack writes its line to memory through the writeback entry reserved at issue, and the relocated lines stay where they are (rows Y1 to Y9).
     - top-level tests ``noninc_writeback_relocated_ways`` and ``err_marked_writeback_relocated_ways``
   * - I7
     - The bound of the proposal did not count the wait for the relocating slot, which exceeds 128 cycles in the fault's own case and has no stated limit.
     - moderate
     - The chapter on the interface states P, the longest job of the slot, and a bound of B + 47P for a read that moves a line out in the relocating policy, and B + S in the classic policy. That the slot goes to waiting trackers in turn, and a limit on placements past RELOC_LIMIT, are not built and are listed as known issues.
     - top-level tests ``partition_relocated_ways``, ``partition_relocated_ways_classic`` and ``retire_relocated_ways`` (128 reads each under the per-transaction watchdog, none late, the longest 445, 131 and 1,069 cycles against B = 50,176)
   * - I8
     - "Allowed" was defined with and without "not relocated".
     - minor
     - The relocated way class is defined on its own terms: in the mask, not retired, not locked, not quarantined, valid and relocated.
     - none needed (text)
   * - I9
     - The state of a way found quarantined at the take, and the partition the moved line keeps, were given three ways.
     - minor
     - The take clears the entry and keeps the quarantine mark until a release by set and way, and the line keeps the requester's partition.
     - none needed (text)
   * - I10
     - RELOCATIONS was defined in three conflicting ways.
     - minor
     - It counts every pointer operation that sets a pointer, including the moves of a move-on and of an evacuation, and a move-on that ends in a drop or a back-invalidation counts none. The chapter on maintenance no longer says that evacuations are not counted, which the RTL never did.
     - none needed (text)
   * - I11
     - The error record of a home pass that finds the entry lost was not given.
     - minor
     - ``ERR_DIR_UE`` with the home directory set, the entry of the row's uncorrectable error or else its lowest quarantined entry, the line, and the syndrome or the quarantine mark, in place of any other error of the pass.
     - slice unit test (move-on phase with a lost entry)
   * - I12
     - The order of a quarantined tag's poison against a move-on was not stated.
     - minor
     - A miss in a set holding a quarantined tag returns ``poison_err`` first. A read of an LLC-absent line ignores the quarantined tag and may move a line out.
     - none needed (text)
   * - I13
     - When the tracker gives up the way of its record was given two ways.
     - minor
     - At the take's result. The entry and the secondary line go in the next cycle.
     - none needed (text)
   * - I14
     - No limit of move-ons per read was given.
     - minor
     - At most one between two commits, because the freed way is then the partition's only usable way, which the placement rule keeps free of relocated lines.
     - none needed (text)
   * - I15
     - The result of a home pass that finds no entry was not fully given.
     - minor
     - ``dir_valid`` is clear, so the record locks no entry. The chapter on relocation gives every outcome in a table.
     - none needed (text)
   * - Y1
     - The chapter on the interface still said that a WriteBack of an LLC-absent line leaves memory unchanged, that a kept WriteBack with no way is dropped, and that a WriteBack releases its line once its data is in the LLC. ``mem_write`` was defined for maintenance only.
     - moderate
     - The chapter on the interface gives the memory write in the non-inclusive table and the text after it, in the marked-set paragraph, in rule 2 for the LLC and in the completion bound. The chapters on slice interfaces, the tag pipeline and the tracker add the case to their tables, and the chapter on slice interfaces gives both meanings of ``mem_write``.
     - none needed (text)
   * - Y2
     - A WriteBack whose ways outside the retired ones are relocated lines and a quarantined way, or whose only way holds a line whose entry is lost, still replayed until software or an unknown holder freed a way, and the second pass of row H2 still dropped its data.
     - moderate
     - A WriteBack that must take a way and finds none writes its line to memory, and replays only while a way outside the retired ones is locked. This covers relocated, quarantined and held ways alike and replaces the drop of row H2.
     - top-level tests ``err_dir_marked_writeback_held_set`` (held ways, relocating and classic policies) and ``err_marked_writeback_no_way``, and ``err_marked_writeback_no_way_reloc``, which fails only on row H4. The quarantined and lost-entry cases have no directed test
   * - Y3
     - The proposal put a room term and a queue on the even write stage, whose path from a queue count through the arbiter and the line buffer read fails by 445.3 ps, and a multiplexer on ``wbdata_o``, whose path into ``sol_mem`` fails inside the slice.
     - moderate
     - A memory beat is given set 0, so it takes the room of sub-bank 0 like any write of that sub-bank and the requests of the stage are unchanged. A granted beat goes into a plain register beside the queue of sub-bank 0 and leaves it in the next cycle on a port of ``sol_mem`` of its own (``lbuf_wbdata_*``), so ``wbdata_o`` is unchanged. Only the queue of sub-bank 0 takes the memory flag into its push. ``make synth-slice`` was not run, because it takes more than an hour on the shared machine.
     - ``make synth-unit-sol_tracker_write`` before and after: register paths -27.0 and -2.9 ps, input to register -358.4 ps in both (chapter on timing)
   * - Y4
     - The message model let a WriteBack of an LLC-absent line wait while no way qualified, which the change alters.
     - moderate
     - The model writes the line to memory through the write table when every way outside the retired ones holds a relocated line that no agent locks, and keeps the line held until the write completes. No run reaches that state, because a move into a set with home lines keeps a way of the fixed mask free.
     - ``make model`` (chapter on protocol models)
   * - Y5
     - A relocated copy whose pointer was lost can overwrite the memory write of a kept WriteBack's second pass when a later move-on drops it to memory.
     - minor
     - Listed with rows I4 and H4 in the chapter on known issues.
     - none (no test loses an entry beside a relocated copy)
   * - Y6
     - Memory beats that wait for ``wbdata_o`` behind snoop beats for writeback entries had no stated bound.
     - minor
     - Memory beats have their own port of ``sol_mem`` (row Y3), which is taken in every cycle, so a beat never waits after its grant.
     - memory unit test (line buffer beats beside tracker and slot beats)
   * - Y7
     - A memory beat with set 0 looks like an array write of set 0 to the checks keyed by set and way, and the stage should be chosen by the memory flag.
     - minor
     - Set 0 is kept, because a stage chosen by the flag would add a term to the request path of row Y3. No check keyed by set and way sees a memory beat. It never enters a sub-bank queue or reaches the data array, its target is fixed while it is pending like that of any write, and the tracker's record names no way for it. ``sol_tracker_write`` asserts that the odd stage never grants one.
     - assertions in every simulation
   * - Y8
     - The proposed text left out conditions, said that the second pass frees the entry, and used the relocated way class, which is defined within the partition mask.
     - minor
     - The chapters give the condition of row Y2 once, the entry is freed only when its last holder leaves, and a WriteBack does not use the relocated way class. Row I6 and the chapter on known issues are updated.
     - none needed (text)
   * - Y9
     - The proposal had no test.
     - minor
     - Two top-level tests cover the non-inclusive case and the second pass in the classic policy, with the write, its data and WUSER, the freed entry and absent tag, the acknowledgement, a read sent right after it, SLVERR and a reset during the WriteBack. The relocating policy is covered through row Y2.
     - top-level tests ``noninc_writeback_relocated_ways`` and ``err_marked_writeback_relocated_ways``, ``r10_dirty_stream_noninc``
   * - PL1
     - Masks PART_MASK[p] = 1 << p for p = 0 to 14 and 0xC000 for partition 15 make ways 0 to 14 the last usable way of a partition in every set. Core 0 keeps lines in ways 14 and 15 of every set of a slice. A held victim of partition 0 then finds no placement within its mask and, since placements past ``reloc_limit`` kept the partition rule, none at all, and a read of it waits for as long as core 0 keeps its lines.
     - serious
     - A placement past ``reloc_limit`` (``PLACE_ANY``) no longer applies the partition rule. It may take the last usable way of a partition, whose next miss in that set moves the line on.
     - top-level test ``reloc_guarded_ways``
   * - PL2
     - A read that moved a line out of way r replays, returns ``RES_DIR_VICTIM`` and snoops the directory victim. Meanwhile the slot finishes the moved line, takes another held victim, fails its placements within the mask and places it past the limit into r, which is the lowest invalid way of the set, so the read moves that line on too. With the entry it freed taken by another miss each time, this repeats.
     - moderate
     - Mended by the reservation of rows OW2 to OW4 and OW8.
     - see rows OW2 to OW4
   * - PL3
     - With many ways retired, cores can hold every way that a relocation may take in a slice, so no placement exists. Held lines are at most 16 x DIR_SETS per slice, relocated lines included, and the trackers and slots lock at most T + 2 more ways.
     - serious
     - A commit is refused when more than K = 16 - ceil((16 D + T + 3) / (L - 2)) ways are retired and a relocation may run. K is computed from the build's sizes (7 at full size, 2 in the reduced build, 5 at the layout sizes). The rule that refused masks under which every way outside RETIRE is some partition's last one is removed, because placements past the limit no longer keep that rule. Quarantined tags are not counted, so the figure holds without them.
     - CSR unit test (K and K + 1 ways, shadow and active policy)
   * - PL4
     - The chapter on the tag pipeline still applied the partition rule to ``PLACE_ANY``, and the simulation-only reference of the lookup keeps the rule in front of the classes, so its assertions would fire on the first placement into a guarded way.
     - moderate
     - The chapters on the tag pipeline and on timing state the rule for ``PLACE_MASK`` only. The reference takes the same ``guard_i`` input as the classes, which the tag pipeline now raises for ``PLACE_MASK`` only, so it follows without change.
     - assertions ``classes_match_reference`` and ``aging_matches_reference`` in ``reloc_guarded_ways`` and every relocating test
   * - PL5
     - A commit that leaves the relocating policy is checked against K, but a second commit outside it can retire more ways while the slot still places a line of the relocating policy, which then finds no way.
     - serious
     - Each slice reports to the register block whether a relocation is in progress (``relocating_o``), and K also applies to a commit that loads while any slice reports it. Row OW1 extends the report to takes that are owed.
     - CSR unit test (refusal while a slice relocates); relocation unit test (``relocating_o`` against its model)
   * - PL6
     - P counted one failed placement per tracker and slot. A placement past the limit tries one way per set, and reads that wait on directory victims for the lines of the chosen ways cancel it on every visit, about S/9 times in the reduced build. A placement also waits for a writeback entry under dirty streaming.
     - moderate
     - Mended by the hold of rows OW1 and OW7 to OW9. P stays the figure for normal operation and P_max is the bound.
     - see rows OW1 and OW9
   * - PL7
     - Two commits of RETIRE within one relocation can leave bits set that no longer hold twice, and a refill can set bits of sets that are still full, so P + 9L for a relocation that meets a walk is too narrow.
     - minor
     - The chapter on the interface charges 9L for each commit of RETIRE that a relocation meets.
     - none needed (text)
   * - PL8
     - The CSR unit test, the refusal model of ``moveon_random``, the tests that retire all but one way and the message model still followed the limit of seven and the rule of one-way masks.
     - moderate
     - The CSR unit test and ``moveon_random`` follow the new rule, the tests that keep one way commit outside a relocation, and the message model drops the partition rule for placements outside the mask. Rows I2 and I14 and the limit of seven of row W5 are superseded by rows PL1, PL2 and PL3.
     - CSR unit test, ``moveon_random`` (seeds 1 to 3), ``make model``
   * - OW1
     - A move-on's home pass in the relocating policy clears the pointer of A, and its take waits for the relocating slot, which holds a line X whose placements fail. A commit to the classic policy is accepted. A second commit retires twelve ways and is refused while the slot holds X, but accepted once X's pointer is written, before the take has reached the slot. The slot then relocates A into a slice whose usable ways are all held, and every read of A waits for as long as the cores keep their lines. Evacuation takes have the same gap. Placements past the limit can also fail without bound (rows PL2 and PL6).
     - serious
     - A tracker owes a relocation from a home pass that cleared a pointer until its take's hand-over, and the slice's ``relocating_o`` includes every owed relocation, so K applies to every commit while a relocation is decided and unplaced. The relocating slot goes to its claimants in turn, and a slot that keeps failing holds the slice (rows OW5 to OW9). The chapter on the interface states P_max.
     - top-level test ``reloc_owed_take``
   * - OW2
     - A reservation of the freed way r that locks r for every operation but the reserving tracker's own deadlocks: a tracker that needs r replays on the lock while the reserving read is cancelled on that tracker's line as its directory victim, or two reservations in one set face a commit that swaps the two partitions' masks.
     - serious
     - A reservation locks r only for placements within the mask and past ``reloc_limit``, so no tracker waits for one. A line that a tracker or a return puts in r is not relocated, so it cannot cause a second move-on.
     - formal proof ``tagpipe_lock`` (reservations lock placements only)
   * - OW3
     - The location record has one way half, which the read's directory victim needs for its dirty write or its return, so a reservation kept there is overwritten and a tracker could lock two ways, against the count of the hold.
     - serious
     - Each tracker publishes its reservation in a record of its own (``reserve_o``), from the take of every move-on in every policy, and a holding slot ignores reservations. A read then moves lines on at most once more for each hold that it meets.
     - top-level tests ``moveon_random`` and the move-on tests of the slice unit test
   * - OW4
     - The take writes r invalid without a claim, so a placement granted three or four cycles after it reads the forwarded row before the reservation is in the lock sample and fills r.
     - moderate
     - The write register of every tracker's take claims its way for placements within the mask and past the limit, as a relocating miss claims its victim's entry. The tracker's location record also keeps r until the take's result.
     - assertion and tag pipeline unit test
   * - OW5
     - A turn gated only on ``reloc_slot_any`` lets returns and drops take the relocating slot ahead of the turn holder, once for every relocated line whose last holder leaves.
     - moderate
     - While a turn holder exists, returns and drops may claim only the last slot. The wait of a claimant is the job in progress and one job for each other general tracker.
     - assertion ``relocating_slot_to_turn_holder``, top-level relocation tests
   * - OW6
     - Relocating misses and evacuations at home had no turn, so a stream of move-ons or the evacuations of a retirement walk could hold them off the slot without bound.
     - moderate
     - Every claimant of the relocating slot joins the turn through a wait flag that the tag pipeline sets from its replayed results. This also enforces the wait of the completion bound that the slot's free-for-all left unproven.
     - top-level relocation tests
   * - OW7
     - The hold delays every request of the slice that starts during it, and through the in-order eviction queue of a core also evictions to other slices, and none of the bounds said so. The meaning of an issued operation was open.
     - moderate
     - The chapter on the interface gives B + P_max for every transaction of a holding slice and for evictions queued behind it, B + (G + 1) P_max for a request for a line that an owing tracker moves, and adds P_max to the full quiesce. A request is parked until its first operation is granted, with its operation held back.
     - none needed (text)
   * - OW8
     - K does not count quarantined tags, so with enough of them a holding slot never succeeds, and parked internal requests would keep software from releasing the tags.
     - minor
     - The bound is stated for at most (16 - K)(L - 2) - 16 D - T - 3 quarantined tags in the slice outside the excluded sets, and internal requests are never parked, which covers the commands by set and way and the evacuations that use the same tracker. The chapter on known issues lists the case beyond it.
     - none (no test reaches it)
   * - OW9
     - The skip record of a holding slot had no end, so a WriteBack or a miss whose only way it names could replay for ever after the placement.
     - serious
     - The record is cleared at the successful placement, when the hold falls and at reset, its clearing is a release for replaying trackers, and an assertion forbids a record without a hold.
     - relocation unit test (hold phases)
   * - OW10
     - If the owed flag fell in the result cycle of the take, while the slot's own report rises a cycle later, a commit that loads in that cycle would see neither.
     - serious
     - The owed flag comes from registers and falls in the cycle after the take's result, and the slice's ``relocating_o`` also covers a relocating hand-over of the current cycle.
     - assertion ``owed_until_slot_relocates`` of the slice
