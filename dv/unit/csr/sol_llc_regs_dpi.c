#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sol_llc_regs.h"

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* access kinds, shared with tb_csr */
enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_WO = 2, ACCESS_W1C = 3 };

struct named_value {
  const char *name;
  uint32_t value;
};

#define NAMED(symbol) {#symbol, (uint32_t)(symbol)}

static const struct named_value constants[] = {
    NAMED(SOL_LLC_ID_OFFSET),
    NAMED(SOL_LLC_ID_RESET),
    NAMED(SOL_LLC_VERSION_OFFSET),
    NAMED(SOL_LLC_VERSION_RESET),
    NAMED(SOL_LLC_PARAMS_OFFSET),
    NAMED(SOL_LLC_PARAMS_RESET),
    NAMED(SOL_LLC_PARAMS_CORES_SHIFT),
    NAMED(SOL_LLC_PARAMS_CORES_MASK),
    NAMED(SOL_LLC_PARAMS_SLICES_SHIFT),
    NAMED(SOL_LLC_PARAMS_SLICES_MASK),
    NAMED(SOL_LLC_PARAMS_SET_BITS_SHIFT),
    NAMED(SOL_LLC_PARAMS_SET_BITS_MASK),
    NAMED(SOL_LLC_PARAMS_WAY_BITS_SHIFT),
    NAMED(SOL_LLC_PARAMS_WAY_BITS_MASK),
    NAMED(SOL_LLC_PARAMS_TRACKERS_SHIFT),
    NAMED(SOL_LLC_PARAMS_TRACKERS_MASK),
    NAMED(SOL_LLC_STATUS_OFFSET),
    NAMED(SOL_LLC_STATUS_RESET),
    NAMED(SOL_LLC_STATUS_INIT_DONE_SHIFT),
    NAMED(SOL_LLC_STATUS_INIT_DONE_MASK),
    NAMED(SOL_LLC_STATUS_COMMIT_BUSY_SHIFT),
    NAMED(SOL_LLC_STATUS_COMMIT_BUSY_MASK),
    NAMED(SOL_LLC_STATUS_COMMIT_REFUSED_SHIFT),
    NAMED(SOL_LLC_STATUS_COMMIT_REFUSED_MASK),
    NAMED(SOL_LLC_CFG_OFFSET),
    NAMED(SOL_LLC_CFG_RESET),
    NAMED(SOL_LLC_CFG_INCL_SHIFT),
    NAMED(SOL_LLC_CFG_INCL_MASK),
    NAMED(SOL_LLC_CFG_INCL_RELOCATING),
    NAMED(SOL_LLC_CFG_INCL_CLASSIC),
    NAMED(SOL_LLC_CFG_INCL_NON_INCLUSIVE),
    NAMED(SOL_LLC_CFG_REPL_SHIFT),
    NAMED(SOL_LLC_CFG_REPL_MASK),
    NAMED(SOL_LLC_CFG_REPL_SRRIP),
    NAMED(SOL_LLC_CFG_REPL_PLRU),
    NAMED(SOL_LLC_CFG_SLICES_SHIFT),
    NAMED(SOL_LLC_CFG_SLICES_MASK),
    NAMED(SOL_LLC_CFG_SLICES_8),
    NAMED(SOL_LLC_CFG_SLICES_4),
    NAMED(SOL_LLC_CFG_SLICES_2),
    NAMED(SOL_LLC_RETIRE_OFFSET),
    NAMED(SOL_LLC_RETIRE_RESET),
    NAMED(SOL_LLC_RETIRE_WAYS_SHIFT),
    NAMED(SOL_LLC_RETIRE_WAYS_MASK),
    NAMED(SOL_LLC_RELOC_LIMIT_OFFSET),
    NAMED(SOL_LLC_RELOC_LIMIT_RESET),
    NAMED(SOL_LLC_RELOC_LIMIT_SETS_SHIFT),
    NAMED(SOL_LLC_RELOC_LIMIT_SETS_MASK),
    NAMED(SOL_LLC_SNOOP_TIMEOUT_OFFSET),
    NAMED(SOL_LLC_SNOOP_TIMEOUT_RESET),
    NAMED(SOL_LLC_SNOOP_TIMEOUT_CYCLES_SHIFT),
    NAMED(SOL_LLC_SNOOP_TIMEOUT_CYCLES_MASK),
    NAMED(SOL_LLC_COMMIT_OFFSET),
    NAMED(SOL_LLC_COMMIT_START_SHIFT),
    NAMED(SOL_LLC_COMMIT_START_MASK),
    NAMED(SOL_LLC_PARTITIONS),
    NAMED(SOL_LLC_PART_MASK_RESET),
    NAMED(SOL_LLC_PART_MASK_WAYS_SHIFT),
    NAMED(SOL_LLC_PART_MASK_WAYS_MASK),
    NAMED(SOL_LLC_ACTIVE_CFG_OFFSET),
    NAMED(SOL_LLC_ACTIVE_CFG_RESET),
    NAMED(SOL_LLC_ACTIVE_RETIRE_OFFSET),
    NAMED(SOL_LLC_ACTIVE_RETIRE_RESET),
    NAMED(SOL_LLC_ACTIVE_PART_MASK_RESET),
    NAMED(SOL_LLC_IRQ_STATUS_OFFSET),
    NAMED(SOL_LLC_IRQ_STATUS_RESET),
    NAMED(SOL_LLC_IRQ_ENABLE_OFFSET),
    NAMED(SOL_LLC_IRQ_ENABLE_RESET),
    NAMED(SOL_LLC_IRQ_UNCORRECTABLE_SHIFT),
    NAMED(SOL_LLC_IRQ_UNCORRECTABLE_MASK),
    NAMED(SOL_LLC_IRQ_CORRECTABLE_SHIFT),
    NAMED(SOL_LLC_IRQ_CORRECTABLE_MASK),
    NAMED(SOL_LLC_IRQ_AXI_WRITE_SHIFT),
    NAMED(SOL_LLC_IRQ_AXI_WRITE_MASK),
    NAMED(SOL_LLC_IRQ_SNOOP_TIMEOUT_SHIFT),
    NAMED(SOL_LLC_IRQ_SNOOP_TIMEOUT_MASK),
    NAMED(SOL_LLC_IRQ_COMMIT_DONE_SHIFT),
    NAMED(SOL_LLC_IRQ_COMMIT_DONE_MASK),
    NAMED(SOL_LLC_IRQ_MAINT_DONE_SHIFT),
    NAMED(SOL_LLC_IRQ_MAINT_DONE_MASK),
    NAMED(SOL_LLC_IRQ_ALL_MASK),
    NAMED(SOL_LLC_ERR_STATUS_OFFSET),
    NAMED(SOL_LLC_ERR_STATUS_RESET),
    NAMED(SOL_LLC_ERR_STATUS_VALID_SHIFT),
    NAMED(SOL_LLC_ERR_STATUS_VALID_MASK),
    NAMED(SOL_LLC_ERR_STATUS_OVERFLOW_SHIFT),
    NAMED(SOL_LLC_ERR_STATUS_OVERFLOW_MASK),
    NAMED(SOL_LLC_ERR_COUNT_OFFSET),
    NAMED(SOL_LLC_ERR_COUNT_RESET),
    NAMED(SOL_LLC_ERR_INFO_OFFSET),
    NAMED(SOL_LLC_ERR_INFO_RESET),
    NAMED(SOL_LLC_ERR_INFO_KIND_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_KIND_MASK),
    NAMED(SOL_LLC_ERR_INFO_SLICE_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_SLICE_MASK),
    NAMED(SOL_LLC_ERR_INFO_SOURCE_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_SOURCE_MASK),
    NAMED(SOL_LLC_ERR_INFO_WAY_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_WAY_MASK),
    NAMED(SOL_LLC_ERR_INFO_CORE_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_CORE_MASK),
    NAMED(SOL_LLC_ERR_INFO_SYNDROME_SHIFT),
    NAMED(SOL_LLC_ERR_INFO_SYNDROME_MASK),
    NAMED(SOL_LLC_ERR_KIND_DATA_CE),
    NAMED(SOL_LLC_ERR_KIND_DATA_UE),
    NAMED(SOL_LLC_ERR_KIND_TAG_CE),
    NAMED(SOL_LLC_ERR_KIND_TAG_UE),
    NAMED(SOL_LLC_ERR_KIND_DIR_CE),
    NAMED(SOL_LLC_ERR_KIND_DIR_UE),
    NAMED(SOL_LLC_ERR_KIND_AXI_READ),
    NAMED(SOL_LLC_ERR_KIND_AXI_WRITE),
    NAMED(SOL_LLC_ERR_KIND_SNOOP_TIMEOUT),
    NAMED(SOL_LLC_ERR_SOURCE_TAGPIPE),
    NAMED(SOL_LLC_ERR_SOURCE_DATA),
    NAMED(SOL_LLC_ERR_SOURCE_MEM),
    NAMED(SOL_LLC_ERR_SOURCE_SNOOP),
    NAMED(SOL_LLC_ERR_SET_OFFSET),
    NAMED(SOL_LLC_ERR_SET_RESET),
    NAMED(SOL_LLC_ERR_SET_INDEX_SHIFT),
    NAMED(SOL_LLC_ERR_SET_INDEX_MASK),
    NAMED(SOL_LLC_ERR_ADDR_LO_OFFSET),
    NAMED(SOL_LLC_ERR_ADDR_LO_RESET),
    NAMED(SOL_LLC_ERR_ADDR_HI_OFFSET),
    NAMED(SOL_LLC_ERR_ADDR_HI_RESET),
    NAMED(SOL_LLC_ERR_ADDR_HI_ADDR_SHIFT),
    NAMED(SOL_LLC_ERR_ADDR_HI_ADDR_MASK),
    NAMED(SOL_LLC_MAINT_CMD_OFFSET),
    NAMED(SOL_LLC_MAINT_CMD_OP_SHIFT),
    NAMED(SOL_LLC_MAINT_CMD_OP_MASK),
    NAMED(SOL_LLC_MAINT_CMD_OP_CLEAN),
    NAMED(SOL_LLC_MAINT_CMD_OP_INVALIDATE),
    NAMED(SOL_LLC_MAINT_CMD_OP_CLEAN_INVALIDATE),
    NAMED(SOL_LLC_MAINT_CMD_SCOPE_SHIFT),
    NAMED(SOL_LLC_MAINT_CMD_SCOPE_MASK),
    NAMED(SOL_LLC_MAINT_CMD_SCOPE_ADDRESS),
    NAMED(SOL_LLC_MAINT_CMD_SCOPE_SET_WAY),
    NAMED(SOL_LLC_MAINT_CMD_SCOPE_ALL),
    NAMED(SOL_LLC_MAINT_ADDR_LO_OFFSET),
    NAMED(SOL_LLC_MAINT_ADDR_LO_RESET),
    NAMED(SOL_LLC_MAINT_ADDR_LO_ADDR_SHIFT),
    NAMED(SOL_LLC_MAINT_ADDR_LO_ADDR_MASK),
    NAMED(SOL_LLC_MAINT_ADDR_HI_OFFSET),
    NAMED(SOL_LLC_MAINT_ADDR_HI_RESET),
    NAMED(SOL_LLC_MAINT_ADDR_HI_ADDR_SHIFT),
    NAMED(SOL_LLC_MAINT_ADDR_HI_ADDR_MASK),
    NAMED(SOL_LLC_MAINT_TARGET_OFFSET),
    NAMED(SOL_LLC_MAINT_STATUS_OFFSET),
    NAMED(SOL_LLC_MAINT_STATUS_RESET),
    NAMED(SOL_LLC_MAINT_STATUS_BUSY_SHIFT),
    NAMED(SOL_LLC_MAINT_STATUS_BUSY_MASK),
    NAMED(SOL_LLC_MAINT_STATUS_DONE_SHIFT),
    NAMED(SOL_LLC_MAINT_STATUS_DONE_MASK),
    NAMED(SOL_LLC_MAINT_STATUS_ERROR_SHIFT),
    NAMED(SOL_LLC_MAINT_STATUS_ERROR_MASK),
    NAMED(SOL_LLC_COUNTER_CTRL_OFFSET),
    NAMED(SOL_LLC_COUNTER_CTRL_CLEAR_SHIFT),
    NAMED(SOL_LLC_COUNTER_CTRL_CLEAR_MASK),
    NAMED(SOL_LLC_SLICES),
    NAMED(SOL_LLC_COUNTERS),
    NAMED(SOL_LLC_COUNTER_HITS),
    NAMED(SOL_LLC_COUNTER_MISSES),
    NAMED(SOL_LLC_COUNTER_RELOCATIONS),
    NAMED(SOL_LLC_COUNTER_INCL_VICTIMS),
    NAMED(SOL_LLC_COUNTER_DIR_VICTIMS),
    NAMED(SOL_LLC_COUNTER_CORRECTED),
    NAMED(SOL_LLC_COUNTER_RESET),
};

/* value of a named constant, or -1 when the header lacks it */
long long sol_hdr_const(const char *name) {
  for (size_t i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
    if (strcmp(constants[i].name, name) == 0) {
      return constants[i].value;
    }
  }
  return -1;
}

int sol_hdr_const_count(void) { return (int)(sizeof(constants) / sizeof(constants[0])); }

const char *sol_hdr_const_name(int index) {
  if (index < 0 || index >= sol_hdr_const_count()) {
    return "";
  }
  return constants[index].name;
}

long long sol_hdr_part_mask_offset(int partition) {
  return SOL_LLC_PART_MASK_OFFSET((uint32_t)partition);
}

long long sol_hdr_active_part_mask_offset(int partition) {
  return SOL_LLC_ACTIVE_PART_MASK_OFFSET((uint32_t)partition);
}

long long sol_hdr_counter_offset(int slice, int counter) {
  return SOL_LLC_COUNTER_OFFSET((uint32_t)slice, (uint32_t)counter);
}

/* every register of the map, arrays expanded */
struct reg_entry {
  char name[32];
  uint32_t offset;
  uint32_t reset;
  uint32_t read_mask;
  uint32_t write_mask;
  int access;
};

#define MAX_REGS 128

static struct reg_entry regs[MAX_REGS];
static int reg_total = -1;

static void add_reg(const char *name, uint32_t offset, uint32_t reset, uint32_t read_mask,
                    uint32_t write_mask, int access) {
  struct reg_entry *entry;
  if (reg_total >= MAX_REGS) {
    fprintf(stderr, "sol_llc_regs_dpi: register table full\n");
    return;
  }
  entry = &regs[reg_total++];
  snprintf(entry->name, sizeof(entry->name), "%s", name);
  entry->offset = offset;
  entry->reset = reset;
  entry->read_mask = read_mask;
  entry->write_mask = write_mask;
  entry->access = access;
}

static void build_table(void) {
  const uint32_t cfg_fields =
      SOL_LLC_CFG_INCL_MASK | SOL_LLC_CFG_REPL_MASK | SOL_LLC_CFG_SLICES_MASK;
  const uint32_t status_fields = SOL_LLC_STATUS_INIT_DONE_MASK | SOL_LLC_STATUS_COMMIT_BUSY_MASK |
                                 SOL_LLC_STATUS_COMMIT_REFUSED_MASK;
  const uint32_t err_info_fields =
      SOL_LLC_ERR_INFO_KIND_MASK | SOL_LLC_ERR_INFO_SLICE_MASK | SOL_LLC_ERR_INFO_SOURCE_MASK |
      SOL_LLC_ERR_INFO_WAY_MASK | SOL_LLC_ERR_INFO_CORE_MASK | SOL_LLC_ERR_INFO_SYNDROME_MASK;
  char name[32];

  reg_total = 0;
  add_reg("ID", SOL_LLC_ID_OFFSET, SOL_LLC_ID_RESET, 0xFFFFFFFFu, 0, ACCESS_RO);
  add_reg("VERSION", SOL_LLC_VERSION_OFFSET, SOL_LLC_VERSION_RESET, 0xFFFFFFFFu, 0, ACCESS_RO);
  add_reg("PARAMS", SOL_LLC_PARAMS_OFFSET, SOL_LLC_PARAMS_RESET, 0xFFFFFFFFu, 0, ACCESS_RO);
  add_reg("STATUS", SOL_LLC_STATUS_OFFSET, SOL_LLC_STATUS_RESET, status_fields, 0, ACCESS_RO);
  add_reg("CFG", SOL_LLC_CFG_OFFSET, SOL_LLC_CFG_RESET, cfg_fields, cfg_fields, ACCESS_RW);
  add_reg("RETIRE", SOL_LLC_RETIRE_OFFSET, SOL_LLC_RETIRE_RESET, SOL_LLC_RETIRE_WAYS_MASK,
          SOL_LLC_RETIRE_WAYS_MASK, ACCESS_RW);
  add_reg("RELOC_LIMIT", SOL_LLC_RELOC_LIMIT_OFFSET, SOL_LLC_RELOC_LIMIT_RESET,
          SOL_LLC_RELOC_LIMIT_SETS_MASK, SOL_LLC_RELOC_LIMIT_SETS_MASK, ACCESS_RW);
  add_reg("SNOOP_TIMEOUT", SOL_LLC_SNOOP_TIMEOUT_OFFSET, SOL_LLC_SNOOP_TIMEOUT_RESET,
          SOL_LLC_SNOOP_TIMEOUT_CYCLES_MASK, SOL_LLC_SNOOP_TIMEOUT_CYCLES_MASK, ACCESS_RW);
  add_reg("COMMIT", SOL_LLC_COMMIT_OFFSET, 0, 0, SOL_LLC_COMMIT_START_MASK, ACCESS_WO);
  for (int p = 0; p < (int)SOL_LLC_PARTITIONS; p++) {
    snprintf(name, sizeof(name), "PART_MASK[%d]", p);
    add_reg(name, SOL_LLC_PART_MASK_OFFSET((uint32_t)p), SOL_LLC_PART_MASK_RESET,
            SOL_LLC_PART_MASK_WAYS_MASK, SOL_LLC_PART_MASK_WAYS_MASK, ACCESS_RW);
  }
  add_reg("ACTIVE_CFG", SOL_LLC_ACTIVE_CFG_OFFSET, SOL_LLC_ACTIVE_CFG_RESET, cfg_fields, 0,
          ACCESS_RO);
  add_reg("ACTIVE_RETIRE", SOL_LLC_ACTIVE_RETIRE_OFFSET, SOL_LLC_ACTIVE_RETIRE_RESET,
          SOL_LLC_RETIRE_WAYS_MASK, 0, ACCESS_RO);
  for (int p = 0; p < (int)SOL_LLC_PARTITIONS; p++) {
    snprintf(name, sizeof(name), "ACTIVE_PART_MASK[%d]", p);
    add_reg(name, SOL_LLC_ACTIVE_PART_MASK_OFFSET((uint32_t)p), SOL_LLC_ACTIVE_PART_MASK_RESET,
            SOL_LLC_PART_MASK_WAYS_MASK, 0, ACCESS_RO);
  }
  add_reg("IRQ_STATUS", SOL_LLC_IRQ_STATUS_OFFSET, SOL_LLC_IRQ_STATUS_RESET, SOL_LLC_IRQ_ALL_MASK,
          SOL_LLC_IRQ_ALL_MASK, ACCESS_W1C);
  add_reg("IRQ_ENABLE", SOL_LLC_IRQ_ENABLE_OFFSET, SOL_LLC_IRQ_ENABLE_RESET, SOL_LLC_IRQ_ALL_MASK,
          SOL_LLC_IRQ_ALL_MASK, ACCESS_RW);
  add_reg("ERR_STATUS", SOL_LLC_ERR_STATUS_OFFSET, SOL_LLC_ERR_STATUS_RESET,
          SOL_LLC_ERR_STATUS_VALID_MASK | SOL_LLC_ERR_STATUS_OVERFLOW_MASK,
          SOL_LLC_ERR_STATUS_VALID_MASK, ACCESS_W1C);
  add_reg("ERR_COUNT", SOL_LLC_ERR_COUNT_OFFSET, SOL_LLC_ERR_COUNT_RESET, 0xFFFFFFFFu, 0,
          ACCESS_RO);
  add_reg("ERR_INFO", SOL_LLC_ERR_INFO_OFFSET, SOL_LLC_ERR_INFO_RESET, err_info_fields, 0,
          ACCESS_RO);
  add_reg("ERR_SET", SOL_LLC_ERR_SET_OFFSET, SOL_LLC_ERR_SET_RESET, SOL_LLC_ERR_SET_INDEX_MASK, 0,
          ACCESS_RO);
  add_reg("ERR_ADDR_LO", SOL_LLC_ERR_ADDR_LO_OFFSET, SOL_LLC_ERR_ADDR_LO_RESET, 0xFFFFFFC0u, 0,
          ACCESS_RO);
  add_reg("ERR_ADDR_HI", SOL_LLC_ERR_ADDR_HI_OFFSET, SOL_LLC_ERR_ADDR_HI_RESET,
          SOL_LLC_ERR_ADDR_HI_ADDR_MASK, 0, ACCESS_RO);
  add_reg("MAINT_CMD", SOL_LLC_MAINT_CMD_OFFSET, 0, 0,
          SOL_LLC_MAINT_CMD_OP_MASK | SOL_LLC_MAINT_CMD_SCOPE_MASK, ACCESS_WO);
  add_reg("MAINT_ADDR_LO", SOL_LLC_MAINT_ADDR_LO_OFFSET, SOL_LLC_MAINT_ADDR_LO_RESET,
          SOL_LLC_MAINT_ADDR_LO_ADDR_MASK, SOL_LLC_MAINT_ADDR_LO_ADDR_MASK, ACCESS_RW);
  add_reg("MAINT_ADDR_HI", SOL_LLC_MAINT_ADDR_HI_OFFSET, SOL_LLC_MAINT_ADDR_HI_RESET,
          SOL_LLC_MAINT_ADDR_HI_ADDR_MASK, SOL_LLC_MAINT_ADDR_HI_ADDR_MASK, ACCESS_RW);
  add_reg("MAINT_STATUS", SOL_LLC_MAINT_STATUS_OFFSET, SOL_LLC_MAINT_STATUS_RESET,
          SOL_LLC_MAINT_STATUS_BUSY_MASK | SOL_LLC_MAINT_STATUS_DONE_MASK |
              SOL_LLC_MAINT_STATUS_ERROR_MASK,
          0, ACCESS_RO);
  add_reg("COUNTER_CTRL", SOL_LLC_COUNTER_CTRL_OFFSET, 0, 0, SOL_LLC_COUNTER_CTRL_CLEAR_MASK,
          ACCESS_WO);
  for (int s = 0; s < (int)SOL_LLC_SLICES; s++) {
    for (int c = 0; c < (int)SOL_LLC_COUNTERS; c++) {
      snprintf(name, sizeof(name), "COUNTER[%d][%d]", s, c);
      add_reg(name, SOL_LLC_COUNTER_OFFSET((uint32_t)s, (uint32_t)c), SOL_LLC_COUNTER_RESET,
              0xFFFFFFFFu, 0, ACCESS_RO);
    }
  }
}

int sol_hdr_reg_count(void) {
  if (reg_total < 0) {
    build_table();
  }
  return reg_total;
}

static const struct reg_entry *reg_at(int index) {
  if (index < 0 || index >= sol_hdr_reg_count()) {
    return NULL;
  }
  return &regs[index];
}

const char *sol_hdr_reg_name(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? entry->name : "";
}

long long sol_hdr_reg_offset(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? (long long)entry->offset : -1;
}

long long sol_hdr_reg_reset(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? (long long)entry->reset : -1;
}

long long sol_hdr_reg_read_mask(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? (long long)entry->read_mask : -1;
}

long long sol_hdr_reg_write_mask(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? (long long)entry->write_mask : -1;
}

int sol_hdr_reg_access(int index) {
  const struct reg_entry *entry = reg_at(index);
  return entry ? entry->access : -1;
}

/* ends the simulation with the summary line last on stdout */
void sol_tb_exit(int code) {
  fflush(stdout);
  exit(code);
}

#ifdef __cplusplus
}
#endif
