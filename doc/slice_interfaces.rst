Slice interfaces
================

This chapter fixes the signals that pass between the ingress, the slice units and the register block. Types are those of ``sol_pkg``. Every signal is synchronous to ``clk_i``. Every valid without a ready is a one-cycle pulse that the receiver must take.

Ingress and slice
-----------------

Requests
~~~~~~~~

A slice has one credit per tracker that it offers to core requests, in two kinds. General credits (``credit_o``) stand for the general trackers and eviction credits (``evict_credit_o``) for the eviction trackers, which take only Evict and WriteBack. Credits start at zero after reset. The tracker unit returns at most one credit of each kind per cycle, after initialization and whenever a tracker is freed and no internal request waits for it. A tracker is freed in the cycle of its delivery report, and its credit leaves ``credit_o`` from a register one cycle later at the earliest. An Evict or WriteBack frees its tracker without a delivery report, and its credit is returned at the free or, when many acknowledgements are queued in the slice, once its acknowledgement is sent. The ingress sends a request (``req_valid_i``, ``slc_req_t``) only against a credit, and sets ``evict_credit`` in the request when it spent an eviction credit, so the slice never refuses one. A request is allocated to a tracker in the cycle after it arrives.

Write data
~~~~~~~~~~

``wdata_valid_i`` carries one beat a cycle, either WriteBack data (``WDATA_WRITEBACK``) or snoop data (``WDATA_SNOOP``). The slice always takes it. The ingress forwards a WriteBack request before any of its beats, and the beats of one core arrive in the order of that core's WriteBack requests to the slice. WriteBack beats are matched to the oldest WriteBack tracker of that core that still lacks data. Snoop beats name their tracker. The two beats of one line need not be back to back here.

Snoop responses
~~~~~~~~~~~~~~~

``snprsp_valid_i`` carries one response a cycle (core, tracker, held, dirty). A dirty response is followed by two snoop data beats on ``wdata_i``. Responses are never refused.

Return channels
~~~~~~~~~~~~~~~

The rdata, rsp and snp channels use the same offer and grant scheme.

1. In every cycle the slice drives ``*_offer_o``, the set of cores for which it has a response (or snoop) ready to send. The offer comes from registers.
2. The ingress matches slices to cores in the same cycle and registers the result. In the next cycle it drives ``*_grant_i`` (valid and core) to the slice.
3. In the cycle in which ``*_grant_i`` is valid, the slice drives ``*_valid_o`` and the message for that core. For rdata this is beat 0, and beat 1 follows in the next cycle. The ingress never grants rdata to a slice in the cycle after it granted it rdata, so both beats go back to back.
4. The slice removes the sent item from its offer from the next cycle on. In the grant cycle it masks the granted core out of its offer combinationally, so the ingress never grants an item twice.

The ingress grants a core only when that core's output queue has room for the whole message, so a slice never waits for a core. A slice may answer a grant with ``*_valid_o`` low only if the offered item was withdrawn (this does not happen in normal operation). The ingress then drops the reservation.

Delivery
~~~~~~~~

``deliver_i`` has one bit per tracker. The ingress sets the bit for one cycle, in the cycle after the core accepts the last beat of a data response or a dataless response that the tracker sent (``slc_rdata_t.tracker``, ``slc_rsp_t.tracker``). Several bits can be set in one cycle. An Evict or WriteBack acknowledgement carries tracker index 60, which names no tracker, and no bit is set for it.

Maintenance requests
~~~~~~~~~~~~~~~~~~~~

``sol_maint`` sends a command by address (``maint_i``: operation and line) to the home slice with ``maint_valid_i`` and holds it until ``maint_ready_o``. The slice reports completions one cycle after the trackers free, as a count on ``maint_count_o`` with ``maint_done_o`` set when it is not zero and ``maint_err_o`` the OR of their error flags. At most one command is in the slices at a time. A walker job on the slice sets ``maint_lend_i`` and may then have up to 48 requests in the slice (chapter on maintenance, section Walker jobs).

Tracker and tag pipeline
------------------------

Issue
~~~~~

Each tracker that has an operation ready drives ``op_valid_o[t]`` and ``op_o[t]`` from registers. The tag pipeline grants at most one per cycle (``op_grant_i``, one-hot), oldest tracker first among those whose set is allowed. The tracker drops ``op_valid_o[t]`` in the cycle after the grant. Operations that share an LLC tag row or a directory row issue at least three cycles apart, and an operation is never issued to a bank whose write lands in the cycle of its read.

Stages
~~~~~~

Results carry their source (``src``) and index, and the tracker unit takes only those with ``SRC_TRACKER``. An operation granted in cycle u reads its tag row and directory row at the clock edge that ends cycle u+1. Compare and ECC run in u+3 and the decision in u+4. In u+5 the lines of the chosen LLC victim and directory victim are compared with every tracker's line and secondary line (``cam_*``), and on a match the operation is cancelled. Otherwise its rows are written at the edge that ends u+6. The result (``res_valid_o``, ``tp_res_t``) is registered at the end of u+5 and seen by the tracker in u+6.

An operation that reaches u+5 on the same row as an older one compares against that older one's final row. Rows are forwarded from the write register (older operation granted in u-3) and from a one-cycle-old copy of it (granted in u-4). A cancelled operation forwards nothing.

Location records
~~~~~~~~~~~~~~~~

``loc_o[t]`` names the LLC way and the directory entry that tracker t holds. A tracker loads its record from the result (``data_set``, ``way``/``way_valid``, ``dir_way``/``dir_valid``) in the cycle it sees the result and clears it when it frees. The record names the entry's directory set (``loc_rec_t.dir_set``), which is that of the tracker's line, or of its secondary line while it moves a relocated line out. ``data_set`` is the set of the way, which differs from the line's set for a relocated line. A directory victim's entry is held through ``dir_way`` until its release operation completes. The tag pipeline never chooses a held way or entry as a victim. Because a record becomes visible only in u+6, the decision of a later operation on the same row also excludes the ways and entries claimed by older operations still in the pipeline.

Line compare
~~~~~~~~~~~~

``cam_valid_o`` with ``cam_line_o[i]`` and ``cam_line_valid_o[i]`` asks whether any tracker (including one being allocated in the same cycle, and including waiting trackers) has that line as its line or secondary line. ``cam_hit_o`` answers in the same cycle.

Operations
~~~~~~~~~~

Every operation reads the LLC row of its line's set and the directory row of that set. The directory state written at the decision is the final state of the request. Snoops, fills and data moves follow under the line lock.

.. list-table::
   :header-rows: 1

   * - operation
     - found
     - rows written at the decision
     - result to the tracker
   * - TP_READ, ReadShared
     - hit, no entry
     - entry allocated (exclusive, requester), LLC private set
     - grant E, data read
   * - TP_READ, ReadShared
     - hit, sharers only
     - requester added
     - grant S, data read
   * - TP_READ, ReadShared
     - hit, another core exclusive
     - shared, sharers owner and requester, LLC dirty set
     - grant S, data read, SnpDowngrade to the owner
   * - TP_READ, ReadUnique
     - hit
     - exclusive, requester only, LLC dirty set if another core was exclusive
     - grant E, data read, SnpInvalidate to every other holder
   * - TP_READ, Upgrade
     - requester is a sharer
     - exclusive, requester only
     - grant E dataless, SnpInvalidate to the other sharers
   * - TP_READ, Upgrade
     - requester is not a sharer
     - as ReadUnique
     - as ReadUnique (grant E with data)
   * - TP_READ
     - miss
     - victim way gets the new tag (valid, clean, private, partition), entry allocated
     - grant E, fill, victim fields
   * - TP_EVICT
     - requester holds the line
     - requester removed, entry freed and LLC private cleared when it was the last
     - acknowledgement
   * - TP_EVICT
     - requester holds nothing
     - none
     - acknowledgement, stale
   * - TP_WRITEBACK
     - requester is the exclusive owner
     - entry freed, LLC dirty set, LLC private cleared
     - acknowledgement, way for the data write
   * - TP_WRITEBACK
     - requester is not the owner
     - none
     - acknowledgement, stale (data discarded)
   * - TP_WRITEBACK
     - owner of an LLC-absent line, or the kept second pass in a marked set, with no way to take and no way outside the retired ones locked
     - requester removed (entry freed when it was the last holder), no tag
     - acknowledgement, ``mem_write`` and the entry in ``vic_wb``, no way
   * - TP_DIR_RELEASE
     - directory victim after its snoops
     - entry freed, LLC private cleared, LLC dirty set when ``op.dirty``
     - way for the data write when ``op.dirty``
   * - TP_READ
     - miss, every allowed way relocated
     - none
     - ``RES_MOVE_ON``, the relocated line and its way
   * - TP_DIR_RELEASE, ``op.move_on``
     - entry of the relocated line, pointing at (``op.set``, ``op.way``)
     - relocating: pointer and ``reloc_dirty`` cleared. Classic: none. Non-inclusive: entry made LLC-absent
     - relocating: ``ret_valid``, ``stale``, the way, the dirty bit and the entry. Classic: ``snp_targets`` and the entry. Non-inclusive: ``ret_valid``, the way, the dirty bit and the entry
   * - TP_UNDO
     - read miss whose fill returned an AXI error
     - the way it allocated invalidated, the requester removed and the entry freed if the miss created it
     - done
   * - TP_MAINT, first pass
     - holders that the command must snoop (``op.maint``)
     - none
     - ``snp_targets`` and ``snp_op``, the way and the directory entry
   * - TP_MAINT, final pass (``op.snooped``, or no holder to snoop)
     - the line
     - clean: entry shared, LLC dirty cleared. Otherwise entry freed and LLC way invalidated
     - ``mem_write`` when the line (LLC dirty or ``op.dirty``) was read into a writeback entry with ``auto_release``, except for invalidate

``mem_write`` thus has two meanings. After ``TP_MAINT`` the pipeline has read the line into an entry that writes itself out, and the tracker waits for the write response. After ``TP_WRITEBACK`` the pipeline has allocated an entry without a read (``auto_release`` clear), and the tracker writes its line buffer into it and releases it.

Victims of a miss (classic policy). The way is chosen among ways that are not held, not retired, not quarantined, not relocated and in the requester's partition mask: an invalid way first, otherwise the replacement policy's choice. A relocated way is never chosen, and when no other way is left the miss moves a relocated line on. The relocating policy with its hand-over of a held victim to a slot, and the move-on, are described in the relocation chapter.

* A clean way without holders is dropped.
* A dirty way without holders is read into a writeback entry that the pipeline allocates (``wb_alloc_o.auto_release`` set), and ``sol_mem`` writes it out once both beats are in.
* A way with holders is an inclusion victim. Its directory entry (in the same directory row) is reused for the new line. The pipeline allocates a writeback entry (``auto_release`` clear) and reads the line into it. The result carries ``vic_valid``, ``vic_line``, ``vic_targets``, ``vic_wb`` and ``vic_llc_dirty``. The tracker holds ``vic_line`` as its secondary line, sends SnpInvalidate to the targets, writes dirty snoop data into the entry, and then releases the entry with ``drop`` set when neither the LLC copy nor a holder was dirty.

A writeback entry is reserved when an operation that may need one issues. An operation that may need one is not issued while none is free after the reservations of the operations ahead of it.

Directory victims. When a grant needs a new entry and the directory set has none free, the operation writes nothing and returns ``RES_DIR_VICTIM`` with ``dvic_line``, ``dvic_way`` and ``dvic_targets``. The tracker holds the victim entry and line, sends SnpInvalidate to the targets, collects dirty data in its line buffer, issues TP_DIR_RELEASE for the victim line (``op.dirty``, ``op.dir_way``), writes the dirty data into the LLC way returned, and then replays its TP_READ.

Move-on. A miss whose partition has no way in the set that is neither retired nor relocated writes nothing and returns ``RES_MOVE_ON`` with one relocated line in ``dvic_line`` and its way. The tracker holds the line as its secondary line and the way in its record, and issues ``TP_DIR_RELEASE`` with ``op.move_on`` on the line's home row. It then either takes the line out with ``TP_MOVE_TAKE`` and ``op.move_on``, which hands it to a relocation slot, or in the classic policy snoops its holders and releases it as a directory victim. Last it replays its TP_READ (chapter on relocation, section Move-on sequence).

Replay. ``RES_REPLAY`` means the operation changed nothing (line compare hit, or no way could be chosen). The tracker issues it again after any tracker frees a location or a line.

Data array
----------

The tag pipeline issues data reads (``data_rd_valid_o``, ``data_rd_t``) from stage u+5 for operations whose result has ``data_read`` set and for victims read into a writeback entry. The data array starts one read every two cycles at most, because the response port carries one beat per cycle, and queues the reads that cannot start at once. A read occupies its sub-bank (set[1:0]) for the two cycles after its start, one beat each. The pipeline issues a read-capable operation only while the queue has room for it and for the reads still in the pipeline (``rd_free_o``). Read data (``data_rsp_t``) appears four and five cycles after the start, back to back, which is four and five cycles after the request on an unloaded array. It goes to the destination named in the request (a tracker's line buffer, a relocation slot or a writeback entry), which must take it in whatever cycle it comes. ``rsp_next_valid_o`` names the read whose beat 0 comes in the next cycle, and ``wb_pend_o`` the writeback entries whose beats are still to come.

Writes (``data_wr_t``, one beat) come from the tracker unit and the relocation slots on four ports, one per sub-bank, each with a valid/ready handshake. Port b carries only writes whose set has set[1:0] = b, and its ready depends on no other port. A write waits for the beat 1 of a read started in the cycle before on its sub-bank, for a queued read that has waited on its sub-bank, and for a queued read of the same line. ``wr_wait_o[b]`` is set while the write on port b has waited more than four cycles for reasons other than a read of its line, and the pipeline then issues no read-capable operation to bank b until it clears. In the slice, a slot write goes to the port of its sub-bank and takes turns there with the tracker's queue for that sub-bank. When both wait the turn alternates, and a refused write keeps the port until it is accepted.

Memory interface
----------------

* ``ar_*``: fill requests (tracker, line) with valid/ready. ARID is the tracker index. Fill beats return on ``fill_o`` in any order between trackers.
* ``wb_free_o``: free writeback entries. ``wb_alloc_*``: the pipeline allocates one per cycle at most and gets its index in the same cycle.
* The data read into an entry comes on the data array response with destination ``DEST_WB``. Beats written through ``wbdata_*`` take precedence over array data for the same beat.
* ``wb_release_*``: the tracker releases an entry allocated without ``auto_release``. With ``drop`` set the entry is freed without a write.
* ``slot_wbdata_*`` and ``slot_release_*``: the same beats and releases from the relocation slots, on a port of their own that is taken in every cycle beside the tracker's. The two ports never name the same entry.
* ``lbuf_wbdata_*``: beats that the tracker reads from its line buffers for a WriteBack that goes to memory, on a third port taken in every cycle. It never names an entry of the other two ports.
* ``lines_o``: every line held in the writeback buffer or in the write table. A request for one of these lines waits until it leaves.
* ``wr_resp_*``: one cycle after each B handshake, the line of that write and whether the response was an error. A maintenance tracker waits for it.

Snoops
------

The tracker unit sends one snoop request per cycle at most (op, line, tracker, target vector). The snoop unit sends one snoop to each target core, collects the responses and the dirty data beats, and then reports ``done`` (tracker, the cores that answered held, whether dirty data came). Dirty data beats go to the tracker unit on ``wdata_i`` directly, which writes them into the line buffer or a writeback entry.

Registers
---------

``cfg_i`` is the active configuration, changed only while ``quiesce_i`` has held every slice's pipeline empty. ``quiesce_i`` stops the issue of new operations no later than the cycle after it rises, and ``idle_o`` in a cycle accounts for every operation issued in earlier cycles, so the register block may load new settings in a cycle in which every slice reports idle after quiesce has been high for a cycle. ``empty_o`` is registered and set in the cycle after one in which no tracker is busy or about to be allocated, no acknowledgement waits in the tracker unit, every relocation slot is free with its writeback beats and releases passed on, no snoop is active, every writeback entry is free and no write waits for its response. ``marked_o`` is set while the directory has recorded a marked set or marks the whole slice. The full quiesce uses both (chapter on maintenance). ``relocating_o`` is set while a relocation slot holds a line it relocates, in the cycle of a relocating hand-over to a slot, and while a tracker owes a relocation (chapter on relocation, section Turn of the relocating slot). The register block reads it at the load of a commit. ``event_o`` pulses count hits, misses, relocations, inclusion victims and directory victims. ``err_o`` carries one error record a cycle per source.

Arrays
------

The testbench reads and writes the arrays through the RAM wrappers' backdoor functions (``backdoor_read(row)``, ``backdoor_write(row, value)``), so their instance names and row formats are part of this chapter.

.. list-table::
   :header-rows: 1

   * - array
     - instance under ``gen_slice[s].u_slice``
     - row address
     - row format
   * - LLC tags, bank b
     - ``u_tagpipe.gen_bank[b].u_tag_ram``
     - set[LLC_SET_BITS-1:2]
     - way w's code at [w*TAG_CODE_W +: TAG_CODE_W], replacement state at [LLC_WAYS*TAG_CODE_W +: TAG_REPL_W]
   * - directory, bank b
     - ``u_tagpipe.u_dir.gen_bank[b].u_dir_ram``
     - directory set[DIR_SET_BITS-1:2]
     - entry e's code at [e*DIR_CODE_W +: DIR_CODE_W], tree-PLRU state at [DIR_WAYS*DIR_CODE_W +: DIR_REPL_W]
   * - data, sub-bank b
     - ``u_data.gen_bank[b].u_ram``
     - {set[LLC_SET_BITS-1:2], way, beat}
     - word k's code at [k*72 +: 72], data in its low 64 bits

A code holds the entry (``tag_entry_t`` or ``dir_entry_t``) in its low bits and the check bits above it. The bank of every array is set[1:0].
