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
   * - commands by slice, set and way, and of the whole cache
     - specified below, not built. Their command encodings complete with PSLVERR.
   * - inclusion and replacement policy switch, repartition, retirement mask
     - the pipeline quiesce is built. A switch to the non-inclusive policy is refused.
   * - way retirement walk and the walk that leaves the non-inclusive policy
     - specified below, not built
   * - full quiesce and change of the active slice count
     - specified below, not built. A commit that changes the slice count is refused.

LLC-absent entries do not exist in this release, because the non-inclusive policy is not built. The rules for them below are part of the design that the controller and the tracker must follow once that policy is built. Commands by address follow the directory pointer of a relocated line as described below.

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

Each slice offers 47 of its 48 trackers to the ingress as credits and keeps one for internal requests, so an internal request makes progress under full load and in an idle slice, where the ingress holds every credit and no tracker frees. While it waits, the slice returns no credits. It enters the allocation stage in the first cycle in which no core request arrives, which happens at the latest once the ingress has used the credits it holds. It then runs the line compare like a core request, and its tracker is not returned as a credit when it frees.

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

An LLC-absent directory entry has holders but no LLC copy. Clean downgrades its exclusive holder and writes a dirty answer straight to memory through a writeback entry, keeping the entry LLC-absent. Invalidate and clean-and-invalidate invalidate every holder and free the entry, and clean-and-invalidate writes a dirty answer to memory.

A quarantined tag entry is never matched, so a command by address does not reach it. It is cleared only by invalidate or clean-and-invalidate by set and way, which write nothing to memory because its contents are unknown. A command by address in a marked directory set that finds its line private in the LLC but no entry for it snoops every core, with SnpDowngrade for clean and SnpInvalidate otherwise, because the holders are unknown. A whole-cache clean-and-invalidate clears every mark of the slices it covers.

Commands by set and way, and of the whole cache
-----------------------------------------------

A set/way command names a slice, an LLC set and a way. The slice's walker reads that tag entry and, when it is valid, issues an internal request with the address formed from its tag and set (the home set when the entry is relocated). The request is then served as a command by address on that line, so a line that moved between the read and the request is still found. A set/way command on an invalid way completes at once.

A whole-cache command runs at the full quiesce point, so no core request and no relocation runs beside it and no line can move behind the walker (design-review case S5). Each walker first reads every directory row and issues an internal request for every valid entry, LLC-absent entries included, and then reads every tag row and issues one for every valid line not yet covered. Walkers keep up to 16 internal requests in flight per slice. The command completes when every walker has finished and every write response has returned.

Reconfiguration
---------------

Pipeline quiesce
~~~~~~~~~~~~~~~~

The replacement policy, the 16 partition way masks, the retired ways and the inclusion policy are loaded at the pipeline quiesce point (chapter on registers, section Configuration and commit). Operations already past their decision finish under the old settings. Repartitioning needs nothing more, because lines stay where they are and leave by replacement. A policy switch needs no clearing of the replacement state, because every value of it is legal under both policies.

Background walks
~~~~~~~~~~~~~~~~

Two walks follow a commit and run under traffic. STATUS reports them busy until they complete.

* Way retirement. The walker visits every set and, for every line in a newly retired way, issues an internal request that evacuates it: a line without holders is evicted (written back when dirty), and a line with holders is relocated (relocating policy), back-invalidated (classic) or evicted with its entry made LLC-absent (non-inclusive). A way that was locked when the walker passed is visited again, so no line is left in a retired way when the walk reports completion.
* Leaving the non-inclusive policy. The walker visits every directory row and back-invalidates the holders of every LLC-absent entry, writing dirty answers to memory.

A walk takes at most a quarter of the tag pipeline's issue slots, counting every operation, writeback entry and move it causes, so a slice keeps at least 60% of its steady throughput.

Full quiesce and slice count change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change of the active slice count commits at the full quiesce point.

1. The ingress stops accepting requests at the core ports. Requests already in its queues are sent on, and write data and snoop answers keep flowing.
2. Every tracker, relocation slot and snoop completes, so every slice is empty of transactions.
3. The slices that lose lines are flushed. Going down, the slices going offline are flushed whole. Going up, each remaining slice flushes the lines whose home changes. A flush walks the directory rows, back-invalidating every holder and every LLC-absent entry, and then the tag rows, writing back every dirty line and invalidating it.
4. Every write table has received all its write responses. This matters because the new home slice reads memory through another AXI master, which is not ordered against the old one (design-review case R6).
5. The hash changes, the active copies are loaded, and the ports accept requests again.

Completion bounds
-----------------

The interface specification states the bound B of a transaction in normal operation (section Completion bound). Maintenance and reconfiguration lengthen it as the interface specification lists there. A command by address itself completes within the same bound B as a core request, counted from the write of MAINT_CMD.

Reset
-----

A reset in mid-command discards the command with the rest of the cache. STATUS reads not busy and not done after reset, and IRQ_STATUS.MAINT_DONE is clear. A write of the command that the AXI master had already sent may still reach memory, which is reset at the same time as the block. A command written before initialization has ended starts after it.
