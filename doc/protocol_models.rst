Protocol models
===============

The coherence protocol of Solsona-LLC and the tag pipeline that carries it
were model-checked with rumur before the tracker, directory and relocation
RTL was written. The message model (``model/sol_msg.m``) checks the
requests, grants, snoops and answers between the cores and the slices,
together with the directory, relocation, the three inclusion policies,
maintenance by address and the reconfigurations. The pipeline model
(``model/sol_pipe.m``) checks the tag pipeline of one slice cycle by cycle,
with its RAM rows, forwarding, line compare and location locks. Both run at
the smallest sizes at which requests collide.

Message model
-------------

Contents
~~~~~~~~

Each core runs a MESI private cache and sends ReadShared, ReadUnique,
Upgrade, Evict (clean, dataless) and WriteBack (dirty, with data). A grant
is S or E with data, or a dataless E for an Upgrade from a sharer. A core in
E may store at any time and becomes M without a message. The slice sends
SnpInvalidate and SnpDowngrade, and every answer says whether dirty data
comes with it.

The slice has two trackers, one relocation slot, one write-table entry and
a memory. A tracker takes a request, waits while another agent holds its
line, and then issues tag operations. A tag operation is one atomic step
that reads and writes the LLC tags and the directory, so the point between
two steps is a quiesce point at which a commit can take effect. Snoops,
fills, victim handling, relocation moves and memory writes are separate
steps that interleave freely.

An Evict or WriteBack frees its tracker as soon as its tag operation is
done, or for the last holder of a relocated line once its take has handed
the line to the slot. Its acknowledgement then waits in a queue of the
slice, and the core takes it at any later step. A queued acknowledgement
keeps the credit of its request, so a core sends a request only while the
busy core trackers and the queued acknowledgements together number fewer
than the trackers.

Every copy of a line carries a flag that says whether it holds the latest
write: core caches, LLC ways, WriteBack data still at the core, tracker
buffers, the write table and memory. A store clears the flag in every copy
but the writer's.

The model contains:

- the directory, written to its final state at the decision, with sharer
  vector, exclusive state, LLC-absent entries, relocation pointer and
  relocated-dirty bit
- directory victims, whose holders are invalidated with dirty data written
  into the LLC copy (or to memory when LLC-absent), followed by a replay of
  the request
- LLC victims under the three inclusion policies, in the replacement order
  of each (invalid ways first, then ways without holders in the relocating
  and non-inclusive policies). A relocated way is never a victim, and a miss
  that finds no other candidate replays.
- the WriteBack of an LLC-absent line by its owner, which frees the entry
  and writes the line dirty and without holders into a way of its home set,
  whose line leaves as a victim (written back when dirty, and dropped to an
  LLC-absent entry when held), or writes the line to memory when every way
  outside the retired ones holds a relocated line
- relocation of a victim that cores hold through the slot, which takes the
  victim at the decision and holds its line and way locked until the move
  lands in another set and sets the pointer on the home entry. A move takes
  a way of the partition mask under the partition rule while one is left,
  and any legal way without the rule otherwise.
- return home when the last holder leaves by Evict, WriteBack or directory victim, and write-back when
  the home set has no room. The Evict or WriteBack frees the entry and
  writes its data into the relocated copy at its decision, and hands the
  line to the slot with a later take, waiting while the slot is busy.
- policy commits between any two tag operations, also while relocated lines
  and LLC-absent entries exist, and the walk that invalidates the holders of
  every LLC-absent entry once non-inclusive mode is left
- clean, invalidate and clean-and-invalidate by address from software, one
  command at a time, each an internal request that takes a tracker and waits
  in the line compare like a core request
- retirement of the last way at a commit, and the walk that empties it under
  the active policy
- a partition mask that, in the two-way runs, holds the first way of every
  set, so that a move can be placed outside it
- a change from two active slices to one and back at the full quiesce
  point, with one AXI master and write table per slice
- the core rules on outstanding requests, on snoops that meet a WriteBack
  or an Evict in flight, and on an Upgrade from a core that is no longer a
  sharer

A message that arrives in a state that does not expect it stops the check
with an error. This covers a grant without a request or of the wrong kind,
a dataless grant to a core that has lost its copy, a snoop answer that no
tracker waits for, a dirty answer to a dataless Upgrade, and a second snoop
to one core and line before the first was answered, and a snoop to a core
for a line whose Evict or WriteBack acknowledgement is still queued.

Maintenance
~~~~~~~~~~~

A clean by address downgrades an exclusive holder with SnpDowngrade and
leaves sharers in S alone. It locks the line's LLC way, at home or through
the pointer, and once the answers are in, writes a dirty copy to memory and
clears its dirty bit (or the relocated-dirty bit). For an LLC-absent line,
the owner's dirty answer goes to memory from the line buffer. An invalidate
by address invalidates every holder and frees the entry at the decision,
and discards dirty data. A copy at home is invalidated in the same step. A
relocated copy stays locked in its way, and a take invalidates it once every
answer is in. A clean-and-invalidate does
the same but takes the copy into the line buffer, lets a dirty answer
replace it, and writes the line to memory when the copy was dirty or a
holder was exclusive. A clean and a clean-and-invalidate complete at the
write response, and the model checks at that point that memory holds the
latest write. After an invalidate, memory holds the line's value by
definition.

Way retirement
~~~~~~~~~~~~~~

A commit retires the last way. From then on no lookup, move or return home
picks it. The walk takes a retired way that is valid, unlocked and whose
line no agent holds. A line without holders is evicted and written back
when dirty. A line with holders is handed to the slot (relocating), its
holders are invalidated and the line written back (classic), or it is
written back when dirty and its entry marked LLC-absent with the pointer
cleared (non-inclusive). The walk completes when every retired way is invalid and
unlocked. A tracker that reserved a way before the commit still installs
its line there, and the walk then evacuates it.

Slice count change
~~~~~~~~~~~~~~~~~~

In the slice runs the model has two slices. Slice 0 owns LLC sets 0 and 1,
and slice 1 owns set 2. The first line is homed in set 0 of slice 0 at both slice counts. The
second line is homed in set 2 of slice 1 with two active slices and in set
0 of slice 0 with one. A commit stops every core request, waits until every
tracker and the slot are idle, and flushes every line whose home slice
changes. The flush invalidates the holders of the line's entry (LLC-absent
entries included), takes the LLC copy at home or through the pointer, and
writes it back when dirty. The hash then changes once every write has its
response, and requests resume. A slice compares new requests only with its
own write table, because the two slices write memory through separate AXI
masters.

Sizes
~~~~~

Every run of the message model is the same file with some constants
changed. All runs have two trackers, one relocation slot, one write-table
entry shared by the slices and one directory set of two entries shared by
every LLC set.

.. list-table::
   :header-rows: 1

   * - Run
     - Constants
     - Cores and lines
     - LLC
     - Policies
   * - ``sol_msg``
     - ``QUEUED_ACKS: false``
     - 3 cores, 2 lines homed in set 0
     - sets 0 and 1, one way each
     - any number of commits, in any order
   * - ``sol_msg_three_lines``
     - ``THREE_LINES``, ``SWITCHING: false``, ``QUEUED_ACKS: false``
     - 2 cores, 2 lines homed in set 0 and one in set 1
     - sets 0, 1 and 2, one way each
     - relocating
   * - ``sol_msg_three_lines_classic``
     - ``THREE_LINES``, ``LATE_THIRD_LINE``, ``QUEUED_ACKS: false``
     - as above
     - as above
     - one commit, from relocating to classic
   * - ``sol_msg_three_lines_noninclusive``
     - as above, ``ONE_COMMIT_POLICY: NonInclusive``
     - as above
     - as above
     - one commit, from relocating to non-inclusive
   * - ``sol_msg_maintenance``, ``_classic``, ``_noninclusive``
     - ``MAINTENANCE``, ``SWITCHING: false``, ``FIRST_POLICY``
     - 3 cores, 2 lines homed in set 0
     - sets 0 and 1, one way each
     - one policy per run
   * - ``sol_msg_two_ways``, ``_classic``, ``_noninclusive``
     - ``TWO_WAYS``, ``SWITCHING: false``, ``FIRST_POLICY``
     - 3 cores, 2 lines homed in set 0
     - sets 0 and 1, two ways each, way 1 outside the mask and retired at
       the commit
     - one policy per run
   * - ``sol_msg_slices``
     - ``SLICE_CHANGE``, ``SWITCHING: false``, ``QUEUED_ACKS: false``
     - 3 cores, one line in each slice at two slices
     - sets 0 and 1 in slice 0, set 2 in slice 1, one way each
     - relocating
   * - ``sol_msg_slices_noninclusive``
     - as above, ``FIRST_POLICY: NonInclusive``
     - as above
     - as above
     - non-inclusive
   * - ``sol_msg_slices_early``
     - ``SLICE_CHANGE``, ``SWITCHING: false``,
       ``QUIESCE_WAITS_WRITES: false``
     - as above
     - as above
     - relocating
   * - ``sol_msg_take_early``
     - ``SWITCHING: false``, ``QUEUED_ACKS: false``,
       ``TAKE_HOLDS_LINE: false``
     - 3 cores, 2 lines homed in set 0
     - sets 0 and 1, one way each
     - relocating

A set without home lines stands for the rest of the slice, where a
relocation finds a target at full size (see `Relocation targets`_). The
two-line size checks three cores, relocation, return home and every policy
change. Directory victims and a line homed beside the relocation space need
a third line, and the three-line runs have them with two cores. ``sol_msg_three_lines`` explores relocating mode completely. The two
commit runs leave the line homed in set 1 untouched until the commit. After
the commit they follow a state only while a relocated line or a move is
left, or while a tracker that has looked its line up is still at work (both
cuts are ``assume`` statements in the model). Set 1 is that line's home,
which only a move past the mask can take, and no run makes one (see
`Runs`_). Every relocation therefore lands in set 2, and a miss in set 1
never meets a relocated line. A three-line run with both commit targets and
no other cut took 3.9 million states, and one with a single commit target
2.6 million, over five minutes on one thread.

The maintenance and two-way runs and ``sol_msg_slices_early`` keep the
acknowledgement queue. The other runs set ``QUEUED_ACKS`` to false, so that
the core takes an acknowledgement in the step in which its tracker frees.
With the queue, ``sol_msg`` had explored 900,000 states in 152 s of its five
minutes with 145,000 still queued, and ``sol_msg_three_lines_noninclusive``
910,000 states in 168 s with 90,000 queued. The acknowledgement order is
therefore checked with three cores and two lines under one policy, and not
across a policy commit, with a third line or at a slice-count change.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - Single writer or multiple readers
     - no core holds a line in E or M while another core holds it
   * - Latest write
     - every grant with data carries the latest write, and so does every
       valid core copy
   * - No lost write
     - when no core holds a line in M and no agent works on it, its LLC copy
       holds the latest write and, unless that copy is dirty, so does
       memory
   * - Maintenance
     - a clean or clean-and-invalidate completes only when memory holds the
       latest write
   * - Directory covers every holder
     - every core that holds a line is a sharer of its entry, and an E or M
       holder is recorded exclusive
   * - Inclusion
     - in the inclusive policies, once the walk has finished, no entry is
       LLC-absent and every entry has an LLC copy at home or through its
       pointer
   * - Single reach
     - a valid LLC way holds a line at home with no pointer to it, or a
       relocated line that exactly one pointer reaches, that is absent
       from home and that lies in its home slice
   * - Entries and private bits
     - every entry has a holder, and an LLC line has its private bit set
       exactly when it has an entry
   * - Dirty answers
     - every dirty answer for a line with an LLC copy finds the copy marked
       dirty by the decision
   * - Acknowledgement order
     - no snoop and no grant for a line reaches a core while the
       acknowledgement of its Evict or WriteBack of that line is queued
   * - Retired ways
     - once the walk has completed, no retired way holds a line or is
       locked
   * - Deadlock
     - rumur's deadlock check

A line that an agent works on is exempt from the structural properties until
the agent is done, because its entry or LLC way is being rewritten.
Relocating mode never back-invalidates in the model, because its victim
path has no back-invalidation, so that rule is held by construction rather
than checked.

What it leaves out
~~~~~~~~~~~~~~~~~~

- The tag pipeline. Each tag operation is atomic here. Its stages,
  forwarding and cancel are checked by the pipeline model.
- Port queues and crossbars. A request takes a tracker in the step in which
  the core sends it, a snoop answer is taken by the slice in the step in
  which it is sent, and a grant is taken by the core in the step in which
  it is sent. No ordering is lost, because the tracker holds the line from
  lookup to delivery and nothing else can act on it meanwhile.
- The order of the acknowledgement queue. Queued acknowledgements are taken
  in any order, which covers the round-robin pick of the design. The limit
  on the credits that one core's queued acknowledgements hold is not
  modelled, and neither is the tracker kept for internal requests.
- The partition rule in sets without home lines. Such a set stands for the
  rest of the slice, where sixteen ways leave room for the rule, and with
  one way it would take no relocated line at all.
- The move-on. A miss in a set whose mask ways all hold relocated lines
  replays until a holder of one of them leaves, instead of moving a line
  out. This happens only after a move past the mask.
- The count of failed placements. A move drops the mask and the partition
  rule as soon as no target within them is left in the slice.
- The flush of a slice-count change takes a relocated copy at the decision,
  without a separate take.
- A core that asks for ownership (ReadUnique or Upgrade) stores as it takes
  the grant. A core granted E on a ReadShared stores when it chooses.
- Replacement state, more than one partition, repartitioning, maintenance
  by set and way or of the whole cache, and errors of every kind (ECC,
  poison, AXI error responses, quarantined directory entries, snoop
  timeouts). The snoops that a marked directory set sends to every core,
  including a core whose acknowledgement is queued, are therefore not
  modelled.
- More than one write in flight, the second relocation slot, and separate
  trackers and directories per slice (the two slices share them, which
  matters only while a slice-count commit is not in progress).
- At three lines, a third core. In the three-line commit runs, requests
  for the line homed in set 1 before the commit, a second commit, and the
  new policy once no relocated line is left.
- In the maintenance, two-way and slice runs, policy commits. Each of these
  runs keeps one policy throughout.
- In the two-way runs, a lookup or a return home never allocates in the
  retired way, because it lies outside the mask, so only a move past the
  mask or the WriteBack of an LLC-absent line brings a line into it before
  the commit. A move chooses its target in the step in which it lands, so a
  move decided before the commit and landing after it is not modelled.
- In the slice runs, the change from eight to four slices. Two slices to one
  and back has the same flush, write-response wait and rehash.
- The liveness property ``slice drains`` (from every state the trackers, the
  slot and the write table can drain) is in the model behind the constant
  ``DRAIN_CHECK``, but rumur's liveness proof does not finish at these
  sizes, so the runs rely on the deadlock check alone. It catches a state in
  which every tracker is stuck, not one in which a single tracker starves.

Pipeline model
--------------

Contents
~~~~~~~~

One ``clock`` step advances the tag pipeline of one slice by a cycle.
Between two clock steps, at most one request arrives and trackers finish
their work outside the pipeline. Three trackers carry Read requests (the
line must end with an LLC copy and a directory entry) and Evict requests
(the line's entry is freed).

An operation issued in cycle u passes these stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - u
     - issue, oldest ready tracker first
   * - u+1
     - tag and directory rows read at the closing edge
   * - u+2
     - row decoded and registered, taken from the RAM as it stood after the
       edge ending u+1 and before the write that lands on the edge ending u+2
   * - u+3
     - compare, with forwarding from the write register (operation issued
       in u-3) or the write-history register (issued in u-4)
   * - u+4
     - decision of hit or miss, LLC victim way, directory entry or directory
       victim, and the new rows
   * - u+5
     - victim line check against the line compare, then cancel or load of
       the write register
   * - u+6
     - rows written at the closing edge
   * - u+7
     - write-history register

The decision never picks a way or entry that a tracker past its check has
recorded, nor one that an older operation still in the pipeline has
claimed. The line compare holds the primary and secondary line of every
allocated tracker, waiting ones and one allocated in the same cycle
included. A cancelled operation writes nothing, forwards nothing and is
issued again. A directory victim frees its entry, which stays locked for the
replay, and the request issues again once the victim's holders have
answered. A victim with holders loses its entry together with its way, and
is written back before its tracker is freed. Waiters on one line are
released oldest first.

Ghost state records where every line is (memory, an LLC way or a tracker's
write-back buffer) and whether it has holders. It changes only when an
operation writes its rows, so any difference between the RAM and the ghost
state is a row written from stale contents.

Size
~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Model
   * - Trackers
     - 3
   * - LLC sets
     - 0, 1 and 2, one way each
   * - Directory rows
     - row 0 for sets 0 and 2, row 1 for set 1, 2 entries each
   * - Banks
     - bank 0 for sets 0 and 2, bank 1 for set 1
   * - Lines
     - two in set 0, one in set 2 and one in set 1

One way is enough for two lines of a set to collide. Sets 0 and 2 share a
directory row and a bank, as sets S and S+2048 do at full size, and set 1
shares neither.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - No lost line
     - every line recorded in an LLC way is in that way of the tag RAM
   * - Single reach
     - every valid tag is its line's recorded way in its home set, so no
       line is in two ways
   * - Single writer
     - exactly one directory entry for every line with holders, and none
       for the others
   * - Inclusion
     - every line with holders has an LLC copy
   * - One agent per line
     - no two trackers past their line compare hold the same primary or
       secondary line
   * - Hit check
     - a hit finds the line in the way where it was installed
   * - Bank use
     - no bank is read and written at the same edge
   * - Deadlock
     - rumur's deadlock check

What it leaves out
~~~~~~~~~~~~~~~~~~

Data, snoops and fills are delays of any length. The relocation slot and
the maintenance walker issue no operations, as theirs read and write rows
in the same way as a tracker's. Replacement state, partition and retirement
masks, SECDED and the data array are not modelled, and a victim with holders
is always back-invalidated. The liveness property ``trackers drain`` is
behind ``DRAIN_CHECK`` for the same reason as in the message model.

Decisions
---------

The models were written to these rules, which the design follows.

#. A lookup writes the directory entry to its final state at the decision.
   Snoop answers never change the entry.
#. When a lookup snoops an exclusive holder, it marks the LLC copy dirty at
   the decision, or sets the relocated-dirty bit of a relocated line.
#. A core answers a snoop with the data of its outstanding WriteBack at most
   once. Every later snoop to the line is answered as not held.
#. A WriteBack from a core that is not the recorded owner, or an Evict,
   clears the sender's sharer bit if it is set, and frees the entry when no
   holder is left. The sender cannot hold the line while its request is
   outstanding.
#. A request that needs an entry in a full directory set takes a directory
   victim first and replays its lookup. When the LLC victim is the same
   line, the replay finds it without holders and evicts it.
#. A lookup that must replay after it has handed its LLC victim to the
   relocation slot, or after it has chosen a relocated victim, reserves the
   free directory entry it counted on. Without the reservation the model
   deadlocked at two sets without a spare one. The tracker lost the free
   entry to another request and then waited for a directory victim whose
   line the slot held, while the slot waited for the way that the tracker
   had reserved. At full size the cycle also needs every other target to be
   busy, which no test size reaches, but the reservation costs nothing.
#. The relocation target search excludes the set the line leaves, not its
   home set. A relocated line moved again can land in its home set, where
   it becomes an ordinary line and its pointer is cleared.
#. The relocation slot skips a target whose line any tracker has allocated,
   and retries while no target is free. Relocating mode never
   back-invalidates a victim.
#. A return home that finds no unlocked way without holders in the home set
   writes the line back instead of waiting.
#. A read of an LLC-absent line that snoops any holder fills from memory
   only after every answer is clean, and a dirty answer is the data. A read
   without snoop targets fills at once.
#. A dirty victim stays in the line compare from the moment its data leaves
   the LLC until its memory write is acknowledged, first as the tracker's
   secondary line and then in the write table. A new tracker for that line
   waits.
#. Two tag operations that share an LLC tag row or a directory row issue at
   least three cycles apart. Forwarding takes only the write register and
   the write-history register, and a cancelled operation forwards nothing.
   No operation issues to a bank whose write lands on its read edge.
#. A line passes from a tracker to the relocation slot only when the
   tracker's work on it is done. An Evict or WriteBack from the last holder
   of a relocated line frees the entry and writes its data into the
   relocated copy at its decision, and keeps the line and the way until a
   take hands the line to the slot. The take waits while the slot is busy,
   and the acknowledgement is queued at the take. A directory victim that
   is relocated goes to the slot only after every holder has answered, with
   the dirty bit that the answers left.
#. Maintenance by address is an internal request. It takes a tracker and
   waits in the line compare, behind every tracker, slot and write of its
   line, as a core request does.
#. A clean by address downgrades an exclusive holder, marks the LLC copy
   dirty at the decision as in decision 2, and writes a dirty copy to
   memory once the answers are in. It completes at the write response.
#. An invalidate by address discards dirty data. It reaches a relocated
   copy through the pointer, frees the entry at the decision and keeps the
   copy's way locked. Once every answer is in, a take invalidates the way
   and hands nothing to the slot. A clean-and-invalidate does the same after
   taking the copy into the line buffer.
#. A clean-and-invalidate writes the line to memory when its copy was dirty
   or a holder was exclusive. A clean answer from an exclusive holder
   therefore costs a spare write, as it does for a snooped owner.
#. The retirement walk takes a way only when it is unlocked and its line is
   in no line compare. A held line goes to the slot in relocating mode, and
   the target search excludes the set the line leaves and every retired
   way, as return home does.
#. The retirement walk completes only when every retired way is invalid and
   unlocked. A tracker that reserved a way before the commit still installs
   its line there, and the walk evacuates it afterwards.
#. A move searches the line's partition mask first, under the partition
   rule of decision 25. When no way of the mask in the slice is a legal
   target under the rule, it takes any unlocked way that is not retired, not
   relocated and invalid or without holders, inside the mask or outside it,
   and the rule no longer applies. Return home uses only ways inside the
   mask and writes the line back otherwise.
#. A slice-count commit flushes each line whose home slice changes with one
   internal request. It invalidates the holders of the line's entry
   (LLC-absent entries included), takes the copy at home or through the
   pointer, frees the entry and writes the line back when dirty. The hash
   changes only after every write table has all its responses.
#. An Evict or WriteBack frees its tracker when its work on the line is
   done, and its acknowledgement leaves from a queue of the slice. A later
   request of another core for the line is served without waiting for it.
   No snoop and no response for the line reaches the evicting core before
   its acknowledgement, because the decision removed it from the entry and
   the core sends no other request for the line until then.
#. In the non-inclusive policy a miss takes an invalid way first, then a way
   without holders, and a held way last, as in the relocating policy.
#. A WriteBack from the owner of an LLC-absent line frees the entry and
   writes the line dirty and without holders into a way of its home set. The
   way is chosen as for a non-inclusive miss, outside the partition mask if
   need be, but never retired, locked, relocated or holding a line that an
   agent works on. Its line leaves as a victim, written back when dirty and
   dropped to an LLC-absent entry when held. When every way outside the
   retired ones holds a relocated line and none of them is locked, the
   WriteBack frees the entry and writes the line to memory through the write
   table instead, where the line stays held until the write completes. In
   any other case the WriteBack waits while no way qualifies.
#. A relocated way is never chosen as a victim, and a miss that finds no
   other way replays. A move within the mask into a set with home lines must
   leave a way of the mask there that is neither relocated nor retired (the
   partition rule). A move past the mask can take the last such way, and a
   miss in that set then replays until the relocated line's holders leave,
   because the model has no move-on.

Relocation targets
~~~~~~~~~~~~~~~~~~

A relocation needs an unlocked way without holders outside the set the
victim leaves. Past the mask a placement may take such a way in any
partition, and the limit K of retired ways (chapter on registers, section
Configuration and commit) keeps one in every slice. At full size K is 7. A
slice has 65,536 ways and 32,768 directory entries, and a tracker that
relocates also holds a free entry, so at most 32,767 ways have holders. With
7 of 16 ways retired, the 4,094 sets that a search can take hold 36,846
ways, and more than 4,000 of them are candidates against the 62 ways that
trackers and slots can lock. With 8 retired, held and locked lines can fill
every candidate and relocation stalls. The limit applies while the shadow or
the active policy is relocating, because the slot can still be placing a
line after a commit that leaves that policy.

At the sizes of the model, K has no value of zero or more. Two entries,
two trackers and the slot can hold or lock every way of the one or two sets
that a move may take, whatever is retired. With these figures the formula
asks for six usable ways in every set of a three-set run and has no value
at two sets, so the refusal would leave no relocating commit at all. The
model therefore does not refuse commits, and ``sol_msg_two_ways`` retires a
way in the relocating policy. A move that finds no target waits in the slot
until a way frees, and the deadlock check covers that wait.

Uncorrectable directory errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Quarantined directory entries are not in the model. The rule that a
WriteBack in a marked directory set snoops its sender and keeps the data of
a dirty answer relies on decision 3. Without it, a sender whose data an
earlier snoop already took would answer dirty again, possibly with a value
that a newer owner has since overwritten, and the WriteBack would put that
old value back.

Findings
--------

Each counterexample becomes a directed test of the top-level testbench,
under the name given here.

``race_writeback_second_snoop``
   Found with ``SURRENDER_ONCE: false`` (a core answers with its WriteBack
   data on every snoop).

   #. Cores 1 and 2 send ReadShared to line B. Core 1 is granted E first and
      stores (M).
   #. Core 1 sends WriteBack, which waits behind the tracker of core 2.
   #. That tracker sends SnpDowngrade to core 1, which answers with its dirty
      data while its WriteBack stays outstanding. The entry records cores 1
      and 2 as sharers, and core 2 is granted S.
   #. Core 2 sends Upgrade. Its tracker sends SnpInvalidate to core 1, which
      answers with dirty data a second time, to a dataless operation.

   Fixed by decision 3.

``race_fill_behind_writeback``
   Found with ``COMPARE_WRITES: false`` (the write table left out of the
   line compare).

   #. Core 1 holds line B in M and writes it back. B is dirty in the LLC.
   #. Core 2's ReadUnique of line A, homed in the same set, evicts B, and
      B's data enters the write table.
   #. Core 0 sends ReadShared to B before the memory write completes. Its
      tracker misses, evicts A (non-inclusive mode), fills from memory and
      returns the old value.

   Fixed by decision 11.

``race_directory_row_back_to_back``
   Found with ``PLAN_ISSUE_RULE: true`` (never the same set in consecutive
   cycles, forwarding of the older operation's decision).

   #. A Read of line A (set 0) issues in cycle c and a Read of line D
      (set 2) in cycle c+1, which the rule allows because the sets differ.
      Both need an entry in directory row 0.
   #. A allocates its entry at its decision in cycle c+4. D compares in the
      same cycle, when A has nothing to forward yet, so D's copy of row 0
      lacks A's entry.
   #. A writes row 0 in cycle c+6, and D writes its stale copy in cycle c+7.
      A's holder is no longer in the directory.

   Fixed by decision 12.

``race_victim_forward``
   Found with ``PLAN_ISSUE_RULE: true``, ``LINE_COUNT: 3``,
   ``SET_ZERO_LINES: 3`` and ``ENTRY_COUNT: 3`` (all lines in set 0, no
   directory victims).

   #. Line Y has holders and sits in the only way of set 0. A Read of X
      misses and picks Y's way at its decision, composing a row with X in
      that way.
   #. A Read of Z, issued two cycles later, forwards that row in the cycle
      in which the Read of X is cancelled, because an Evict of Y has been
      allocated.
   #. The Read of Z picks X's tag in its forwarded row as its victim,
      composes Z in the way, and is cancelled in turn, because the Read of X
      still holds X.
   #. The Evict of Y, issued two cycles after the Read of Z, forwards that
      row and writes it back. The tag RAM holds Z, which was never
      installed, and Y's tag is gone while Y has holders.

   The test also covers the shorter form with a hit on another line of the
   set in place of the Read of Z, which writes back X in Y's way, so that a
   replayed Read of X hits Y's data. Fixed by decision 12.

``race_slice_change_write_in_flight``
   Found with ``QUIESCE_WAITS_WRITES: false`` (the hash changes as soon as
   the flush is done), which ``sol_msg_slices_early`` keeps as its expected
   result. It is case R6 of the design review.

   #. With two slices active, core 1 reads line B, which slice 1 owns, with
      ReadUnique and stores (M).
   #. A commit to one slice stops the cores. The flush of slice 1
      invalidates core 1, and its dirty answer goes to the write table of
      slice 1.
   #. The hash changes while that write waits for its response. Core 0
      reads B from slice 0, whose line compare does not see the write table
      of slice 1, and the fill from memory returns the old value.

   Fixed by decision 21.

``race_writeback_relocated_take``
   Found with ``TAKE_HOLDS_LINE: false`` (the tracker of the last holder's
   Evict or WriteBack lets its line go at the decision, before its take),
   which ``sol_msg_take_early`` keeps as its expected result.

   #. Core 2 reads line A with ReadUnique and stores (M). A is placed in
      set 0.
   #. Core 1's ReadShared of line B misses in set 0 and hands A to the slot,
      which moves it to set 1 and sets the pointer on A's entry.
   #. Core 2 writes A back. The WriteBack writes its data into the relocated
      copy and frees the entry. Once the tracker lets A go, A is reached
      neither from its home set nor through a pointer while memory holds an
      old value, so a read of A would miss and fill from memory.

   Fixed by decision 13. The tracker keeps the line until its take has
   handed it to the slot, which the early free of Evict and WriteBack
   trackers must keep.

Runs
----

``make model`` translates each run with rumur for one thread, compiles the
C with ``cc -O2 -mcx16`` and runs it with a limit of five minutes of
processor time. The Makefile derives each run from its model by rewriting
constant lines, and stops when a constant it names is not found. The runs
``sol_msg_slices_early``, ``sol_msg_take_early`` and ``sol_pipe_plan`` must
stop with their counterexample, and every other run must end without
error. The figures below come from one ``make -j2 model`` with rumur
2025.02.02 on an 8-thread machine shared with other work (load average near
7). The time is the processor time of the run's one thread, so it does not
depend on the load.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``sol_msg``
     - 1,384,381
     - 7,089,178
     - 168 s
     - no error
   * - ``sol_msg_three_lines``
     - 1,215,262
     - 4,834,677
     - 136 s
     - no error
   * - ``sol_msg_three_lines_classic``
     - 922,935
     - 3,710,058
     - 104 s
     - no error
   * - ``sol_msg_three_lines_noninclusive``
     - 916,227
     - 3,686,134
     - 102 s
     - no error
   * - ``sol_msg_maintenance``
     - 1,500,303
     - 6,581,539
     - 163 s
     - no error
   * - ``sol_msg_maintenance_classic``
     - 149,679
     - 626,395
     - 14 s
     - no error
   * - ``sol_msg_maintenance_noninclusive``
     - 995,643
     - 4,367,562
     - 93 s
     - no error
   * - ``sol_msg_two_ways``
     - 496,029
     - 2,937,002
     - 73 s
     - no error
   * - ``sol_msg_two_ways_classic``
     - 44,532
     - 221,760
     - 5 s
     - no error
   * - ``sol_msg_two_ways_noninclusive``
     - 609,995
     - 3,388,085
     - 75 s
     - no error
   * - ``sol_msg_slices``
     - 754,791
     - 2,994,192
     - 78 s
     - no error
   * - ``sol_msg_slices_noninclusive``
     - 607,017
     - 2,302,090
     - 53 s
     - no error
   * - ``sol_msg_slices_early``
     - 30,041
     - 89,213
     - 2 s
     - ``race_slice_change_write_in_flight``
   * - ``sol_msg_take_early``
     - 798
     - 1,809
     - under 1 s
     - ``race_writeback_relocated_take``
   * - ``sol_pipe``
     - 1,974,686
     - 5,344,509
     - 128 s
     - no error
   * - ``sol_pipe_plan``
     - 1,795
     - 3,503
     - under 1 s
     - ``race_directory_row_back_to_back``

No run places a line past the mask. Every relocation leaves set 0, and a
second one would need a miss there while the other line of set 0 is
relocated, but a request for that line hits through its pointer. With a
placement past the mask made an error, every run that can relocate or hold
an LLC-absent line ends without error in the states of the table. Dropping
the partition rule past the mask therefore changed no count, and the replay
of a miss behind such a placement is in the model but no run reaches it. In
``sol_msg_two_ways`` and ``sol_msg_two_ways_classic`` no line enters the
retired way either, so their retirement walk has nothing to empty.
``sol_msg_two_ways_noninclusive`` fills it through the WriteBack of an
LLC-absent line.

The memory write of a WriteBack whose set holds relocated lines in every way
outside the retired ones is in the model, but no run reaches it either. Only
a move past the mask can leave a set with home lines in that state. With the
step made an error as well, the same runs end without error in the same
states.

The counterexamples of the other findings are found with the constants
named in each finding, in fewer than 60,000 states and a few seconds. After
the acknowledgement queue and the WriteBack re-allocation were added,
``race_writeback_second_snoop`` and ``race_fill_behind_writeback`` were
found again from ``sol_msg`` with the queue, in 21,746 and 16,434 states.

Rumur's symmetry reduction is heuristic, so a state count depends on how
the state is encoded. The wider request type of the maintenance requests
alone takes ``sol_msg`` from 1,455,025 to 1,342,980 states, with the same
behaviour otherwise.
