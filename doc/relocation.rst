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
     - as relocating
     - dropped from the LLC without a snoop, written back when dirty, its directory entry kept with ``llc_absent`` set and its pointer cleared

A way is allowed when it is in the requester's partition mask, not retired, not quarantined, not locked and not relocated. A relocated way is never chosen as a victim in any policy. Placements keep at least one way of every partition's mask free of relocated lines in every set (see the relocation sequence), but only under the masks and the retired ways in force when they place. A later commit can leave a partition a set in which every way of its mask that is not retired holds a relocated line, and a miss there moves one of these lines out (see the move-on sequence). Any other miss whose set has no allowed way replays, which lasts only while ways are locked. A WriteBack that takes a way for its line chooses among all ways outside the retired ones. When none of them can be taken, for example because each holds a relocated line, and none of them is locked, it writes its line to memory and moves nothing (chapter on the tag pipeline, section LLC-absent entries).

In the relocating policy a victim with holders is chosen only when every allowed way is held, so replacement never takes a held line while another way qualifies. A victim whose directory entry is quarantined is never chosen, because its holders are unknown. The tag pipeline checks this with a concurrent assertion. The new line needs a directory entry of its own, because the victim keeps its entry. It takes a free entry or, when the directory set is full, returns a directory victim as usual, and the miss replays after the directory victim has been released. When the directory set is full and no slot is free, the result is ``RES_DIR_VICTIM``. A directory victim whose line is the chosen LLC victim is therefore back-invalidated first, and the replayed miss then finds the line without holders (design-review finding R3).

Relocating mode never back-invalidates a line because of LLC replacement, so the inclusion-victim counter stays at zero. Back-invalidations caused by directory replacement are directory victims and are counted as such.

Relocation bitmap
-----------------

``sol_reloc`` keeps one bit per LLC set (``LLC_SETS`` bits in flops). The bit is set when the set has a way that is not retired and not quarantined and that is either invalid or valid without holders and not relocated. A second level keeps one bit per group of 64 sets, the OR of its group (one group in the reduced build).

The tag pipeline recomputes the bit of a set from the row it writes, in the cycle of every row write, and sends it to ``sol_reloc`` (``bit_valid``, ``bit_set``, ``bit_value``). Since every tag change passes through that write, the bitmap is exact for the active retired mask. After reset every bit is one, which matches the invalid rows written by initialization. A commit that adds retired ways can leave bits set that no longer hold. This is safe, because the bitmap is only a hint and the placement operation decides on the row itself, and such a bit is rewritten by the next operation on its set, which is at the latest the retirement walk's read or the failed placement. A commit that removes ways from the retired mask could leave bits clear although the ways it frees are invalid, so every bit is set in the cycle after such a load, whatever else the commit changes. A row write in that cycle would take precedence, but none can occur, because the pipelines are empty at a load.

A search takes two cycles. The first finds the first group at or after a rotating pointer whose bit is set, wrapping around, and the second finds the first set of that group at or after the pointer whose bit is set, wrapping within the group, the victim's home set and the set it left excluded. The pointer then moves to the set after the one found, or after the searched group when nothing was found, so a failed search never repeats itself. One search starts per cycle in the slice, and the slots take turns.

The first stage reads the group bits and the second stage the set bits, each as left by the updates of the cycles before it, so an update in the cycle of a stage is not seen by that stage. The pointer that a search starts from is the one left by the search before it, also when the two run back to back. When no group bit is set, the search fails and the pointer stays. A slot whose search fails searches again. A failed search is not a failed placement and does not count towards ``reloc_limit``.

Slots
-----

A slot holds one line on the move: the line, its home set, its partition, its dirty bit, its two data beats with their poison bits, and its progress. There are two slots per slice (``RELOC_SLOTS``). The last slot never takes a relocation. Returns always finish, so a tracker that waits for a slot to return a line always gets one, and slots and trackers cannot wait on each other in a cycle.

A slot is claimed by the tag pipeline in the decision stage of the operation that hands it a line and is loaded in the cycle the result leaves the pipeline. The pipeline never hands a line to a slot that is free only in its own view, and a claim whose operation is cancelled on the line compare is dropped. An operation that needs a slot when none is free to it writes nothing and returns ``RES_REPLAY``. The relocating slot goes to the trackers that wait for it in turn (section Turn of the relocating slot). A slot that frees, or that drops its location record, counts as a release for trackers waiting to replay, as a freed tracker does.

A slot takes a line in one of two ways.

.. list-table::
   :header-rows: 1

   * - kind
     - handed over by
     - data
   * - relocation
     - the decision of a read miss whose victim has holders (relocating policy), or the take of an evacuation or of a move-on
     - read from the victim's way by that decision, ``DEST_RELOC``
   * - return
     - a ``TP_MOVE_TAKE`` issued by a tracker once the last holder of a relocated line has left
     - read from the relocated way by the take, ``DEST_RELOC``

Relocation sequence
~~~~~~~~~~~~~~~~~~~

Victim V lives in home set H, way v, and is held by cores. Its directory entry is entry e of the directory row of H.

1. The read miss writes its own tag into (H, v), reads V's beats into the slot and hands the slot V's line, H, V's partition, V's dirty bit from its tag, and e. The slot holds V's line and a lock on entry e from this cycle on.
2. The slot searches the bitmap for a set R other than H and issues ``TP_MOVE_PLACE`` on R.
3. The placement chooses way t of R: an invalid way first, else a valid way without holders by the replacement policy, among the ways of R that are not retired, not quarantined, not locked, not relocated, and in V's partition mask. A way is also refused when taking it would leave some partition with no way of its mask in R that is neither relocated nor retired (partitions whose mask is wholly retired excepted), so every partition keeps a victim in every set. If R has no candidate, the placement returns ``RES_REPLAY`` and the slot searches again, except that a slot that already holds its slice tries R again after a cancel (section Forward progress). After ``reloc_limit`` failed placements within the mask (a value of zero counts as one), the placement (``PLACE_ANY``) accepts any way of R that is not retired, not quarantined, not locked, not relocated and not held, in any partition's mask and without the partition rule (design-review case S4 and rows PL1 to PL3), and the slot keeps searching in this way until a placement succeeds. Such a placement may take the last usable way of a partition in R, and a miss of that partition in R then moves the line on (section Move-on sequence). Every ``RES_REPLAY`` counts as a failure, whether for lack of a way, for locks or for a cancel. ``reloc_limit`` is sampled when the slot takes the line. A failed search, an empty bitmap or a set whose candidates are all locked only delays the move. The refusal of a commit that retires too many ways (chapter on registers, section Configuration and commit) keeps ways that a placement past the limit can take in every slice, and a slot that keeps failing holds the slice until it finds one (section Forward progress), so every relocation is placed within the bound of the chapter on the interface (section Completion bound).
4. The placement writes V's tag into (R, t) with ``relocated`` and ``priv`` set, ``dirty`` clear and ``home`` = H. The line that was in (R, t) leaves the LLC as an ordinary victim without holders: dropped when clean, read into a writeback entry when dirty, after the line compare. The slot holds a lock on (R, t) from this result on.
5. The slot writes both beats into (R, t) and waits until the data array has accepted them.
6. The slot issues ``TP_MOVE_POINTER`` on H, which sets ``ptr_valid``, ``ptr_set`` = R, ``ptr_way`` = t and ``reloc_dirty`` = V's dirty bit in entry e. The relocation counter counts at this result. Entry e is locked and V's line is held by the slot, so the pointer operation finds e valid for V unless an uncorrectable error has hit it since step 1 (section Errors during a move).
7. The slot releases its line and its locks in the cycle it sees that result and is free from the next cycle.

Between steps 1 and 6 V can be reached neither from H nor through a pointer, but every request for V waits for the slot on the line compare, and entry e and way t are locked, so no request ever finds the line in two places or in none.

Return sequence
~~~~~~~~~~~~~~~

A relocated line V at (R, t) whose last holder leaves is returned by the tracker that saw its directory entry freed.

1. A ``TP_EVICT``, ``TP_WRITEBACK`` or ``TP_DIR_RELEASE`` that frees an entry with ``ptr_valid`` clears the entry and returns ``ret_valid`` with the location (R, t) in ``data_set`` and ``way`` and the final dirty bit (``reloc_dirty``, or set by a WriteBack or a dirty release).
2. The tracker writes its dirty data, if it has any, into (R, t) and waits until the data array has accepted it. It keeps V as its line (or secondary line) throughout (design-review finding R4).
3. The tracker issues ``TP_MOVE_TAKE`` on R with V's line, t and the dirty bit. The take invalidates (R, t), reads both beats into a slot and hands the slot V's line, home set, partition (from the tag) and dirty bit. Way t holding anything but V relocated is a design fault, and an assertion flags it. A take that finds (R, t) quarantined still moves the line, because the pointer is the authority for its location, but hands it over with ``PLACE_DROP`` so that the corrupt partition field is never used. The tracker gives up the line in the cycle of that result and the slot holds it from the same cycle. A take that finds no free slot replays.
4. The slot issues ``TP_MOVE_PLACE`` on H in home mode (``PLACE_HOME``). It chooses a way by the rules of step 3 above within V's partition mask, never outside it, and writes V's tag there with ``relocated`` and ``priv`` clear and ``dirty`` as carried. The slot writes both beats into that way, holding a lock on it until the data array has accepted them, and frees.
5. When H has no such way, the placement returns ``RES_DONE`` without a way and writes nothing to H, and when V is dirty it allocates a writeback entry (``vic_wb``). The slot writes both beats into the entry and releases it, and the line is then covered by the memory lines. A clean V is dropped. A home placement that returns ``RES_REPLAY`` (a cancel on the line compare) is issued again as ``PLACE_DROP``, which only allocates the writeback entry of a dirty line and never touches the row, so a return ends after at most two operations.

A return is never counted as a relocation.

Move-on sequence
~~~~~~~~~~~~~~~~

The placement rule keeps a usable way of every partition's mask only under the masks and retired ways in force when a line is placed. A usable way of a partition is a way of its mask that is neither retired nor relocated, and a locked or quarantined way counts as usable. After a commit that narrows a mask or retires ways, a partition can have no usable way in a set because every remaining way of its mask holds a relocated line. A read miss of line L in set H whose partition has no usable way in H moves such a relocated line V out of its way r instead of replaying, when r is not retired, not locked and not quarantined. V's home set is H' and its directory entry is e in the directory row of H'. The classic and non-inclusive policies keep the relocated lines of an earlier relocating period, so the move-on acts in every policy, each in its own way.

1. The ``TP_READ`` returns ``RES_MOVE_ON`` and writes nothing. The result carries V in ``dvic_line``, (H, r) in ``data_set`` and ``way`` with ``way_valid`` set, which claims the way, and ``dir_valid`` clear. V is sent on the line compare as a directory victim is, so a tracker or slot that holds V cancels the read. The lowest such way is taken. A miss in a set holding a quarantined tag returns ``poison_err`` first, as any miss there does, while a read of an LLC-absent line ignores the quarantined tag and may move a line on.
2. The tracker holds V as its secondary line and (H, r) in its location record, and issues ``TP_DIR_RELEASE`` with ``op.move_on`` set, ``op.line`` = V, ``op.set`` = H and ``op.way`` = r. This home pass works on the rows of H' and looks for e by V's tag. The table below gives its outcomes.
3. After a home pass with ``ret_valid`` the tracker issues ``TP_MOVE_TAKE`` with ``op.move_on`` set on (H, r), with ``ret_dirty`` as ``op.dirty`` and e as ``op.dir_way``. With ``op.place`` = ``PLACE_MASK`` the take hands V to a slot that may relocate, as a relocation with V's partition from the tag, the dirty bit, entry e and H as the set it leaves. With ``PLACE_DROP`` it hands V to any free slot as a return with ``drop`` set. Either take invalidates r and reads both beats into the slot, and returns ``RES_REPLAY`` while no fitting slot is free.
4. A relocating slot goes on from step 2 of the relocation sequence, and its search excludes H as well as H', so V never goes back into the set it left. A dropping slot writes a dirty V to memory through a writeback entry and drops a clean one.
5. The tracker's record gives up r at the take's result, and from that result the tracker reserves r (``reserve_o``) until the result of its next ``TP_READ`` that is ``RES_DONE`` or ``RES_MOVE_ON``, or until it frees. In the next cycle the tracker drops V and the rest of its record and issues its ``TP_READ`` again, which finds r invalid unless another miss of the set took it first.

.. list-table::
   :header-rows: 1

   * - home pass finds
     - rows written
     - result, and what the tracker does next
   * - e pointing at (H, r), relocating policy
     - pointer and ``reloc_dirty`` of e cleared
     - ``ret_valid`` and ``stale``, ``ret_dirty`` = ``reloc_dirty``, e in ``dir_way`` with ``dir_valid``. The record locks e from this result on, and the take relocates V (``PLACE_MASK``). It counts as a relocation at the slot's pointer operation.
   * - e pointing at (H, r), classic policy
     - none
     - ``snp_targets`` = e's holders with SnpInvalidate, e in ``dir_way`` with ``dir_valid``, and an inclusion victim is counted. The tracker locks e, snoops the holders and goes on as for a relocated directory victim: ``TP_DIR_RELEASE`` without ``move_on`` frees e and returns ``ret_valid`` with (H, r), dirty data is written there, and a take without ``move_on`` returns V home or to memory.
   * - e pointing at (H, r), non-inclusive policy
     - e made LLC-absent, its pointer cleared
     - ``ret_valid`` without ``stale``, ``ret_dirty`` = ``reloc_dirty``, e in ``dir_way`` with ``dir_valid``. The take drops V (``PLACE_DROP``), as the policy drops a held victim.
   * - no entry and no home tag of V (e was lost)
     - none
     - ``ret_valid`` without ``stale`` and with ``ret_dirty`` set, because the dirty bit was lost with e, and ``dir_valid`` clear. The take drops V, which is written to memory. The pass reports the loss as a pointer operation does (section Errors during a move) and sets the same flag.
   * - an entry of V that does not point at (H, r), or a home tag of V
     - none
     - ``ret_valid`` without ``stale`` or ``ret_dirty``, and ``dir_valid`` clear. The copy at (H, r) lost its pointer earlier and is older than the home copy or entry, so the take drops it without a write.

The loss report of the fourth row is an ``ERR_DIR_UE`` record with the directory set of H', the entry of the row's uncorrectable error or else its lowest quarantined entry (zero when it has none), V's line in ``line``, and the syndrome found or the quarantine mark. It takes the place of any other error of the pass. V then keeps its holders without an entry or a tag, which the rules of marked sets cover as for a line dropped after its entry was lost on the move.

Each step of a move-on is an operation of the tag pipeline, and the cost it adds to the read is given in the chapter on the interface (section Completion bound). After the take, r is the only usable way of the partition in H. A reservation locks r against the placements of relocations within the mask and past ``reloc_limit``, and against no other operation, so no tracker ever waits for it. The write register of every tracker's take claims its way for such placements until the tracker's reservation is in the lock sample. A line that another miss, a WriteBack or a return puts in r is not relocated and gives the partition a usable way, and it is a candidate of the read's replacement choice. A slot that holds its slice (section Forward progress) ignores reservations, so that each tracker locks at most one way. A read therefore moves lines on at most once between two commits, and once more for each hold it meets. The classic path reserves r in the same way from its take. A move-on that ends in a drop or a back-invalidation counts no relocation.

These events can meet a move-on.

.. list-table::
   :header-rows: 1

   * - event
     - handling
   * - e lost after the home pass
     - The slot's pointer operation finds e quarantined and drops V as a relocation does.
   * - (H, r) quarantined at the take
     - The take still moves V, because the pointer was the authority for its place. It hands V over with the requester's partition (``op.part``), which V's tag keeps from then on, instead of the partition field of the damaged tag. The way keeps its quarantine mark until it is released by set and way.
   * - Evict or WriteBack of V from a core
     - A tracker allocated before the read's line compare cancels the read. One allocated later waits behind the secondary line of the moving tracker and then for the slot's line, and acts on V where it then is.
   * - return of V
     - The returning tracker or slot holds V, so the read is cancelled and replays, and finds r free after the take of the return.
   * - two misses of the set that need a way of r's partition
     - The claim of the first result and the record of its tracker lock r, so the second one replays. A miss that chose r before the lock is cancelled on V by the line compare.
   * - commit during the move-on
     - The steps after the read follow the policy of the home pass. The slot's placement follows the configuration in force when it issues, and the replayed read follows the new masks.
   * - retirement walk during the move-on
     - A walker that reads V in a way retired by the commit issues an evacuation of V by address, which waits behind the tracker and then the slot as any request for V does. It then finds V outside the retired ways and completes without change.
   * - set/way release of a quarantined way of H'
     - Between the home pass and the slot's record e is at home without a tag. The tracker's record locks e, so the pointer walk of the release replays on it instead of acting on V.

Turn of the relocating slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker owes a relocation from the result of a home pass that cleared the pointer of the line it moves (a move-on or an evacuation of a relocated line in the relocating policy, ``ret_valid`` and ``stale`` set) until the result of its take that hands the line to a slot (``owed_o``, from registers). A tracker waits for the relocating slot from a result of its own that replayed because that slot was not free to it, from a relocating miss, an evacuation at home or a relocating take, until its next result that did not. The tag pipeline keeps a turn holder, the first tracker at or after a rotating pointer that owes or waits, and the pointer moves past the holder once it does neither. While a holder exists, only its operations may claim the relocating slot, and a return or a drop may claim only the last slot, so that no return takes the relocating slot ahead of the holder. A change of holder counts as a release for replaying trackers. With no holder, the slots go to whichever operation finds them free. Each tracker that needs the relocating slot therefore waits for at most the job in progress and one job for each of the other G - 1 general trackers.

Forward progress
~~~~~~~~~~~~~~~~

A relocating slot whose failed placements reach max(``reloc_limit``, 1) + T + 2 holds its slice (``hold_o``) until its placement succeeds or the slot frees. While a slot holds:

* a tracker whose current request has had no operation granted keeps its operation back (it is parked), so no new work starts in the slice. Internal requests are not parked, because they run one at a time outside walker jobs and the jobs run only while every slot is free,
* a placement of the holding slot that is cancelled on the line compare, and whose slot held before its result, returns the way it chose (``cancel`` and ``way`` of the result), and the slot tries the same set again with that way in its skip record (``skip_o``: the set and a way mask), which the tag pipeline treats as locked ways of that set for every operation,
* a placement of the holding slot that finds no way clears the skip record and the slot searches the bitmap again, as before,
* the holding slot ignores the reservations of move-ons.

The skip record is cleared at the result of the successful placement, when the hold falls and at reset, and its clearing counts as a release for replaying trackers. Within B of the hold every tracker that had an operation granted has finished or waits for a relocation slot or a line that a slot or an owing tracker holds, and the trackers that wait lock at most one way each that a placement past the limit can take. The chapter on the interface (section Completion bound) derives the bound P_max of a relocation from this and from the limit K of retired ways.

Tag pipeline operations
-----------------------

The three move operations are granted ahead of every tracker operation. They obey the same row and bank spacing rules as every operation. A placement and a take also obey the data-return spacing of ``TP_READ``, and a placement reserves a writeback entry at issue like a read. A pointer operation reads no data.

.. list-table::
   :header-rows: 1

   * - operation
     - row
     - rows written
     - result
   * - ``TP_MOVE_PLACE``
     - target set (``op.set``)
     - tag row: V's tag into the chosen way, replacement state updated, the occupant evicted
     - ``RES_DONE`` with the way (``way_valid``), ``RES_DONE`` without a way and with ``vic_wb`` for a home or drop placement of a dirty line, or ``RES_REPLAY`` when a relocation finds no way or the operation is cancelled. A drop placement with ``op.way_valid`` also invalidates way ``op.way`` of its row when that way still holds the line relocated and readable
   * - ``TP_MOVE_POINTER``
     - home set of the line
     - directory row: pointer and ``reloc_dirty`` of entry ``op.dir_way``, or the entry written back quarantined without a pointer when it is lost
     - ``RES_DONE``, with ``stale`` set when the entry is lost
   * - ``TP_MOVE_TAKE``
     - ``op.set`` = R
     - tag row: way ``op.way`` invalidated
     - ``RES_DONE`` with the slot, or ``RES_REPLAY`` without a free slot

Results carry their source (a tracker or a slot) and its index, so the slots and the trackers take only their own. A take with ``op.move_on`` set hands its line to a slot that may relocate, or with ``op.place`` = ``PLACE_DROP`` to any free slot as a return with ``drop`` set (section Move-on sequence). A hand-over names the set the line leaves (``reloc_take_t.source``), which a relocating slot's search excludes besides the line's home set.

Requests to relocated lines
---------------------------

A lookup never matches a tag with ``relocated`` set. A request whose directory entry has ``ptr_valid`` is served as a hit at (``ptr_set``, ``ptr_way``): the data read goes there, and the result gives that location in ``data_set`` and ``way``. The check stage tests the write wait of the pointer's sub-bank (``data_wr_wait_i``), not the home bank's, and replays the operation while it is set, so hits through pointers cannot starve a write. Every grant, snoop and directory change is that of an ordinary hit. Dirty snoop data and WriteBack data are written at that location, and where an ordinary hit would set the LLC ``dirty`` bit the operation sets ``reloc_dirty`` instead, because the tag row of R is not part of the operation. A pointer hit takes the same pipeline as any hit, so its first data beat keeps the hit latency of the chapter on the interface.

Classic and non-inclusive policies after a switch can leave relocated lines in place. They stay reachable through their pointers, return home when their last holder leaves and are moved on by a miss that needs their way, in every policy.

Non-inclusive policy
--------------------

A victim with holders is dropped from the LLC without a snoop. When dirty in the LLC it is read into a writeback entry and written to memory. Its directory entry keeps the holders and state, gets ``llc_absent`` and loses its pointer. The miss then needs an entry of its own, as in the relocating policy. The chapter on the tag pipeline (section LLC-absent entries) gives each operation on an absent entry.

A read whose entry has ``llc_absent`` set takes a way as a miss does and places the line there again. When other holders must be snooped (an exclusive owner, or the sharers of a ReadUnique), the fill waits for every answer. A dirty answer supplies the data, and after clean answers the line is read from memory, which is then current (design-review finding R14). A ReadShared that finds sharers only reads memory at once. A dataless Upgrade from a sharer leaves the line absent. A WriteBack from the owner of an absent line also takes a way and places the line there, dirty and without holders, and frees the entry. A directory victim whose entry is absent sends its dirty snoop data to memory through a writeback entry (R19). A read error on an absent line undoes only the way and the sharer bit that the request added (R18).

While the policy is non-inclusive, a line of a marked directory set that has neither an entry nor a tag may have lost an absent entry. A read of it therefore snoops every other core and fills from memory only after clean answers, as in every policy (section Errors during a move), and a WriteBack of it is kept and placed in the LLC after a dirty answer of its sender.

A commit that leaves the non-inclusive policy removes every absent entry at the full quiesce point before the load, and is refused while a directory set is marked (chapter on registers, section Configuration and commit).

Locks and line compare
----------------------

The tag pipeline merges the slot records (``loc_rec_t``) with the tracker records, so a locked entry or way is never a victim, a directory victim or a placement target. The reservations of the trackers (``way_rec_t``) lock their ways only for placements within the mask and past ``reloc_limit`` of a slot that does not hold, and the skip record of a holding slot locks its ways for every operation.

Each slot publishes one location record from the hand-over of a relocation until it is free, for entry e, and from a placement result until its beats are accepted, for the placed way. The lock on the placed way ends when the beats are accepted.

Each busy slot publishes its line from the cycle of the hand-over. The slot lines join the memory lines of the tracker unit, so a new request, a released waiter's recheck and the victim compare all see them, and a request for such a line waits as it does for a line of the writeback buffer. A hand-over to a slot (step 1 of a relocation, step 3 of a return) happens in the cycle the result is seen, so the request allocated in that cycle compares with the result's ``vic_line``. A relocating miss returns ``rel_valid`` with ``vic_line`` = V and ``vic_valid`` clear, so no snoop and no inclusion-victim event follow, and that compare uses ``vic_valid`` or ``rel_valid``. A take returns its line in ``vic_line`` the same way.

Counters and events
-------------------

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - relocations
     - every ``TP_MOVE_POINTER`` result that sets a pointer, one per completed relocation, including the moves of a move-on and of an evacuation
   * - inclusion victims
     - every LLC victim with holders that is back-invalidated, and every relocated line whose holders a move-on snoops in the classic policy. In the relocating policy only a held victim whose directory entry was lost to an uncorrectable error is counted (see Pipeline and tracker rules)
   * - directory victims
     - every directory entry taken from holders to make room, in every policy

Slots and configuration
-----------------------

A commit does not wait for the slots. Each placement uses the configuration that is active when it issues, so a move that spans a commit follows the new masks from its next placement on. The slot writes and the tracker writes share the data array's write port of their sub-bank through a round-robin choice in the slice. The writeback beats and releases of the slots go into ``sol_mem`` through a port of their own.

Pipeline and tracker rules
--------------------------

The tag pipeline and the tracker unit implement the chapter with these rules.

* A relocating miss whose held victim has no valid directory entry, which happens only in a set marked after an uncorrectable directory error, back-invalidates that victim as in the classic policy. Its holders are unknown, so every core is snooped with SnpInvalidate, and the inclusion-victim counter counts the victim. Such a victim is never handed to a slot, because no entry could take its pointer. The miss is therefore held to the bound of the Interface specification (section Completion bound).
* The partition rule of a placement refuses a way only when it is the last way of some partition's mask in the row that is neither relocated nor retired. A partition that already has no such way refuses nothing, and quarantined ways count as usable for the rule. Only placements within the mask (``PLACE_MASK``) are subject to it, not those past ``reloc_limit``, home placements or drops.
* A slot loads its location record one cycle after the result that gives it the entry or the way. For that cycle the registered result stands in as a record, and a relocating miss also claims its victim's entry in the write register, so the entry and the placed way are locked without a gap.
* A pointer hit changes the replacement state of neither its home row nor the row of the relocated way.
* A take returns ``RES_DONE`` with ``way_valid`` clear, ``rel_valid`` set and the line in ``vic_line``. The tracker clears its way from its location record at that result. It issues the take only once every array write it started has been accepted.
* A result whose way lies in another set than its row (a pointer hit or a return) claims no way of its row in the write register. The tracker's record locks the way from the result cycle on, and a relocated way is never a victim or target in the meantime.
* Replayed tracker operations also try again when a slot's free bit rises, a slot clears either half of its location record or its skip record, or the turn of the relocating slot passes to another tracker.
* The array write port of each sub-bank is shared by round robin between the slots and the tracker unit, and a write that the data array refuses keeps its turn until accepted.
* The writeback buffer of ``sol_mem`` takes the beats and releases of the slots on a port of their own beside the trackers' port, one message on each port in every cycle, so a run of tracker beats never delays or loses a slot beat. Neither port has a ready, because the tracker's beats are snoop data from the ingress. A writeback entry has one writer, so the two ports never name the same entry, and ``sol_mem_write`` and ``sol_slice`` assert this. A slot beat takes precedence over an array beat of its entry, as a tracker beat does.
* The slice's ``idle_o`` does not include the slots, because a commit does not wait for them.

Errors during a move
--------------------

A beat with an uncorrectable data error is read into the slot poisoned and logged by the data array, and written to the target with its poison, so the error is never returned silently and nothing else is lost. A single-bit error is corrected on the read. An uncorrectable tag at the target of a placement quarantines that way, which is then no candidate. A take that finds (R, t) quarantined moves the line as step 3 of the return describes. The quarantined way stays until invalidated by set and way.

An uncorrectable error in entry e between the hand-over and the pointer operation of a relocation loses V's holders, because no other entry records them. The pointer operation finds e quarantined, whether it finds the error itself or an earlier operation on the row did. It then acts as follows.

1. It writes both rows back with e still quarantined and its pointer fields clear, so the mark stays in the RAM and in the marked-set records.
2. It reports the loss as a directory error (``ERR_DIR_UE``) with the directory set and entry e, V's line in ``line`` and the syndrome found, which is the quarantine mark when an earlier operation found the error. The loss takes the place of any other error of that pass.
3. It counts no relocation and returns ``RES_DONE`` with ``stale`` set.
4. The slot then issues ``TP_MOVE_PLACE`` on R in drop mode (``PLACE_DROP``) with ``way`` = t and ``way_valid`` set. It invalidates (R, t) when that way still holds V, relocated and readable, and allocates a writeback entry for a dirty V, as the drop of a return does. The slot writes both beats into the entry and releases it. A clean V is dropped, because memory holds its value. A quarantined (R, t) is left as it is.
5. The slot is free after the release, or after the drop result for a clean V. It keeps its line and its lock on e until then, so every request for V waits.

V then has neither a tag nor an entry, and its former holders may still hold it, possibly written from E to M. Its directory set stays marked through the quarantined entry. A read in a marked directory set that finds neither an entry nor a tag, and no quarantined tag in its LLC set, therefore sends SnpInvalidate to every other core in every policy, takes a way and a new entry, and fills only after the answers. A dirty answer supplies the data and is written to the way as the new LLC value, and after clean answers the line is read from memory. A WriteBack in a marked set from a sender that no entry names snoops its sender and is kept only on a dirty answer (chapter on the tag pipeline, section ECC and quarantine).

A line dropped this way can be reached by no scan of a walker job, so a whole-cache invalidation must not release e or clear the marks. The first pointer operation that finds its entry lost therefore sets a flag of the tag pipeline that only reset clears, and while it is set the slice treats a whole-cache command as the non-inclusive policy does (chapter on maintenance, section Marked sets). The effects seen at the registers are given in the chapter on the interface.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``sol_reloc.sv``
     - slots, search turns, write port and writeback port sharing between the slots
   * - ``sol_reloc_bitmap.sv``
     - bitmap and group level in flops, the two search stages and the pointer
   * - ``sol_reloc_slot.sv``
     - one slot: its state, line, beats, operations, writes and location record

The unit alone has been synthesized at full size (4,096 sets in 64 groups) for the slow corner at 1,739 ps (``make synth-unit-sol_reloc``), with a worst setup slack of 538 ps on the search path and 49 ps of hold slack, about 38,600 cells. It has not been placed and routed on its own.

Slot timing at the ports
------------------------

A slot starts its search (relocation) or its placement (return) once both beats of its line have arrived. ``slot_free_o``, ``loc_o`` and ``lines_o`` come from registers. They change in the cycle after the hand-over, the result or the accepted write that changes them, so the tag pipeline and the tracker unit cover the line and the locks in the cycle of a hand-over or a placement result from the result itself (``vic_line``, the take's entry, ``data_set`` and ``way``). ``idle_o`` is the AND of ``slot_free_o``. A half of a location record or line that is not valid reads as zero.

A slot raises ``op_valid_o`` and keeps the operation stable until ``op_grant_i``, and drops it in the next cycle. It takes a result when ``res_i.src`` is ``SRC_SLOT`` and ``res_i.tracker`` is its index, and a beat when ``data_rsp_i.dest`` is ``DEST_RELOC`` and ``dest_id`` is its index. The slot's operations carry these fields, and every other field is zero.

.. list-table::
   :header-rows: 1

   * - field
     - ``TP_MOVE_PLACE``
     - ``TP_MOVE_POINTER``
   * - ``src``, ``tracker``
     - ``SRC_SLOT``, slot index
     - ``SRC_SLOT``, slot index
   * - ``line``, ``part``, ``dirty``, ``dir_way``
     - as handed over
     - as handed over
   * - ``set``
     - R from the search, or H
     - R
   * - ``way``, ``way_valid``
     - zero, or t and one for the drop after a lost entry
     - t, one
   * - ``place``
     - ``PLACE_MASK``, ``PLACE_ANY``, ``PLACE_HOME`` or ``PLACE_DROP``
     - zero

A take that finds (R, t) quarantined sets ``reloc_take_t.drop``, and the slot's first placement is then ``PLACE_DROP``. A pointer operation that returns ``RES_REPLAY`` is issued again. After a pointer result with ``stale`` set, the slot issues ``TP_MOVE_PLACE`` with ``PLACE_DROP``, ``set`` = R, ``way`` = t and ``way_valid`` set, and issues it again after ``RES_REPLAY``.

The data writes go out as beat 0 and then beat 1, each held with its payload until ``wr_ready_i``. The writeback beats of a return to memory are pulses on ``wbdata_valid_o`` (beat 0, then beat 1), and the release with ``drop`` clear follows in a later cycle. When both slots want the write port, or both want to send a writeback beat or release, they take turns.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cfg_i``
     - in
     - active configuration (``reloc_limit``, and ``retired`` for the refill of the bitmap)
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
   * - ``hold_o``
     - out
     - a slot has reached its failure allowance and holds the slice (section Forward progress)
   * - ``skip_o``
     - out
     - per slot, the set of the holding slot's placement and the ways found cancelled in it
   * - ``relocating_o``
     - out
     - a slot holds a line it relocates, from the hand-over until the slot is free (the directory half of its location record is valid)

Verification
------------

The unit testbench (``dv/unit/reloc``) runs ``sol_reloc`` with 256 sets in four groups on seeds 1 and 2 (``make unit-reloc``) and at full size on seed 3 (``make unit-reloc_full``). A model of the tag pipeline grants the move operations after a random delay and answers each with a result at least six cycles later. Placements replay at random or for a forced number of tries, home placements find no way or are cancelled, and pointer operations replay now and then. Hand-overs go only to free slots and relocations only to the first slot, each followed by its two data beats three and four cycles later, and some returns are handed over for a drop. Tracker results and data beats for other destinations are mixed in, the write port withholds its ready at random, and bitmap updates arrive at random. The retired mask changes at random and in a directed phase, by removing ways, adding them or both, and the model sets every bit when it loses a way. A slot that searches an empty bitmap must place its line as many cycles after a refill as after a row write. ``relocating_o`` is checked in every cycle against the slots that hold a relocation. The model of the tag pipeline also returns cancels, with the way it chose, and forces some relocations to fail until their slot holds. The reference model checks ``hold_o`` from the failure that reaches max(``reloc_limit``, 1) + T + 2 until the successful placement, the skip record of each slot against the ways cancelled since the hold in the set being retried, the retry of that set without a search, and the clearing of the record by a failure without cancel, by the success and by reset. A directed phase fails relocations with a search limit of 0 and 3 exactly up to the hold, with the limit register raised during the move, then gives three cancels on one set, a failure and a success, and a third round resets the unit during the hold.

A reference model keeps the bitmap and the search pointer and checks each placement target against the search order (the rest of the pointer's group, the start of that group, then the following groups), allowing for bits that changed while the search ran. It follows each slot through its sequence and checks every operation field by field, the placement mode against ``reloc_limit`` as sampled at the hand-over, every write, writeback beat and release with its data and poison, and the location records, lines, free bits and ``idle_o`` in every cycle. It also checks the handshakes and bounds the cycles a slot spends of its own on each move.

Pointer operations find their entry lost now and then, and the clearing drop placement that follows is replayed at random. Directed phases cover an empty bitmap, a bitmap holding only the home set, single bits around the pointer, a few bits across groups, the search limit at 0, 1, 3 and 15 with a register change during a move, sixty replays in a row, returns to a full home set with clean and dirty lines, both slots busy while grants are withheld, lost entries of clean and dirty lines beside returns, and resets in the middle of moves followed by a check that an untouched bit reads as set. The testbench prints ``N passed, M failed`` and exits with an error on any failure. The plusarg ``+seed=N`` selects the seed, ``+trace`` prints every event at the ports, and ``+dump`` prints every valid output in each cycle, so that two runs can be compared line by line. The three runs pass.

The slice unit test (``make unit-slice``) runs the relocating policy on seeds 5 to 8 against its own model of the line values. On seeds 5 to 7 it also loses the entry of a moved line twice. Partition 0 is limited to two ways of a set, both filled with lines that core 0 holds in E, and a read of a third line hands one of them to a slot. The testbench flips two bits of the handed entry through the RAM backdoor two cycles after the hand-over. In the first round the line is clean, the pointer operation finds the error, core 0 then writes the line silently and core 2 reads it. In the second round the line is dirty in the LLC and another read in the directory set finds the error first. The test checks the error records, that no relocation is counted, that the dirty copy reaches memory, and that each read returns the latest value with the former holder invalidated. The eight seeds pass.

Every seed of the slice test ends with three move-on rounds, each after a reset of the slice. Partition 0 is limited to ways 0 and 1 of set 1, both held by core 0, and a read of a third line relocates one of them into set 0, which is the first set the search finds after a reset. Partition 1 is then narrowed to that way of set 0, and a read of partition 1 in set 0 must move the line out. The rounds run the seed's own policy, the same with the line's home entry damaged before the read, and the non-inclusive policy. The test checks that the read takes the freed way, the relocation, inclusion-victim and directory-error counts of each case, the holder's state, and the value and states after another core reads the moved line.
