Interface specification
=======================

Solsona-LLC (top module ``sol_llc``) is a shared, inclusive last-level cache of eight slices for sixteen cores with MESI private caches. It has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``). Sixteen coherent core ports, eight AXI4 masters (one per slice), an APB4 slave and an interrupt output are its only connections. Types and widths are those of the package ``sol_pkg``.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - item
     - full size
     - reduced test size
   * - cores
     - 16
     - 16
   * - slices
     - 8 (8, 4 or 2 active)
     - 8
   * - LLC sets per slice
     - 4,096
     - 16
   * - LLC ways
     - 16
     - 16
   * - directory sets per slice
     - 2,048
     - 8
   * - directory ways
     - 16
     - 16
   * - line
     - 64 bytes, two 256-bit beats
     - same
   * - physical address
     - 48 bits
     - same

The reduced size is selected with the define ``SOL_LLC_SET_BITS`` (12 at full size, 4 in the reduced build). Everything else is unchanged, so the reduced build has the same ports.

The layout top (``make pnr``) and a second build of the top-level testbench take smaller sizes still, set by the defines below. Each define has the full size as its default. A smaller core count narrows the core vectors and the sharer vector, and smaller tracker and queue counts narrow their index fields, so the ports of that build differ from those of the full design.

.. list-table::
   :header-rows: 1

   * - define
     - full size
     - layout build
   * - ``SOL_NUM_CORES``
     - 16
     - 4
   * - ``SOL_GENERAL_TRACKERS``
     - 48
     - 8
   * - ``SOL_EVICT_TRACKERS``
     - 12
     - 4
   * - ``SOL_WB_ENTRIES``
     - 16
     - 4
   * - ``SOL_WRITE_TABLE``
     - 48
     - 8
   * - ``SOL_DATA_QUEUE``
     - 8
     - 4
   * - ``SOL_LLC_SET_BITS``
     - 12
     - 4
   * - ``SOL_DIR_SET_BITS``
     - ``SOL_LLC_SET_BITS - 1``
     - 3
   * - ``SOL_RAM_FLOP_MAX_BITS``
     - 4,096
     - 0

``SOL_RAM_FLOP_MAX_BITS`` is the largest array that ``sol_ram_1p`` builds from flops. At zero every tag, directory and data row array is placed in fakeram7 macros, which changes the area but not the timing seen at the ports, because the wrapper has the same read latency with flops and with macros.

The core count must be a power of two. The sum of the general and eviction trackers must not be a power of two, because the index one past the last tracker marks a queued acknowledgement, and neither it nor the write table may exceed the 64 AXI IDs. The directory must not have more sets than the LLC.

Address mapping
~~~~~~~~~~~~~~~

A line address is PA[47:6] (``line_t``, 42 bits). The slice hash h[2:0] is the XOR of the fourteen 3-bit fields of the line address. Eight active slices use h[2:0], four use h[1:0] and two use h[0], so the active slices are always 0 to N-1. The LLC set is the low ``LLC_SET_BITS`` bits of the line address and the directory set its low ``DIR_SET_BITS`` bits (``LLC_SET_BITS - 1`` unless set otherwise).

Core port
---------

Each core has six valid/ready channels. A transfer happens in a cycle in which both valid and ready are high. A sender keeps valid and the payload stable until the transfer. A receiver may drop ready at any time, and ``core_req_ready_o`` depends on the request's line address in the same cycle, because the request queue is chosen by the slice hash.

.. list-table::
   :header-rows: 1

   * - channel
     - direction
     - type
     - content
   * - req
     - core to LLC
     - ``core_req_t``
     - opcode, line address, transaction id, partition id
   * - wdata
     - core to LLC
     - ``core_wdata_t``
     - one 256-bit beat of WriteBack data or snoop data
   * - rsp
     - LLC to core
     - ``core_rsp_t``
     - dataless grant or acknowledgement
   * - rdata
     - LLC to core
     - ``core_rdata_t``
     - one 256-bit beat of a data response with its granted state
   * - snp
     - LLC to core
     - ``core_snp_t``
     - snoop
   * - snprsp
     - core to LLC
     - ``core_snprsp_t``
     - snoop response

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - channel
     - field
     - width
     - meaning
   * - req
     - ``op``
     - 3
     - ``REQ_READ_SHARED``, ``REQ_READ_UNIQUE``, ``REQ_UPGRADE``, ``REQ_EVICT``, ``REQ_WRITEBACK``
   * - req
     - ``line``
     - 42
     - line address PA[47:6]
   * - req
     - ``txn``
     - 6
     - transaction id, unique among the core's outstanding requests, returned in the response
   * - req
     - ``part``
     - 4
     - partition id, selects the way mask used when the request allocates
   * - wdata
     - ``kind``
     - 1
     - ``WDATA_WRITEBACK`` or ``WDATA_SNOOP``
   * - wdata
     - ``tag``
     - 9
     - snoop tag of the snoop being answered (snoop data only)
   * - wdata
     - ``beat``
     - 1
     - beat index, 0 carries bytes 0 to 31 of the line
   * - wdata
     - ``data``
     - 256
     - data
   * - rsp
     - ``kind``
     - 2
     - ``RSP_GRANT_E`` (Upgrade granted without data), ``RSP_EVICT_ACK``, ``RSP_WB_ACK``
   * - rsp
     - ``txn``
     - 6
     - transaction id of the request
   * - rsp
     - ``err``
     - 1
     - always 0
   * - rdata
     - ``txn``
     - 6
     - transaction id of the request
   * - rdata
     - ``state``
     - 1
     - granted state, ``GRANT_S`` or ``GRANT_E``
   * - rdata
     - ``beat``
     - 1
     - beat index
   * - rdata
     - ``poison``
     - 4
     - one bit per 64-bit word of the beat, set when the word is known bad
   * - rdata
     - ``err``
     - 1
     - the request failed, nothing is granted (same value on both beats)
   * - rdata
     - ``data``
     - 256
     - data
   * - snp
     - ``op``
     - 1
     - ``SNP_INVALIDATE`` or ``SNP_DOWNGRADE``
   * - snp
     - ``line``
     - 42
     - line address
   * - snp
     - ``tag``
     - 9
     - snoop tag (slice 3 bits, tracker 6 bits), returned in the response and its data
   * - snprsp
     - ``tag``
     - 9
     - snoop tag
   * - snprsp
     - ``held``
     - 1
     - the core held the line when the snoop arrived
   * - snprsp
     - ``dirty``
     - 1
     - two beats of snoop data follow on wdata

Requests and grants
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - request
     - core state when sent
     - response
   * - ReadShared
     - I
     - two rdata beats, state E when no other core holds the line, otherwise S
   * - ReadUnique
     - I
     - two rdata beats, state E
   * - Upgrade
     - S
     - rsp ``RSP_GRANT_E`` when the core was still a sharer, otherwise two rdata beats with state E
   * - Evict
     - S or E, line dropped when sent
     - rsp ``RSP_EVICT_ACK``
   * - WriteBack
     - M, line dropped when sent, two wdata beats follow
     - rsp ``RSP_WB_ACK``

The state granted to a ReadShared is E when, at the transfer of its last data beat, no other core holds the line and no other core has an Evict or WriteBack for it that is not yet acknowledged. It is S when another core holds the line. When another core's eviction of the line is not yet acknowledged, either state may be granted. A core may change E to M without telling the LLC, so an exclusive holder is treated as possibly dirty. A data response with ``err`` set grants nothing, and its data words are poisoned. The core must leave the line invalid. A data response with ``err`` clear and some ``poison`` bits set grants the state, and the poisoned words must never be consumed as good data.

Snoops
~~~~~~

.. list-table::
   :header-rows: 1

   * - snoop
     - core state
     - response
     - core state after
   * - SnpInvalidate
     - S or E
     - held, not dirty
     - I
   * - SnpInvalidate
     - M
     - held, dirty, two data beats
     - I
   * - SnpDowngrade
     - E
     - held, not dirty
     - S
   * - SnpDowngrade
     - M
     - held, dirty, two data beats
     - S
   * - either
     - WriteBack in flight, data not yet given to a snoop
     - held, dirty, the WriteBack data again
     - I
   * - either
     - WriteBack in flight, data already given to a snoop
     - not held
     - I
   * - either
     - Evict in flight
     - not held
     - I

SnpDowngrade is sent only to a core recorded as exclusive owner. After an uncorrectable directory error, a request in the affected directory set snoops every other core, because the holders are unknown. Only then can a snoop reach a core that does not hold the line, which answers not held (a SnpDowngrade that reaches a core in S leaves it in S and is answered held). In every other case such a snoop is a design fault, and the testbench flags it.

In such a marked directory set a WriteBack that the slice cannot match to a recorded owner is answered by a SnpInvalidate to its own sender before its acknowledgement. The sender answers as for any WriteBack in flight. A dirty answer means the WriteBack was current, and its data is kept in the LLC. An answer of not held means a snoop already took the data, and the WriteBack is stale. When no way outside the retired ones can take the kept line, because each holds a relocated line, a line that cores keep or a quarantined tag, the data is written to memory instead, and a later read of the line is served from memory.

An uncorrectable error can also hit the directory entry of a line while a relocation slot moves it. The line is then dropped from the LLC, and a dirty LLC copy is written to memory first. The loss is logged as DIR_UE with the line's address in ERR_ADDR. Its holders keep the line, so a read of it snoops every other core as above and returns a dirty answer, or memory after clean answers. Until the next reset the slice keeps its marked sets and quarantined directory entries: every whole-cache command ends with MAINT_STATUS.ERROR set and clears no marks in any slice, and a commit that changes the slice count or leaves the non-inclusive policy is refused.

Rules for the core
~~~~~~~~~~~~~~~~~~

1. At most one outstanding request per line. An Evict or WriteBack counts until its acknowledgement.
2. WriteBack data is sent after the request's transfer, in the order of the core's WriteBack requests, with the two beats back to back (no other beat between them), and without waiting for any response. A port accepts a WriteBack request only while fewer than two of the core's WriteBacks still owe data and fewer than two wait unsent at the port, so a third WriteBack in a row is accepted only after the data of the first has arrived. Snoop data follows its snoop response in the same way. WriteBack data and snoop data of different lines may interleave at line granularity.
3. Every snoop is accepted and answered whatever the core's outstanding requests. A core never waits for an LLC response before it answers a snoop.
4. The snoop answers of the table above, including a WriteBack or Evict in flight.
5. Once the core has accepted the last beat of a data response or a dataless grant, any snoop accepted in a later cycle sees the granted state.
6. Every eviction is notified, with Evict from S or E and WriteBack from M.

Rules for the LLC
~~~~~~~~~~~~~~~~~

1. After initialization, snprsp and wdata are never held back except by arbitration with other cores for a few cycles. A read or upgrade for a slice waits in a two-entry queue per core and slice, so requests to other slices pass it, and an Evict or WriteBack waits in a two-entry eviction queue per core, so it never waits behind a read. Each slice offers 47 of its 48 general trackers to core requests and keeps one for maintenance. It has 12 more trackers that serve only Evict and WriteBack. An eviction takes one of those while any is free and one of the 47 otherwise, so evictions keep moving while reads fill a slice. An eviction can therefore reach its slice ahead of an earlier read of the same core to a different line. A port holds at most two WriteBacks that have not been sent on to their slices (for example because a slice has no free tracker of either kind), with their four data beats buffered, and accepts no further WriteBack while two are unsent. Write data therefore always has a place and never blocks snoop data behind it.
2. A line is held by its request until the core has accepted the response. No snoop for the line is sent to any core in between, so a snoop never overtakes a grant. An Evict or WriteBack is the exception: it releases the line once the directory no longer lists the core and, for a WriteBack, the data is in the LLC or in the writeback buffer on its way to memory, and its acknowledgement follows later.
3. An Upgrade from a core that is no longer a sharer is served as ReadUnique, with data and state E.
4. A WriteBack from a core that is not the recorded owner is stale. Its data was already taken by the snoop that removed the ownership, so it is discarded and acknowledged. In a marked directory set the sender is snooped first, as described above. An Evict from a core that holds nothing is acknowledged with no change.
5. A port accepts a request for a slice only while fewer than 16 of its requests to that slice are open. A request is open from its transfer on req until the core takes its response, which is the last rdata beat of a data response or the rsp transfer of a grant or acknowledgement. The slice is the one given by the slice hash when the request is accepted. A refused request waits at the port as for a full queue. A core that holds ready low on rdata or rsp therefore has at most 16 requests of each slice whose response it has not taken, so the other cores keep at least 31 of the 47 general trackers of every slice, and at least 15 while two cores hold ready low. Trackers that still finish their array writes after the core has taken the response free without the core. The limit also caps one core at 16 open requests per active slice (128 with eight slices, 32 with two). Two cases are not covered. A core that holds ready low can still stop other cores' requests to a slice through their requests that wait for lines on which it has an open request, because those hold trackers. The snp channel is not covered, because rule 3 for the core requires every snoop to be accepted.
6. The two rdata beats of a response are presented back to back: beat 1 is valid in the cycle after beat 0 is accepted, and no other response's beat comes between them.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two cores request one line
     - served one after the other, in the order in which the slice allocated them; the order between cores is free
   * - Evict racing a snoop to the same line
     - the snoop is answered not held, the Evict is later acknowledged with no change if the snoop already removed the core
   * - WriteBack racing a snoop
     - the snoop is answered with the dirty data and takes it, the WriteBack is later discarded as stale and acknowledged
   * - Upgrade racing a SnpInvalidate
     - the core answers the snoop and drops to I, the Upgrade is later served as ReadUnique with data
   * - a core's request and a directory or inclusion victim on the same line
     - the request waits until the victim handling is complete, then misses or hits as the line then stands
   * - a request for a line whose dirty data is on its way to memory
     - the request waits until the memory write is acknowledged
   * - a request and a configuration commit
     - operations already past their lookup finish under the old settings, later ones use the new settings
   * - an Evict or WriteBack and a later request of another core for the line
     - the later request can be served before the evicting core receives its acknowledgement. The evicting core is snooped for the line in between only in a directory set marked after an uncorrectable error, and it then answers as for an eviction in flight
   * - a request and a maintenance command on the same line
     - served one after the other, like two requests of different cores; the order is free

Non-inclusive policy
~~~~~~~~~~~~~~~~~~~~

The inclusion policy is chosen by a commit (chapter on registers, section Configuration and commit). In the non-inclusive policy (CFG.INCL = 2) the LLC may drop a line that cores hold. No snoop is sent for such a drop, so LLC replacement never takes a line away from a core. The directory keeps the line's holders and marks the line LLC-absent. Dirty LLC data of a dropped line is written to memory. Snoops are then sent only for coherence (another core's ReadShared, ReadUnique or Upgrade), for directory victims and for maintenance commands.

.. list-table::
   :header-rows: 1

   * - request to an LLC-absent line
     - holders snooped
     - data returned
     - grant
   * - ReadShared, another core exclusive
     - the owner receives SnpDowngrade
     - the owner's dirty data, otherwise memory's value after the owner has answered
     - S
   * - ReadShared, sharers only
     - none
     - memory's value
     - S
   * - ReadUnique, or Upgrade from a core that is not a sharer
     - every other holder receives SnpInvalidate
     - a dirty answer's data, otherwise memory's value after every holder has answered
     - E
   * - Upgrade from a sharer
     - the other sharers receive SnpInvalidate
     - none (``RSP_GRANT_E``)
     - E
   * - WriteBack from the owner
     - none
     - none (``RSP_WB_ACK``)
     - the line is placed in the LLC, dirty and without holders, or written to memory when its set has no way to take it
   * - Evict
     - none
     - none (``RSP_EVICT_ACK``)
     - the line stays absent while other holders remain

A read of an LLC-absent line places the line in the LLC again, so a later read hits. Such a read counts as a miss. A read whose data comes from memory behaves as a miss for latency, and one that snoops an owner first takes the snoop's time as well. An answer not held from the recorded owner counts as a clean answer, and the state granted to a ReadShared then follows the rule of the section Requests and grants. A read that fails with an AXI read error leaves the other holders as they were.

A WriteBack of an LLC-absent line that is placed in the LLC leaves memory unchanged until the LLC writes the line back. When each way of its set outside the retired ones holds a relocated line or a quarantined tag, the WriteBack writes the line to memory instead. The line is then neither in the LLC nor held, and a read that follows waits for the write response and is served from memory. A dirty LLC line that is dropped while cores hold it is written to memory, and when that write fails (logged as an AXI write error) memory keeps an older value that a later read of the line from memory returns, while the holders keep the newer one.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a read of an LLC-absent line and the owner's WriteBack of it
     - served one after the other. When the WriteBack comes first, the line is placed in the LLC and the read hits. When the read comes first, the owner answers its snoop with the WriteBack data, which fills the LLC, and the WriteBack is then stale
   * - a request for a line that the LLC drops
     - the request waits until the drop is complete, and a dirty line's request waits for the memory write, then it finds the line LLC-absent
   * - a directory victim of an LLC-absent line
     - its holders are invalidated and dirty data goes to memory, then the line is neither in the LLC nor held

These rules hold in every quiesced state of the non-inclusive policy and are checked by the testbench.

* Every line that a core holds has exactly one directory entry, whose sharers are exactly its holders.
* An LLC-absent entry has a holder, no tag in its home set and no relocation pointer.
* An entry that is not LLC-absent reaches exactly one LLC copy, at home or through its pointer.
* A valid tag has its private bit set exactly when its line has an entry.
* When no core holds a line in M and the line has no LLC copy, memory holds its latest value.

A commit of the non-inclusive policy is accepted from either other policy. A commit that leaves it runs the full quiesce, in which the holders of every LLC-absent line are invalidated and dirty data is written to memory before the new policy takes effect. It is refused while a directory set of an active slice is marked (chapter on registers, section Configuration and commit).

Maintenance commands
~~~~~~~~~~~~~~~~~~~~

A command by address acts on its line at one point in the order of that line's requests (the point at which its home slice serves it). The registers that start it are given in the chapter on registers (section Maintenance). A command completes when MAINT_STATUS.DONE is set.

.. list-table::
   :header-rows: 1

   * - command
     - holders after the command
     - memory at completion
     - LLC and later reads
   * - clean
     - an exclusive holder is left in S (it receives SnpDowngrade), sharers unchanged
     - holds the line's value at the command's point
     - a later read returns that value and is granted S or E as usual
   * - invalidate
     - none (every holder receives SnpInvalidate)
     - unchanged by the command, dirty data is discarded (except for a line whose LLC copy was lost, below)
     - the line leaves the LLC, so a later read returns memory's value
   * - clean-and-invalidate
     - none (every holder receives SnpInvalidate)
     - holds the line's value at the command's point
     - the line leaves the LLC, a later read returns that value

Memory's value of a line is a value that the line held at some time since its last completed clean or clean-and-invalidate, or its initial value when it had none, because the LLC writes a dirty line back at any time it chooses. A read after an invalidate can therefore return any such value, and the line then holds the value returned. For clean and clean-and-invalidate, DONE is set only after the memory write has received its response, so a read of memory through any other path after DONE sees the value. A write response with SLVERR or DECERR sets MAINT_STATUS.ERROR and is also logged as an AXI write error. A command on a line that neither a core nor the LLC holds completes without a snoop or a memory access.

A line whose LLC copy was lost to an uncorrectable tag error while cores hold it is an exception to the table. Every command on it writes a holder's dirty data to memory, invalidate included, and DONE is set only after that write's response. Clean and clean-and-invalidate of such a line set MAINT_STATUS.ERROR when no holder had dirty data, because the lost copy may have been newer than memory. An invalidate or clean-and-invalidate by set and way of the quarantined way invalidates the holders of every such line of its set in the same way before it releases the way.

Response latency
~~~~~~~~~~~~~~~~

An unloaded read hit presents its first data beat at most 16 cycles after the request transfer. The figure measured by ``make test`` is given in the README.

Completion bound
~~~~~~~~~~~~~~~~

Let M be the memory's worst time from an address transfer to the last data beat or the write response, S the core's worst time from a snoop transfer to its response and last data beat, and R the core's worst time to accept a response beat. Every transaction then completes, from the request transfer to the transfer of its last response beat, within

.. math::

   B = 32 \cdot (2M + S + R + 128)

cycles in normal operation. The factor covers up to 16 requests queued on one line, each of which may wait for its line's write to memory before its fill, and a tracker that replays while the ways it needs are held. The testbench's per-transaction watchdog enforces B.

A line that a relocation slot holds is reached neither at home nor through a pointer, so a request for it waits on the line compare until the slot has set its new pointer or written it home. Let P be the longest job of the relocating slot, from the hand-over of a line to its pointer operation. It takes about 30 cycles on an unloaded slice and about 9 more for each failed placement. At most RELOC_LIMIT failures (one when it is zero) fall within the line's partition mask. A placement past them may take any way of its set that is neither retired, quarantined, locked, relocated nor held. It fails only on a set whose bit a commit left set, whose every such way is locked or was taken by another operation between the search and the placement, or whose chosen way holds a line that a tracker works on, which cancels it. The limit on retired ways of the chapter on registers (section Configuration and commit) keeps such a way unlocked in every slice at every time, without quarantined tags, and in normal operation each of the T = 60 trackers and 2 slots of a slice fails at most one placement of a relocation by its lock, its fill or its line. A bit left set by a commit that retires ways is rewritten when the retirement walk reads its set or by the placement that fails on it, so it fails at most one placement for each such commit that the relocation meets. Each placement also needs a free writeback entry, which the 9 cycles count as available. Hence

.. math::

   P = 30 + 9 \cdot (\max(\mathrm{RELOC\_LIMIT}, 1) + T + 2)

and P + 9L for each commit of RETIRE that a relocation meets, with L the LLC sets of a slice. P is the figure for normal operation.

A slot whose failed placements reach max(RELOC_LIMIT, 1) + T + 2 holds its slice until its line is placed (chapter on relocation, section Forward progress). While it holds, a tracker whose request has had no operation granted does not issue, and a placement that is cancelled on the line compare tries the same set again without the way it chose. Internal requests still issue. Outside walker jobs they run one at a time, and walker jobs run only while every slot is free. Within B of the hold every other tracker of the slice has finished, waits for a relocation slot or for a line that a slot or an owing tracker holds, or has not issued. A tracker that waits locks at most one way that a placement past the limit can take, a tracker that has not issued has at most one line in such a way, the internal request in progress locks one way and has one line, and the other slot locks one. The limit K leaves at least T + 3 such ways outside the two sets the search excludes, so at least one of them is neither locked nor holds the line of a tracker. Each way that holds such a line costs at most one cancel, each set whose candidates are all locked one failed placement, and each bit that a commit of RETIRE left set one more, and the writeback buffer drains within 2M. A relocation is therefore placed within

.. math::

   P_{max} = P + B + 2M + 9 \cdot (2T + 3)

cycles of its hand-over, and P_max + 9L for each commit of RETIRE that it meets. This holds while the quarantined tag entries of the slice outside the two excluded sets number at most (16 - K)(L - 2) - 16 D - T - 3, which is 4,015 at full size, 5 in the reduced build and 11 at the layout sizes, with K and D as in the chapter on registers (section Configuration and commit). A request that waits for a line in a slot completes within B + P_max, and every transaction of a slice that meets a hold also completes within B + P_max. An Evict or WriteBack that waits at its core port behind one for a holding slice, because the core's eviction queue is in order, has the same bound.

A miss whose partition has no usable way in its set, which a commit of partition masks or retired ways can leave behind, first moves a relocated line out of a way of its mask (chapter on relocation, section Move-on sequence). This adds three tag pipeline operations of the miss's tracker, about 25 cycles on an unloaded slice, which the 128 cycles of its term of B cover. In the classic policy it adds the snoop of the moved line's holders as well. In the relocating policy the take waits for the relocating slot, which goes to the trackers that wait for it in turn (chapter on relocation, section Turn of the relocating slot), so it waits for at most the job in progress and one job for each of the other G - 1 general trackers, with G = 48. A miss that meets a move-on therefore completes within

.. list-table::
   :header-rows: 1

   * - policy
     - bound
   * - relocating
     - B + G P_max, and B + G P_max + 64 when it also meets the commit
   * - classic
     - B + S, and B + S + 64 when it also meets the commit
   * - non-inclusive
     - B, and B + 64 when it also meets the commit

A miss moves lines on at most once between two commits, and once more for each hold of its slice that it meets, because the way it freed is reserved against placements until its result (chapter on relocation, section Move-on sequence). It adds its term once for each move-on. A relocating miss or an evacuation whose held line finds the relocating slot taken waits for its turn, so it meets the same wait of G P_max. A request for a line that an owing tracker moves waits for that tracker's turn and then for the slot, and completes within B + (G + 1) P_max.

A WriteBack that finds no way for its line in a set whose ways outside the retired ones hold relocated lines writes the line to memory in that pass, so B covers it without a term of its own.

.. list-table::
   :header-rows: 1

   * - reconfiguration
     - bound for a transaction that meets it
   * - commit of inclusion policy, replacement policy, partition masks or retired ways
     - B + 64, because issue stops for at most the time the tag pipelines need to drain (ten cycles) and the load takes two
   * - maintenance command by address on the transaction's line
     - B + (2M + S + 128), because one internal request can be queued ahead of it on the line
   * - way retirement walk
     - B + (2M + S + 128), for the same reason
   * - change of active slice count, leaving the non-inclusive policy, and commands of the whole cache (full quiesce)
     - 2B + 2M + F + 64, where F bounds the walker jobs of the full quiesce as the chapter on maintenance states (section Completion bounds). The request waits at the port while every transaction drains (B), the jobs run (F), the last write responses return (2M) and the pipeline quiesce and load end (64). A hold of a slot adds P_max once to the drain and once to the jobs.
   * - commands by set and way
     - B + (2M + S + 128)

The bound of a command itself, from the write of MAINT_CMD to DONE, is given in the chapter on maintenance (section Completion bounds).

Memory interface
----------------

Each slice owns one AXI4 master with 256-bit data.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ARID
     - tracker index (0 to 47)
   * - AWID
     - write table index (0 to 47)
   * - AxADDR
     - line address times 64
   * - AxLEN, AxSIZE, AxBURST
     - 1 (two beats), 5 (32 bytes), INCR
   * - AxLOCK, AxCACHE, AxPROT, AxQOS
     - 0, 4'b0011, 3'b000, 0
   * - ARUSER
     - 0
   * - AWUSER
     - 1 when any word of the line is poisoned
   * - WSTRB
     - all ones
   * - WUSER[k]
     - word k of the beat is poisoned
   * - RUSER[k]
     - word k of the beat is poisoned
   * - BREADY, RREADY
     - held high except for a few cycles of internal arbitration

Reads with different IDs may complete in any order and their beats may interleave. Write data beats follow the order of the write addresses. A read of a line waits until every write to that line has received its response (victim before fill), and a second write to a line waits for the first one's response. Each slice has at most 48 reads and 48 writes outstanding.

A read answered with SLVERR or DECERR fails the request that caused it: the core gets a data response with ``err`` set and every word poisoned, nothing is granted, and whatever the request added to the cache and directory is undone. A write answered with an error is logged with its address and raises the interrupt. The data is lost to the cache, because the line has already left it.

Configuration port
------------------

APB4 at 32 bits with a 12-bit byte address. Every transfer completes without wait states except just after reset. Access rules, the register map, the commit sequence, the error log, the interrupt and the counters are specified in the chapter on registers, which is part of this specification.

.. include:: registers.rst


Reset and initialization
------------------------

``rst_ni`` is asynchronous when asserted and is released inside the block through a two-flop synchronizer, so the block leaves reset two cycles after ``rst_ni`` rises. A reset clears all control state and discards the contents of the cache and directory, dirty data included. It must therefore be applied to the cores and the memory at the same time.

After reset every slice writes each tag and directory row as invalid with correct check bits, one row per cycle in each bank. Until every slice has finished, no core port accepts a transfer (the ready outputs of req, wdata and snprsp are low and the valid outputs of rsp, rdata and snp are low), and the AXI masters issue nothing. Initialization takes about ``LLC_SETS / 4`` cycles (1,024 at full size). The status register reports its end, and a request may be sent in the first cycle in which ``core_req_ready_o`` is high.

PREADY rises at the third rising edge of ``clk_i`` at which ``rst_ni`` is high, and an APB transfer whose setup phase ends before that edge waits for it (chapter on registers, section Access).
