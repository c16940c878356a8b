#ifndef SOL_LLC_REGS_H
#define SOL_LLC_REGS_H

/*
 * offsets are in bytes from the base of the block's APB window. Registers are 32 bits wide and
 * must be written with all byte strobes set. Reserved bits read as 0 and ignore writes. An
 * undefined offset, a write to a read-only register and a partial write complete with PSLVERR
 * and change nothing.
 */

/* field helpers */
#define SOL_LLC_FIELD_GET(reg_value, mask, shift) (((reg_value) & (mask)) >> (shift))
#define SOL_LLC_FIELD_PREP(field_value, mask, shift) (((field_value) << (shift)) & (mask))

/* identification, read only */
#define SOL_LLC_ID_OFFSET 0x000u
#define SOL_LLC_ID_RESET 0x534F4C4Cu
#define SOL_LLC_VERSION_OFFSET 0x004u
#define SOL_LLC_VERSION_RESET 0x00010000u

/* build parameters, read only, reset value of the full-size build */
#define SOL_LLC_PARAMS_OFFSET 0x008u
#define SOL_LLC_PARAMS_RESET 0x304C0810u
#define SOL_LLC_PARAMS_CORES_SHIFT 0
#define SOL_LLC_PARAMS_CORES_MASK 0x000000FFu
#define SOL_LLC_PARAMS_SLICES_SHIFT 8
#define SOL_LLC_PARAMS_SLICES_MASK 0x0000FF00u
#define SOL_LLC_PARAMS_SET_BITS_SHIFT 16
#define SOL_LLC_PARAMS_SET_BITS_MASK 0x000F0000u
#define SOL_LLC_PARAMS_WAY_BITS_SHIFT 20
#define SOL_LLC_PARAMS_WAY_BITS_MASK 0x00F00000u
#define SOL_LLC_PARAMS_TRACKERS_SHIFT 24
#define SOL_LLC_PARAMS_TRACKERS_MASK 0xFF000000u

/* status, read only */
#define SOL_LLC_STATUS_OFFSET 0x010u
#define SOL_LLC_STATUS_RESET 0x00000000u
#define SOL_LLC_STATUS_INIT_DONE_SHIFT 0
#define SOL_LLC_STATUS_INIT_DONE_MASK 0x00000001u
#define SOL_LLC_STATUS_COMMIT_BUSY_SHIFT 1
#define SOL_LLC_STATUS_COMMIT_BUSY_MASK 0x00000002u
#define SOL_LLC_STATUS_COMMIT_REFUSED_SHIFT 2
#define SOL_LLC_STATUS_COMMIT_REFUSED_MASK 0x00000004u
#define SOL_LLC_STATUS_RETIRE_BUSY_SHIFT 3
#define SOL_LLC_STATUS_RETIRE_BUSY_MASK 0x00000008u

/* configuration, read-write shadow, takes effect at the next commit */
#define SOL_LLC_CFG_OFFSET 0x020u
#define SOL_LLC_CFG_RESET 0x00000001u
#define SOL_LLC_CFG_INCL_SHIFT 0
#define SOL_LLC_CFG_INCL_MASK 0x00000003u
#define SOL_LLC_CFG_INCL_RELOCATING 0u
#define SOL_LLC_CFG_INCL_CLASSIC 1u
#define SOL_LLC_CFG_INCL_NON_INCLUSIVE 2u
#define SOL_LLC_CFG_REPL_SHIFT 2
#define SOL_LLC_CFG_REPL_MASK 0x00000004u
#define SOL_LLC_CFG_REPL_SRRIP 0u
#define SOL_LLC_CFG_REPL_PLRU 1u
#define SOL_LLC_CFG_SLICES_SHIFT 4
#define SOL_LLC_CFG_SLICES_MASK 0x00000030u
#define SOL_LLC_CFG_SLICES_8 0u
#define SOL_LLC_CFG_SLICES_4 1u
#define SOL_LLC_CFG_SLICES_2 2u

/* retired ways, read-write shadow, takes effect at the next commit */
#define SOL_LLC_RETIRE_OFFSET 0x024u
#define SOL_LLC_RETIRE_RESET 0x00000000u
#define SOL_LLC_RETIRE_WAYS_SHIFT 0
#define SOL_LLC_RETIRE_WAYS_MASK 0x0000FFFFu

/* relocation search limit, read-write, takes effect at once */
#define SOL_LLC_RELOC_LIMIT_OFFSET 0x028u
#define SOL_LLC_RELOC_LIMIT_RESET 0x00000004u
#define SOL_LLC_RELOC_LIMIT_SETS_SHIFT 0
#define SOL_LLC_RELOC_LIMIT_SETS_MASK 0x0000000Fu

/* snoop timeout in cycles, 0 disables, read-write, takes effect at once */
#define SOL_LLC_SNOOP_TIMEOUT_OFFSET 0x02Cu
#define SOL_LLC_SNOOP_TIMEOUT_RESET 0x00004000u
#define SOL_LLC_SNOOP_TIMEOUT_CYCLES_SHIFT 0
#define SOL_LLC_SNOOP_TIMEOUT_CYCLES_MASK 0x00FFFFFFu

/* commit, write only, reads 0, ignored while STATUS.COMMIT_BUSY is set */
#define SOL_LLC_COMMIT_OFFSET 0x030u
#define SOL_LLC_COMMIT_START_SHIFT 0
#define SOL_LLC_COMMIT_START_MASK 0x00000001u

/* way mask of partition p, read-write shadow, takes effect at the next commit */
#define SOL_LLC_PARTITIONS 16u
#define SOL_LLC_PART_MASK_OFFSET(p) (0x040u + 4u * (p))
#define SOL_LLC_PART_MASK_RESET 0x0000FFFFu
#define SOL_LLC_PART_MASK_WAYS_SHIFT 0
#define SOL_LLC_PART_MASK_WAYS_MASK 0x0000FFFFu

/* active copies, read only, fields as in the shadow registers */
#define SOL_LLC_ACTIVE_CFG_OFFSET 0x080u
#define SOL_LLC_ACTIVE_CFG_RESET SOL_LLC_CFG_RESET
#define SOL_LLC_ACTIVE_RETIRE_OFFSET 0x084u
#define SOL_LLC_ACTIVE_RETIRE_RESET SOL_LLC_RETIRE_RESET
#define SOL_LLC_ACTIVE_PART_MASK_OFFSET(p) (0x0C0u + 4u * (p))
#define SOL_LLC_ACTIVE_PART_MASK_RESET SOL_LLC_PART_MASK_RESET

/* interrupt status (write 1 to clear) and enable (read-write), same bits */
#define SOL_LLC_IRQ_STATUS_OFFSET 0x100u
#define SOL_LLC_IRQ_STATUS_RESET 0x00000000u
#define SOL_LLC_IRQ_ENABLE_OFFSET 0x104u
#define SOL_LLC_IRQ_ENABLE_RESET 0x00000000u
#define SOL_LLC_IRQ_UNCORRECTABLE_SHIFT 0
#define SOL_LLC_IRQ_UNCORRECTABLE_MASK 0x00000001u
#define SOL_LLC_IRQ_CORRECTABLE_SHIFT 1
#define SOL_LLC_IRQ_CORRECTABLE_MASK 0x00000002u
#define SOL_LLC_IRQ_AXI_WRITE_SHIFT 2
#define SOL_LLC_IRQ_AXI_WRITE_MASK 0x00000004u
#define SOL_LLC_IRQ_SNOOP_TIMEOUT_SHIFT 3
#define SOL_LLC_IRQ_SNOOP_TIMEOUT_MASK 0x00000008u
#define SOL_LLC_IRQ_COMMIT_DONE_SHIFT 4
#define SOL_LLC_IRQ_COMMIT_DONE_MASK 0x00000010u
/* maintenance done is never set until the maintenance registers are built */
#define SOL_LLC_IRQ_MAINT_DONE_SHIFT 5
#define SOL_LLC_IRQ_MAINT_DONE_MASK 0x00000020u
#define SOL_LLC_IRQ_ALL_MASK 0x0000003Fu

/* error log status, read only except VALID, which clears the log when written with 1 */
#define SOL_LLC_ERR_STATUS_OFFSET 0x110u
#define SOL_LLC_ERR_STATUS_RESET 0x00000000u
#define SOL_LLC_ERR_STATUS_VALID_SHIFT 0
#define SOL_LLC_ERR_STATUS_VALID_MASK 0x00000001u
#define SOL_LLC_ERR_STATUS_OVERFLOW_SHIFT 1
#define SOL_LLC_ERR_STATUS_OVERFLOW_MASK 0x00000002u

/* errors since the log was cleared, saturating, read only */
#define SOL_LLC_ERR_COUNT_OFFSET 0x114u
#define SOL_LLC_ERR_COUNT_RESET 0x00000000u

/* logged error, read only */
#define SOL_LLC_ERR_INFO_OFFSET 0x118u
#define SOL_LLC_ERR_INFO_RESET 0x00000000u
#define SOL_LLC_ERR_INFO_KIND_SHIFT 0
#define SOL_LLC_ERR_INFO_KIND_MASK 0x0000000Fu
#define SOL_LLC_ERR_INFO_SLICE_SHIFT 4
#define SOL_LLC_ERR_INFO_SLICE_MASK 0x00000070u
#define SOL_LLC_ERR_INFO_SOURCE_SHIFT 8
#define SOL_LLC_ERR_INFO_SOURCE_MASK 0x00000300u
#define SOL_LLC_ERR_INFO_WAY_SHIFT 12
#define SOL_LLC_ERR_INFO_WAY_MASK 0x0000F000u
#define SOL_LLC_ERR_INFO_CORE_SHIFT 16
#define SOL_LLC_ERR_INFO_CORE_MASK 0x000F0000u
#define SOL_LLC_ERR_INFO_SYNDROME_SHIFT 24
#define SOL_LLC_ERR_INFO_SYNDROME_MASK 0xFF000000u

/* ERR_INFO.KIND */
#define SOL_LLC_ERR_KIND_DATA_CE 1u
#define SOL_LLC_ERR_KIND_DATA_UE 2u
#define SOL_LLC_ERR_KIND_TAG_CE 3u
#define SOL_LLC_ERR_KIND_TAG_UE 4u
#define SOL_LLC_ERR_KIND_DIR_CE 5u
#define SOL_LLC_ERR_KIND_DIR_UE 6u
#define SOL_LLC_ERR_KIND_AXI_READ 7u
#define SOL_LLC_ERR_KIND_AXI_WRITE 8u
#define SOL_LLC_ERR_KIND_SNOOP_TIMEOUT 9u

/* ERR_INFO.SOURCE */
#define SOL_LLC_ERR_SOURCE_TAGPIPE 0u
#define SOL_LLC_ERR_SOURCE_DATA 1u
#define SOL_LLC_ERR_SOURCE_MEM 2u
#define SOL_LLC_ERR_SOURCE_SNOOP 3u

#define SOL_LLC_ERR_SET_OFFSET 0x11Cu
#define SOL_LLC_ERR_SET_RESET 0x00000000u
#define SOL_LLC_ERR_SET_INDEX_SHIFT 0
#define SOL_LLC_ERR_SET_INDEX_MASK 0x00000FFFu

/* physical address of the logged line, read only */
#define SOL_LLC_ERR_ADDR_LO_OFFSET 0x120u
#define SOL_LLC_ERR_ADDR_LO_RESET 0x00000000u
#define SOL_LLC_ERR_ADDR_HI_OFFSET 0x124u
#define SOL_LLC_ERR_ADDR_HI_RESET 0x00000000u
#define SOL_LLC_ERR_ADDR_HI_ADDR_SHIFT 0
#define SOL_LLC_ERR_ADDR_HI_ADDR_MASK 0x0000FFFFu

/*
 * maintenance command, write only, reads 0. A write starts a command by address, by set and way
 * or of the whole cache. It is refused with PSLVERR while MAINT_STATUS.BUSY is set, when OP is 0,
 * when SCOPE is 3, for SET_WAY when MAINT_TARGET.SLICE is not an active slice, for ALL while
 * STATUS.COMMIT_BUSY is set, and for every scope while a commit runs the full quiesce.
 */
#define SOL_LLC_MAINT_CMD_OFFSET 0x200u
#define SOL_LLC_MAINT_CMD_OP_SHIFT 0
#define SOL_LLC_MAINT_CMD_OP_MASK 0x00000003u
#define SOL_LLC_MAINT_CMD_OP_CLEAN 1u
#define SOL_LLC_MAINT_CMD_OP_INVALIDATE 2u
#define SOL_LLC_MAINT_CMD_OP_CLEAN_INVALIDATE 3u
#define SOL_LLC_MAINT_CMD_SCOPE_SHIFT 4
#define SOL_LLC_MAINT_CMD_SCOPE_MASK 0x00000030u
#define SOL_LLC_MAINT_CMD_SCOPE_ADDRESS 0u
#define SOL_LLC_MAINT_CMD_SCOPE_SET_WAY 1u
#define SOL_LLC_MAINT_CMD_SCOPE_ALL 2u

/* physical address of the line of a command by address, read-write */
#define SOL_LLC_MAINT_ADDR_LO_OFFSET 0x204u
#define SOL_LLC_MAINT_ADDR_LO_RESET 0x00000000u
#define SOL_LLC_MAINT_ADDR_LO_ADDR_SHIFT 6
#define SOL_LLC_MAINT_ADDR_LO_ADDR_MASK 0xFFFFFFC0u
#define SOL_LLC_MAINT_ADDR_HI_OFFSET 0x208u
#define SOL_LLC_MAINT_ADDR_HI_RESET 0x00000000u
#define SOL_LLC_MAINT_ADDR_HI_ADDR_SHIFT 0
#define SOL_LLC_MAINT_ADDR_HI_ADDR_MASK 0x0000FFFFu

/* slice, set and way of a set/way command, read-write, sampled at the write of MAINT_CMD */
#define SOL_LLC_MAINT_TARGET_OFFSET 0x20Cu
#define SOL_LLC_MAINT_TARGET_RESET 0x00000000u
#define SOL_LLC_MAINT_TARGET_SET_SHIFT 0
#define SOL_LLC_MAINT_TARGET_SET_MASK 0x00000FFFu
#define SOL_LLC_MAINT_TARGET_WAY_SHIFT 16
#define SOL_LLC_MAINT_TARGET_WAY_MASK 0x000F0000u
#define SOL_LLC_MAINT_TARGET_SLICE_SHIFT 24
#define SOL_LLC_MAINT_TARGET_SLICE_MASK 0x07000000u

/* maintenance status, read only */
#define SOL_LLC_MAINT_STATUS_OFFSET 0x210u
#define SOL_LLC_MAINT_STATUS_RESET 0x00000000u
#define SOL_LLC_MAINT_STATUS_BUSY_SHIFT 0
#define SOL_LLC_MAINT_STATUS_BUSY_MASK 0x00000001u
#define SOL_LLC_MAINT_STATUS_DONE_SHIFT 1
#define SOL_LLC_MAINT_STATUS_DONE_MASK 0x00000002u
#define SOL_LLC_MAINT_STATUS_ERROR_SHIFT 2
#define SOL_LLC_MAINT_STATUS_ERROR_MASK 0x00000004u

/* counter control, write only, reads 0 */
#define SOL_LLC_COUNTER_CTRL_OFFSET 0x300u
#define SOL_LLC_COUNTER_CTRL_CLEAR_SHIFT 0
#define SOL_LLC_COUNTER_CTRL_CLEAR_MASK 0x00000001u

/* event counters of slice s, 32 bits, wrapping, read only */
#define SOL_LLC_SLICES 8u
#define SOL_LLC_COUNTERS 6u
#define SOL_LLC_COUNTER_HITS 0u
#define SOL_LLC_COUNTER_MISSES 1u
#define SOL_LLC_COUNTER_RELOCATIONS 2u
#define SOL_LLC_COUNTER_INCL_VICTIMS 3u
#define SOL_LLC_COUNTER_DIR_VICTIMS 4u
#define SOL_LLC_COUNTER_CORRECTED 5u
#define SOL_LLC_COUNTER_OFFSET(s, c) (0x400u + 0x20u * (s) + 4u * (c))
#define SOL_LLC_COUNTER_RESET 0x00000000u

#endif
