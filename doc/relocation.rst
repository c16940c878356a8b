Relocation and inclusion policies
=================================

In the relocating policy an LLC victim that cores still hold is moved to another set of the same slice instead of being back-invalidated. The move is carried out by ``sol_reloc``, one per slice, which holds two relocation slots and a bitmap of the sets that can take a line. The moved line keeps its directory entry in its home directory set, and the entry records where the line now lives (``ptr_set``, ``ptr_way``) and whether it is dirty (``reloc_dirty``). When the last core that holds a relocated line lets it go, a slot brings the line back to its home set, or writes it to memory if the home set has no room.

Every step of a move is an operation of the tag pipeline, issued by the slot like a tracker operation, so rows are only ever changed by the pipeline's row write and every lock and line compare applies to moves as well.

Policies
--------

The inclusion policy is a field of the active configuration (``cfg_t.incl``). It decides what happens to a read miss's LLC victim that cores hold.

.. list-table::
   :header-rows: 1

   * - policy
     - victim choice among allowed ways
     - a chosen victim that cores hold
   * - relocating
     - an invalid way, else a valid way without holders by the replacement policy, else a way with holders by the replacement policy
     - moved to another set by a slot, its directory entry kept
   * - classic
     - an invalid way, else any valid way by the replacement policy
     - back-invalidated (an inclusion victim), its directory entry reused by the new line
   * - non-inclusive
     - as classic
     - dropped from the LLC, written back when dirty, its directory entry kept with ``llc_absent`` set

A way is allowed when it is in the requester's partition mask, not retired, not quarantined, not locked and not relocated. A relocated way is never chosen as a victim in any policy. A miss whose set has no allowed way replays.

In the relocating policy a victim with holders is chosen only when every allowed way is held, so replacement never takes a held line while another way qualifies. The tag pipeline checks this with a concurrent assertion. The new line needs a directory entry of its own, because the victim keeps its entry. It takes a free entry or, when the directory set is full, returns a directory victim as usual, and the miss replays after the directory victim has been released. A directory victim whose line is the chosen LLC victim is therefore back-invalidated first, and the replayed miss then finds the line without holders (design-review finding R3).

Relocating mode never back-invalidates a line because of LLC replacement, so the inclusion-victim counter stays at zero. Back-invalidations caused by directory replacement are directory victims and are counted as such.

Relocation bitmap
-----------------

``sol_reloc`` keeps one bit per LLC set (``LLC_SETS`` bits in flops). The bit is set when the set has a way that is not retired and not quarantined and that is either invalid or valid without holders and not relocated. A second level keeps one bit per group of 64 sets, the OR of its group (one group in the reduced build).

The tag pipeline recomputes the bit of a set from the row it writes, in the cycle of every row write, and sends it to ``sol_reloc`` (``bit_valid``, ``bit_set``, ``bit_value``). Since every tag change passes through that write, the bitmap is exact for the active retired mask. After reset every bit is one, which matches the invalid rows written by initialization. A change of the retired mask at a commit can leave bits set that no longer hold. This is safe, because the bitmap is only a hint and the placement operation decides on the row itself.

A search takes two cycles. The first finds the first group at or after a rotating pointer whose bit is set, and the second finds the first set of that group at or after the pointer whose bit is set, the victim's home set excluded. The pointer then moves to the set after the one found. One search runs per cycle in the slice, and the slots take turns.

Slots
-----

A slot holds one line on the move: the line, its home set, its partition, its dirty bit, its two data beats with their poison bits, and its progress. There are two slots per slice (``RELOC_SLOTS``). A slot is claimed by the tag pipeline in the decision stage of the operation that hands it a line and is loaded in the cycle the result leaves the pipeline. The pipeline never hands a line to a slot that is free only in its own view. An operation that needs a slot when none is free writes nothing and returns ``RES_REPLAY``.

A slot takes a line in one of two ways.

.. list-table::
   :header-rows: 1

   * - kind
     - handed over by
     - data
   * - relocation
     - the decision of a read miss whose victim has holders (relocating policy)
     - read from the victim's way by that decision, ``DEST_RELOC``
   * - return
     - a ``TP_MOVE_TAKE`` issued by a tracker once the last holder of a relocated line has left
     - read from the relocated way by the take, ``DEST_RELOC``

Relocation sequence
~~~~~~~~~~~~~~~~~~~

Victim V lives in home set H, way v, and is held by cores. Its directory entry is entry e of the directory row of H.

1. The read miss writes its own tag into (H, v), reads V's beats into the slot and hands the slot V's line, H, V's partition, V's dirty bit from its tag, and e. The slot holds V's line and a lock on entry e from this cycle on.
2. The slot searches the bitmap for a set R other than H and issues ``TP_MOVE_PLACE`` on R.
3. The placement chooses way t of R: an invalid way first, else a valid way without holders by the replacement policy, among the ways of R that are not retired, not quarantined, not locked, not relocated, and in V's partition mask. If R has none, the slot searches again. After ``reloc_limit`` sets without success within the mask (at least one), the placement accepts any way of R that meets every other condition (design-review case S4), and the slot keeps searching in this way until a placement succeeds. A failed search, an empty bitmap or a set whose candidates are all locked only delays the move.
4. The placement writes V's tag into (R, t) with ``relocated`` and ``priv`` set, ``dirty`` clear and ``home`` = H. The line that was in (R, t) leaves the LLC as an ordinary victim without holders: dropped when clean, read into a writeback entry when dirty, after the line compare. The slot holds a lock on (R, t) from this result on.
5. The slot writes both beats into (R, t) and waits until the data array has accepted them.
6. The slot issues ``TP_MOVE_POINTER`` on H, which sets ``ptr_valid``, ``ptr_set`` = R, ``ptr_way`` = t and ``reloc_dirty`` = V's dirty bit in entry e. The relocation counter counts at this result.
7. The slot releases its line and its locks in the cycle it sees that result and is free from the next cycle.

Between steps 1 and 6 V can be reached neither from H nor through a pointer, but every request for V waits for the slot on the line compare, and entry e and way t are locked, so no request ever finds the line in two places or in none.

Return sequence
~~~~~~~~~~~~~~~

A relocated line V at (R, t) whose last holder leaves is returned by the tracker that saw its directory entry freed.

1. A ``TP_EVICT``, ``TP_WRITEBACK`` or ``TP_DIR_RELEASE`` that frees an entry with ``ptr_valid`` clears the entry and returns ``ret_valid`` with the location (R, t) in ``data_set`` and ``way`` and the final dirty bit (``reloc_dirty``, or set by a WriteBack or a dirty release).
2. The tracker writes its dirty data, if it has any, into (R, t) and waits until the data array has accepted it. It keeps V as its line (or secondary line) throughout (design-review finding R4).
3. The tracker issues ``TP_MOVE_TAKE`` on R with V's line, t and the dirty bit. The take checks that (R, t) holds V relocated, invalidates it, reads both beats into a slot and hands the slot V's line, home set, partition (from the tag) and dirty bit. The tracker gives up the line in the cycle of that result and the slot holds it from the same cycle. A take that finds no free slot replays.
4. The slot issues ``TP_MOVE_PLACE`` on H in home mode. It chooses a way by the rules of step 3 above within V's partition mask, never outside it, and writes V's tag there with ``relocated`` and ``priv`` clear and ``dirty`` as carried. The slot writes both beats into that way, holding a lock on it until the data array has accepted them, and frees.
5. When H has no such way, the placement writes nothing to H and, when V is dirty, allocates a writeback entry. The slot writes both beats into the entry and releases it, and the line is then covered by the memory lines. A clean V is dropped.

A return places the line in exactly one try. It is never counted as a relocation.

Tag pipeline operations
-----------------------

The three move operations are granted ahead of every tracker operation. They obey the same row, bank and data-return spacing rules as ``TP_READ``, and a placement reserves a writeback entry at issue like a read.

.. list-table::
   :header-rows: 1

   * - operation
     - row
     - rows written
     - result
   * - ``TP_MOVE_PLACE``
     - target set (``op.set``)
     - tag row: V's tag into the chosen way, replacement state updated, the occupant evicted
     - ``RES_DONE`` with the way, or ``RES_REPLAY`` when no way qualifies (the slot then searches again)
   * - ``TP_MOVE_POINTER``
     - home set of the line
     - directory row: pointer and ``reloc_dirty`` of entry ``op.dir_way``
     - ``RES_DONE``
   * - ``TP_MOVE_TAKE``
     - ``op.set`` = R
     - tag row: way ``op.way`` invalidated
     - ``RES_DONE`` with the slot, or ``RES_REPLAY`` without a free slot

Results carry their source (a tracker or a slot) and its index, so the slots and the trackers take only their own.

Requests to relocated lines
---------------------------

A lookup never matches a tag with ``relocated`` set. A request whose directory entry has ``ptr_valid`` is served as a hit at (``ptr_set``, ``ptr_way``): the data read goes there, and the result gives that location in ``data_set`` and ``way``. Every grant, snoop and directory change is that of an ordinary hit. Dirty snoop data and WriteBack data are written at that location, and where an ordinary hit would set the LLC ``dirty`` bit the operation sets ``reloc_dirty`` instead, because the tag row of R is not part of the operation. A pointer hit takes the same pipeline as any hit, so its first data beat keeps the hit latency of the chapter on the interface.

Classic and non-inclusive policies after a switch can leave relocated lines in place. They stay reachable through their pointers and return home when their last holder leaves, in every policy.

Non-inclusive policy
--------------------

A victim with holders is dropped from the LLC. When dirty it is read into a writeback entry and written to memory. Its directory entry keeps the holders and gets ``llc_absent``. A request whose entry has ``llc_absent`` set needs a way in the LLC as on a miss. When the entry is exclusive to another core, that core is snooped first, and a dirty answer supplies the data. Otherwise (a clean answer or sharers only) memory is current and the line is read from memory. Either way the data is written into the new way and ``llc_absent`` is cleared. A WriteBack to an LLC-absent line writes its data to memory through a writeback entry and frees the entry. A directory victim whose entry is LLC-absent sends its dirty data to memory the same way (design-review finding R19). A read error on an LLC-absent line undoes only the way and the sharer bit that the request added (R18).

Locks and line compare
----------------------

Each slot publishes one location record (``loc_rec_t``): entry e of H from the hand-over of a relocation to its pointer result, and the chosen way from a placement result until its beats are accepted. The tag pipeline merges them with the tracker records, so a locked entry or way is never a victim, a directory victim or a placement target.

Each busy slot publishes its line. A new request for that line waits as it does for a line of the writeback buffer, and a victim or directory victim whose line is in a slot cancels its operation on the line compare. A hand-over to a slot, in step 1 of either sequence, happens in the cycle the result is seen, so the request allocated in that cycle compares with the result's ``vic_line`` as for an inclusion victim.

Counters and events
-------------------

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - relocations
     - every ``TP_MOVE_POINTER`` result, one per completed relocation
   * - inclusion victims
     - every LLC victim with holders that is back-invalidated (classic policy only)
   * - directory victims
     - every directory entry taken from holders to make room, in every policy

Errors during a move
--------------------

A beat with an uncorrectable data error is read into the slot poisoned and logged by the data array, and written to the target with its poison, so the error is never returned silently and nothing else is lost. A single-bit error is corrected on the read. An uncorrectable tag at the target of a placement quarantines that way, which is then no candidate. A take that finds (R, t) quarantined still moves the line, because the pointer is the authority for its location. The quarantined way stays until invalidated by set and way.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cfg_i``
     - in
     - active configuration (``reloc_limit``)
   * - ``bit_valid_i``, ``bit_set_i``, ``bit_value_i``
     - in
     - bitmap update from the tag row write
   * - ``slot_free_o``
     - out
     - registered, one bit per slot
   * - ``take_valid_i``, ``take_i``
     - in
     - a line handed to the slot named in it, in the result cycle
   * - ``op_valid_o``, ``op_o``, ``op_grant_i``
     - out, out, in
     - move operations, one per slot, granted by the issue arbiter
   * - ``res_valid_i``, ``res_i``
     - in
     - results of the tag pipeline
   * - ``data_rsp_valid_i``, ``data_rsp_i``
     - in
     - data array beats with ``DEST_RELOC``
   * - ``wr_valid_o``, ``wr_o``, ``wr_ready_i``
     - out, out, in
     - data array writes
   * - ``wbdata_valid_o``, ``wbdata_o``, ``wb_release_valid_o``, ``wb_release_o``
     - out
     - beats and release of a writeback entry of a return to memory
   * - ``loc_o``
     - out
     - location record per slot
   * - ``lines_o``
     - out
     - line per slot, valid while busy
   * - ``idle_o``
     - out
     - no slot is busy

Verification
------------

The unit testbench (``dv/unit/reloc``) runs ``sol_reloc`` with 256 sets in four groups on seeds 1 and 2 (``make unit-reloc``) and at full size on seed 3 (``make unit-reloc_full``). A model of the tag pipeline grants the move operations after a random delay and answers each with a result at least six cycles later. Placements replay at random or for a forced number of tries, home placements find no way or are cancelled, and pointer operations replay now and then. Hand-overs go only to free slots and relocations only to the first slot, each followed by its two data beats three and four cycles later, and some returns are handed over for a drop. Tracker results and data beats for other destinations are mixed in, the write port withholds its ready at random, and bitmap updates arrive at random.

A reference model keeps the bitmap and the search pointer and checks each placement target against the search order (the rest of the pointer's group, the start of that group, then the following groups), allowing for bits that changed while the search ran. It follows each slot through its sequence and checks every operation field by field, the placement mode against ``reloc_limit`` as sampled at the hand-over, every write, writeback beat and release with its data and poison, and the location records, lines, free bits and ``idle_o`` in every cycle. It also checks the handshakes and bounds the cycles a slot spends of its own on each move.

Directed phases cover an empty bitmap, a bitmap holding only the home set, single bits around the pointer, a few bits across groups, the search limit at 0, 1, 3 and 15 with a register change during a move, sixty replays in a row, returns to a full home set with clean and dirty lines, both slots busy while grants are withheld, and resets in the middle of moves followed by a check that an untouched bit reads as set. The testbench prints ``N passed, M failed`` and exits with an error on any failure. The plusarg ``+seed=N`` selects the seed, ``+trace`` prints every event at the ports, and ``+dump`` prints every valid output in each cycle, so that two runs can be compared line by line. The three runs pass.
