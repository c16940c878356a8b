Protocol models
===============

The coherence protocol of Solsona-LLC and the tag pipeline that carries it
were model-checked with rumur before the tracker, directory and relocation
RTL was written. The message model (``model/sol_msg.m``) checks the
requests, grants, snoops and answers between the cores and one slice,
together with the directory, relocation and the three inclusion policies.
The pipeline model (``model/sol_pipe.m``) checks the tag pipeline of one
slice cycle by cycle, with its RAM rows, forwarding, line compare and
location locks. Both run at the smallest sizes at which requests collide.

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
two steps is a quiesce point at which a policy commit can take effect.
Snoops, fills, victim handling, relocation moves and memory writes are
separate steps that interleave freely.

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
  of each (invalid ways first, then ways without holders, relocated lines
  last)
- relocation of a victim that cores hold, moves of a relocated line that is
  chosen again, return home when the last holder leaves, and write-back
  when the home set has no room
- a relocated victim outside relocating mode, handled through one more
  operation on its home directory set
- policy commits between any two tag operations, also while relocated lines
  exist, and the walk that invalidates the holders of every LLC-absent entry
  once non-inclusive mode is left
- the core rules on outstanding requests, on snoops that meet a WriteBack
  or an Evict in flight, and on an Upgrade from a core that is no longer a
  sharer

A message that arrives in a state that does not expect it stops the check
with an error. This covers a grant without a request or of the wrong kind,
a dataless grant to a core that has lost its copy, a snoop answer that no
tracker waits for, a dirty answer to a dataless Upgrade, and a second snoop
to one core and line before the first was answered.

Sizes
~~~~~

The model runs at two sizes, selected by the constant ``THREE_LINES``.

.. list-table::
   :header-rows: 1

   * - Item
     - Two lines
     - Three lines
   * - Cores
     - 3
     - 2
   * - Lines
     - 2, both homed in set 0
     - 3, two homed in set 0 and one in set 1
   * - LLC
     - sets 0 and 1, one way each
     - sets 0, 1 and 2, one way each
   * - Directory
     - one set of 2 entries for all LLC sets
     - one set of 2 entries for all LLC sets
   * - Policy commits
     - any number, in any order
     - one, from relocating to classic or non-inclusive, followed while
       relocated lines are left
   * - Trackers, relocation slots, write-table entries
     - 2, 1, 1
     - 2, 1, 1

A set without home lines stands for the rest of the slice, where a
relocation finds a target at full size (see `Relocation targets`_). The
two-line size checks three cores, relocation, return home and every policy
change. Directory victims, relocated victims chosen by replacement and lines
moved again need a third line. The three-line size has them with two cores
and one commit, and after the commit it stops following a state once no
relocated line and no move is left (an ``assume`` in the model). Without
these cuts the three-line size ran past five minutes.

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
   * - Directory covers every holder
     - every core that holds a line is a sharer of its entry, and an E or M
       holder is recorded exclusive
   * - Inclusion
     - in the inclusive policies, once the walk has finished, no entry is
       LLC-absent and every entry has an LLC copy at home or through its
       pointer
   * - Single reach
     - a valid LLC way holds a line at home with no pointer to it, or a
       relocated line that exactly one pointer reaches and that is absent
       from home
   * - Entries and private bits
     - every entry has a holder, and an LLC line has its private bit set
       exactly when it has an entry
   * - Dirty answers
     - every dirty answer for a line with an LLC copy finds the copy marked
       dirty by the decision
   * - Deadlock
     - rumur's deadlock check

A line that an agent works on is exempt from the structural properties until
the agent is done, because its entry or LLC way is being rewritten.

What it leaves out
~~~~~~~~~~~~~~~~~~

- The tag pipeline. Each tag operation is atomic here. Its stages,
  forwarding and cancel are checked by the pipeline model.
- Port queues, credits and crossbars. A request takes a tracker in the step
  in which the core sends it, a snoop answer is taken by the slice in the
  step in which it is sent, and a grant or acknowledgement is taken by the
  core in the step in which it is sent. No ordering is lost, because the
  tracker holds the line from lookup to delivery and nothing else can act on
  it meanwhile.
- A core that asks for ownership (ReadUnique or Upgrade) stores as it takes
  the grant. A core granted E on a ReadShared stores when it chooses.
- Partition masks, retired ways, replacement state, slice count changes,
  maintenance other than the leave-non-inclusive walk, and errors of every
  kind (ECC, poison, AXI error responses, quarantined directory entries,
  snoop timeouts).
- More than one write in flight, and the second relocation slot.
- At three lines, a third core, a second policy commit, and the classic and
  non-inclusive policies once no relocated line is left.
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
     - wrapper output register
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
#. A read of an LLC-absent line whose exclusive owner is snooped fills from
   memory only after a clean answer.
#. A dirty victim stays in the line compare from the moment its data leaves
   the LLC until its memory write is acknowledged, first as the tracker's
   secondary line and then in the write table. A new tracker for that line
   waits.
#. Two tag operations that share an LLC tag row or a directory row issue at
   least three cycles apart. Forwarding takes only the write register and
   the write-history register, and a cancelled operation forwards nothing.
   No operation issues to a bank whose write lands on its read edge.

Relocation targets
~~~~~~~~~~~~~~~~~~

A relocation needs an unlocked way without holders outside the set the
victim leaves. A slice has 65,536 ways and 32,768 directory entries, and a
tracker that relocates also holds a free entry, so at most 32,767 ways have
holders. With at most 7 of 16 ways retired, 36,864 ways remain and more than
4,000 of them are candidates, against a few hundred lines and ways at most
that trackers, slots and the walker can lock. With 8 or more ways retired in
relocating mode, every candidate can be held or locked and relocation
stalls. At most 7 ways may therefore be retired while the relocating policy
is active.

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

Runs
----

``make model`` translates each model with rumur, compiles the C with
``cc -O2 -mcx16`` and runs it under a five-minute limit. The sizes and
switches are constants at the top of each model. The message model runs at
both sizes, and the pipeline model runs with the decided issue rule and
with ``PLAN_ISSUE_RULE: true``, where the counterexample is the expected
result. The figures below come from those four runs with rumur 2025.02.02
on an 8-thread machine shared with other work (load average near 20). The
state count of the plan-rule run varies with thread timing.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``sol_msg``, two lines
     - 1,455,025
     - 82 s
     - no error
   * - ``sol_msg``, ``THREE_LINES: true``
     - 3,901,271
     - 217 s
     - no error
   * - ``sol_pipe``
     - 1,974,686
     - 54 s
     - no error
   * - ``sol_pipe``, ``PLAN_ISSUE_RULE: true``
     - fewer than 1,000
     - under 1 s
     - ``race_directory_row_back_to_back``

The other counterexamples are found with the constants named in each
finding, in fewer than 60,000 states and a few seconds. The traces depend on
thread timing, and those above are the ones first reported.
