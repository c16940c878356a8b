Tag pipeline and directory
==========================

``sol_tagpipe`` looks up the LLC tags and the directory of one slice for the operations of its trackers and relocation slots, one operation per cycle. Each operation reads the tag row of its line's set and the directory row of that set, decides hits, grants, snoops and victims, and writes both rows back whole. ``sol_dir`` is instantiated inside it as ``u_dir`` and holds the directory RAM, the directory side of the lookup, the directory replacement and the record of marked sets. The interface to the tracker, the data array and the writeback buffer is specified in the chapter on slice interfaces. This chapter describes how the unit implements it and fixes the points that chapter leaves open.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``sol_tagpipe_pkg.sv``
     - row geometry, stage types, tree-PLRU and RRPV helpers, the shared start of a decision and its error report
   * - ``sol_tagpipe.sv``
     - stage registers, tag RAM banks, forwarding, line compare, result, row write, initialization, events and errors
   * - ``sol_tagpipe_issue.sv``
     - issue arbiter
   * - ``sol_tagpipe_lock.sv``
     - locked-way and locked-entry masks from the location records
   * - ``sol_tag_row_dec.sv``, ``sol_dir_row_dec.sv``
     - SECDED decode of a tag or directory row, quarantine vector and error record
   * - ``sol_tagpipe_lookup.sv``
     - tag compare, candidate classes and replacement choice
   * - ``sol_tagpipe_decide.sv``
     - facts of the rows shared by every operation, choice among the operation families, error report
   * - ``sol_tagpipe_decide_read.sv``
     - decision of ``TP_READ``: hits, misses, victims, LLC-absent lines and directory entries
   * - ``sol_tagpipe_decide_notice.sv``
     - decision of ``TP_EVICT``, ``TP_WRITEBACK``, ``TP_DIR_RELEASE`` and ``TP_UNDO``
   * - ``sol_tagpipe_decide_move.sv``
     - decision of ``TP_MOVE_PLACE``, ``TP_MOVE_POINTER`` and ``TP_MOVE_TAKE``
   * - ``sol_tagpipe_decide_maint.sv``
     - decision of ``TP_MAINT`` and ``TP_WALK``, with the walker's row scans
   * - ``sol_dir.sv``
     - directory RAM banks, directory forwarding, ECC, compare, classes and marked sets

Ports
-----

The ports of ``sol_tagpipe`` are those of its instance in ``sol_slice``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cfg_i``
     - in
     - active configuration, the fields ``incl``, ``repl``, ``retired`` and ``part_mask`` are used
   * - ``quiesce_i``
     - in
     - no operation is granted while it is high
   * - ``idle_o``
     - out
     - initialization is done and no operation is between issue and result
   * - ``init_done_o``
     - out
     - all rows have been written after reset, stays high until the next reset
   * - ``marked_o``
     - out
     - the directory has recorded a marked set or marks the whole slice
   * - ``op_valid_i``, ``op_i``, ``op_grant_o``
     - in, in, out
     - tracker operations and the one-hot grant
   * - ``loc_i``
     - in
     - location records of the trackers
   * - ``move_valid_i``, ``move_i``, ``move_grant_o``
     - in, in, out
     - move operations of the relocation slots, one per slot, and their grant
   * - ``slot_loc_i``
     - in
     - location records of the slots
   * - ``slot_free_i``
     - in
     - free slots as ``sol_reloc`` reports them (``slot_free_o``)
   * - ``take_valid_o``, ``take_o``
     - out
     - line handed to a slot, in the result cycle
   * - ``bit_valid_o``, ``bit_set_o``, ``bit_value_o``
     - out
     - relocation bit of each written tag row, registered with the result
   * - ``res_valid_o``, ``res_o``
     - out
     - result, one per granted operation, six cycles after the grant
   * - ``cam_valid_o``, ``cam_line_o``, ``cam_line_valid_o``, ``cam_hit_i``
     - out, out, out, in
     - victim line compare, index 0 is the LLC victim and index 1 the directory victim
   * - ``data_rd_valid_o``, ``data_rd_o``
     - out
     - data array read of a hit or of a victim
   * - ``data_wr_wait_i``
     - in
     - per sub-bank, a write has waited too long
   * - ``data_rd_free_i``
     - in
     - free entries of the data array's read queue (``rd_free_o``)
   * - ``wb_free_i``, ``wb_alloc_valid_o``, ``wb_alloc_o``, ``wb_alloc_id_i``
     - in, out, out, in
     - writeback entries
   * - ``event_o``
     - out
     - hit, miss, inclusion victim and directory victim pulses
   * - ``err_o``
     - out
     - tag and directory error records

Pipeline
--------

An operation granted in cycle u passes these stages. The stage registers double as the RAM wrappers' input registers, so the RAM read adds no cycle. The tag and directory banks are built without the wrapper's output register (``OUT_REG`` clear). The output stage selects the bank that was read with a one-hot register loaded in the read stage, decodes the row and registers it decoded, so the lookup starts from registered entries.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - u
     - issue
     - arbitration, the granted operation is registered
   * - u+1
     - read
     - tag and directory RAM read, location records compared with the set
   * - u+2
     - output
     - bank selected, SECDED decode of 32 entries with the quarantine vectors and error records, decoded rows registered, lock masks merged, forwarding sets compared
   * - u+3
     - lookup
     - forwarding, tag and directory compare, candidate classes of core operations and of placements, one replacement choice per class
   * - u+4
     - decision
     - hit or miss, grant, snoops, victims, SRRIP ageing of the victim class, new rows
   * - u+5
     - check
     - line compare and cancel, data read, writeback entry, rows encoded into the write register
   * - u+6
     - write
     - rows written at the edge ending u+6, result, event and error seen by the tracker

The operation table of the slice interfaces chapter defines what each operation writes and returns. The rows written at the decision are the final state of the request. An operation that is not cancelled writes both rows back, also when it changes nothing, so the correction of an ECC error always reaches the RAM.

Issue
~~~~~

The arbiter grants at most one operation per cycle. An eligible move operation of a slot goes first, the lowest slot first, and otherwise the oldest eligible tracker. Age is the order in which ``op_valid_i`` rose, and trackers whose valid rises in the same cycle are ordered by index. A tracker whose valid rises competes as the youngest in that same cycle. The order is kept as the upper triangle of a 48 by 48 matrix (1,128 bits).

Every operation works on the row of its line's set, except ``TP_MOVE_PLACE`` and ``TP_MOVE_TAKE``, which work on the row of ``op.set``. The same rules apply to the operations of trackers and slots. An operation is eligible when all of these hold:

* initialization is done and ``quiesce_i`` is low, in this cycle and in the cycle before,
* no operation on the same directory row was granted one or two cycles before, which also covers the same tag row because two sets that share a tag row share the directory row,
* no operation to the same bank was granted five cycles before, because that operation's write lands on the edge of this read,
* for ``TP_READ``, ``TP_MAINT``, ``TP_MOVE_PLACE`` and ``TP_MOVE_TAKE``, which may read data, and for ``TP_WRITEBACK`` in the non-inclusive policy or with ``op.snooped`` set, ``data_rd_free_i`` is larger than the number of these operations granted in the five cycles before, and ``data_wr_wait_i`` of the bank is low,
* for ``TP_READ``, ``TP_MAINT`` and ``TP_MOVE_PLACE``, and for ``TP_WRITEBACK`` in the non-inclusive policy or with ``op.snooped`` set, ``wb_free_i`` is larger than the number of these operations granted in the five cycles before.

Operations that may read data issue in consecutive cycles. The data array starts one line read every two cycles at most and queues the others (see the data array chapter). An operation granted in u sends its read in u+5, and until then only the reads of the operations granted in u-5 to u-1 can enter the queue, one per cycle. ``data_rd_free_i`` counts the free entries at the start of the cycle, so the rule above leaves room for every one of these reads and for the new one, even when the queue does not drain at all. The queue has eight entries (``DATA_QUEUE``). Six of them let a run of operations that read nothing (a miss with a clean or invalid victim) issue in every cycle, and the other two absorb a burst of about ten hits before the rate of one read every two cycles stalls the issue.

These operations reserve a writeback entry at issue, because they may need one for a victim. A ``TP_WRITEBACK`` needs one only when it takes a way for its line, for a dirty victim or for the line itself when no way can be taken. That happens for an LLC-absent line, which the issue stage cannot tell, so every WriteBack is treated so in the non-inclusive policy, the only one in which absent lines exist, and for the second pass of a WriteBack kept in a marked set. The reservation ends at the check stage, where the entry is allocated or not. ``wb_free_i`` must count the entries that are free at the start of the cycle, so an allocation shows in it from the next cycle on.

The arbiter registers the inclusion policy and opens one cycle after ``quiesce_i`` falls or initialization ends. A commit loads the active policy at the edge at which ``quiesce_i`` falls, so the held cycle is the only one in which the registered policy is old, and every grant sees the committed policy. The row, bank, data-read and reservation facts and the walk charge of every candidate are decoded beside the arbitration, and the grant selects those of the granted operation for the issue history and ``walk_spend_o``. Both rows a candidate may name (from ``op.line`` and from ``op.set``) are compared with the history, and the kind of operation chooses the result.

The maintenance walker's ``TP_WALK`` obeys the same rules and is granted only in a cycle in which no move or tracker operation is eligible. Once ``walk_urgent_i`` is set (the walker has waited 32 cycles), it masks the tracker grant until the walker is granted. The chapter on maintenance describes the operation.

The scan modes of ``TP_WALK`` (``WALK_DIR`` and ``WALK_TAGS``) pick the lowest candidate of the row at or after the index in the operation. The candidates are formed from the decoded row in the decision stage, and the pick is one ``first_way`` with a 16 to 1 multiplexer of the candidate's tag, the same shape as the pointer mode. The directory mode takes its row from ``op.line`` like the pointer mode, and the tag mode from ``op.set`` like the entry mode. The pointer mode takes the upper set bits of its tag row from ``op.set``, so on the home row of its target it reads the target's tag row. Every stage (the RAM read, the lock decode, the forwarding compares and the row written back) takes its set from the same ``row_line`` of the operation, so they cannot disagree.

Forwarding
~~~~~~~~~~

An operation reads the RAM at the edge ending u+1. Operations on the same row granted at u-3 and u-4 write their rows after that edge, so the lookup stage takes their rows from the write register (granted at u-3) and from its one-cycle-old copy (granted at u-4). Operations granted at u-5 cannot share the bank, and older ones have written before the read. At most one of the two registers can match, because operations on one directory row are at least three cycles apart. The set compares that choose the forwarded row and the claimed ways are made in the output stage, against the operation in the check stage and the write register, which hold these two operations one cycle later. In the lookup the row of the write register is taken only while its valid bit is set. The history row is taken on its match alone, because that match already holds the valid bit the write register had when it was formed. The claimed ways are gated the same way. A cancelled operation does not load the write register, so it forwards nothing. Both registers keep the written rows decoded as well as encoded (entries, quarantine marks and replacement state), and the lookup takes the decoded copy. A row encoded from these entries decodes to them with no error, so a forwarded row never carries an error record, and a simulation check compares the copy with the decode of the encoded row.

Locks
~~~~~

The tracker and slot records (``loc_i``, ``slot_loc_i``) are sampled in the read stage, together with one record built from the registered result: the way of a slot's placement, and the entry of a relocation victim handed to a slot. It covers the cycle before the slot's own record shows. Records on the operation's set (LLC) or directory set (directory) are decoded to way masks in groups of eight trackers in the read stage and merged in the output stage. A tracker loads its record at the edge ending the cycle in which it sees its result, so the record of an operation granted at u-6 or earlier is in the sample. The ways and entries claimed by the operations granted at u-3 and u-4 are taken from the write register and its copy in the lookup stage. A relocating miss also claims the entry its victim keeps. A result whose way lies in another set (a pointer hit or a return) claims no way of its own row, and the tracker's record locks the way from the result on. These claims are final at that point, because those operations have passed their line compare. The lock masks are therefore complete before the candidate classes are formed, and the decision only chooses among classes.

Two more kinds of record join the llc masks. A tracker's reservation (``reserve_i``) locks its way only for a ``TP_MOVE_PLACE`` of a slot with ``PLACE_MASK`` or ``PLACE_ANY`` while no slot holds (``slot_hold_i``), and never for a tracker operation. Every tracker's take reserves the way it frees in the write register, which stands in for the reservation until the tracker's record is in the sample. A holding slot's skip record (``slot_skip_i``) locks its ways of its set for every operation. The merge keeps its two cycles and carries the operation's kind, source, placement mode and the hold with the set.

The decision gates the shared slot facts with the turn of the relocating slot. A tracker's wait flag is set by a result that replayed while it needed the relocating slot and the gated slot was not free to it (a relocating miss, an evacuation at home or a relocating take), and cleared by any other result of that tracker. The holder (``turn_q``, ``turn_valid_q``) is the first tracker at or after a rotating pointer with ``owed_i`` or its wait flag set, and the pointer stays on the holder while it asks. While a holder exists, the relocating slot is free only to the holder's own tracker operations and returns and drops see only the last slot. ``turn_kick_o`` pulses for one cycle when the holder becomes valid or changes. A cancelled result sets ``cancel``, and a cancelled ``TP_MOVE_PLACE`` returns the way its decision chose in ``way`` with ``way_valid`` clear.

Classes and decision
~~~~~~~~~~~~~~~~~~~~

The lookup stage forms these classes.

.. list-table::
   :header-rows: 1

   * - class
     - members
     - use
   * - tag hit
     - valid, not relocated, not quarantined, tag equal
     - any operation
   * - invalid way
     - allowed and invalid, lowest way first
     - miss, first choice
   * - replaceable way
     - allowed, valid and not relocated, one way chosen by the replacement policy among those without holders when the relocating or non-inclusive policy has any, else among all
     - miss, second choice
   * - placement way
     - allowed, invalid first, else valid without holders and not relocated by the replacement policy
     - ``TP_MOVE_PLACE``
   * - relocated way
     - in the partition mask, not retired, not locked, not quarantined, valid and relocated, lowest way first
     - never a victim. A read whose partition has no usable way in the set moves it out
   * - free entry
     - invalid, not quarantined, not locked, lowest entry first
     - new directory entry
   * - victim entry
     - valid, not quarantined, not locked, chosen by the directory tree-PLRU
     - directory victim

A way is allowed when it is in ``cfg_i.part_mask[op.part]``, not in ``cfg_i.retired``, not locked and not quarantined. A placement past its search limit (``PLACE_ANY``) ignores the partition mask. A placement within the mask (``PLACE_MASK``) also refuses a way that is the only one of some partition's mask in the row that is neither relocated nor retired, and ``PLACE_ANY`` does not. The masks apply to allocation only, and lookups match all ways.

The classes of a placement are formed beside those of the other operations from the same allowed ways, the same locks and the same forwarded row. Only the placement classes pass through the partition rule, so the rule is never on the path of a miss. The replacement choice is made for the valid ways, for the ways without holders and for the placement's ways side by side, and the operation and the presence of a way without holders then select one of them. Under SRRIP each choice takes the first way of the highest RRPV present among its candidates, which is the way the ageing would bring to 3 first. The lookup hands the decision the candidate vector of the selected class and its ageing step (3 minus that highest RRPV), and the decision ages those ways when it writes a victim's way, so only the class the way came from is aged.

In the classic policy a read miss whose victim has private copies reuses the victim's directory entry, which is in the same directory row. The decision finds it by comparing the victim's line with the 16 directory tags. In the relocating policy such a victim keeps its entry and goes to a slot, and the miss needs an entry of its own. A miss whose victim has none, and a hit without an entry, take a free entry, else return ``RES_DIR_VICTIM`` and write nothing, else return ``RES_REPLAY``. A miss whose partition has no usable way in the set (a way of its mask that is neither retired nor relocated, locked and quarantined ways included) returns ``RES_MOVE_ON`` with the way and line of the relocated way class when that class has one, and writes nothing (chapter on relocation, section Move-on sequence). Any other miss with no allowed way returns ``RES_REPLAY``. The move-on comes ahead of the directory entry, which the replayed read looks for. A miss in a set holding a quarantined tag returns ``poison_err`` before either. In the classic policy a victim with private copies brings its entry along, so the LLC victim and the directory victim of one operation cannot be the same line. In the non-inclusive policy such a victim keeps its entry, which is marked LLC-absent (see below), and the miss needs an entry of its own as in the relocating policy.

The relocation chapter describes the move operations, pointer hits and returns. A relocating miss whose held victim has no entry in a marked set, which happens only after an uncorrectable directory error, back-invalidates that victim as in the classic policy, with every core as a target, and counts an inclusion victim. The victim cannot go to a slot, because no entry could take its pointer.

LLC-absent entries
~~~~~~~~~~~~~~~~~~

An entry with ``llc_absent`` set has holders but no tag in its home set, and its ``ptr_valid`` is clear. In the non-inclusive policy a ``TP_READ`` miss whose victim has holders and an entry in the row drops the victim without a snoop: the new line takes the way, the victim's entry gets ``llc_absent`` and loses its pointer, and a dirty victim is read into a writeback entry with ``auto_release`` as a victim without holders is. The result has no victim fields. A held victim whose entry is lost in a marked set is back-invalidated as in the classic policy, because no entry can record its holders. The same victim rules apply to the way that a ``TP_WRITEBACK`` takes for an absent line. The rules below act on absent entries in every policy, although only the non-inclusive policy creates them.

.. list-table::
   :header-rows: 1

   * - operation
     - rows written
     - result
   * - ``TP_READ``, Upgrade from a listed sharer
     - entry exclusive to the requester, still absent
     - dataless grant E, SnpInvalidate to the other sharers, no way
   * - ``TP_READ``, any other read
     - a way is taken as for a miss and gets the line's tag, private, and dirty when an exclusive holder is snooped. The entry takes the state and sharers of a hit and ``llc_absent`` is cleared
     - ``absent``, ``way``, ``dir_way`` and the grant and snoops of a hit. ``fill`` is set when there are no snoop targets, and ``dir_created``, ``llc_hit`` and ``data_read`` are clear
   * - ``TP_WRITEBACK`` from the owner
     - the entry is freed, a way is taken as for a miss and gets the line's tag, dirty and not private
     - ``way`` for the data write
   * - ``TP_WRITEBACK`` from the owner, no way to take
     - the entry is freed, no tag is written, and a writeback entry is allocated without a read (``auto_release`` clear)
     - ``mem_write`` and the entry in ``vic_wb``, no way
   * - ``TP_EVICT``, stale ``TP_WRITEBACK``
     - as for any entry, the last holder frees it
     - as for any entry
   * - ``TP_READ`` whose directory victim is absent
     - none, and a writeback entry is allocated without a read (``auto_release`` clear)
     - ``RES_DIR_VICTIM`` with ``dvic_absent`` and the entry in ``vic_wb``
   * - ``TP_DIR_RELEASE`` of an absent entry
     - the entry is freed
     - no way
   * - ``TP_UNDO`` of an absent read
     - the way invalidated and the requester removed. The entry is freed when no holder is left, else it is marked absent again
     - done
   * - ``TP_MAINT``, first pass
     - none, and a writeback entry is allocated without a read unless the command is invalidate (``auto_release`` clear)
     - ``absent``, the snoop, and the entry in ``vic_wb``
   * - ``TP_MAINT``, final pass
     - clean: entry shared, still absent. Otherwise the entry is freed
     - no ``mem_write``, the tracker waits for the write itself

A read for an absent line that finds no way moves a relocated line on or replays as a miss does. A set holding a quarantined tag does not stop such a read, because the entry shows that the line is not in the LLC. An absent read counts as a miss.

A WriteBack for an absent line chooses its way among all ways outside the retired ones, without the partition mask, because the line has no holders afterwards. A way cannot be taken while it is locked, or when it holds a relocated line, a quarantined tag or a held line whose entry is lost. When no way can be taken, the WriteBack returns ``RES_REPLAY`` while a way outside the retired ones is locked, and otherwise writes the line to memory as the table gives. It leaves the relocated lines and their holders as they are, because those lines stay for as long as cores hold them.

Line compare
~~~~~~~~~~~~

In the check stage, the line of an evicted LLC victim (with or without holders, clean or dirty) and the line of a directory victim are sent on ``cam_line_o``. On ``cam_hit_i`` the operation is cancelled: it returns ``RES_REPLAY`` with all other fields zero, writes no row, reads no data, takes no writeback entry and reports no event or error. A request that the tracker allocates in the cycle in which the result is seen must also compare its line with the result's ``vic_line`` and ``dvic_line``, because the check stage compared the lines one cycle earlier and the tracker holds the secondary line only from the next cycle.

Data reads and writeback entries
--------------------------------

Data reads and writeback allocations leave the check stage in u+5, after the line compare, and both are gated by ``cam_hit_i`` in that cycle.

.. list-table::
   :header-rows: 1

   * - case
     - data read
     - writeback entry
   * - read hit with data
     - ``DEST_TRACKER``, tracker index
     - none
   * - miss, victim dirty without holders
     - ``DEST_WB``, allocated entry
     - ``auto_release`` set
   * - miss, victim with holders
     - ``DEST_WB``, allocated entry
     - ``auto_release`` clear, index in ``res_o.vic_wb``
   * - miss, victim clean without holders, or invalid way
     - none
     - none
   * - miss or absent WriteBack in the non-inclusive policy, victim with holders, dirty
     - ``DEST_WB``, allocated entry
     - ``auto_release`` set
   * - directory victim whose entry is absent
     - none
     - ``auto_release`` clear, index in ``res_o.vic_wb``
   * - WriteBack that finds no way to take (``mem_write``)
     - none
     - ``auto_release`` clear, index in ``res_o.vic_wb``, the line of the WriteBack

A relocating miss reads its held victim for the slot (``DEST_RELOC``, slot index), and a take reads the relocated way the same way. A placement reads a dirty occupant into an entry with ``auto_release`` set. A home or drop placement of a dirty line that finds no way allocates an entry without a read, with ``auto_release`` clear and its index in ``vic_wb``.

A read that the data array cannot start at once waits in its queue, so its beats reach the destination nine and ten cycles after the grant only on an unloaded slice. The tracker raises the early offer of a hit when the data array announces beat 0 (``rsp_next_valid_o``), the slots collect both beats whenever they come, and the writeback buffer keeps an entry whose array beats are still to come (``wb_pend_o``).

Replacement
-----------

The tag row holds 32 bits of replacement state, read by both policies, so a change of ``cfg_i.repl`` needs no clearing.

.. list-table::
   :header-rows: 1

   * - policy
     - state
     - hit
     - fill
     - victim
   * - SRRIP
     - 2-bit RRPV of way w at bits [2w+1:2w]
     - RRPV 0
     - RRPV 2
     - the replaceable ways are aged until the largest RRPV is 3, the first of them at 3 is taken
   * - tree-PLRU
     - 15 node bits at [14:0], heap order, node n has children 2n+1 and 2n+2
     - nodes on the path point away
     - nodes on the path point away
     - the walk follows each node bit into the half it points to when that half holds a replaceable way, else into the other half

A node bit of 1 points to the upper half. Under SRRIP only the replaceable ways are aged. The directory row holds 15 tree-PLRU bits, used in the same way for the victim entry and updated for the entry of each completed read. Other operations leave the replacement state unchanged.

ECC and quarantine
------------------

Tag entries carry 7 check bits and directory entries 8. The output stage decodes all 32 entries of an operation. A quarantined entry is written with its check bits XORed with the quarantine mark, which is the syndrome 7'h7f for a tag entry and 8'h7f for a directory entry. Each mark has odd weight and is not a column of its code, so no single-bit or double-bit error of an entry reads as quarantined. A quarantined entry with one flipped bit reads as a double-bit error, which quarantines it again and is reported. With two flipped bits it has the syndrome of a triple error and in 1,440 of the 1,596 tag patterns and 1,614 of the 2,850 directory patterns decodes as a corrected entry.

A single-bit error is corrected, and the corrected entry is written back by the operation. A double-bit error is treated as quarantined at once and written back with the quarantine mark, so it decodes as marked from then on and is reported once. One error is reported per operation, in this order: tag UE, directory UE, tag CE, directory CE, lowest way first. When one row holds more than one error, the others are corrected or quarantined in the same write without a report of their own. An operation that is cancelled reports nothing and writes nothing, so its replay finds and reports the error again.

.. list-table::
   :header-rows: 1

   * - ``err_o`` field
     - tag error
     - directory error
   * - ``kind``
     - ``ERR_TAG_CE`` or ``ERR_TAG_UE``
     - ``ERR_DIR_CE`` or ``ERR_DIR_UE``
   * - ``set``
     - LLC set
     - directory set, zero-extended
   * - ``way``
     - way
     - entry
   * - ``syndrome``
     - 7-bit syndrome, zero-extended
     - 8-bit syndrome
   * - ``line``, ``core``
     - zero
     - zero, except ``line`` of a pointer operation that finds its entry lost, which holds the moved line

A quarantined tag entry is never matched, chosen or targeted. A ``TP_READ`` that misses in a set holding one returns ``poison_err`` with ``RES_DONE`` and changes nothing, and counts as a miss. A ``TP_WRITEBACK`` from the owner of a line whose tag is quarantined frees the directory entry and returns ``stale``, because the data has no place left. A ``TP_MAINT`` whose line has an entry at home (no pointer, not LLC-absent) but no tag serves it as an absent line, and allocates the writeback entry for invalidate as well. Its final pass returns ``poison_err`` for clean and clean-and-invalidate when ``op.dirty`` is clear (chapter on maintenance, section LLC-absent entries, quarantine and marked sets).

A quarantined directory entry marks its directory set. The row itself counts as marked while it holds a quarantined entry, which covers the operation that finds the error. The unit also records up to four marked sets and marks the whole slice when a fifth arrives. A record is taken from the directory write register, one cycle after the row is written, so that the line compare's cancel does not reach the records. Until then the quarantined entry in the written or forwarded row marks the set. Reset clears the records, and so does the end of a whole-cache invalidation without error in the relocating and classic policies (``marks_clear_i``), except records taken while it ran (chapter on maintenance, section Marked sets). After a pointer operation has found its entry lost, the unit takes no whole-cache invalidation as a cache walk until reset, so it neither releases quarantined entries nor clears records. In a marked set, a line that hits in the LLC with its private bit set but has no directory entry has lost its entry, and any other core may hold it. The unit then acts as follows.

* ``TP_READ`` of any kind sends SnpInvalidate to all other cores, grants E, allocates the entry with the requester as exclusive owner and sets the LLC dirty bit. The entry is rebuilt by invalidation instead of from SnpDowngrade answers, so a ReadShared in this case costs the other sharers their copies.
* ``TP_WRITEBACK`` is accepted as from the owner. The data goes into the LLC, the dirty bit is set and the private bit cleared. A stale WriteBack cannot reach this case, because the operation that took ownership away also allocated an entry or cleared the private bit.
* Any other ``TP_WRITEBACK`` in a marked set that is not from the recorded owner writes nothing in its first pass and returns ``snp_targets`` with the sender alone and SnpInvalidate. The tracker snoops the sender once the WriteBack data has landed and issues the operation again with ``op.snooped`` set and ``op.dirty`` set for a dirty answer. That second pass removes the sender from a matching entry and keeps the data as the owner's: at the pointer (``ret_valid``, ``ret_dirty``), in the hit way, or in a way taken as for an LLC-absent line. When no way can be taken, it writes the data to memory as an absent WriteBack does. In the relocating and classic policies a way that holds a line cores keep cannot be taken, because these policies never drop a held line. Without a dirty answer the second pass is stale. The issue stage counts the second pass as an operation that reads data and reserves a writeback entry in every policy.
* ``TP_EVICT`` returns ``stale`` and leaves the private bit set.
* An inclusion victim whose entry is lost is sent to all cores (``vic_targets`` all ones).

A line of a marked set that has neither an entry nor a tag may still have holders. In the non-inclusive policy it may have lost an absent entry, and in every policy it may have been dropped by a relocation slot whose pointer operation found its entry lost (chapter on relocation, section Errors during a move). A ``TP_READ`` in a marked set that finds neither entry nor tag, and no quarantined tag, therefore sends SnpInvalidate to every other core in every policy, takes a way and a new entry (``dir_created``) and returns ``absent`` without ``fill``, so the fill waits for the answers. A held victim of that way is handled as for any miss of the policy. A ``TP_WRITEBACK`` in that case snoops its sender first, as above, and a dirty answer is placed in the LLC as for an absent line.

Readings of the interface
-------------------------

The slice interfaces chapter leaves these points open. The unit implements the following.

* ``RES_DIR_VICTIM`` returns the victim entry in ``dir_way`` with ``dir_valid`` set as well as in ``dvic_way``, and ``way_valid`` clear.
* ``RES_MOVE_ON`` returns the relocated line in ``dvic_line`` and its way with ``way_valid`` set, ``dir_valid`` clear, and every grant, snoop and victim field zero. It counts no event.
* ``TP_DIR_RELEASE`` with ``op.move_on`` finds the entry by the line's tag, not by ``op.dir_way``, compares its pointer with ``op.set`` and ``op.way``, and checks the tag row for a home copy of the line. Its outcomes are given in the chapter on relocation (section Move-on sequence).
* The result of ``TP_DIR_RELEASE`` has ``way_valid`` set only when ``op.dirty`` is set and the line is in the LLC.
* A ``TP_WRITEBACK`` from a core that is not the owner but is still listed as a sharer removes it. Such a core lost its data to a SnpDowngrade while its WriteBack was in flight and holds nothing.
* ``dir_created`` is set for all read misses, including one that reuses the entry of its inclusion victim, and for a hit that allocates an entry. It is clear for a read of an absent line, which keeps its entry.
* ``data_read`` is clear for a dataless Upgrade grant. ``snp_op`` is valid only when ``snp_targets`` is not zero.
* A record must be visible in ``loc_i`` in the cycle after the tracker sees the result that it is loaded from.

Initialization
--------------

After reset a counter writes row r of all tag and directory banks in the same cycle, for r from 0 to ``LLC_SETS / 4 - 1`` (the directory banks stop at ``DIR_SETS / 4 - 1``). Each entry is written invalid with the check bits of the all-zero entry, and the replacement state is zero. ``init_done_o`` rises in the cycle after the last row, ``LLC_SETS / 4`` cycles after reset (1,024 at full size, 4 in the reduced build), and no operation is granted before.

Events
------

``event_o`` is registered with the result and pulses only for operations that are not cancelled.

.. list-table::
   :header-rows: 1

   * - field
     - pulses for
   * - ``hit``
     - ``TP_READ`` with ``RES_DONE`` and ``llc_hit``
   * - ``miss``
     - ``TP_READ`` with ``RES_DONE`` that missed, including a poisoned miss and any read of an LLC-absent line
   * - ``incl_victim``
     - ``TP_READ`` with ``RES_DONE`` and ``vic_valid``
   * - ``dir_victim``
     - ``RES_DIR_VICTIM``
   * - ``relocation``
     - ``TP_MOVE_POINTER`` that sets a pointer

Not built
---------

* A lost directory entry's pointer cannot be recovered.
* Marked sets are cleared only by reset and by a whole-cache invalidation, which clears none in the non-inclusive policy.
* The marked-set rebuild uses invalidation rather than SnpDowngrade answers, as described above.

Verification
------------

The unit testbench (``dv/unit/tagpipe``) runs the reduced build. A tracker model issues operations from 48 trackers on six LLC sets, two pairs of which share a directory set, with 28 lines per set and 16 cores, so that inclusion victims, directory victims, replays, cancels and forwarding are frequent. Core models hold MESI states and send Evict and WriteBack notices that may be overtaken by other requests, and a few requests stand for races lost in the ingress (Upgrade from I, notices from cores that hold nothing). Snoops are answered at once by the core rules. The line compare is answered from the tracker model, with 3% spurious hits. A reference of all rows checks each result (status, hit and way, grant, dataless, snoop targets and operation, victim fields and counts, data reads and writeback entries), the legality of each victim (allowed, not locked, invalid first) and each directory victim (no free entry, not locked), that no victim of a cancelled operation was locked either, the arbiter's grant against its own model of the issue rules, a model of the data array's read queue that drains at a random rate below one read every two cycles and must never overflow, each holder against the reference directory, and the RAM contents through the backdoor at the end. It injects single-bit and double-bit errors in tags and directory entries, and further single-bit errors while half of the line compares answer with a hit, where at least one error must be reported only after a cancelled pass over it. It changes policy, masks and retired ways at quiesce points, and resets the unit in mid-traffic. It prints ``N passed, M failed`` and exits with an error on any failure. The plusarg ``+seed=N`` selects the seed (1 by default), and ``+trace=LINE`` prints each result that involves the line given in hexadecimal. Eight seeds passed before the read queue, and seeds 1 and 2 pass with it, with the row decode in the output stage and with the issue held for a cycle after quiesce, which the testbench's model of the issue rules holds as well.

The lookup keeps the former serial way choice, with the partition rule in front of the classes, as a simulation-only reference. Two assertions (``classes_match_reference``, ``aging_matches_reference``) require the invalid way, the victim way and the aged SRRIP state of every operation to equal it, because no testbench checks which legal way is chosen. They run in every simulation of the unit, so the slice test and the top-level tests check the placements of the relocating policy as well. The timing of the lookup and decision stages is given in the chapter on timing.
