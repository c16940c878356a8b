Architecture overview
=====================

Solsona-LLC is a shared, inclusive last-level cache for sixteen cores whose private caches follow MESI. It is split into eight slices of 4 MiB. Each slice owns a sparse directory that records which cores hold the lines of its sets, and an AXI4 master to memory. When the LLC must replace a line that cores still hold, the relocating policy moves that line to another set of the same slice instead of invalidating the private copies. The classic back-invalidating policy and a non-inclusive policy can be selected at run time.

The block runs on one clock of 575 MHz (1,739 ps) and one active-low asynchronous reset, released through a synchronizer. There is no clock-domain crossing.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - function
   * - ``sol_ingress``
     - 1
     - core ports, slice hash, request crossbar with per-slice credits, return crossbar with a match every cycle, delivery reports
   * - ``sol_tracker``
     - 1 per slice
     - 48 general and 12 eviction trackers with their line buffers, line compare and wait chains, location records, the sequence of every request
   * - ``sol_tagpipe``
     - 1 per slice
     - issue arbiter, LLC tag RAM, hit and victim decision, replacement, partition and retirement masks, tag ECC, forwarding
   * - ``sol_dir``
     - 1 per slice
     - directory RAM read in lockstep with the tags, MESI state, sharer vector, relocation pointer, directory replacement
   * - ``sol_data``
     - 1 per slice
     - four single-port sub-banks, two beats per line, SECDED per 64-bit word, poison
   * - ``sol_snoop``
     - 1 per slice
     - multicast SnpInvalidate and SnpDowngrade, response collection, dirty data capture, timeout
   * - ``sol_mem``
     - 1 per slice
     - AXI4 master, fills, writeback buffer, write table, victim-before-fill ordering, AXI errors
   * - ``sol_csr``
     - 1
     - APB4 registers, shadow and active configuration, error log, interrupt, counters
   * - ``sol_maint``
     - 1
     - maintenance commands by address and by set and way, one walker per slice for set/way commands, the retirement walk and the walker jobs
   * - ``sol_quiesce``
     - 1
     - full quiesce: ingress hold, drain, walker jobs, settle, hand-over to the commit

``sol_slice`` instantiates the units of one slice and ``sol_llc`` instantiates the ingress, the register block and eight slices. The relocation unit (``sol_reloc``) is instantiated in ``sol_slice``, and the maintenance unit (``sol_maint``) with its eight walkers and the full quiesce sequencer (``sol_quiesce``) in ``sol_llc``.

Common parts are the RAM wrappers (``sol_ram_1p``, ``sol_ram_1r1w``), the reset synchronizer (``sol_rst_sync``), a FIFO (``sol_fifo``), a round-robin arbiter (``sol_rr_arb``), the SECDED encoders and decoders, and the assertion macros of ``sol_assert.svh``. No module of ``sol_llc`` instantiates ``sol_ram_1r1w``. Its read data follows the read enable by two cycles, and a read of the row written in the same cycle returns the old contents, with flops and with macros alike.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - value
     - note
   * - ``NUM_CORES``
     - 16
     -
   * - ``NUM_SLICES``
     - 8
     - 8, 4 or 2 active
   * - ``LLC_SETS``
     - 4,096
     - per slice, 16 in the reduced build
   * - ``LLC_WAYS``
     - 16
     -
   * - ``DIR_SETS``
     - 2,048
     - per slice, half of ``LLC_SETS``
   * - ``DIR_WAYS``
     - 16
     -
   * - ``GENERAL_TRACKERS``
     - 48
     - per slice, for any request
   * - ``EVICT_TRACKERS``
     - 12
     - per slice, for Evict and WriteBack only
   * - ``WB_ENTRIES``
     - 16
     - writeback data lines per slice
   * - ``WRITE_TABLE``
     - 48
     - writes awaiting their response per slice

The directory holds 32,768 entries per slice, twice the 16,384 last-level tags of the private caches that map to it on average. With 16 private caches of 512 KiB the private capacity is a quarter of the LLC. The reduced build keeps both ratios with 32-line private caches in the testbench.

Address mapping
---------------

The line address is PA[47:6]. The slice is chosen by an XOR of its fourteen 3-bit fields, of which eight, four or two active slices use three, two or one bits. Active slices are always numbered from zero, so halving the count moves only the lines of the upper half. Within a slice the LLC set is PA[17:6] and the directory set PA[16:6], so the two LLC sets S and S+2048 share one directory set. The bank of the tag RAM, the directory RAM and the data array is set[1:0].

Hit path
--------

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - step
   * - 0
     - ingress
     - request accepted at the port
   * - 1
     - ingress
     - hash and queue per slice
   * - 2
     - ingress
     - crossbar arbitration and register
   * - 3
     - tracker
     - allocation and line compare
   * - 4
     - tag pipeline
     - issue arbitration
   * - 5, 6
     - tag pipeline, directory
     - RAM read and wrapper output register
   * - 7
     - tag pipeline, directory
     - 16-way compare and ECC
   * - 8
     - tag pipeline
     - decision
   * - 9
     - tag pipeline
     - victim line compare, data read request
   * - 10, 11
     - data
     - sub-bank read and output register
   * - 12
     - data, tracker
     - correction, line buffer write
   * - 13
     - ingress
     - offer and match
   * - 14
     - slice, ingress
     - beat sent, port register
   * - 15
     - core port
     - first beat valid

The budget is 16 cycles, and the measured figure is given in the README.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - organization per slice
     - implementation
   * - LLC tags
     - 4 banks of 1,024 rows, each row 16 entries of 57 bits and 32 bits of replacement state
     - fakeram7 macros, single port
   * - directory
     - 4 banks of 512 rows, each row 16 entries of 76 bits and 15 bits of tree-PLRU state
     - fakeram7 macros, single port
   * - data
     - 4 sub-banks of 32,768 rows of 288 bits (one beat with its check bits)
     - fakeram7_256x256 and fakeram7_256x32 columns
   * - line buffers
     - 60 lines, one per tracker
     - flops
   * - writeback buffer
     - 16 lines
     - flops
   * - write table
     - 48 addresses and IDs
     - flops

A tag entry holds valid, dirty, private (some core holds the line), relocated, the partition id, the tag, the home set (meaningful when relocated) and 7 check bits. A directory entry holds valid, the tag, the state (shared or exclusive), the sharer vector, LLC-absent, the relocation pointer (valid, set, way), relocated-dirty and 8 check bits. The replacement field of a tag row is read as sixteen 2-bit RRPV values under SRRIP and as 15 tree bits under tree-PLRU, so every value is legal under both and a policy change needs no clearing.

Because the macros have no write mask, an operation reads its whole tag row and directory row and writes both back. Macros larger than 4,096 bits sit behind the RAM wrappers, and smaller arrays are built from flops. Buffers that need a read and a write in the same cycle are flops, because every fakeram7 macro has one port.

Ordering
--------

Every request takes a tracker, and exactly one tracker works on a line at a time. A new tracker compares its line with every other tracker's line and secondary line (a victim it is handling) and with the lines in the writeback buffer and the write table. On a match it waits, and waiters on one line are released in age order. A tracker keeps its line until the core has accepted its response, so no snoop overtakes a grant.

Trackers also hold locations. Each records the LLC way and directory entry it works on, and the tag pipeline never chooses a held way or entry as a victim. Because a tracker that has not yet looked up its line holds no location, the lines of the chosen victims are compared with every tracker's line in the cycle after the decision, and a match cancels the operation before any row is written.

Coherence
---------

.. list-table::
   :header-rows: 1

   * - request
     - directory finds
     - action
     - grant
   * - ReadShared
     - no other holder
     - data from the LLC, or a fill on a miss
     - E
   * - ReadShared
     - sharers only
     - data from the LLC
     - S
   * - ReadShared
     - another core exclusive
     - SnpDowngrade to the owner, dirty data written into the LLC
     - S
   * - ReadUnique
     - other holders
     - SnpInvalidate to each, dirty data written into the LLC
     - E
   * - Upgrade
     - requester still a sharer
     - SnpInvalidate to the other sharers
     - E without data
   * - Upgrade
     - requester not a sharer
     - served as ReadUnique
     - E with data
   * - Evict
     - requester holds the line
     - requester removed
     - acknowledgement
   * - WriteBack
     - requester is the owner
     - data into the LLC, LLC copy dirty, owner removed
     - acknowledgement
   * - WriteBack
     - requester is not the owner
     - data discarded as stale
     - acknowledgement

A line has a directory entry exactly while some core holds it, and the private bit of its LLC entry mirrors that. The directory is written to the request's final state at its lookup, and the snoops and data moves follow under the line lock. When an exclusive holder is snooped, the LLC copy is marked dirty at the lookup, because the holder may have written the line silently. A clean answer then costs one spare write to memory and nothing else.

In the non-inclusive policy a read of an LLC-absent line is served like a miss, except that another holder that must be snooped answers first and a dirty answer supplies the data. A WriteBack of such a line places it in the LLC again.

A grant to a line without an entry needs one. When the directory set is full, its tree-PLRU picks an entry that no tracker holds, the holders of that line are invalidated, their dirty data is written into the line's LLC copy, the entry is freed, and the request looks its line up again. This is counted as a directory victim.

Inclusion policies
------------------

.. list-table::
   :header-rows: 1

   * - policy
     - LLC victim that cores hold
   * - relocating
     - chosen only when no way of the set in the requester's mask is invalid or free of holders, then moved to another set
   * - classic
     - chosen by the replacement policy among the ways no tracker holds, and its holders invalidated (an inclusion victim)
   * - non-inclusive
     - chosen only when no way of the set in the requester's mask is invalid or free of holders, then dropped without a snoop, and its directory entry kept with LLC-absent set

All three policies are built, and relocating is the reset policy. A commit that leaves the non-inclusive policy runs the full quiesce, which removes every LLC-absent entry before the new policy takes effect. In relocating mode at most seven of the sixteen ways may be retired at full size, because otherwise the lines that cores hold could fill every way a move can take, and a commit that retires more is refused.

Errors
------

Data words carry SECDED (72,64). Poison is stored as a fixed check pattern that decodes as uncorrectable, so it needs no extra bits. Single-bit errors are corrected and counted, and double-bit errors poison the affected words in the response and in the stored line and are logged. Tag and directory entries carry SECDED too. A single-bit error is corrected and written back, and a double-bit error quarantines the entry instead of invalidating it, because the line it described may be dirty or held by cores. A read error from memory fails its request and undoes what the request added. A write error is logged with its address. The error log keeps the first error with an overflow flag and a count, and the interrupt is raised for every logged class that software enables.

Rules for parts not built yet
-----------------------------

These rules are fixed now so that the relocation and maintenance units are built to them.

* A WriteBack in a directory set marked after an uncorrectable error also snoops its sender and keeps the data when the sender answers dirty. Before misses are served in such a set, the tags are walked for relocated lines of the set and their pointers are restored as dirty.
* A dirty victim's line takes part in the line compare from the moment its data leaves the LLC until the memory write is acknowledged (built: the writeback buffer's lines are compared from allocation).
