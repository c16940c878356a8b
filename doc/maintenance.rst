Maintenance and reconfiguration
===============================

Maintenance and live reconfiguration are run by ``sol_maint``, which has one controller and one walker per slice. The controller takes a command from the register block and turns it into internal requests. An internal request is handled by a tracker of the line's home slice like a core request: it takes a tracker, waits behind every older agent on its line, looks the line up in the tag pipeline and then snoops, writes and frees as its result asks. It returns no response to a core. Instead the slice reports its completion to the controller, which reports the command done. Walkers read tag and directory rows and issue an internal request per line they find, and they run the background walks that follow a commit.

Configuration changes take effect at one of two quiesce points. The pipeline quiesce of the chapter on registers (section Configuration and commit) empties the tag pipelines for a few tens of cycles. The full quiesce described below empties the whole cache of transactions and, where the hash changes, of the lines that move.

Built in this release
---------------------

.. list-table::
   :header-rows: 1

   * - function
     - status
   * - clean, invalidate and clean-and-invalidate by physical address, relocated lines included
     - built and tested
   * - commands by slice, set and way, with the release of a quarantined tag entry
     - built and tested
   * - commands of the whole cache
     - built, as ``JOB_CACHE`` at the full quiesce point
   * - inclusion and replacement policy switch, repartition, retirement mask
     - built. A commit that leaves the non-inclusive policy runs the full quiesce.
   * - way retirement walk
     - built and tested
   * - walker jobs of the full quiesce (whole cache, slice count flush, LLC-absent entries)
     - built, with up to 48 internal requests in flight per slice. The row scans are tested in the tag pipeline unit test.
   * - walk that leaves the non-inclusive policy
     - runs at the full quiesce point as ``JOB_ABSENT``
   * - full quiesce and change of the active slice count
     - built (``sol_quiesce``, the ingress hold, the slice reports, the commit side and ``JOB_FLUSH``)

Commands by address follow the directory pointer of a relocated line and act on LLC-absent entries as described below.

Commands by address
-------------------

Software writes the line's physical address to MAINT_ADDR_LO and MAINT_ADDR_HI and then the command to MAINT_CMD. The controller hashes the line address with the active slice count, exactly as the ingress hashes core requests (``slice_hash`` in ``sol_pkg``), and sends one internal request to that slice. One command runs at a time. The registers are listed in the chapter on registers (section Maintenance).

.. list-table::
   :header-rows: 1

   * - command
     - holders
     - dirty data
     - LLC copy
   * - clean
     - an exclusive holder receives SnpDowngrade and keeps the line in S. Sharers are left alone.
     - written to memory, from the holder's answer when it is dirty, otherwise from the LLC
     - kept, clean
   * - invalidate
     - every holder receives SnpInvalidate
     - discarded
     - removed
   * - clean-and-invalidate
     - every holder receives SnpInvalidate
     - written to memory
     - removed

A line that no core holds and the LLC does not hold is left alone, and the command completes without any operation beyond its lookup. A command on a line that is in the writeback buffer or the write table waits until the write has received its response, like any request.

Sequence in the tracker
~~~~~~~~~~~~~~~~~~~~~~~

Each slice offers 47 of its 48 general trackers (and its 12 eviction trackers) to the ingress as credits and keeps one general tracker for internal requests, so an internal request makes progress under full load and in an idle slice, where the ingress holds every credit and no tracker frees. While it waits, the slice returns no credits. It enters the allocation stage in the first cycle in which no core request arrives, which happens at the latest once the ingress has used the credits it holds. It then runs the line compare like a core request, and its tracker is not returned as a credit when it frees.

While a walker job runs on the slice (``maint_lend_i``, the walker's ``job_busy_o``), internal requests may also take the 47 credited general trackers, so up to 48 are in flight. This is safe because a job runs only inside the full quiesce, where the ingress is held and idle and cannot use the credits it holds. A borrowed tracker, like the kept one, is not returned as a credit when it frees. The job ends only after every one of its requests has freed its tracker, so when the hold ends the credits again match the free trackers. The eviction trackers are never lent. The tracker reports completions of internal requests as a registered count (``maint_count_o``, 0 to 48) with ``maint_done_o`` set when the count is not zero and ``maint_err_o`` the OR of their error flags, one cycle after the trackers free.

1. The tracker issues ``TP_MAINT``. When the command needs snoops (an exclusive holder for clean, any holder otherwise), the operation writes nothing and returns the targets, the way and the directory entry. The tracker holds both in its location record.
2. The snoop goes out. For clean and clean-and-invalidate a dirty answer lands in the line buffer and is written into the LLC at the line's way before the next step. For invalidate it is dropped.
3. The tracker issues ``TP_MAINT`` again, marked as snooped and carrying whether an answer was dirty. When no snoop was needed, the first operation is this one. It writes the final rows: for clean the directory state becomes shared and the LLC dirty bit is cleared, and for the other commands the directory entry is freed and the LLC way invalidated. Unless the command is invalidate, a line that is dirty in the LLC or whose answer was dirty is read into a writeback entry that the operation allocates, and ``sol_mem`` writes it out once both beats are in.
4. When the operation wrote a line to memory, the tracker waits for ``sol_mem`` to report that line's write response.
5. The tracker frees and reports completion with an error flag, which is set when the write response was SLVERR or DECERR.

The tracker holds its line from allocation until it frees, so no request sees the line between the steps.

Relocated lines
~~~~~~~~~~~~~~~

A relocated line is found through the pointer (set, way) of its directory entry in its home directory set. The command acts on the line at the pointer as it would at home. Both ``TP_MAINT`` passes run on the home row and return the pointer as their location (``data_set``, ``way``), so the tracker's location record locks the relocated way from the first result on, as for a pointer hit, and a dirty snoop answer is written there before the final pass.

.. list-table::
   :header-rows: 1

   * - command
     - final pass on the home row
     - then
   * - clean
     - entry state shared, ``reloc_dirty`` cleared, a dirty line read from the relocated way into a writeback entry
     - nothing
   * - invalidate
     - entry freed, ``ret_valid`` with the relocated way
     - ``TP_MOVE_TAKE`` on the relocated set, which invalidates the way
   * - clean-and-invalidate
     - entry freed, a dirty line read from the relocated way into a writeback entry, ``ret_valid``
     - the same take

A line counts as dirty when ``reloc_dirty`` is set or a snoop answer was dirty. A take whose ``op.maint`` is not ``MAINT_NONE`` comes from an internal request. It invalidates the way and hands nothing to a slot. Only the tracker of an internal request sends a maintenance code, because every other tracker carries ``MAINT_NONE``. The writeback read of ``TP_MAINT`` uses the result's ``data_set`` as its set, which is the pointer set for a relocated line, and gives way to a waiting write on that sub-bank as a pointer hit does.

A line that a relocation slot holds while it moves is locked by that slot, and the internal request waits on the lock like a core request. Clean leaves the holders in place, and invalidate removes the line with its holders, so neither leaves a return-home or write-back for the relocation unit to do.

LLC-absent entries, quarantine and marked sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An LLC-absent directory entry has holders but no LLC copy. Clean downgrades its exclusive holder and writes a dirty answer straight to memory through a writeback entry, keeping the entry LLC-absent. Invalidate and clean-and-invalidate invalidate every holder and free the entry, and clean-and-invalidate writes a dirty answer to memory. The first ``TP_MAINT`` returns ``absent`` with the snoop and, except for invalidate, allocates the writeback entry (``vic_wb``, ``auto_release`` clear). The snoop data goes to that entry, the tracker releases it once every holder has answered (with ``drop`` when no answer was dirty) and waits for the write response of a dirty answer. The final ``TP_MAINT`` writes the entry and no tag. A clean that finds no exclusive holder needs no snoop and writes nothing to memory, because memory is current for an absent line that no core holds in E or M.

A quarantined tag entry is never matched, so a command by address does not reach it. It is cleared only by invalidate or clean-and-invalidate by set and way, which write nothing to memory because its contents are unknown.

A directory entry that is at home (no pointer, not LLC-absent) but matches no tag of its set has lost its LLC copy with a quarantined tag. Outside a move no other case leaves such an entry, and a line on the move is locked. A command by address serves it as LLC-absent, with one difference: a dirty answer is written to memory for all three commands, invalidate included. The LLC copy that invalidate would discard is already lost, and in a release by set and way (below) the line may belong to another quarantined way of the set, which the command did not name. The first ``TP_MAINT`` returns ``absent`` with the snoop and allocates the writeback entry, and the tracker releases it and waits for the write response as for an absent line. The final ``TP_MAINT`` sets the entry shared for clean, leaving it without a tag, and frees it otherwise. Clean and clean-and-invalidate complete with the error flag when no holder answered dirty, because the lost copy may have been dirty, so memory may be older than the line. A read of the line is still answered with poison while the set holds the quarantined tag (chapter on the tag pipeline).

.. list-table::
   :header-rows: 1

   * - command
     - holders
     - dirty answer
     - entry
     - error flag
   * - clean
     - an exclusive holder receives SnpDowngrade
     - written to memory
     - shared, still without a tag
     - set when no answer was dirty
   * - invalidate
     - every holder receives SnpInvalidate
     - written to memory
     - freed
     - clear
   * - clean-and-invalidate
     - every holder receives SnpInvalidate
     - written to memory
     - freed
     - set when no answer was dirty

The error flag is also set when the write response is SLVERR or DECERR. No error is logged beyond the uncorrectable tag error, which the operation that found it logged.

A command by address in a marked directory set that finds its line private in the LLC but no entry for it snoops every core, with SnpDowngrade for clean and SnpInvalidate otherwise, because the holders are unknown. The marks are cleared by a whole-cache invalidate or clean-and-invalidate as described under Walker jobs.

Commands by set and way
-----------------------

A set/way command names a slice, an LLC set and a way (MAINT_TARGET). The slice's walker reads that tag entry with a ``TP_WALK`` operation. When the entry is valid, the walker issues an internal request for the line, formed from the tag and the set (the home set when the entry is relocated). The request is then served as a command by address on that line, so a line that moved between the read and the request is still found, and the command acts on the line the way held when it was read. The way need not be empty at DONE. A set/way command on an invalid way completes at once. The error flag is that of the request.

Quarantined tag entries
~~~~~~~~~~~~~~~~~~~~~~~

A quarantined entry is never matched, so only a set/way command reaches it. Clean cannot give memory the line's value, so it leaves the entry and completes with the error flag. Invalidate and clean-and-invalidate release the entry in two steps.

1. The walker reads every directory row of the slice with ``TP_WALK`` in pointer mode. A row that holds a relocated entry pointing at the quarantined way returns that line, and the walker runs the command by address on it. Its take invalidates the way and clears the quarantine mark, because the pointer is the authority for what the way holds. On the home row of the way's set, once no pointer is left, the read returns an entry of that set that is at home and matches no tag, and the walker runs the command by address on its line as well. Such a line may be the one the quarantined way held. The command invalidates its holders, writes a dirty answer to memory and frees the entry (section LLC-absent entries, quarantine and marked sets). The walker then reads the same row again, and moves to the next row when none is left.
2. The walker issues ``TP_WALK`` in release mode on the way. It writes the entry invalid with the check bits of the zero entry and clears the mark. Nothing is written to memory, because the contents are unknown.

A pointer read on the home row that finds such an entry locked returns ``RES_REPLAY``, because the line may be on the move, and the walker reads the row again. A locked way, or an entry of the set without a tag that is locked, makes the release return ``RES_REPLAY`` and the walker issues it again. The release is still refused with the error flag, and the entry stays quarantined, if an unlocked entry of the set without a tag is found at that point, which the first step leaves only when a tag of the set became quarantined after its home row was read. Clean-and-invalidate of a quarantined way completes with the error flag even when the release succeeds, because memory may not hold the line's value. Invalidate completes without it unless a write response of its requests failed.

Walker
~~~~~~

Each slice has one walker (``sol_maint_walk``), instantiated by ``sol_maint``. Outside a job the slice keeps a single tracker for internal requests, so the controller and the walker of a slice take turns on one internal-request port. The port is given to one side at a time and kept until that side's request completes. The walker runs one set/way command at a time. While a job runs, the port is the walker's alone. It streams the job's requests, one per cycle at most, and passes the slice's completion count to the job (section Walker jobs).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cmd_valid_i``, ``cmd_op_i``, ``cmd_set_i``, ``cmd_way_i``
     - in
     - set/way command from the controller
   * - ``done_o``, ``err_o``
     - out
     - completion and error flag, one cycle
   * - ``walk_valid_o``, ``walk_o``, ``walk_grant_i``
     - out, out, in
     - ``TP_WALK`` operation to the slice's tag pipeline, dropped after its grant
   * - ``walk_urgent_o``
     - out
     - the operation has waited 32 cycles
   * - ``walk_res_valid_i``, ``walk_res_i``
     - in
     - its result, six cycles after the grant, on the pipeline's result bus
   * - ``req_valid_o``, ``req_o``, ``req_ready_i``
     - out, out, in
     - internal request (operation and line)
   * - ``req_done_i``, ``req_err_i``
     - in
     - completion of that request
   * - ``job_done_i``
     - in
     - requests of the job completed in the cycle, and ``req_err_i`` the OR of their error flags
   * - ``stream_o``
     - out
     - the job owns the port and streams its requests
   * - ``job_start_i``, ``job_i``, ``job_op_i``, ``job_slices_i``
     - in
     - start of a job on this slice, as at ``sol_maint``
   * - ``job_strict_i``
     - in
     - a row that a scan flags sets the job error (clear only for a flush that moves no line of the slice)
   * - ``job_busy_o``, ``job_err_o``
     - out
     - the job is pending or running, and its error flag

``TP_WALK`` names its tag row in ``op.set`` like the move operations, except in pointer and directory mode, where ``op.line`` holds the directory row (and in pointer mode ``op.set`` and ``op.way`` the target). A pointer read takes the upper set bits of its tag row from ``op.set``, so on the home row of ``op.set`` it reads that set's tags. It reads no data, reserves no writeback entry and writes both rows back, so ECC corrections still land. Its result goes to ``walk_res_valid_o`` of the slice and never to the trackers.

.. list-table::
   :header-rows: 1

   * - mode (``op.walk``)
     - rows written
     - result
   * - ``WALK_ENTRY``
     - unchanged
     - ``llc_hit`` when way ``op.way`` is valid and not quarantined, its line in ``vic_line``, ``poison_err`` when it is quarantined
   * - ``WALK_POINTER``
     - unchanged
     - ``llc_hit`` when an entry of the row points at (``op.set``, ``op.way``), its line in ``vic_line``. On the home row of ``op.set``, when no entry points there, ``llc_hit`` and ``absent`` for the lowest entry of ``op.set`` at home that matches no tag, and ``RES_REPLAY`` when such an entry is locked.
   * - ``WALK_RELEASE``
     - the quarantined way invalid and unmarked
     - ``poison_err`` when refused, ``RES_REPLAY`` when the way or an entry of the set without a tag is locked
   * - ``WALK_DIR``
     - unchanged, except in a cache walk, where every quarantined entry is written invalid and unmarked
     - ``llc_hit`` when an entry at or after index ``op.dir_way`` is valid and not quarantined. The lowest such entry is returned in ``dir_way``, its line in ``vic_line`` and its ``llc_absent`` bit in ``absent``. Outside a cache walk, ``poison_err`` when the row holds a quarantined entry, or in the non-inclusive policy when the set is marked.
   * - ``WALK_TAGS``
     - unchanged
     - ``llc_hit`` when a way at or after ``op.way`` holds a line that the directory scan cannot have reached: valid, not quarantined, not relocated, and not private unless the directory set is marked. The lowest such way is returned in ``way`` and its line in ``vic_line``. ``poison_err`` when the row holds a quarantined way, or in a cache walk a valid relocated way.

A cache walk is a ``JOB_CACHE`` with invalidate or clean-and-invalidate in the relocating or classic policy, in a slice whose tag pipeline has not lost a directory entry on the move since reset (chapter on relocation, section Errors during a move). ``sol_quiesce`` reports it on ``job_cache_o`` from the job start to its end, and the tag pipeline combines that with its active policy. ``way_valid`` and ``dir_valid`` stay clear in every walker result, so the write register claims nothing for it. The walker is granted in a cycle in which no move operation and no tracker operation is eligible, under the same row, bank and data spacing rules as any operation. After 32 cycles without a grant it raises ``walk_urgent_o``, which masks the tracker grant until the walker is granted, because the spacing rules can keep it from issuing in any single cycle. A scan read of a job raises ``walk_urgent_o`` from its first cycle, because no core operation runs during a job and the job's reads are at most one in two cycles.

Whole-cache commands
--------------------

A whole-cache command runs at the full quiesce point, so no core request and no relocation runs beside it and no line can move behind the walker (design-review case S5). It is served by the walker job ``JOB_CACHE`` on every active slice, described under Walker jobs below. The command completes when every walker has finished and every write response has returned, and its error flag is the job error.

A job keeps up to 48 internal requests in flight per slice, so a whole-slice clean of dirty lines runs close to the rate at which the trackers and the AXI write channel can take lines (section Walker jobs, Duration).

Walker jobs
-----------

A job is started by ``job_start_i`` on every slice that is active under the count before any change, because the hash changes only after the job. Every walker of the job runs in parallel with the others. Each walker first scans its directory rows and then its tag rows, except in ``JOB_ABSENT``, which scans the directory only. Every line the job acts on gets one internal request by address, so a relocated line is found through its home entry's pointer and an LLC-absent entry is served as the chapter describes for commands by address.

.. list-table::
   :header-rows: 1

   * - job
     - operation
     - directory scan acts on
     - tag scan acts on
   * - ``JOB_CACHE``
     - ``job_op_i``
     - every entry found
     - every line found
   * - ``JOB_FLUSH``
     - clean-and-invalidate
     - entries whose line hashes to another slice under ``job_slices_i``
     - lines that hash to another slice under ``job_slices_i``
   * - ``JOB_ABSENT``
     - clean-and-invalidate
     - LLC-absent entries
     - no tag scan

Scan order
~~~~~~~~~~

The job (``sol_maint_job``) keeps four cursors of row and index, each on a row of its own. A cursor reads its row with ``WALK_DIR`` (or ``WALK_TAGS``) from its index. A result with ``llc_hit`` names the lowest candidate at or after that index. When the job acts on the line, the line goes into a request queue of eight places, and the cursor reads the same row again from the next index without waiting for the request. A result without ``llc_hit``, or a candidate at index 15, moves the cursor to index 0 of the next row that no cursor has taken, and a cursor that finds no such row stops. Each row therefore costs one read per candidate plus one. An entry that stays valid after its request (clean) is not visited twice, because the cursor has moved past it. A scan that returns ``RES_REPLAY`` is read again at the same cursor.

The four cursors share one offer to the tag pipeline. The offer is held until its grant, and the next one is made no earlier than the second cycle after it, so the job reads at most once every two cycles. The lowest cursor that is ready goes first. Results return in grant order, which tells the job the cursor of each result. A cursor offers a read only while the queued lines and the reads on their way are fewer than eight, so every result finds a place in the queue. The head of the queue is offered on the internal-request port while fewer than 48 requests of the job are in flight. The count of requests in flight rises with each request taken and falls by the slice's completion count.

The tag scan of a slice starts only after every request of its directory scan has completed (no cursor active, the queue empty and no request in flight), and the job ends in the same way after the last pass. A line that the directory scan served is therefore seen by the tag scan in its final state. Two requests of a job on lines of one set (or one directory set) meet in the tag pipeline and the trackers exactly as two core requests do. No line enters the slice during a job, because no core request and no relocation runs and a job's take of a relocated line hands nothing to a slot, so the scan sees a fixed set of lines.

A line counts as covered, and the tag scan leaves it, when it is private in an unmarked set. Such a line has a directory entry, so the directory scan served it. A private line of a marked set may have lost its entry, so the tag scan serves it, and the command by address snoops every core for it. A relocated line is held, so it is served through its home entry in the directory scan. The tag scan skips relocated ways because the command by address cannot reach their line from the tag.

Special cases
~~~~~~~~~~~~~

* A locked way or entry does not stop a scan, which only reads. The internal request waits on the lock like a core request.
* A quarantined tag or directory entry is skipped, because its contents are unknown. The scan flags its row with ``poison_err``, and the job error is set. Only set/way commands release a quarantined tag entry. A cache walk releases quarantined directory entries instead of flagging them (section Marked sets).
* In the non-inclusive policy a marked directory set may have lost an LLC-absent entry, which has neither entry nor tag that a scan could find. A directory scan flags such a row, and the job error is set.
* A whole-cache clean of an LLC-absent entry downgrades its exclusive holder and writes a dirty answer to memory, and the entry stays LLC-absent. Invalidate and clean-and-invalidate snoop every holder and free the entry.
* A flush that moves no line of a slice (a remaining slice when the count goes down) ignores the flags of its rows, because its quarantined and lost lines keep their home.
* A retirement walk in progress pauses while the job runs and resumes after it. A start that arrives during a retirement step is taken when the step completes. A request that the step handed to a relocation slot may still move its line, but the line is held, so the job reaches it through its home entry.
* A set/way command or a command by address never runs beside a job.

The job error is the OR, over the walkers of the job, of the error flags of the job's requests and of every flagged row met by a walker whose ``job_strict_i`` is set. It is valid in the cycle in which ``job_busy_o`` falls, and it is cleared by the next start. It is the error flag of a whole-cache command, and a flush whose job error is set must not be loaded (design-review rows J1 and J2).

Marked sets
~~~~~~~~~~~

A cache walk also clears the marks of the directory sets (chapter on the tag pipeline, section Errors), because an invalidation that reaches every line reaches every holder of a line whose entry was lost.

1. Each ``WALK_DIR`` of the job writes the quarantined entries of its row invalid with the check bits of the zero entry and does not flag them. The set stays marked through its record until the job ends, so the tag scan still serves its private lines with a snoop of every core.
2. Each ``WALK_TAGS`` of the job flags a row that holds a valid relocated way. Every pointer was served by the directory scan, so such a line lost its pointer with its home entry and nobody reached its holders.
3. When the job ends with its error clear, ``sol_quiesce`` raises ``marks_clear_o`` for one cycle, and every directory clears its records and its whole-slice mark, except those that are fresh.

A record taken while the cache walk runs is fresh, and so is a record whose set is marked again during the job and a whole-slice mark that absorbs a new mark during the job. Fresh marks survive the clear, because the job may already have passed the lines they protect. A directory row whose entry becomes quarantined after the directory scan has read it keeps that entry, so the row stays marked through its own contents whatever happens to its record. A job that ends with its error set clears nothing. A whole-cache clean never clears marks, because it leaves the holders in place. In the non-inclusive policy nothing is cleared and nothing is released, because a held line whose LLC-absent entry was lost has neither a tag nor an entry that a scan could find. The same holds in every policy for a slice whose relocation slot dropped a line after its pointer operation found the entry lost. Its directory scans then flag the row of each quarantined entry, so every whole-cache command ends with the job error, and no marks of any slice are cleared until reset.

Relocated lines of a marked set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A relocated line whose home entry was quarantined has lost its pointer, and the tag scan of a job skips relocated ways. These rules apply to the walk that restores such pointers (design-review case S3), which is not built in this release.

* The walk reads the tag rows for valid relocated ways whose home directory set is marked and gives each one a pointer again in a free entry of its home row, with ``reloc_dirty`` set because its state is unknown and every core listed as a holder.
* A relocated line whose home row already holds a tag or an entry for the line is not given a pointer. When the home copy was placed by a WriteBack kept after a snoop of its sender, the relocated copy is older and is invalidated without a write to memory. In every other case the line is left quarantined in place and the walk reports an error, because a read may have filled the home set from memory before the walk (design-review row H4).
* Misses in a marked set of the relocating and classic policies should not be served from memory before the walk has run there. Until the walk is built they are, which the chapter on known issues lists.

Duration
~~~~~~~~

Let T = 2M + S + 128 be the bound of one internal request, N_r the scan reads of a job on a slice (one per row plus one per candidate found) and N_q its requests. A job on a slice ends within

J = 15 N_r + (ceil(N_q / 16) + 3) T

cycles of its start. The bound follows in three steps.

1. A scan read of a job is urgent, so it is granted within 5 cycles of its offer (row spacing of 2 cycles and bank spacing of 5). The next offer follows no earlier than the second cycle after the grant, the result is back 6 cycles after the grant, and its cursor is ready in the cycle after. While no cursor is held back by the queue, each read therefore takes at most 6 cycles of the offer and at most 8 more in which every active cursor waits for a result. The term 15 N_r counts every read as if it were on one cursor, so it holds for any spread of lines over rows.
2. The queue holds back a cursor only while four or more lines are queued. The queue drains one line per cycle while fewer than 48 requests are in flight, and a line joins it at most every two cycles, so this happens only while 48 requests are in flight and in the four cycles after. A request that reads a dirty line or snoops an LLC-absent entry holds one of the 16 writeback entries, and each entry is held for at most T, so every window of T in which the queue is full completes at least 16 requests. The time the queue holds the scan back is at most (ceil(N_q / 16) + 1) T.
3. The barrier between the passes and the end of the job each wait at most T for the last requests.

The slices run their walkers in parallel, so a job takes J of its fullest slice. At full size with every line dirty and no holders, N_r = 2,048 + 4,096 + 65,536 = 71,680 and N_q = 65,536, so J = 1,075,200 + 4,099 T cycles.

The rate expected in practice is set by the trackers. A clean of a dirty line without holders holds its tracker for about 120 cycles at an 86-cycle memory (allocation, one ``TP_MAINT``, the data read, the AXI write and its response), so 48 trackers carry about 0.4 lines per cycle. The data array reads a line at most every two cycles and the W channel takes two beats per line, so the AXI write bandwidth is 0.5 lines per cycle, and the job's scan reads at most one line every two cycles. The design target is 0.35 lines per cycle per slice for a whole-slice clean of dirty lines without holders, measured in steady state, from the first completion of the job to its last request taken (design-review row K2).

.. list-table::
   :header-rows: 1

   * - job and contents of a slice at full size
     - requests
     - cycles (estimate)
     - time at 575 MHz
   * - ``JOB_CACHE`` clean or clean-and-invalidate, every way valid and dirty, no holders
     - 65,536
     - about 190,000
     - about 0.33 ms
   * - ``JOB_FLUSH`` of a slice going offline
     - as ``JOB_CACHE``
     - as ``JOB_CACHE``
     - as ``JOB_CACHE``
   * - ``JOB_FLUSH`` from 4 to 8 slices, every way valid and dirty
     - 32,768
     - about 160,000, set by the scan of every line at a little under one read every two cycles
     - about 0.28 ms

These durations are estimates from the target rate and the scan rate. The measured figures of the reduced build are given below.

.. list-table::
   :header-rows: 1

   * - test (reduced build, 86-cycle memory)
     - contents of each slice
     - job cycles of the fullest slice, and J
     - steady rate per slice
   * - ``whole_clean_rate`` (``make test``), whole-cache clean
     - 256 dirty lines without holders
     - 732 on every slice, J = 35,132
     - 0.433 on every slice
   * - ``k1_absent_bound`` (``make test``), whole-cache clean-and-invalidate in the non-inclusive policy
     - 48 LLC-absent entries and 16 lines held in M, snoop answers 200 cycles late (slice 0)
     - 1,073 on slice 0, J = 16,184
     - not measured

Reconfiguration
---------------

Pipeline quiesce
~~~~~~~~~~~~~~~~

The replacement policy, the 16 partition way masks, the retired ways and the inclusion policy are loaded at the pipeline quiesce point (chapter on registers, section Configuration and commit). Operations already past their decision finish under the old settings. Repartitioning needs nothing more, because lines stay where they are and leave by replacement. A policy switch needs no clearing of the replacement state, because every value of it is legal under both policies.

Background walks
~~~~~~~~~~~~~~~~

The retirement walk follows a commit and runs under traffic. STATUS.RETIRE_BUSY reports it busy until it completes. The walk that leaves the non-inclusive policy does not run under traffic. It runs before the load at the full quiesce point (section Full quiesce and slice count change).

Way retirement
^^^^^^^^^^^^^^

A commit that adds ways to the active retired mask starts the walk on every walker, one cycle after the load. A commit that adds none leaves a running walk alone, because an evacuated line cannot return to a retired way. A commit that adds ways while a walk runs starts it again from set 0 with the new mask. Each walker visits its sets in order and, in each set, the retired ways from the lowest. For each way it issues ``TP_WALK`` in entry mode. A valid line is evacuated by an internal request on its line, and the walker then reads the same way again. It moves on when the way reads invalid or quarantined, so a line that was locked, or that moved into the way, when the walker passed is taken on the next read (design-review row R13).

The evacuation is a clean-and-invalidate by address with ``evacuate`` set in ``maint_req_t`` and ``tp_op_t``. It is served by address, so a line that moved after the read is found through its home set and pointer. It acts only while the line is in a retired way (at home or at its pointer) and otherwise completes without change.

.. list-table::
   :header-rows: 1

   * - line
     - relocating policy
     - classic and non-inclusive policies
   * - without holders
     - invalidated, written back when dirty
     - the same
   * - held, at home
     - handed to a relocation slot in the decision, like a relocating miss's victim, with its entry kept and claimed. The line is not sent on the line compare, because it is the tracker's own line (row W8). No free slot that may relocate: ``RES_REPLAY``.
     - back-invalidated (SnpInvalidate to every holder), written back when dirty
   * - held, relocated into a retired way
     - the home pass clears the pointer and ``reloc_dirty`` and returns ``ret_valid`` with ``stale`` set. The tracker's take then hands the line at the pointer to a slot that may relocate, with entry e and the dirty bit. The slot places it and writes a new pointer.
     - back-invalidated, the take invalidates the way
   * - held, entry lost in a marked set
     - back-invalidated to every core (row W4)
     - the same

A take of an internal request without ``evacuate`` (or whose home pass returned ``ret_valid`` without ``stale``) invalidates the way and hands nothing to a slot. An evacuation counts no inclusion victim. One that moves a held line to another set through a slot ends with a pointer operation and counts as a relocation. A line found again right after its own evacuation cannot be reached by address (its home entry is quarantined), and the walker leaves it and moves on rather than stop. Quarantined ways are skipped as well. Both cases can leave a line in a retired way when the walk completes.

A retired mask can leave a partition, in some set, only ways that hold relocated lines. The walk does nothing for it, because the partition's misses there move such a line out (chapter on relocation, section Move-on sequence).

Share of the issue slots
^^^^^^^^^^^^^^^^^^^^^^^^

Each walker keeps a budget. It gains one slot per cycle up to 16 and pays 4 for every slot the walk may cause, which ``sol_tagpipe`` reports on ``walk_spend_o``: a granted ``TP_WALK``, ``TP_MAINT`` or take of an internal request, every granted move operation, and every writeback entry allocated by ``TP_MAINT`` (design-review row R16). Moves of core relocations during the walk are charged too, which errs on the safe side. The walker starts a read or an evacuation only while the budget is not negative. Over any window the walk therefore holds at most a quarter of the issue slots, plus 4 from the stored budget and the slots of the one request in flight with its replays. A set/way command is not charged and takes the next turn after the walk's current step, after which the walk resumes where it stopped. The target is that a slice keeps at least 60% of its throughput during the walk (row R17).

Full quiesce and slice count change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change of the active slice count commits at the full quiesce point.

1. The ingress stops accepting requests at the core ports. Requests already in its queues are sent on, and write data and snoop answers keep flowing.
2. Every tracker, relocation slot and snoop completes, so every slice is empty of transactions.
3. The slices that lose lines are flushed. Going down, the slices going offline are flushed whole. Going up, each remaining slice flushes the lines whose home changes. A flush walks the directory rows, back-invalidating every holder and every LLC-absent entry, and then the tag rows, writing back every dirty line and invalidating it.
4. Every write table has received all its write responses. This matters because the new home slice reads memory through another AXI master, which is not ordered against the old one (design-review case R6).
5. The hash changes, the active copies are loaded, and the ports accept requests again.

The same sequence, with another walker job in step 3, serves a commit that leaves the non-inclusive policy and the commands of the whole cache. The full quiesce is run by ``sol_quiesce`` beside the register block. The register block asks for it, and loads the active copies in the pipeline quiesce that follows it.

.. list-table::
   :header-rows: 1

   * - port
     - unit
     - meaning
   * - ``hold_i``, ``idle_o``
     - ``sol_ingress``
     - the core ports accept no request while ``hold_i`` is set. ``idle_o`` is set while no request is queued in the ingress and no write data or snoop answer waits for its slice.
   * - ``empty_o``
     - ``sol_slice``
     - every tracker, relocation slot and snoop is free, the writeback buffer is empty and the write table has received every write response
   * - ``marked_o``
     - ``sol_slice``
     - a directory set of the slice is marked (chapter on the tag pipeline), or the whole slice is
   * - ``job_start_i``, ``job_i``, ``job_op_i``, ``job_slices_i``
     - ``sol_maint``
     - a one-cycle start of a walker job on every slice that takes part, its kind (``walk_job_e``), the command of a whole-cache job and the slice count after a change
   * - ``job_busy_o``
     - ``sol_maint``
     - set from the cycle after the start until every walker has finished its job and every internal request it issued has completed
   * - ``job_err_o``
     - ``sol_maint``
     - the job error (section Walker jobs), valid in the cycle in which ``job_busy_o`` falls

.. list-table::
   :header-rows: 1

   * - job
     - slices
     - lines it acts on
   * - ``JOB_CACHE``
     - every active slice
     - every valid directory entry (LLC-absent entries included) and then every valid tag entry, with the command's operation
   * - ``JOB_FLUSH``
     - every slice active before the change
     - every line whose slice under the new count (``slice_hash``) is not the walker's own, clean-and-invalidated
   * - ``JOB_ABSENT``
     - every active slice
     - every LLC-absent directory entry, clean-and-invalidated, so its holders are snooped and a dirty answer goes to memory

Sequencer
^^^^^^^^^

``sol_quiesce`` takes a level request and a set of jobs (``quiesce_jobs_t``) from the register block and answers with a level ready. The request and the jobs stay stable until the register block withdraws the request.

.. list-table::
   :header-rows: 1

   * - state
     - hold
     - leaves when
   * - ``QUIESCE_IDLE``
     - clear
     - the request rises, to ``QUIESCE_DRAIN``
   * - ``QUIESCE_DRAIN``
     - set
     - the ingress is idle, every slice is empty and no internal request waits at a slice, to ``QUIESCE_START``
   * - ``QUIESCE_START``
     - set
     - after one cycle, in which ``job_start_i`` of the next job is raised, to ``QUIESCE_WALK``
   * - ``QUIESCE_WALK``
     - set
     - ``job_busy_o`` has been seen set and is clear, to ``QUIESCE_START`` when a job is left, else to ``QUIESCE_SETTLE``
   * - ``QUIESCE_SETTLE``
     - set
     - every slice is empty and no internal request waits, to ``QUIESCE_READY``
   * - ``QUIESCE_READY``
     - set
     - the request falls, to ``QUIESCE_IDLE``

The hold is the state register, so it is set from the cycle after the request rises until the cycle after the request falls. The idle and empty reports and the internal request valids are registered, and every one of them shows the same earlier cycle. The sequencer ignores them in the first cycle of ``QUIESCE_DRAIN`` and ``QUIESCE_SETTLE``, because that earlier cycle may still have accepted a core request or handed an internal request to a tracker. ``QUIESCE_SETTLE`` waits for the write responses of the job, because the internal tracker frees only after them and the writeback buffer and the write table are part of ``empty_o``.

JOB_ABSENT runs ahead of JOB_FLUSH when a commit asks for both. A walker job runs on the slices the job table gives, and the drain and the settle wait on all eight slices, because a slice outside the job is empty anyway. A retirement walk is not waited for. The walker pauses it while a job runs, and an evacuation already on its way is covered by the drain, because its internal request waits at a slice or holds the tracker.

Commit and command side
^^^^^^^^^^^^^^^^^^^^^^^

A commit needs the full quiesce when the shadow CFG.SLICES differs from ACTIVE_CFG.SLICES (JOB_FLUSH with the shadow count) or when the active policy is non-inclusive and the shadow one is not (JOB_ABSENT). The choice is made when COMMIT is written and kept until the load. The register block then raises the request once no maintenance command runs, and raises its pipeline quiesce (``quiesce_o``) only when the sequencer is ready, because the walkers need the tag pipelines while a job runs. The pipeline quiesce and the load then run as for any commit, and the request is withdrawn in the cycle after the load, so the core ports accept requests again one cycle after the slices see the new values. A shadow write during the commit that needs a job that did not run (another slice count, or leaving the non-inclusive policy without JOB_ABSENT) refuses the load, and so does an error of JOB_FLUSH. The sequencer gathers the errors of the jobs it ran and keeps them until it returns to ``QUIESCE_IDLE``. Every other commit runs only the pipeline quiesce.

A whole-cache command raises the request with JOB_CACHE and the command's operation once initialization has ended, and MAINT_STATUS.BUSY is set as for the other commands. When the sequencer is ready, BUSY is cleared, DONE and IRQ_STATUS.MAINT_DONE are set and the request is withdrawn, so the hold ends one cycle later. ERROR is set when the job reported an error or a slice reported AXI_WRITE while the command ran. No other traffic runs at that point, so every such report belongs to the command's own writes. A COMMIT written while a whole-cache command runs sets COMMIT_BUSY and waits until the command has completed.

Only two units read the slice count, and both read the active copy. The ingress hashes each request when it is accepted and keeps the slice with a queued eviction and with a WriteBack record, and the maintenance controller hashes the line of a command by address when the command starts. At the load the ingress is idle and no command runs, so no value hashed with the old count survives it. The tag pipelines, the directory and the relocation unit index by the line's low bits, which do not depend on the count.

A request that reaches a core port while the hold is set is not accepted, and the core keeps it presented. Requests accepted before the hold are served under the old slice count before the drain ends. Snoops of the walkers reach the cores and their answers are accepted as usual. A request accepted after the hold ends is hashed with the new count.

Completion bounds
-----------------

The interface specification states the bound B of a transaction in normal operation (section Completion bound). Maintenance and reconfiguration lengthen it as the interface specification lists there. A command by address itself completes within 2B of the write of MAINT_CMD, because it can wait for one walker request on its slice's internal-request port before its own. A set/way command takes one ``TP_WALK`` and at most one internal request, so it completes within 2B plus 40 cycles. On a quarantined way it adds one ``TP_WALK`` per directory row of the slice, at most 33 cycles each, and one internal request and one more ``TP_WALK`` of the row per pointer found. Each of the k entries of the set without a tag (at most 16) adds 33 + T cycles, where T is the bound of one internal request (section Walker jobs, Duration), and the pointer reads that replay while such an entry is locked, for at most one lock holder per entry. A lock holder is a directory victim's tracker or a relocation slot, each bounded by T.

A full quiesce lasts at most B for the transactions in the cache to drain, F for its jobs, 2M for the last write responses and 64 cycles for the pipeline quiesce and the load. F is the bound J of one job on the fullest slice (section Walker jobs, Duration), and the sum of the two jobs' bounds for a commit that leaves the non-inclusive policy and changes the slice count.

Reset
-----

A reset in mid-command discards the command, set/way commands included, with the rest of the cache. It also ends a retirement walk, and ACTIVE_RETIRE returns to its reset value, so no walk resumes. MAINT_STATUS reads not busy and not done after reset, STATUS.RETIRE_BUSY is clear, and IRQ_STATUS.MAINT_DONE is clear. A write of the command that the AXI master had already sent may still reach memory, which is reset at the same time as the block. A command written before initialization has ended starts after it.

A reset during a full quiesce returns ``sol_quiesce`` to ``QUIESCE_IDLE``, which releases the hold, and ends the walkers' job. The active copies return to their reset values, so the cache restarts with eight slices and the reset policy, whatever job was running, and neither the commit nor a whole-cache command resumes. Lines that a flush had not reached yet are lost with the rest of the cache.

Unit tests
----------

The sequencer and the maintenance controller with its walkers have self-checking Verilator testbenches of their own (``dv/unit/quiesce`` and ``dv/unit/maint``), run by ``make test`` on seeds 1 and 2. Each ends with ``N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - what is checked
   * - ``tb_quiesce``
     - package sizes
     - 400 requests with random job sets (none, JOB_ABSENT, JOB_FLUSH, both, or JOB_CACHE with its operation), ingress and slice reports that stay busy for a random time after each phase starts, random internal requests, walkers that rise in the cycle after each start, stay busy for 1 to 24 cycles and report an error in 30% of jobs, a request withdrawn 0 to 5 cycles after ready, and resets in mid-sequence. A reference model of the state table above predicts the hold, ready, error and job start of every cycle and the job, operation and slice count at each start. The testbench also checks that each requested job starts exactly once, JOB_ABSENT ahead of JOB_FLUSH, and that the error at ready is the OR of the job errors.
   * - ``tb_maint``
     - reduced (``SOL_LLC_SET_BITS`` = 4)
     - ``sol_maint`` with its eight walkers against a tag model of every slice and a model of each slice's internal-request port. 600 commands alternate at random between commands by address under a random slice count and set/way commands, some on quarantined ways with relocated lines pointing at them and a release that is refused in 30% of cases. The tag pipeline model grants at random (always once ``walk_urgent_o`` is set), answers six cycles after the grant and replays 10% of operations, and the port model takes requests with random ready and completes them after 0 to 12 cycles, with an error in 25% of those that write memory. Every granted walker operation and every request is checked against the step the command has reached under the rules above (home slice, operation, line, mode, set, way and row), ``done_o`` must come exactly once per command within four cycles of its last step with the expected error flag, and nothing may be issued without a command. Three retirement walks run between the commands, each over a random retired mask, and must evacuate every line of the retired ways of every slice before ``retire_busy_o`` falls. Resets are applied in mid-command. Twelve walker jobs of random kind, operation and slice counts run between the commands on rows that hold LLC-absent, quarantined, relocated and private entries. During a job the port model holds every request it takes for 0 to 60 cycles, and for 100 to 400 cycles in every third job, reports the completions of a cycle as a count and fails 3% of them. Every scan operation must come from an active slice with the job's operation, no directory scan may follow the first tag scan of a slice and that first tag scan must find no request or read of the job in flight, every request must name a line that the job acts on under the job table above, in its own slice and only once, no more than 48 requests may be in flight on a slice, ``lend_o`` must be set exactly for the slices of a running job, and when ``job_busy_o`` falls every such line must have been served and ``job_err_o`` must equal the OR of the request errors and of the flagged rows of the strict walkers. The run must reach 48 requests in flight on a slice and more than one scan read in flight.
