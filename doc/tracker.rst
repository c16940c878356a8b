Tracker and snoop unit
======================

Each slice has 60 trackers in ``sol_tracker``: 48 general trackers (``GENERAL_TRACKERS``, indices 0 to 47), which take any request, and 12 eviction trackers (``EVICT_TRACKERS``, indices 48 to 59), which take only Evict and WriteBack. Both kinds are the same module and differ only in allocation and in the credit they return. A tracker carries one core request from allocation to release. It waits while another tracker works on its line, issues the request's operations to the tag pipeline, gathers the line in its own line buffer, has ``sol_snoop`` send the snoops the result asks for, writes data into the array, requests fills and releases writeback entries in ``sol_mem``, and offers the response to the ingress. It frees itself once the core has accepted the response and every step it started has finished. An Evict or WriteBack does not wait for the core. Its acknowledgement moves to a queue when the tracker frees. The signals between these units are specified in the chapter on slice interfaces. This chapter describes the implementation and fixes the points that chapter leaves open.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``sol_tracker_pkg.sv``
     - tracker states, response states, snoop jobs, the records passed between the tracker modules
   * - ``sol_tracker.sv``
     - the trackers and their sub-units, result and fill beat decoding, write data routing, acknowledgement pushes
   * - ``sol_tracker_alloc.sv``
     - the allocation stage, the general and eviction credits, completion of internal requests
   * - ``sol_tracker_request.sv``
     - arbiters, queue and registers for fills, snoop requests and writeback releases
   * - ``sol_tracker_write.sv``
     - the two array write stages, the write queue of each sub-bank and the register of the lane to the writeback buffer
   * - ``sol_tracker_entry.sv``
     - one tracker: state register, snoop jobs, fill, array writes, memory writes, response state, release and allocation
   * - ``sol_tracker_entry_lookup.sv``
     - the lookup part of one tracker: start, operation issue and replay, result handling, location record, directory victim and relocated-line return
   * - ``sol_tracker_cam.sv``
     - line compare at allocation, wait chains, memory line checks, victim check for the tag pipeline, age order and WriteBack beat matching
   * - ``sol_tracker_cam_match.sv``
     - one key against a vector of lines, one instance per key for the tracker lines and for the held lines
   * - ``sol_tracker_lbuf.sv``
     - the 60 line buffers in flops, their write sources and four read ports
   * - ``sol_tracker_out.sv``
     - per-core selection, the registered first beat of each core's next data response, the staged dataless response of each core, data and dataless response offers, beat sequencing, acknowledgement queue
   * - ``sol_snoop.sv``
     - snoop records per tracker, per-core offers, response and data collection, completion report, timeout

The next state of a tracker is formed in three steps, and a field set in a later step overrides the value of an earlier one. The lookup part (``sol_tracker_entry_lookup``) applies the start, the issue and replay of operations and the results of the tag pipeline. ``sol_tracker_entry`` then applies snoops, fills, array and memory writes and the response, and last the release and the allocation.

Tracker states
--------------

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ``ENTRY_FREE``
     - no request
   * - ``ENTRY_WAIT``
     - allocated, waits for the decision of its line compare, behind another tracker on its line or for its line to leave ``mem_lines_i``
   * - ``ENTRY_LOOKUP``
     - issues ``TP_READ``, ``TP_EVICT`` or ``TP_WRITEBACK``, or waits to replay it
   * - ``ENTRY_DIR_VICTIM``
     - holds a directory victim, snoops its holders, issues ``TP_DIR_RELEASE`` and writes the dirty data, or holds a relocated line that it moves on
   * - ``ENTRY_SERVE``
     - lookup done, works through fill, snoops, array writes, writeback release, ``TP_UNDO`` and the response

Work in ``ENTRY_SERVE`` is kept in flags that run in parallel: a pending operation, the primary and inclusion-victim snoop jobs, the AR request, the expected fill and array beats, the array writes, the writeback release and the response state.

.. list-table::
   :header-rows: 1

   * - response state
     - meaning
   * - ``OUT_IDLE``
     - no response decided yet
   * - ``OUT_WAIT``
     - the result fixed the response, its data or snoops are outstanding
   * - ``OUT_OFFER``
     - offered to the ingress on ``rdata_offer_o`` or ``rsp_offer_o``
   * - ``OUT_SENT``
     - granted and sent, waiting for ``deliver_i``
   * - ``OUT_DELIVERED``
     - the core has accepted the response

A tracker frees when it is in ``ENTRY_SERVE``, its response is delivered and nothing it started is outstanding: no operation, snoop, AR, fill beat, array beat, array write, writeback release, relocated-line return or WriteBack beat. An array write counts as outstanding until ``sol_data`` has accepted it. A tracker whose work is done when ``deliver_i`` arrives frees in that cycle.

The acknowledgement of an Evict or WriteBack (channel ``CHAN_ACK``) is not offered by its tracker. Once nothing the tracker started is outstanding, it requests a push into the acknowledgement queue, and it frees in the cycle in which the push is granted. One push is granted per cycle, in round-robin order.

.. list-table::
   :header-rows: 1

   * - request
     - tracker frees
   * - Evict
     - at the push after its ``TP_EVICT`` result, normally one cycle after the result
   * - Evict of a relocated line (``ret_valid``)
     - at the push after the ``RES_DONE`` of its ``TP_MOVE_TAKE``
   * - WriteBack from the owner
     - at the push after both beats are accepted by ``sol_data`` (and after ``TP_MOVE_TAKE`` with ``ret_valid``)
   * - WriteBack written to memory (``mem_write``)
     - at the push after the release of its writeback entry
   * - stale WriteBack
     - at the push after both beats have arrived and been dropped

Allocation and credits
----------------------

The unit keeps two kinds of credit, general credits on ``credit_o`` and eviction credits on ``evict_credit_o``. A request on ``req_i`` is registered and allocated in the next cycle. With ``evict_credit`` set it goes to the lowest free eviction tracker, otherwise to the lowest free general tracker. After ``init_done_i`` rises the unit owes the ingress 47 general and 12 eviction credits, and it owes one more of the same kind for every tracker that frees, except the tracker of an internal request. One general tracker is thus never offered to the ingress. Each kind has its own owed count and a register that sends one credit per cycle, set when the unit owes any or a tracker of that kind frees in the cycle before. A freed tracker's credit therefore reaches the ingress one cycle after its delivery report at the earliest, and no combinational path runs from ``deliver_i`` to either credit output. Because the ingress sends only against credits of the kind it names, allocation always finds a free tracker of that kind.

The credit of an Evict or WriteBack depends on the queue. When fewer than 16 acknowledgements (``ACK_EARLY``) are queued at its push, the credit is owed at the free like any other. Otherwise the acknowledgement keeps the credit, with a flag for its kind, and it is owed when the acknowledgement is sent.

The number of eviction trackers follows from the streaming phases in the chapter on performance (section Sizing). In the clean stream at 0.42 lines per cycle the ingress never ran out of eviction credits.

An internal request (maintenance by address, ``maint_valid_i``) takes the kept general tracker, never an eviction tracker. While it waits, neither credit register is set, and the request is allocated in the first cycle without a core request. A tracker kept free only at credit return would not work, because in an idle slice the ingress holds every credit and no tracker frees. The tracker of an internal request adds nothing to the owed count when it frees, so the kept tracker is free again. While ``maint_lend_i`` is set (a walker job runs on the slice inside the full quiesce), further internal requests take the lowest free general trackers, whose credits the held ingress keeps, and none of them adds to the owed count when it frees. The credit assertion counts every internal tracker beyond the first as borrowed. The sequence of an internal request is given in the chapter on maintenance.

Line compare and wait chains
----------------------------

The line compare takes two cycles. In its allocation cycle a request is compared with the line and the secondary line of every busy tracker, with the secondary line that a tracker takes from the result of that cycle, and with the held lines: the 64 entries of ``mem_lines_i`` and the lines of the relocation slots (``slot_lines_i``), which the unit joins into one list. A line handed to a slot by the result of that cycle (``rel_valid``, ``vic_line``) counts as a held line too, because the slot shows it only from the next cycle.

A request that matches nothing starts its lookup at once, and its operation is valid in the next cycle. This holds for an unloaded hit, so the extra cycle does not reach the hit latency. Any other request keeps its tracker in ``ENTRY_WAIT`` and registers the match vectors (primary, secondary, held) for the decision stage in the next cycle. Such a tracker is marked pending until the decision. Allocation clears its wait flags, and the release of waiters and the memory line recheck skip a pending tracker, so only the decision stage can start it or put it in a wait chain. A replay wake-up has no effect on it because it has no operation.

* A tracker on the line makes the new tracker wait. Every line has at most one tail, the tracker that was last allocated to it or last took it as secondary line. The new tracker records the tail as its predecessor and becomes the tail itself.
* A match in the held lines alone makes the new tracker wait for the memory lines.
* Otherwise the tracker starts its lookup, and its operation is valid in the cycle after the decision.

The decision stage reads the tail flags of its own cycle and applies the changes that happened between the two stages.

.. list-table::
   :header-rows: 1

   * - event between the stages
     - handling
   * - a request for the same line in the cycle before
     - its tracker was busy in the compare and became the tail in its own decision stage, so it is picked as predecessor
   * - a matched tracker frees
     - masked with ``free`` in the allocation cycle and with ``busy`` and ``free`` in the decision cycle, since a freed index can be allocated again at once
   * - a matched tracker gives up its secondary line
     - masked with ``sec_drop`` in both cycles
   * - a tracker takes the line as secondary line
     - the result is compared in both cycles, because the tracker shows the line only from the cycle after the result
   * - a tracker becomes a tail or stops being one
     - the tail flags are read in the decision cycle
   * - a result hands the line to a slot
     - compared in both cycles, a match makes the new tracker wait for the memory lines
   * - a writeback entry is allocated for the line
     - the tag pipeline allocates it in the cycle of its victim check, which covered every request that had arrived, so a later request sees it in its allocation cycle

A match with a tracker that frees in the allocation cycle also defers the decision. This keeps ``free`` and ``sec_drop`` off the start path at the cost of one cycle for such a request. The new tracker is made tail in its allocation cycle. Its predecessor loses the flag in the decision cycle, and no other decision falls in between.

A waiter is released when its predecessor frees or, if it waits for the predecessor's secondary line, when the predecessor gives that line up. Since every waiter waits for the tracker allocated just before it on its line, waiters on one line are released oldest first. A released waiter and a waiter for memory lines compare their line with the held lines again, one tracker per cycle in round-robin order, and start when no entry matches. The released waiter is checked as well because the line it waited for can have gone to the writeback buffer as a dirty inclusion victim.

Every line compare is an instance of ``sol_tracker_cam_match``, one per key. The request in the allocation stage and each of the two victim lines of the tag pipeline are compared with the 120 tracker lines (the line and the secondary line of every tracker), and the request and the recheck key with the 66 held lines. Hierarchical synthesis maps each instance as a module of its own, so no single mapping holds all of the compares. The recheck key is selected from the tracker lines by the one-hot grant of the recheck arbiter, not by its index.

Victim check
------------

``cam_hit_o`` answers the tag pipeline in the same cycle. Each valid ``cam_line_i`` is compared with the line and secondary line of every busy tracker including waiters and the tracker in the decision stage, with the request in the allocation stage, with the request arriving on ``req_i``, with the lines of the relocation slots, with a line handed to a slot in the current cycle and with the secondary line taken from the result of the current cycle. That secondary line is decoded from ``res_i`` directly (a directory victim, a move-on, or a done result with ``vic_valid``) rather than gathered from the trackers, which keeps the result off the path to ``cam_hit_o``. The arriving request is included so that a request that arrives after the check is allocated after the victim's rows are written. It then finds a clean victim gone, or a dirty victim's line in ``mem_lines_i``.

Line buffers
------------

Each tracker has a line buffer of two 256-bit beats with four poison bits each, in flops. A present bit and a snooped bit per beat track its contents.

.. list-table::
   :header-rows: 1

   * - source
     - beat written into
     - poison
   * - data array, ``DEST_TRACKER``
     - tracker ``dest_id``, unless the beat is snooped
     - from the array
   * - fill
     - tracker of the fill, unless the beat is snooped
     - from RUSER
   * - WriteBack beat
     - oldest WriteBack tracker of that core that still lacks a beat, including one allocated in the same cycle
     - none
   * - snoop beat
     - tracker named in the beat, snooped bit set
     - none

A snoop beat for an inclusion victim goes to the victim's writeback entry on ``wbdata_o`` instead, one cycle after it arrives. The present and snooped bits are cleared at allocation and when a ``TP_READ`` is granted, and a write in the same cycle wins over the clear. Two read ports feed the response path and two the array writes, one for each write stage. The port of the even stage also feeds the lane to the writeback buffer.

Sequences
---------

Read hit (ReadShared, ReadUnique, Upgrade served with data)
   1. ``TP_READ`` returns ``RES_DONE`` with ``data_read``, the grant, and ``snp_targets`` when other cores hold the line.
   2. The array beats land in the line buffer back to back, in u+8 and u+9 on an unloaded slice and later when the data array queues the read.
   3. With snoop targets, the snoop is sent with ``snp_op``. A dirty answer's beats replace the array beats, and both are then written into the array at the hit way.
   4. Without snoop targets the response is offered in u+9 (see the next section), otherwise when both beats are present and the snoop is done.

Dataless Upgrade
   1. ``TP_READ`` returns ``dataless`` and the other sharers in ``snp_targets``.
   2. SnpInvalidate goes to the sharers.
   3. ``RSP_GRANT_E`` is offered once every sharer has answered.

Read miss
   1. ``TP_READ`` returns ``fill``, the way that holds the new tag and E.
   2. The AR (tracker, line) goes from the result straight into the AR queue and is valid on ``ar_valid_o`` in u+7. When the queue is full, the tracker requests the AR through the arbiter instead.
   3. Each fill beat is registered in ``sol_tracker`` together with its row and beat decoded one-hot, and lands in the line buffer in the cycle after it appears on ``fill_i``. The tracker sees the beat in the same cycle as the line buffer. The response is offered in the cycle in which the last beat is written, with ``err`` set if either beat failed.
   4. Once both beats are present without error, they are written into the array at the way, in parallel with the response.

Inclusion victim, during a read miss
   1. The result has ``vic_valid``. ``vic_line`` becomes the secondary line.
   2. SnpInvalidate goes to ``vic_targets``. Dirty beats go to entry ``vic_wb`` on ``wbdata_o``.
   3. Once every holder has answered, ``wb_release_o`` releases the entry, with ``drop`` set when neither ``vic_llc_dirty`` nor a dirty answer was seen.
   4. The secondary line is given up with the release.

Directory victim
   1. ``TP_READ`` returns ``RES_DIR_VICTIM``. The location record takes the entry (``dvic_way`` in the requester's directory set), and ``dvic_line`` becomes the secondary line.
   2. SnpInvalidate goes to ``dvic_targets``. Dirty beats land in the line buffer.
   3. ``TP_DIR_RELEASE`` is issued with the victim line, ``dir_way`` set to ``dvic_way`` and ``dirty`` set when an answer was dirty.
   4. Its result clears the directory record. With ``way_valid`` the record names the victim's way (at ``data_set``), and both beats are written there when the answer was dirty.
   5. With ``ret_valid`` the victim was relocated, and its return follows the writes (see below).
   6. The record and the secondary line are dropped and ``TP_READ`` is issued again.

Move-on of a relocated line
   1. ``TP_READ`` returns ``RES_MOVE_ON``. ``dvic_line`` becomes the secondary line, and the location record takes the way (``data_set``, ``way``), which is also kept for the next operation.
   2. ``TP_DIR_RELEASE`` is issued at once with ``op.move_on``, the secondary line, and that set and way. No snoop goes out.
   3. With ``dir_valid`` the record also takes the entry (``dir_way`` in the secondary line's directory set). With ``ret_valid``, ``TP_MOVE_TAKE`` follows with ``op.move_on``, ``op.dir_way`` set to that entry and ``ret_dirty``. ``op.place`` is ``PLACE_MASK`` when ``stale`` was set and ``PLACE_DROP`` otherwise. The take's ``RES_DONE`` clears the way from the record.
   4. With ``snp_targets`` instead (classic policy), ``move_on`` is cleared and the sequence of a directory victim follows from its step 2 with that entry, including the return of the relocated line.
   5. In the cycle after the last of these results the record and the secondary line are dropped and ``TP_READ`` is issued again, as after a directory victim.

Read of an LLC-absent line
   1. ``TP_READ`` returns ``absent`` with the way that now holds the line's tag, the grant and the snoop of a hit.
   2. With ``fill`` set (no snoop targets) the sequence is that of a read miss.
   3. Otherwise the snoop goes out first. A dirty answer's beats land in the line buffer, the response is offered once both are present and the snoop is done, and both are written at the way.
   4. After a clean answer from every target, the AR is requested through the arbiter and the fill continues as for a read miss.

Directory victim of an LLC-absent entry
   1. ``TP_READ`` returns ``RES_DIR_VICTIM`` with ``dvic_absent`` and a writeback entry in ``vic_wb``.
   2. SnpInvalidate goes to ``dvic_targets``, and dirty beats go to entry ``vic_wb`` on ``wbdata_o``, not into the line buffer.
   3. Once every holder has answered, ``wb_release_o`` releases the entry, with ``drop`` set when no answer was dirty, and ``TP_DIR_RELEASE`` is issued with ``dirty`` clear.
   4. The secondary line is kept through the release and dropped with the record once ``TP_DIR_RELEASE`` has completed and the release has been granted. ``TP_READ`` is then issued again.

Maintenance of an LLC-absent line
   1. The first ``TP_MAINT`` returns ``absent`` with the snoop and, except for invalidate, a writeback entry in ``vic_wb``.
   2. The snoop data goes to that entry on ``wbdata_o``. Once every holder has answered, the entry is released with ``drop`` set when no answer was dirty, and a dirty answer makes the tracker wait for its write response.
   3. The final ``TP_MAINT`` follows as for any line.

Evict
   1. ``TP_EVICT`` returns ``RES_DONE``, stale or not. Its rows were written after the victim check, so the line no longer needs the tracker.
   2. Without ``ret_valid`` the tracker pushes ``RSP_EVICT_ACK`` into the acknowledgement queue in the next cycle and frees. With ``ret_valid`` the return follows first.

Return of a relocated line
   1. A ``TP_EVICT``, ``TP_WRITEBACK`` or ``TP_DIR_RELEASE`` result with ``ret_valid`` gives the line's way in ``data_set`` and ``way``. The location record takes that way, and the dirty bit (``ret_dirty``) is kept.
   2. Once every array write of the tracker is accepted, ``TP_MOVE_TAKE`` is issued with the line, ``op.set`` = ``data_set``, ``op.way`` and the dirty bit.
   3. Its ``RES_DONE`` clears the way from the record, which counts as a release. ``RES_REPLAY`` (no free slot) is replayed like any operation. The tracker keeps its line until it frees, so a later request for the line waits for the tracker first and then for the slot.

WriteBack
   1. ``TP_WRITEBACK`` is issued without waiting for the data. The beats are collected whenever they come.
   2. When the requester was the owner (not ``stale``, ``way_valid``), both beats are written at (``data_set``, ``way``) once present. For an LLC-absent line that way was taken by the WriteBack itself, and the sequence is the same. A stale WriteBack's beats are dropped.
   3. With ``mem_write`` both beats go to entry ``vic_wb`` once present, and the entry is then released with ``drop`` clear.
   4. Once both beats have arrived and, for the owner, are accepted by ``sol_data`` or sent to the entry and the entry released, the tracker pushes ``RSP_WB_ACK`` into the acknowledgement queue and frees.

AXI read error
   1. A fill beat carries ``err``. Nothing is written into the array.
   2. When both beats are in, the response is offered with ``err`` set, every word poisoned, zero data and ``GRANT_S``, which grants nothing.
   3. ``TP_UNDO`` is issued with the way, ``dir_way`` and ``dir_created`` of the miss. A read of an absent line has ``dir_created`` clear, so the undo keeps the entry for its other holders and marks it absent again.

Poisoned miss
   1. ``TP_READ`` returns ``poison_err``.
   2. The response is offered at once with ``err`` set and every word poisoned.

Replay
   1. ``RES_REPLAY`` leaves the tracker waiting for a release: a tracker frees, gives up a secondary line or clears a location record, or a relocation slot frees, clears its location record or its skip record, or the turn of the relocating slot passes to another tracker (``slot_kick_i``).
   2. The operation is issued again after the next release, or at once when a release happened while the operation was in the pipeline. Releases reach the trackers through a register, one cycle after they happen, which can delay a replay by one cycle but never loses a release.

A tracker has at most one snoop in flight. A directory victim's snoop goes first, then the primary snoop of the result, then the inclusion victim's snoop.

Response path and latency
-------------------------

For each core, ``sol_tracker_out`` keeps a stage that holds beat 0 of the core's next data response (tracker, transaction, grant, error flag, poison and data) in registers. ``rdata_offer_o`` holds the cores whose stage is full or loading, so an offer always promises a full stage in the next cycle. A grant sends beat 0 from the stage of the granted core at once. Beat 1 follows in the next cycle from the line buffer, read at the registered tracker index, with the header registered at the grant. Both beats therefore leave from registers through a multiplexer.

A stage is free for a load when it is empty in the next cycle, which includes the grant cycle of its own response. Two loads can start per cycle, to different cores.

* A line buffer load. A tracker is a candidate of its core while it offers a data response whose beat 0 is in the line buffer, or an error response, and is not already staged. A round-robin choice per core picks among the candidates, and a round-robin choice over the cores with a free stage picks one pick per cycle into a load register. In the next cycle a third read port of the line buffer, addressed from that register, fills the stage.
* An early load. The offer of a hit without snoops is raised one cycle before beat 0 reaches the line buffer. The result arms it, and the data array's announcement of beat 0 for this tracker (``data_next_valid_i`` with ``DEST_TRACKER``) raises it, because a queued read returns later than the fixed four and five cycles after the result. When the core's stage is free in that cycle, the stage takes beat 0 in the next cycle straight from the data array's return, in the cycle in which the line buffer writes it. Otherwise the response waits for a line buffer load. An early load takes precedence over a line buffer load of the same core.

A staged tracker stays in ``OUT_OFFER`` until it is sent, and its beat 0 is final when it is staged, because a data response is offered only after its snoops and fill. A core that receives no grant holds only its own stage, and the loads of the other cores go on. After a grant the next response of the same core can be loaded in the grant cycle and granted two cycles after the first, as often as the ingress grants rdata to a slice. A response that does not take the early load reaches ``rdata_o`` one cycle later than an offer from the tracker state would, because of the load register.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - step of an unloaded read hit
   * - 2
     - ingress
     - request on ``req_i``
   * - 3
     - tracker
     - allocation and line compare
   * - 4
     - tag pipeline
     - issue (u)
   * - 9
     - tag pipeline
     - data read, result registered (u+5)
   * - 10
     - tracker
     - result, early offer armed
   * - 13
     - tracker
     - offer seen by the ingress, beat 0 into the line buffer and the core's stage
   * - 14
     - tracker
     - grant, beat 0 on ``rdata_o`` from the stage, beat 1 into the line buffer
   * - 15
     - tracker, ingress
     - beat 1 on ``rdata_o``, beat 0 at the core port

From ``req_i`` to beat 0 on ``rdata_o`` an unloaded hit takes 12 cycles, so with the ingress timing of the table the first beat reaches the port 15 cycles after acceptance, against the 16-cycle requirement.

Dataless responses and the acknowledgement queue
------------------------------------------------

Dataless responses are the dataless Upgrade grant of a general tracker (``CHAN_RSP``) and the Evict and WriteBack acknowledgements of the queue. Like the data responses, they leave from a stage per core. A stage holds the message as it goes on ``rsp_o`` (tracker index or ``ACK_TRACKER``, kind and transaction) and, for an acknowledgement, its credit flag and the kind of that credit. A grant sends the stage of the granted core through one multiplexer, and an acknowledgement returns its credit at that send when it keeps one.

The queue in ``sol_tracker_out`` has 75 slots (``ACK_SLOTS``) of core, transaction, kind, a credit flag and the kind of that credit. A push writes the lowest free slot. Both kinds of response reach a stage through registered candidate vectors, one pair per core:

* the general trackers that offer a dataless response to the core and are neither staged nor loaded in the current cycle (eviction trackers acknowledge only through the queue)
* the valid slots of the core that are not loaded in the current cycle

A round-robin pick per core works on each vector, so the picks start at registers. A stage that is empty, or is sent in the current cycle, loads a valid pick at the end of the cycle through a one-hot multiplexer. A core with both kinds waiting takes a tracker response and a queued acknowledgement in turn, so neither holds the other's credits back. A loaded acknowledgement leaves its slot at once. ``rsp_offer_o`` for a core is set while its stage is full or one of its picks is valid, and the granted core is masked in its grant cycle, so an offer always promises a full stage in the next cycle.

A tracker in ``OUT_OFFER`` leaves it only when its staged response is sent, and it frees only after the delivery report, so a staged response can neither be withdrawn nor lost when its tracker frees or is reused. The staged tracker is marked until the send and is left out of the candidates until then. A response sent in a cycle is left out of the candidates of the next, in which its tracker is already in ``OUT_SENT``.

The count of queued acknowledgements (``ack_count_o``) covers those in slots and those in stages, every acknowledgement not yet sent, so the early credit rule and ``empty_o`` see a staged acknowledgement.

.. list-table::
   :header-rows: 1

   * - response
     - first offer
     - first grant
   * - dataless Upgrade grant, tracker enters ``OUT_OFFER`` in cycle n
     - n+1
     - n+2
   * - acknowledgement pushed in cycle n
     - n+2
     - n+3

A core that holds its rsp ready low does not hold back another core's acknowledgements, because each core has its own pick. Nothing in the pipeline or the trackers waits for the queue.

The queue cannot overflow. An acknowledgement without the credit flag is pushed only while fewer than 16 are counted, so at most 16 lack the flag. Every one with the flag holds one of the 59 offered credits (47 general and 12 eviction). The slots hold a part of the counted acknowledgements, so at most 75 are valid.

Order against later requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After an Evict or WriteBack frees, a later request for the line is allocated and served without waiting for the acknowledgement. A request of another core can therefore be granted, snooped or filled before the evicting core receives its acknowledgement. The evicting core itself sees no change of order on the line. It has no other request for the line outstanding, so no response for the line can reach it first. Its ``TP_EVICT`` or ``TP_WRITEBACK`` removed it from the directory, so no snoop for the line is sent to it, except in a directory set marked after an uncorrectable error, where every core is snooped. It then answers as for an eviction in flight.

Location records
----------------

A tracker loads ``loc_o`` from the result and clears it when it frees. The new record is shown on ``loc_o`` in the cycle of the result already, one cycle before it is registered. A directory victim's entry stays in the record until the result of ``TP_DIR_RELEASE``, and the way that receives its dirty data until the data is written. After ``TP_UNDO`` the record still names the invalidated way until the tracker frees, which only keeps that way out of victim choice for a few cycles.

Owed relocations, reservations and parking
------------------------------------------

Three outputs of each tracker serve the relocation slots (chapter on relocation, sections Turn of the relocating slot and Forward progress).

.. list-table::
   :header-rows: 1

   * - output
     - set
     - cleared
   * - ``owed_o[t]``, from the register ``owed``
     - at the result of a ``TP_DIR_RELEASE`` with ``move_on``, or of a ``TP_MAINT`` with ``evacuate``, that is done with ``ret_valid`` and ``stale``
     - in the cycle after the done result of its ``TP_MOVE_TAKE``, which hands the line to a slot. A take that replays keeps it
   * - ``reserve_o[t]``, from the register ``reserve``
     - at the done result of the take of a line that a move-on moves out, in every policy, with the set and way of the location record
     - at the next ``TP_READ`` result that is ``RES_DONE`` or ``RES_MOVE_ON``, and when the tracker frees

``reserve_o`` shows its new value in the result cycle, as ``loc_o`` does, so the location record and the reservation together cover the freed way in every cycle. A tracker whose current request has had no operation granted (``issued`` clear) is parked in the cycle after ``hold_i`` is set (``parked``, a register) and keeps ``op_valid_o`` low and its operation pending until the cycle after ``hold_i`` falls. ``issued`` is set at the first grant and cleared at allocation. Internal requests are never parked.

Requests to other units
-----------------------

Round-robin arbiters over the trackers load the output stages. The AR stage is a two-entry queue, so that ``ar_ready_i`` only moves the queue and never reaches the arbiter or the trackers.

Array writes have two stages, one for the even sub-banks (set[0] = 0) and one for the odd ones. Each has its own arbiter and its own line buffer read port, and each cycle it moves one beat into the two-entry queue of the beat's sub-bank. The four queues feed the four write ports of ``sol_data``, so ``data_wr_ready_i[b]`` only moves queue b. A tracker takes part in the arbiter of its write's stage only while the queue of its sub-bank has room, so a sub-bank held back by reads or by a queued read of the same line stops only the writes queued for it. Both beats of a write share the set and thus the stage and the queue, and beat 0 is granted before beat 1. A tracker keeps an array write pending after its grant until the write leaves the queue, because the line must stay held until the array has the data, and the target of a pending write never changes.

The beats of a WriteBack that goes to memory are given set 0, so they pass the even stage like array writes of sub-bank 0. A granted beat goes into a register instead of a queue and leaves it in the next cycle on ``lbuf_wbdata_o``, a port of ``sol_mem`` that is taken in every cycle. Such a beat adds no term to the requests of the stage, and only waits for room in the queue of sub-bank 0.

.. list-table::
   :header-rows: 1

   * - output
     - handshake
     - content
   * - ``ar_valid_o``, ``ar_o``
     - valid and ready
     - tracker and line of a miss
   * - ``snp_req_*``
     - valid and ready
     - snoop operation, line, tracker, target cores
   * - ``data_wr_valid_o[b]``, ``data_wr_o[b]``
     - valid and ready, one port per sub-bank
     - one beat of a line buffer with its set and way, beat 0 of a tracker before beat 1
   * - ``wb_release_valid_o``, ``wb_release_o``
     - valid only, one per cycle
     - writeback entry and drop
   * - ``lbuf_wbdata_valid_o``, ``lbuf_wbdata_o``
     - valid only, one beat per cycle
     - one line buffer beat of a WriteBack that goes to memory, with its writeback entry

Snoop unit
----------

``sol_snoop`` keeps one record per tracker: operation, line, the cores not yet sent to, the cores not yet answered, the cores that answered held, a dirty flag, a count of snoop data beats and a timer. It accepts one request per cycle, and ``req_ready_o`` is high from the first cycle after reset, because a tracker has at most one snoop in flight.

For every core a stage holds the next snoop to send (tracker, operation and line) in registers, and ``snp_offer_o`` holds the cores with a full stage. A grant sends the staged snoop with the tag (``SLICE_ID``, tracker) and masks the core out of the offer in the same cycle. The unsent snoops of a core other than the staged one form a vector over the trackers, and a round-robin choice per core picks the next one. In the grant cycle that pick is loaded into the granted core's stage through one record multiplexer, which serves every core because one core is granted per cycle. A stage left empty is loaded directly from the next request that targets its core, so a snoop is offered in the cycle after its request whenever its core has nothing older to send. A stage is therefore empty only while its core has no unsent snoop.

An answer clears its core's unanswered bit and records held and dirty. Snoop data beats on ``wdata_i`` are counted for the tracker they name, before or after the answer. A record is complete when no core is unanswered and it has counted two beats if an answer was dirty, none otherwise. One completion per cycle is reported on ``done_*`` from a register, which is at least one cycle after the last data beat, so the beats are in the line buffer or on ``wbdata_o`` by then.

The timer counts the cycles in which a core is unanswered. When it reaches ``cfg_i.snoop_timeout`` and the register is not zero, ``err_o`` reports ``ERR_SNOOP_TIMEOUT`` once for that snoop, with its line and the lowest unanswered core, and the snoop keeps waiting. ``set``, ``way`` and ``syndrome`` are zero. When several snoops expire in one cycle, they are reported in turn, one per cycle.

The threshold is taken into a register of ``sol_snoop``, together with a flag for a nonzero value, and each timer is compared with the threshold less one a cycle ahead into a flag per record. The report therefore still comes in the cycle the timer reaches the threshold, while the compare starts and ends at registers. A request clears its record's flag, because its timer restarts from zero. A new threshold takes effect two cycles after it reaches ``cfg_i``.

Readings of the interface
-------------------------

The slice interfaces chapter leaves these points open. The unit implements the following.

* ``loc_o`` shows a record in the cycle of its result, earlier than the tag pipeline needs it.
* The victim check includes the request arriving on ``req_i``. ``mem_lines_i`` must then show a writeback entry's line from the cycle after its ``wb_alloc_valid_o``.
* A response waits for every snoop of its request, so an E grant is sent only after every other holder has answered.
* Fill data is written into the array only when both beats have arrived without error.
* The WriteBack acknowledgement waits for the data, because it leaves only when its tracker frees. The core sends WriteBack data without waiting for any response, so this costs latency only.
* An acknowledgement from the queue carries tracker index 60 (``ACK_TRACKER``), for which the ingress reports no delivery.
* The inclusion victim's secondary line is held until its writeback entry is released, not until the tracker frees.
* ``snp_done_held_i`` is only checked against the targets. No directory entry is rebuilt from it.
* ``done_valid_o`` comes at least one cycle after the last snoop data beat of the tracker.
* Array beats may come in any cycle after the result, and the two beats of one read come back to back. ``sol_data`` announces beat 0 one cycle ahead.

Assertions
----------

Every module checks its handshakes with the assertion macros. Among the invariants checked are these: one tracker per line and secondary line outside wait chains and the decision stage, a predecessor that still holds the line, a tracker in the decision stage with no wait flag, no result that hands out the line of a tracker started in the cycle before, a pending tracker in ``ENTRY_WAIT`` and pending only until its decision, general credits (owed, in the credit register, held by the ingress, in the allocation stage and held by queued acknowledgements) never above 47 and always equal to the free general trackers other than the kept one, eviction credits always equal to the free eviction trackers, an eviction credit spent only by Evict or WriteBack, an eviction tracker that holds nothing else, a free slot for every push, at most 16 queued acknowledgements without a credit, a queued count equal to the valid slots and the staged acknowledgements, a dataless stage that still matches its tracker's offer, no dataless response from an eviction tracker, no secondary line left at a free, no delivery to a free tracker, no result, fill, array beat or snoop completion for a tracker that does not expect it, no snoop answer or data beat for a tracker without a snoop, every WriteBack beat matched, every beat sent present in the line buffer, a grant that finds a full stage, a staged response still offered to its core with the header it was loaded with, a snoop stage that matches its record and is empty only while its core has no unsent snoop, and output registers held until their ready.

Verification
------------

The slice test (``dv/unit/slice``) runs the reduced build of one whole slice, with the real tag pipeline, data array, memory interface, snoop unit and tracker. Models stand in for the rest. An ingress model sends requests against credits, an Evict or WriteBack on an eviction credit while it holds one and on a general credit otherwise, routes WriteBack and snoop data beats after their request or answer, grants offers at random (rdata never in two cycles in a row) and reports delivery when a core accepts a response. Sixteen core models keep MESI states and answer snoops by the core rules, including a notice in flight. An AXI4 memory model answers reads out of order after 10 to 50 cycles and can return SLVERR. The lines under test sit in LLC sets 0 and 8, which share a directory set, and in set 1, so that directory victims and inclusion victims are frequent.

Every data response is checked against the latest value of the line and every grant against the states of the other cores. Every dataless grant, acknowledgement and snoop is checked for legality, every error record for its kind, and the AW and W fields for their fixed values. The ingress model grants no rsp message to core 0 for 300 of every 1,000 cycles, so acknowledgements queue while other cores work on the lines core 0 evicted. Each run measures an unloaded hit, runs 20,000 cycles of random traffic, waits for every request to finish, reads every line once more, resets the slice, the cores and the memory in mid-traffic, runs again from the first credit after initialization and reads every line again. The seed selects one of four mixes. Seeds 1 to 4 run the classic policy, and seeds 5 to 8 run the same mixes in the relocating policy with the real ``sol_reloc``, where the test also requires the inclusion-victim count to stay at zero and, for the mixes with more lines than the three sets hold, at least one relocation.

.. list-table::
   :header-rows: 1

   * - seed mod 4
     - lines
     - mix
   * - 0
     - 24
     - hot lines, stores on half of the E grants, many snoops and dataless Upgrades
   * - 1
     - 96
     - LLC and directory victims, dirty victims written back
   * - 2
     - 64
     - 3% of AXI reads fail, so error responses and ``TP_UNDO`` occur
   * - 3
     - 80
     - snoop answers up to 40 cycles late against a timeout of 25 cycles

The test prints the unloaded hit latency and ``N passed, M failed``. Poisoned array data, quarantined tags and marked directory sets are not exercised.

Not built
---------

* Locks of the maintenance walker.
