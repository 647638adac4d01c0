/* Register map for the testbench */

#include <stdlib.h>
#include <string.h>
#include "../../include/gob_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned    value;
} gob_named_value;

/* Register offsets and fields, named as in the header without GOB_ */
static const gob_named_value gob_regs[] = {
  {"ID", GOB_ID},
  {"ID_VALUE", GOB_ID_VALUE},
  {"VERSION", GOB_VERSION},
  {"VERSION_VALUE", GOB_VERSION_VALUE},
  {"SCRATCH", GOB_SCRATCH},
  {"CTRL", GOB_CTRL},
  {"CTRL_CNT_CLEAR_MASK", GOB_CTRL_CNT_CLEAR_MASK},
  {"CTRL_EXCQ_FLUSH_MASK", GOB_CTRL_EXCQ_FLUSH_MASK},
  {"STATUS", GOB_STATUS},
  {"STATUS_INIT_DONE_MASK", GOB_STATUS_INIT_DONE_MASK},
  {"STATUS_EXCQ_NONEMPTY_MASK", GOB_STATUS_EXCQ_NONEMPTY_MASK},
  {"STATUS_EXCQ_FULL_MASK", GOB_STATUS_EXCQ_FULL_MASK},
  {"STASH_USED", GOB_STASH_USED},
  {"STASH_USED_COUNT_MASK", GOB_STASH_USED_COUNT_MASK},
  {"IRQ_STATUS", GOB_IRQ_STATUS},
  {"IRQ_MASK", GOB_IRQ_MASK},
  {"IRQ_EXCQ_MASK", GOB_IRQ_EXCQ_MASK},
  {"BUILD_BOOKS", GOB_BUILD_BOOKS},
  {"BUILD_WIN_TICKS", GOB_BUILD_WIN_TICKS},
  {"BUILD_LOCATES", GOB_BUILD_LOCATES},
  {"BUILD_ORDERS", GOB_BUILD_ORDERS},
  {"DIR_SEL", GOB_DIR_SEL},
  {"DIR_SEL_LOCATE_MASK", GOB_DIR_SEL_LOCATE_MASK},
  {"DIR_ENTRY", GOB_DIR_ENTRY},
  {"DIR_ENTRY_BOOK_SHIFT", GOB_DIR_ENTRY_BOOK_SHIFT},
  {"DIR_ENTRY_BOOK_MASK", GOB_DIR_ENTRY_BOOK_MASK},
  {"DIR_ENTRY_VALID_MASK", GOB_DIR_ENTRY_VALID_MASK},
  {"BOOK_SEL", GOB_BOOK_SEL},
  {"BOOK_SEL_BOOK_MASK", GOB_BOOK_SEL_BOOK_MASK},
  {"BOOK_BASE", GOB_BOOK_BASE},
  {"BOOK_STATE", GOB_BOOK_STATE},
  {"BOOK_STATE_STATE_SHIFT", GOB_BOOK_STATE_STATE_SHIFT},
  {"BOOK_STATE_STATE_MASK", GOB_BOOK_STATE_STATE_MASK},
  {"BOOK_STATE_EPOCH_SHIFT", GOB_BOOK_STATE_EPOCH_SHIFT},
  {"BOOK_STATE_EPOCH_MASK", GOB_BOOK_STATE_EPOCH_MASK},
  {"BOOK_STATE_REBUILD_STALE_SHIFT", GOB_BOOK_STATE_REBUILD_STALE_SHIFT},
  {"BOOK_STATE_REBUILD_STALE_MASK", GOB_BOOK_STATE_REBUILD_STALE_MASK},
  {"BOOK_CMD", GOB_BOOK_CMD},
  {"BOOK_CMD_MARK_STALE_MASK", GOB_BOOK_CMD_MARK_STALE_MASK},
  {"BOOK_APPLIED", GOB_BOOK_APPLIED},
  {"BOOK_REJECTED", GOB_BOOK_REJECTED},
  {"BOOK_UPDATES", GOB_BOOK_UPDATES},
  {"BOOK_CAUSES", GOB_BOOK_CAUSES},
  {"BOOK_CAUSES_PRICE_RANGE_MASK", GOB_BOOK_CAUSES_PRICE_RANGE_MASK},
  {"BOOK_CAUSES_LEVEL_OVERFLOW_MASK", GOB_BOOK_CAUSES_LEVEL_OVERFLOW_MASK},
  {"BOOK_CAUSES_FAR_FULL_MASK", GOB_BOOK_CAUSES_FAR_FULL_MASK},
  {"BOOK_CAUSES_COMMAND_MASK", GOB_BOOK_CAUSES_COMMAND_MASK},
  {"BOOK_CAUSES_ENGINE_MASK", GOB_BOOK_CAUSES_ENGINE_MASK},
  {"BOOK_CAUSES_LOCATE_MASK", GOB_BOOK_CAUSES_LOCATE_MASK},
  {"EXCQ_DEPTH", GOB_EXCQ_DEPTH},
  {"EXCQ_COUNT", GOB_EXCQ_COUNT},
  {"EXCQ_COUNT_MASK", GOB_EXCQ_COUNT_MASK},
  {"EXCQ_POP", GOB_EXCQ_POP},
  {"EXCQ_POP_MASK", GOB_EXCQ_POP_MASK},
  {"EXCQ_REASON", GOB_EXCQ_REASON},
  {"EXCQ_REASON_MASK", GOB_EXCQ_REASON_MASK},
  {"EXCQ_LOCATE", GOB_EXCQ_LOCATE},
  {"EXCQ_LOCATE_MASK", GOB_EXCQ_LOCATE_MASK},
  {"EXCQ_BOOK", GOB_EXCQ_BOOK},
  {"EXCQ_BOOK_MASK", GOB_EXCQ_BOOK_MASK},
  {"EXCQ_ORDER_LO", GOB_EXCQ_ORDER_LO},
  {"EXCQ_ORDER_HI", GOB_EXCQ_ORDER_HI},
  {"EXCQ_SEQ", GOB_EXCQ_SEQ},
  {"RC_SLIDE_MAX", GOB_RC_SLIDE_MAX},
  {"RC_JUMP_MAX", GOB_RC_JUMP_MAX},
  {"RC_MAX_CYCLES_MASK", GOB_RC_MAX_CYCLES_MASK},
  {"RESP_OKAY", GOB_RESP_OKAY},
  {"RESP_SLVERR", GOB_RESP_SLVERR},
  {0, 0}
};

/* Counter indices, named as in the header without GOB_CNT_ */
static const gob_named_value gob_counters[] = {
  {"ACC_OTHER", GOB_CNT_ACC_OTHER},
  {"ACC_ADD", GOB_CNT_ACC_ADD},
  {"ACC_CANCEL", GOB_CNT_ACC_CANCEL},
  {"ACC_EXECUTE", GOB_CNT_ACC_EXECUTE},
  {"ACC_DELETE", GOB_CNT_ACC_DELETE},
  {"ACC_REPLACE", GOB_CNT_ACC_REPLACE},
  {"ACC_CLEAR", GOB_CNT_ACC_CLEAR},
  {"ACC_LIVE", GOB_CNT_ACC_LIVE},
  {"UNTRACKED", GOB_CNT_UNTRACKED},
  {"SEQ_GAP", GOB_CNT_SEQ_GAP},
  {"STALL_REPLACE", GOB_CNT_STALL_REPLACE},
  {"STALL_ENGINE", GOB_CNT_STALL_ENGINE},
  {"STALL_REPLAY", GOB_CNT_STALL_REPLAY},
  {"STALL_PARK_FULL", GOB_CNT_STALL_PARK_FULL},
  {"UPD_SENT", GOB_CNT_UPD_SENT},
  {"UPD_DIRECT", GOB_CNT_UPD_DIRECT},
  {"UPD_CONFLATED", GOB_CNT_UPD_CONFLATED},
  {"KICK", GOB_CNT_KICK},
  {"EXCQ_DROP", GOB_CNT_EXCQ_DROP},
  {"STALL_CLEAR_WAIT", GOB_CNT_STALL_CLEAR_WAIT},
  {"TRIG_WAIT", GOB_CNT_TRIG_WAIT},
  {"PULL_LATE", GOB_CNT_PULL_LATE},
  {"SLIDE_DONE", GOB_CNT_SLIDE_DONE},
  {"JUMP_DONE", GOB_CNT_JUMP_DONE},
  {"FAR_FULL_ENGINE", GOB_CNT_FAR_FULL_ENGINE},
  {"EXC_UNKNOWN_ID", GOB_CNT_EXC(GOB_EXC_UNKNOWN_ID)},
  {"EXC_DUPLICATE_ADD", GOB_CNT_EXC(GOB_EXC_DUPLICATE_ADD)},
  {"EXC_TABLE_FULL", GOB_CNT_EXC(GOB_EXC_TABLE_FULL)},
  {"EXC_PRICE_RANGE", GOB_CNT_EXC(GOB_EXC_PRICE_RANGE)},
  {"EXC_BAD_TYPE", GOB_CNT_EXC(GOB_EXC_BAD_TYPE)},
  {"EXC_QTY_MISMATCH", GOB_CNT_EXC(GOB_EXC_QTY_MISMATCH)},
  {"EXC_LEVEL_OVERFLOW", GOB_CNT_EXC(GOB_EXC_LEVEL_OVERFLOW)},
  {"EXC_FAR_FULL", GOB_CNT_EXC(GOB_EXC_FAR_FULL)},
  /* Names used by the interface description */
  {"EXC_DROPPED", GOB_CNT_EXCQ_DROP},
  {"GAPS", GOB_CNT_SEQ_GAP},
  {0, 0}
};

static int gob_find(const gob_named_value *table, const char *name) {
  int i;
  for (i = 0; table[i].name; i++) {
    if (strcmp(table[i].name, name) == 0) return (int)table[i].value;
  }
  return -1;
}

/* Strip a prefix when present */
static const char *gob_skip(const char *name, const char *prefix) {
  size_t length = strlen(prefix);
  return strncmp(name, prefix, length) == 0 ? name + length : name;
}

/* Values may use bit 31, so presence is asked separately */
int gob_reg_known(const char *name) {
  const char *bare = gob_skip(name, "GOB_");
  int i;
  for (i = 0; gob_regs[i].name; i++) {
    if (strcmp(gob_regs[i].name, bare) == 0) return 1;
  }
  return 0;
}

int gob_reg_value(const char *name) {
  return gob_find(gob_regs, gob_skip(name, "GOB_"));
}

/* Counter index by name, with or without GOB_CNT_ and _LO */
int gob_counter_index(const char *name) {
  char   trimmed[64];
  size_t length;
  const char *bare = gob_skip(gob_skip(name, "GOB_"), "CNT_");
  strncpy(trimmed, bare, sizeof(trimmed) - 1);
  trimmed[sizeof(trimmed) - 1] = 0;
  length = strlen(trimmed);
  if (length > 3 && strcmp(trimmed + length - 3, "_LO") == 0) trimmed[length - 3] = 0;
  return gob_find(gob_counters, trimmed);
}

int gob_counter_lo(int index) {
  return (int)GOB_CNT_LO((unsigned)index);
}

int gob_counter_hi(int index) {
  return (int)GOB_CNT_HI((unsigned)index);
}

/* Environment lookup, empty when unset */
const char *gob_getenv(const char *name) {
  const char *value = getenv(name);
  return value ? value : "";
}

#ifdef __cplusplus
}
#endif
