Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases through it. A second reading of the plan against the requirements added the cases S1 to S5. Each row gives the failing case as found, its severity, the fix now in the design, and the test or run that covers it. A row whose covering test does not exist yet says so.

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
     - not built yet (relocation); the rule is in the specification
   * - R4
     - A relocated directory victim reaches its slot before its dirty snoop data, the slot drops it as clean, and the data lands in a reused way.
     - serious
     - A line passes to a slot only after every holder has answered and its data is written, with its final dirty bit. The lock passes in the same cycle.
     - not built yet (relocation)
   * - R5
     - Outside relocating mode a miss picks a relocated line, whose holders and dirty bit live in its home directory set, and evicts it blind.
     - serious
     - Replacement prefers ways that are not relocated. A relocated victim is handled through one more operation on its home directory set.
     - not built yet (relocation and policy switch)
   * - R6
     - Going from 8 to 4 slices, a flushed dirty line's write is still in flight when the hash changes, and the new home slice reads old data through another AXI master.
     - serious
     - The full quiesce waits for every write response, and the flush walks directory rows as well as tags.
     - not built yet (slice count change)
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
     - top-level test ``r10_dirty_stream`` (fails today, see the known issues); memory unit test (0.4 writes per cycle at 100-cycle latency)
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
     - Return-home obeys the retirement mask, and the walk revisits ways that were locked.
     - not built yet (retirement walk)
   * - R14
     - A clean exclusive owner of an LLC-absent line answers without data.
     - minor
     - A clean answer means memory is current, so the line is read from memory.
     - not built yet (non-inclusive policy)
   * - R15
     - The tracker budget for streaming misses is thin.
     - minor
     - Internal requests take the next free tracker ahead of core requests, and the AR issues within four cycles of the decision.
     - top-level tests ``r10_dirty_stream`` and ``r12_stream`` (both below target today)
   * - R16
     - A retirement walk's share of the pipeline leaks through the line requests and moves it causes.
     - minor
     - Every operation, writeback entry and move a walk causes counts against its share.
     - not built yet (retirement walk)
   * - R17
     - Retirement throughput measured at 16 sets per slice is noise.
     - minor
     - It is measured at 1,024 sets per slice with two active slices.
     - not built yet (retirement walk)
   * - R18
     - An AXI read error on an LLC-absent line deletes its sharers' directory entry.
     - minor
     - The error path undoes only what its own request added.
     - top-level test ``err_axi_read``; slice unit test (read errors with undo) (read error undo in classic mode); the non-inclusive case is not built yet
   * - R19
     - The dirty data of an LLC-absent directory victim has nowhere to go.
     - minor
     - It is written to memory through the writeback buffer.
     - not built yet (non-inclusive policy)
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
     - not built yet (relocation)
   * - S5
     - A whole-cache clean under traffic misses a dirty line that a relocation moved behind the walker, or an LLC-absent modified line, and reports completion.
     - serious
     - Whole-cache operations run at the full quiesce point and walk the directory rows, LLC-absent entries included, before the tag rows, as the slice flush does.
     - not built yet (maintenance)
