Registers
---------

The register block (``sol_csr``) is the APB4 slave of the configuration port. It holds the identification registers, the shadow and active configuration with its commit control, the maintenance command registers, the error log, the interrupt registers and six event counters per slice. The commit rules and the configuration registers are placed in ``sol_csr_commit``, the error intake and log in ``sol_csr_errlog`` and the counters in ``sol_csr_count``, below the address decode and read multiplexer of ``sol_csr``. Every register is 32 bits wide at a word-aligned byte offset. Bits that no field covers are reserved. They read as 0 and ignore writes. The C header ``sol_llc_regs.h`` gives every offset, field shift and mask, field value and reset value below under the prefix ``SOL_LLC_``.

Access
~~~~~~

A transfer completes without wait states except just after reset. The register block takes the read data and the response in the setup phase, so a read returns the value the register held in that cycle. A write takes effect at the end of the access phase and is seen by a read whose setup phase follows it. PPROT is ignored.

PREADY is low and PRDATA is 0 until the third rising edge of ``clk_i`` at which ``rst_ni`` is high. A transfer whose setup phase ends at an earlier edge completes in the cycle after that third edge, with its normal data and response. It therefore has one wait state when its setup phase ends at the second such edge, two at the first, and more when it ends while ``rst_ni`` is low. A transfer whose setup phase ends at the third edge or later has none.

.. list-table::
   :header-rows: 1

   * - access
     - read
     - write
   * - RO
     - register value
     - PSLVERR, no effect
   * - RW
     - register value
     - fields take the written value
   * - WO
     - 0
     - the action of the bits written with 1
   * - W1C
     - register value
     - bits written with 1 are cleared, bits written with 0 are unchanged

A transfer completes with PSLVERR and has no effect in these cases:

* an undefined offset, including any offset with PADDR[1:0] not zero,
* a write to an RO register,
* a write whose PSTRB is not all ones,
* a write to MAINT_CMD that is refused (section Maintenance).

PSTRB is not checked on reads. An erroneous read returns 0.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x000
     - ID
     - RO
     - 0x534F4C4C
     - block identification
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - PARAMS
     - RO
     - 0x304C0810
     - build parameters (full-size build)
   * - 0x010
     - STATUS
     - RO
     - 0x00000000
     - initialization and commit status
   * - 0x020
     - CFG
     - RW
     - 0x00000000
     - shadow inclusion policy, replacement policy and active slices
   * - 0x024
     - RETIRE
     - RW
     - 0x00000000
     - shadow retired ways
   * - 0x028
     - RELOC_LIMIT
     - RW
     - 0x00000004
     - sets tried per relocation, immediate
   * - 0x02C
     - SNOOP_TIMEOUT
     - RW
     - 0x00004000
     - snoop timeout, immediate
   * - 0x030
     - COMMIT
     - WO
     -
     - starts a commit
   * - 0x040 + 4p
     - PART_MASK[p], p = 0 to 15
     - RW
     - 0x0000FFFF
     - shadow way mask of partition p
   * - 0x080
     - ACTIVE_CFG
     - RO
     - 0x00000000
     - active copy of CFG
   * - 0x084
     - ACTIVE_RETIRE
     - RO
     - 0x00000000
     - active copy of RETIRE
   * - 0x0C0 + 4p
     - ACTIVE_PART_MASK[p]
     - RO
     - 0x0000FFFF
     - active copy of PART_MASK[p]
   * - 0x100
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - interrupt status
   * - 0x104
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enable
   * - 0x110
     - ERR_STATUS
     - RO, bit 0 W1C
     - 0x00000000
     - error log status and clear
   * - 0x114
     - ERR_COUNT
     - RO
     - 0x00000000
     - errors since the log was cleared
   * - 0x118
     - ERR_INFO
     - RO
     - 0x00000000
     - logged error
   * - 0x11C
     - ERR_SET
     - RO
     - 0x00000000
     - set of the logged error
   * - 0x120
     - ERR_ADDR_LO
     - RO
     - 0x00000000
     - physical address [31:0] of the logged line
   * - 0x124
     - ERR_ADDR_HI
     - RO
     - 0x00000000
     - physical address [47:32] of the logged line
   * - 0x200
     - MAINT_CMD
     - WO
     -
     - starts a maintenance command
   * - 0x204
     - MAINT_ADDR_LO
     - RW
     - 0x00000000
     - physical address [31:6] of the line of a command by address
   * - 0x208
     - MAINT_ADDR_HI
     - RW
     - 0x00000000
     - physical address [47:32] of the line of a command by address
   * - 0x20C
     - MAINT_TARGET
     - RW
     - 0x00000000
     - slice, set and way of a set/way command
   * - 0x210
     - MAINT_STATUS
     - RO
     - 0x00000000
     - maintenance status
   * - 0x300
     - COUNTER_CTRL
     - WO
     -
     - counter clear
   * - 0x400 + 0x20s + 4c
     - COUNTER[s][c], s = 0 to 7, c = 0 to 5
     - RO
     - 0x00000000
     - event counter c of slice s

Every other offset is undefined. This includes 0x214 to 0x21C and 0x418 + 0x20s and 0x41C + 0x20s in the counter window.

Register fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
   * - PARAMS
     - 7:0
     - CORES
     - number of cores (16)
   * - PARAMS
     - 15:8
     - SLICES
     - number of physical slices (8)
   * - PARAMS
     - 19:16
     - SET_BITS
     - LLC set index bits per slice (12 at full size, 4 in the reduced build)
   * - PARAMS
     - 23:20
     - WAY_BITS
     - log2 of the LLC ways (4)
   * - PARAMS
     - 31:24
     - TRACKERS
     - general trackers per slice (48), without the 12 eviction trackers
   * - STATUS
     - 0
     - INIT_DONE
     - every slice has finished initialization
   * - STATUS
     - 1
     - COMMIT_BUSY
     - a commit is in progress
   * - STATUS
     - 2
     - COMMIT_REFUSED
     - the last commit was refused
   * - STATUS
     - 3
     - RETIRE_BUSY
     - a way-retirement walk runs, from the cycle after the load of a commit that added retired ways
   * - CFG, ACTIVE_CFG
     - 1:0
     - INCL
     - inclusion policy: 0 relocating, 1 classic, 2 non-inclusive
   * - CFG, ACTIVE_CFG
     - 2
     - REPL
     - replacement policy: 0 SRRIP, 1 tree-PLRU
   * - CFG, ACTIVE_CFG
     - 5:4
     - SLICES
     - active slices: 0 eight, 1 four, 2 two
   * - RETIRE, ACTIVE_RETIRE
     - 15:0
     - WAYS
     - bit w set retires LLC way w
   * - RELOC_LIMIT
     - 3:0
     - SETS
     - failed placements of one relocation within the victim's partition mask before any way of a target set is accepted, 0 counts as 1
   * - SNOOP_TIMEOUT
     - 23:0
     - CYCLES
     - snoop timeout, 0 disables. An answer that arrives CYCLES or more cycles after the slice issued the snoop, or never, is reported as a timeout. While no ready is held low, that count is four more than the cycles from the snp transfer to the snprsp transfer.
   * - COMMIT
     - 0
     - START
     - 1 starts a commit
   * - PART_MASK, ACTIVE_PART_MASK
     - 15:0
     - WAYS
     - bit w set lets partition p allocate in LLC way w
   * - IRQ_STATUS, IRQ_ENABLE
     - 0
     - UNCORRECTABLE
     - uncorrectable array error or AXI read error
   * - IRQ_STATUS, IRQ_ENABLE
     - 1
     - CORRECTABLE
     - corrected array error
   * - IRQ_STATUS, IRQ_ENABLE
     - 2
     - AXI_WRITE
     - AXI write error
   * - IRQ_STATUS, IRQ_ENABLE
     - 3
     - SNOOP_TIMEOUT
     - snoop timeout
   * - IRQ_STATUS, IRQ_ENABLE
     - 4
     - COMMIT_DONE
     - a commit has ended, loaded or refused
   * - IRQ_STATUS, IRQ_ENABLE
     - 5
     - MAINT_DONE
     - a maintenance command has completed
   * - MAINT_CMD
     - 1:0
     - OP
     - 1 clean, 2 invalidate, 3 clean-and-invalidate
   * - MAINT_CMD
     - 5:4
     - SCOPE
     - 0 by address, 1 by set and way, 2 whole cache
   * - MAINT_ADDR_LO
     - 31:6
     - ADDR
     - physical address [31:6] (bits 5:0 read as 0)
   * - MAINT_ADDR_HI
     - 15:0
     - ADDR
     - physical address [47:32]
   * - MAINT_TARGET
     - 11:0
     - SET
     - LLC set (bits above the build's set count read as 0 and ignore writes)
   * - MAINT_TARGET
     - 19:16
     - WAY
     - way
   * - MAINT_TARGET
     - 26:24
     - SLICE
     - slice
   * - MAINT_STATUS
     - 0
     - BUSY
     - a command is running
   * - MAINT_STATUS
     - 1
     - DONE
     - the last command has completed
   * - MAINT_STATUS
     - 2
     - ERROR
     - the memory write of the last command was answered with SLVERR or DECERR, or a set/way command found its way quarantined (except an invalidate that released it), or a clean or clean-and-invalidate found its line's LLC copy lost to a quarantined tag and no holder with dirty data. For a whole-cache command, a slice reported AXI_WRITE while it ran or the walker job reported an error.
   * - ERR_STATUS
     - 0
     - VALID
     - the log holds an error, writing 1 clears the log
   * - ERR_STATUS
     - 1
     - OVERFLOW
     - an error was counted but not logged
   * - ERR_COUNT
     - 31:0
     - COUNT
     - errors since the log was cleared, saturating at 0xFFFFFFFF
   * - ERR_INFO
     - 3:0
     - KIND
     - error kind
   * - ERR_INFO
     - 6:4
     - SLICE
     - reporting slice
   * - ERR_INFO
     - 9:8
     - SOURCE
     - reporting unit
   * - ERR_INFO
     - 15:12
     - WAY
     - LLC way or directory way of an array error
   * - ERR_INFO
     - 19:16
     - CORE
     - core that did not answer a snoop
   * - ERR_INFO
     - 31:24
     - SYNDROME
     - check-bit syndrome of an array error
   * - ERR_SET
     - 11:0
     - INDEX
     - LLC set or directory set of an array error
   * - ERR_ADDR_LO
     - 31:0
     - ADDR
     - physical address [31:0] of the line (bits 5:0 are 0)
   * - ERR_ADDR_HI
     - 15:0
     - ADDR
     - physical address [47:32] of the line
   * - COUNTER_CTRL
     - 0
     - CLEAR
     - 1 clears every counter
   * - COUNTER
     - 31:0
     - COUNT
     - event count, wrapping

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

The inclusion policy, the replacement policy, the active slice count, the retired ways and the partition way masks have a shadow copy, which software writes, and an active copy, which the slices use. The active copy changes only at a commit, while every slice holds its tag pipeline empty. RELOC_LIMIT and SNOOP_TIMEOUT have no shadow. RELOC_LIMIT acts from the cycle after the write, and SNOOP_TIMEOUT two cycles later, because the snoop unit registers the threshold and its compare.

A commit runs as follows.

1. Software writes COMMIT with START set. From the next cycle STATUS.COMMIT_BUSY is set and the slices are told to quiesce (``quiesce_i``). Each slice stops issuing to its tag pipeline and reports idle (``idle_o``) once the pipeline is empty.
2. The register block ignores the idle reports in the first quiesce cycle, because a slice may still issue in it. From the second quiesce cycle on, it waits for a cycle in which every slice reports idle and loads every active copy from its shadow at the end of that cycle.
3. From the next cycle the slices see the new values, the quiesce request is withdrawn, COMMIT_BUSY is clear and IRQ_STATUS.COMMIT_DONE is set. When the load added ways to ACTIVE_RETIRE, STATUS.RETIRE_BUSY is set in the same cycle and stays set until every slice's walker has evacuated its retired ways (chapter on maintenance, section Background walks).

With idle slices the quiesce request therefore lasts exactly two cycles. A load takes the shadow values present in the load cycle, so a shadow write that completes before it is included. Software should wait until COMMIT_BUSY is clear before it writes the shadows for the next commit. A write to COMMIT while COMMIT_BUSY is set has no effect and completes without error.

A commit whose shadow CFG.SLICES differs from ACTIVE_CFG.SLICES, or whose shadow CFG.INCL leaves the active non-inclusive policy, runs the full quiesce of the chapter on maintenance (section Full quiesce and slice count change) before step 1. The core ports accept no request from the third cycle after the write of COMMIT until the second cycle after the load, the lines that change slice are flushed, and the LLC-absent entries are removed before the classic or relocating policy takes effect. COMMIT_BUSY stays set throughout. Which jobs the full quiesce runs is decided from the shadows when COMMIT is written. A commit written while a whole-cache command runs waits until the command has completed.

The reset policy is relocating. A commit is refused in these cases:

* CFG.INCL or CFG.SLICES holds the reserved encoding 3,
* the shadow or the active policy is relocating, or a slice reports in the load cycle that a relocation is in progress, and RETIRE has more than K ways set (below), because a relocation could then find no target. A relocation is in progress in a slice (``relocating_o`` of the slice) from the home pass of a move-on or an evacuation that clears the line's pointer, through the hand-over of the line to a relocation slot, until the slot has written the line's new pointer, and for a relocating miss from its hand-over until that pointer,
* RETIRE covers every way of some PART_MASK, a mask of zero included, because that partition could never allocate,
* the commit leaves the non-inclusive policy, or changes the slice count while the policy is non-inclusive, and a directory set of an active slice is marked, because a line whose LLC-absent entry was lost is then protected only by the mark,
* the commit needs a walker job that its full quiesce did not run, because a shadow was written after COMMIT,
* the flush of a slice count change reported an error, for example a line in a quarantined tag entry that it could not move, because that line would be read from memory at its new home.

The limit K of retired ways keeps, in every slice at every time, a way that a relocation past RELOC_LIMIT can take: a way outside RETIRE that is neither quarantined, locked, relocated nor held, in a set other than the two that the relocation's search excludes. A slice holds at most 16 x DIR_SETS lines with holders, relocated lines included, because each has a directory entry, and its T trackers and 2 relocation slots lock or reserve at most T + 2 other ways. With L the LLC sets and D the directory sets of a slice,

.. math::

   K = 16 - \left\lceil \frac{16 D + T + 3}{L - 2} \right\rceil

which is 7 at full size (L = 4,096, D = 2,048, T = 60), 2 in the reduced build (L = 16, D = 8, T = 60) and 5 at the layout sizes (L = 16, D = 8, T = 12). The limit also holds for a commit that leaves the relocating policy, and for any commit while a relocation is in progress, because the relocation places its line under the configuration in force when it places. A home pass that clears a pointer runs only in the relocating policy, and the load happens while every tag pipeline is empty, so every relocation decided before a load is seen by that load's check. The bound of a relocation (chapter on the interface, section Completion bound) also needs the quarantined tag entries of a slice outside two sets to stay at most (16 - K)(L - 2) - 16 D - T - 3, which no check enforces.

A commit can leave a partition, in some set, only ways that hold relocated lines, because the check does not read the rows. It is accepted, and the partition's misses in that set move such a line out (chapter on relocation, section Move-on sequence).

The check is made in the load cycle. A refused commit runs the same quiesce sequence, loads nothing, sets STATUS.COMMIT_REFUSED and sets IRQ_STATUS.COMMIT_DONE. A commit that is already refused when COMMIT is written runs no full quiesce. COMMIT_REFUSED shows the outcome of the last commit, so an accepted commit clears it.

Error log
~~~~~~~~~

Every slice reports errors from four units, at most one record per unit and cycle. The source numbers are those of ERR_INFO.SOURCE.

.. list-table::
   :header-rows: 1

   * - SOURCE
     - unit
     - kinds
   * - 0
     - tag pipeline
     - TAG_CE, TAG_UE, DIR_CE, DIR_UE
   * - 1
     - data array
     - DATA_CE, DATA_UE
   * - 2
     - memory interface
     - AXI_READ, AXI_WRITE
   * - 3
     - snoop unit
     - SNOOP_TIMEOUT

.. list-table::
   :header-rows: 1

   * - KIND
     - name
     - fields that carry information
     - interrupt bit
   * - 1
     - DATA_CE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - CORRECTABLE
   * - 2
     - DATA_UE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - UNCORRECTABLE
   * - 3
     - TAG_CE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - CORRECTABLE
   * - 4
     - TAG_UE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - UNCORRECTABLE
   * - 5
     - DIR_CE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - CORRECTABLE
   * - 6
     - DIR_UE
     - SLICE, SOURCE, SET, WAY, SYNDROME
     - UNCORRECTABLE
   * - 7
     - AXI_READ
     - SLICE, SOURCE, ADDR
     - UNCORRECTABLE
   * - 8
     - AXI_WRITE
     - SLICE, SOURCE, ADDR
     - AXI_WRITE
   * - 9
     - SNOOP_TIMEOUT
     - SLICE, SOURCE, ADDR, CORE
     - SNOOP_TIMEOUT

For a directory error SET and WAY name the directory set and entry. The other fields hold whatever the unit reported and carry no information, except ADDR of a DIR_UE that reports a line lost on the move (chapter on relocation, section Errors during a move), which holds that line.

Every record adds 1 to ERR_COUNT, which stops at 0xFFFFFFFF. While ERR_STATUS.VALID is clear, the next record is logged into ERR_INFO, ERR_SET and the two address registers, and VALID is set. When several records arrive in one cycle, the one from the lowest slice is logged, and within that slice the one from the lowest source. Every record that is counted but not logged sets ERR_STATUS.OVERFLOW, whether it arrived with the logged one or later. The log keeps the first error until software clears it.

Writing 1 to ERR_STATUS.VALID clears VALID, OVERFLOW, ERR_COUNT and every log field. A record that reaches the log in the cycle of the clear is logged after it, so no record is lost. A record or event is visible in the log, the interrupt status and the counters from the second cycle after the cycle in which the slice reports it.

Interrupt
~~~~~~~~~

Each IRQ_STATUS bit is set by its event (see the tables above) and cleared by software with a write of 1. An event in the cycle in which its bit is cleared leaves the bit set. The interrupt output ``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, registered, so it follows a change of either register by one cycle.

Counters
~~~~~~~~

Every slice has six 32-bit counters, which wrap.

.. list-table::
   :header-rows: 1

   * - c
     - counter
     - counts
   * - 0
     - HITS
     - ReadShared, ReadUnique and Upgrade requests whose lookup found the line in the LLC, including an Upgrade answered without data
   * - 1
     - MISSES
     - ReadShared, ReadUnique and Upgrade requests whose lookup did not find the line in the LLC, including one that found it LLC-absent
   * - 2
     - RELOCATIONS
     - lines moved to another set
   * - 3
     - INCL_VICTIMS
     - LLC victims whose holders were back-invalidated. A held victim dropped to an LLC-absent entry in the non-inclusive policy is not counted here or elsewhere.
   * - 4
     - DIR_VICTIMS
     - directory victims
   * - 5
     - CORRECTED
     - DATA_CE, TAG_CE and DIR_CE records of the slice

HITS and MISSES count a request once, at the lookup that completes. Evict and WriteBack requests, maintenance requests and walker operations count in neither. CORRECTED can grow by more than one in a cycle when several units of the slice report a corrected error together. Writing COUNTER_CTRL with CLEAR set clears every counter of every slice. An event that reaches the counters in the cycle of the clear is counted from zero.

Maintenance
~~~~~~~~~~~

A write to MAINT_CMD with SCOPE 0 and OP not 0 starts a command by address on the line in MAINT_ADDR_HI and MAINT_ADDR_LO. SCOPE 1 starts a command by set and way on the way in MAINT_TARGET. SCOPE 2 starts a command of the whole cache, which runs at the full quiesce point, so the core ports accept no request from the second cycle after the write of MAINT_CMD until one cycle after DONE is set. The address and the target are taken in the cycle of the write, so these registers may be rewritten while the command runs. From the next cycle MAINT_STATUS.BUSY is set and DONE and ERROR are clear. When the home slice, the target slice's walker or the full quiesce of a whole-cache command reports completion, BUSY is cleared, DONE is set, ERROR is set as the field table gives, and IRQ_STATUS.MAINT_DONE is set, all in the same cycle. The chapter on maintenance describes what each command does, and the interface specification (section Maintenance commands) states what can be observed.

A write to MAINT_CMD is refused, with PSLVERR and no effect, while BUSY is set, when OP is 0, when SCOPE is 3, for SCOPE 1 when MAINT_TARGET.SLICE is not an active slice, for SCOPE 2 while COMMIT_BUSY is set, and for every scope while a commit runs the full quiesce. A command written before STATUS.INIT_DONE is set starts its request once initialization has ended.

Reserved offsets
~~~~~~~~~~~~~~~~

The offsets 0x214 to 0x21C are reserved, and every access to them completes with PSLVERR.
