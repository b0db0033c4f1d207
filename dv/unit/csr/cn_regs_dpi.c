#include <stdio.h>
#include <string.h>

#include "cn_regs.h"

/* Verilator compiles this file as C++, and the imports need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_REGS 192
#define NAME_LEN 32

struct reg_entry {
  char name[NAME_LEN];
  unsigned offset;
  unsigned reset;
  int strap;
};

static struct reg_entry regs[MAX_REGS];
static int reg_count;

static void add(const char *name, unsigned offset, unsigned reset, int strap) {
  struct reg_entry *e = &regs[reg_count++];
  snprintf(e->name, NAME_LEN, "%s", name);
  e->offset = offset;
  e->reset = reset;
  e->strap = strap;
}

static void build(void) {
  char name[NAME_LEN];
  if (reg_count) return;
  add("ID", CN_REG_ID, CN_ID_VALUE, 0);
  add("VERSION", CN_REG_VERSION, CN_VERSION_VALUE, 0);
  add("CTRL", CN_REG_CTRL, 0, 0);
  add("STATUS", CN_REG_STATUS, 0, 0);
  add("IRQ_STATUS", CN_REG_IRQ_STATUS, 0, 0);
  add("IRQ_ENABLE", CN_REG_IRQ_ENABLE, 0, 0);
  add("INSTANCE", CN_REG_INSTANCE, 0, 1);
  add("TILE_LIMIT", CN_REG_TILE_LIMIT, 0, 0);
  add("TILE_LIMIT_ACTIVE", CN_REG_TILE_LIMIT_ACTIVE, 0, 0);
  add("WATCHDOG", CN_REG_WATCHDOG, CN_WATCHDOG_RESET, 0);
  add("WATCHDOG_ACTIVE", CN_REG_WATCHDOG_ACTIVE, CN_WATCHDOG_RESET, 0);
  add("FAULT_INFO", CN_REG_FAULT_INFO, 0, 0);
  add("FAULT_DESC_LO", CN_REG_FAULT_DESC_LO, 0, 0);
  add("FAULT_DESC_HI", CN_REG_FAULT_DESC_HI, 0, 0);
  add("FAULT_ADDR_LO", CN_REG_FAULT_ADDR_LO, 0, 0);
  add("FAULT_ADDR_HI", CN_REG_FAULT_ADDR_HI, 0, 0);
  add("ECC_CORRECTED", CN_REG_ECC_CORRECTED, 0, 0);
  add("ECC_UNCORRECTABLE", CN_REG_ECC_UNCORRECTABLE, 0, 0);
  add("ECC_LAST_ROW", CN_REG_ECC_LAST_ROW, 0, 0);
  add("CYCLE_LO", CN_REG_CYCLE_LO, 0, 2);
  add("CYCLE_HI", CN_REG_CYCLE_HI, 0, 0);
  add("LAYERS_DONE", CN_REG_LAYERS_DONE, 0, 0);
  add("TILES_DONE", CN_REG_TILES_DONE, 0, 0);
  add("TILE_OVERRUNS", CN_REG_TILE_OVERRUNS, 0, 0);
  add("BUSY_CYCLES", CN_REG_BUSY_CYCLES, 0, 0);
  add("ECC_INJECT_CTRL", CN_REG_ECC_INJECT_CTRL, 0, 0);
  add("ECC_INJECT_ROW", CN_REG_ECC_INJECT_ROW, 0, 0);
  add("SCRUB_CTRL", CN_REG_SCRUB_CTRL, 0, 0);
  add("SCRUB_INTERVAL", CN_REG_SCRUB_INTERVAL, CN_SCRUB_INTERVAL_RESET, 0);
  add("SCRUB_STATUS", CN_REG_SCRUB_STATUS, 0, 0);
  add("SCRUB_PASSES", CN_REG_SCRUB_PASSES, 0, 0);
  add("SCRUB_CORRECTED", CN_REG_SCRUB_CORRECTED, 0, 0);
  add("SCRUB_UNCORRECTABLE", CN_REG_SCRUB_UNCORRECTABLE, 0, 0);
  add("SCRUB_LAST_ROW", CN_REG_SCRUB_LAST_ROW, 0, 0);
  add("PERF_CLEAR", CN_REG_PERF_CLEAR, 0, 0);
  for (unsigned i = 0; i < CN_NUM_PERF; i++) {
    snprintf(name, NAME_LEN, "PERF%u_LO", i);
    add(name, CN_REG_PERF_LO(i), 0, i == CN_PERF_CYCLES ? 2 : 0);
    snprintf(name, NAME_LEN, "PERF%u_HI", i);
    add(name, CN_REG_PERF_HI(i), 0, 0);
  }
  for (unsigned r = 0; r < CN_NUM_RINGS; r++) {
    snprintf(name, NAME_LEN, "RING%u_BASE_LO", r);
    add(name, CN_REG_RING_BASE_LO(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_BASE_HI", r);
    add(name, CN_REG_RING_BASE_HI(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_SIZE", r);
    add(name, CN_REG_RING_SIZE(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_HEAD", r);
    add(name, CN_REG_RING_HEAD(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_TAIL", r);
    add(name, CN_REG_RING_TAIL(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_STATE", r);
    add(name, CN_REG_RING_STATE(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_SAVE_LO", r);
    add(name, CN_REG_RING_SAVE_LO(r), 0, 0);
    snprintf(name, NAME_LEN, "RING%u_SAVE_HI", r);
    add(name, CN_REG_RING_SAVE_HI(r), 0, 0);
  }
  for (unsigned r = 0; r < CN_NUM_RINGS; r++) {
    snprintf(name, NAME_LEN, "CTX%u_DESC_LO", r);
    add(name, CN_REG_CTX_DESC_LO(r), 0, 0);
    snprintf(name, NAME_LEN, "CTX%u_DESC_HI", r);
    add(name, CN_REG_CTX_DESC_HI(r), 0, 0);
    snprintf(name, NAME_LEN, "CTX%u_TILE", r);
    add(name, CN_REG_CTX_TILE(r), 0, 0);
    snprintf(name, NAME_LEN, "CTX%u_STATE", r);
    add(name, CN_REG_CTX_STATE(r), 0, 0);
  }
  for (unsigned i = 0; i < CN_NUM_SEMS; i++) {
    snprintf(name, NAME_LEN, "SEM%u_COUNT", i);
    add(name, CN_REG_SEM_COUNT(i), 0, 0);
  }
  add("SEM_SIGNAL", CN_REG_SEM_SIGNAL, 0, 0);
  add("SEM_CLEAR", CN_REG_SEM_CLEAR, 0, 0);
}

/* REGISTER TABLE */
int cn_reg_count(void) {
  build();
  return reg_count;
}

const char *cn_reg_name(int index) {
  build();
  return regs[index].name;
}

int cn_reg_offset(int index) {
  build();
  return (int)regs[index].offset;
}

int cn_reg_reset(int index) {
  build();
  return (int)regs[index].reset;
}

/* 1: reset value is the instance strap, 2: free-running counter */
int cn_reg_kind(int index) {
  build();
  return regs[index].strap;
}

int cn_reg_lookup(const char *name) {
  build();
  for (int i = 0; i < reg_count; i++) {
    if (strcmp(regs[i].name, name) == 0) return (int)regs[i].offset;
  }
  return -1;
}

/* FIELDS */
int cn_field_mask(const char *name) {
  if (strcmp(name, "CTRL_ENABLE") == 0) return CN_CTRL_ENABLE_MASK;
  if (strcmp(name, "CTRL_HALT") == 0) return CN_CTRL_HALT_MASK;
  if (strcmp(name, "STATUS_IDLE") == 0) return CN_STATUS_IDLE_MASK;
  if (strcmp(name, "STATUS_GLB_READY") == 0) return CN_STATUS_GLB_READY_MASK;
  if (strcmp(name, "STATUS_HALTED") == 0) return CN_STATUS_HALTED_MASK;
  if (strcmp(name, "IRQ_RING_DONE") == 0) return CN_IRQ_RING_DONE_MASK;
  if (strcmp(name, "IRQ_RING_FAULT") == 0) return CN_IRQ_RING_FAULT_MASK;
  if (strcmp(name, "IRQ_TILE_OVERRUN") == 0) return CN_IRQ_TILE_OVERRUN_MASK;
  if (strcmp(name, "IRQ_ECC") == 0) return CN_IRQ_ECC_MASK;
  if (strcmp(name, "IRQ_SEM_FAULT") == 0) return CN_IRQ_SEM_FAULT_MASK;
  if (strcmp(name, "IRQ_SCRUB") == 0) return CN_IRQ_SCRUB_MASK;
  if (strcmp(name, "IRQ_ALL") == 0) return CN_IRQ_ALL_MASK;
  if (strcmp(name, "ECC_INJECT_ARM") == 0) return CN_ECC_INJECT_ARM_MASK;
  if (strcmp(name, "SCRUB_ACTIVE") == 0) return CN_SCRUB_ACTIVE_MASK;
  if (strcmp(name, "SCRUB_VISIT") == 0) return CN_SCRUB_VISIT_MASK;
  if (strcmp(name, "FAULT_INFO_VALID") == 0) return (int)CN_FAULT_INFO_VALID_MASK;
  if (strcmp(name, "RING_STATE_CLEAR") == 0) return (int)CN_RING_STATE_CLEAR_MASK;
  if (strcmp(name, "SEM_FAULTED") == 0) return CN_SEM_FAULTED_MASK;
  return 0;
}

#ifdef __cplusplus
}
#endif
