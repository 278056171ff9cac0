#include <stdint.h>

#include "../../../sw/spt_regs.h"

namespace {

enum Kind {
  KindReadOnly = 0,
  KindReadWrite = 1,
  KindFloorOne = 2,
  KindCounter = 3,
  KindFreeRunning = 4,
  KindNoAccess = 5
};

struct Entry {
  int page;
  uint32_t offset;
  uint32_t reset;
  int kind;
  uint32_t mask;
};

const int kGlobal = -1;
const int kMaxEntries = 256;

Entry table[kMaxEntries];
int table_size = 0;

void add(int page, uint32_t offset, uint32_t reset, int kind, uint32_t mask) {
  table[table_size++] = Entry{page, offset, reset, kind, mask};
}

void build_table() {
  if (table_size != 0) return;
  add(kGlobal, SPT_ID, SPT_ID_RESET, KindReadOnly, 0);
  add(kGlobal, SPT_BUILD, SPT_BUILD_ARRAY_RESET, KindReadOnly, 0);
  add(kGlobal, SPT_TENANT_EN, SPT_TENANT_EN_RESET, KindReadWrite, SPT_TENANT_EN_MASK);
  add(kGlobal, SPT_TENANT_RST, SPT_TENANT_RST_RESET, KindNoAccess, SPT_TENANT_RST_MASK);
  add(kGlobal, SPT_QUANTUM, SPT_QUANTUM_RESET, KindFloorOne, SPT_QUANTUM_MASK);
  add(kGlobal, SPT_LEND_LIMIT, SPT_LEND_LIMIT_RESET, KindReadWrite, SPT_LEND_LIMIT_MASK);
  add(kGlobal, SPT_CYCLES, SPT_CYCLES_RESET, KindFreeRunning, 0);
  add(kGlobal, SPT_FAULT_LOG, SPT_FAULT_LOG_RESET, KindReadOnly, 0);
  add(kGlobal, SPT_FAULT_LOG_STATUS, SPT_FAULT_LOG_STATUS_RESET, KindReadOnly, 0);
  for (uint32_t t = 0; t < SPT_TENANT_COUNT; t++) {
    add(kGlobal, SPT_WEIGHT(t), SPT_WEIGHT_RESET, KindFloorOne, SPT_WEIGHT_MASK);
    add(kGlobal, SPT_CTX_QUOTA(t), SPT_CTX_QUOTA_RESET, KindReadWrite, SPT_CTX_QUOTA_MASK);
    add(kGlobal, SPT_BUDGET_CAP(t), SPT_BUDGET_CAP_RESET, KindReadWrite, SPT_BUDGET_CAP_MASK);
    add(kGlobal, SPT_CLIP(t), SPT_CLIP_RESET, KindFloorOne, SPT_CLIP_MASK);
    add(kGlobal, SPT_RTS_THR(t), SPT_RTS_THR_RESET, KindReadWrite, SPT_RTS_THR_MASK);
  }
  for (int t = 0; t < (int)SPT_TENANT_COUNT; t++) {
    add(t, SPT_DESC_ELEMS, SPT_DESC_ELEMS_RESET, KindReadWrite, SPT_DESC_ELEMS_MASK);
    add(t, SPT_DESC_GROUP, SPT_DESC_GROUP_RESET, KindReadWrite, SPT_DESC_GROUP_MASK);
    add(t, SPT_DESC_LAYERS, SPT_DESC_LAYERS_RESET, KindReadWrite, SPT_DESC_LAYERS_MASK);
    add(t, SPT_DESC_QAM, SPT_DESC_QAM_RESET, KindReadWrite, SPT_DESC_QAM_MASK);
    add(t, SPT_DESC_NVAR, SPT_DESC_NVAR_RESET, KindReadWrite, SPT_DESC_NVAR_MASK);
    add(t, SPT_DESC_LIST, SPT_DESC_LIST_RESET, KindReadWrite, SPT_DESC_LIST_MASK);
    add(t, SPT_DESC_SPARSE, SPT_DESC_SPARSE_RESET, KindReadWrite, SPT_DESC_SPARSE_MASK);
    add(t, SPT_DESC_BUDGET, SPT_DESC_BUDGET_RESET, KindReadWrite, SPT_DESC_BUDGET_MASK);
    add(t, SPT_SUBMIT, 0, KindNoAccess, 0);
    add(t, SPT_NEXT_TAG, SPT_NEXT_TAG_RESET, KindReadOnly, 0);
    add(t, SPT_QUEUE, SPT_QUEUE_RESET, KindReadOnly, 0);
    add(t, SPT_DONE_COUNT, SPT_DONE_COUNT_RESET, KindReadOnly, 0);
    add(t, SPT_LAST_DONE, SPT_LAST_DONE_RESET, KindReadOnly, 0);
    add(t, SPT_LAST_FAULT, SPT_LAST_FAULT_RESET, KindReadOnly, 0);
    add(t, SPT_CTX_HELD, SPT_CTX_HELD_RESET, KindReadOnly, 0);
    add(t, SPT_DESC_FLAGS, SPT_DESC_FLAGS_RESET, KindReadWrite, SPT_DESC_FLAGS_MASK);
    add(t, SPT_IRQ_STATUS, SPT_IRQ_STATUS_RESET, KindReadOnly, 0);
    add(t, SPT_IRQ_ENABLE, SPT_IRQ_ENABLE_RESET, KindReadWrite,
        SPT_IRQ_DONE_MASK | SPT_IRQ_FAULT_MASK);
    add(t, SPT_ELEMS_IN, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_ELEMS_OUT, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_NODES, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_EXHAUSTED, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_FAULTS, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_DROPPED, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_REFUSED, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_APRI_IN, SPT_COUNTER_RESET, KindCounter, 0);
    add(t, SPT_APRI_DROPPED, SPT_COUNTER_RESET, KindCounter, 0);
  }
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

}  // namespace

extern "C" int spt_regs_count() {
  build_table();
  return table_size;
}

extern "C" void spt_regs_entry(int index, int* address, int* reset_value, int* kind, int* mask) {
  build_table();
  const Entry& entry = table[index];
  uint32_t base = entry.page == kGlobal ? SPT_GLOBAL_BASE : SPT_TENANT_BASE((uint32_t)entry.page);
  *address = (int)(base + entry.offset);
  *reset_value = (int)entry.reset;
  *kind = entry.kind;
  *mask = (int)entry.mask;
}

extern "C" int spt_regs_tenant_address(int tenant, int offset) {
  return (int)(SPT_TENANT_BASE((uint32_t)tenant) + (uint32_t)offset);
}

extern "C" int spt_regs_counter_offset(int index) {
  static const uint32_t offsets[] = {SPT_ELEMS_IN, SPT_ELEMS_OUT, SPT_NODES,   SPT_EXHAUSTED,
                                     SPT_FAULTS,   SPT_DROPPED,   SPT_REFUSED, SPT_APRI_IN,
                                     SPT_APRI_DROPPED};
  return (int)offsets[index];
}

extern "C" int spt_regs_offset(int which) {
  switch (which) {
    case 0: return (int)SPT_FAULT_LOG;
    case 1: return (int)SPT_FAULT_LOG_STATUS;
    case 2: return (int)SPT_LAST_DONE;
    case 3: return (int)SPT_LAST_FAULT;
    case 4: return (int)SPT_QUEUE;
    case 5: return (int)SPT_NEXT_TAG;
    case 6: return (int)SPT_SUBMIT;
    case 7: return (int)SPT_IRQ_STATUS;
    case 8: return (int)SPT_DONE_COUNT;
    case 9: return (int)SPT_BUILD;
    case 10: return (int)SPT_TENANT_RST;
    case 12: return (int)SPT_CTX_HELD;
    case 13: return (int)SPT_DESC_FLAGS;
    default: return (int)SPT_TENANT_EN;
  }
}

extern "C" int spt_regs_fault_code(int index) {
  static const uint32_t codes[] = {
      SPT_FAULT_NONE,       SPT_FAULT_ELEMS,     SPT_FAULT_LAYERS,  SPT_FAULT_GROUP,
      SPT_FAULT_NVAR,       SPT_FAULT_LIST,      SPT_FAULT_SPARSE,  SPT_FAULT_BUDGET,
      SPT_FAULT_EARLY_LAST, SPT_FAULT_LATE_LAST, SPT_FAULT_OVERRUN, SPT_FAULT_CUT,
      SPT_FAULT_FORMAT};
  return (int)codes[index];
}

extern "C" int spt_regs_field(int which, int value) {
  uint32_t word = (uint32_t)value;
  switch (which) {
    case 0: return (int)field(word, SPT_FAULT_LOG_VALID_MASK, SPT_FAULT_LOG_VALID_SHIFT);
    case 1: return (int)field(word, SPT_FAULT_LOG_CODE_MASK, SPT_FAULT_LOG_CODE_SHIFT);
    case 2: return (int)field(word, SPT_FAULT_LOG_TENANT_MASK, SPT_FAULT_LOG_TENANT_SHIFT);
    case 3: return (int)field(word, SPT_FAULT_LOG_TAG_MASK, SPT_FAULT_LOG_TAG_SHIFT);
    case 4: return (int)field(word, SPT_FAULT_LOG_STATUS_COUNT_MASK, SPT_FAULT_LOG_STATUS_COUNT_SHIFT);
    case 5: return (int)field(word, SPT_FAULT_LOG_STATUS_LOST_MASK, SPT_FAULT_LOG_STATUS_LOST_SHIFT);
    case 6: return (int)field(word, SPT_LAST_DONE_VALID_MASK, SPT_LAST_DONE_VALID_SHIFT);
    case 7: return (int)field(word, SPT_LAST_DONE_FAULT_MASK, SPT_LAST_DONE_FAULT_SHIFT);
    case 8: return (int)field(word, SPT_LAST_DONE_TAG_MASK, SPT_LAST_DONE_TAG_SHIFT);
    case 9: return (int)field(word, SPT_LAST_FAULT_VALID_MASK, SPT_LAST_FAULT_VALID_SHIFT);
    case 10: return (int)field(word, SPT_LAST_FAULT_CODE_MASK, SPT_LAST_FAULT_CODE_SHIFT);
    case 11: return (int)field(word, SPT_LAST_FAULT_TAG_MASK, SPT_LAST_FAULT_TAG_SHIFT);
    case 12: return (int)field(word, SPT_QUEUE_COUNT_MASK, SPT_QUEUE_COUNT_SHIFT);
    case 13: return (int)field(word, SPT_QUEUE_FULL_MASK, SPT_QUEUE_FULL_SHIFT);
    case 14: return (int)field(word, SPT_BUILD_ENGINES_MASK, SPT_BUILD_ENGINES_SHIFT);
    case 15: return (int)field(word, SPT_BUILD_CONTEXTS_MASK, SPT_BUILD_CONTEXTS_SHIFT);
    case 16: return (int)field(word, SPT_BUILD_REDUCED_MASK, SPT_BUILD_REDUCED_SHIFT);
    case 17: return (int)(word & SPT_IRQ_DONE_MASK ? 1 : 0);
    case 19: return (int)(word & SPT_CTX_HELD_MASK);
    case 20: return (int)field(word, SPT_DESC_FLAGS_APRI_MASK, SPT_DESC_FLAGS_APRI_SHIFT);
    default: return (int)(word & SPT_IRQ_FAULT_MASK ? 1 : 0);
  }
}
