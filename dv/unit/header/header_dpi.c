#include <string.h>

#include "../../../sw/fly_regs.h"

struct entry {
  const char *name;
  unsigned value;
};

static const struct entry entries[] = {
  {"CTRL", FLY_CTRL},
  {"DEV", FLY_DEV},
  {"CAPACITY", FLY_CAPACITY},
  {"MAP0", FLY_MAP0},
  {"MAP1", FLY_MAP1},
  {"MAP2", FLY_MAP2},
  {"MAP3", FLY_MAP3},
  {"MAP4", FLY_MAP4},
  {"BANK_XOR", FLY_BANK_XOR},
  {"SCHED0", FLY_SCHED0},
  {"SCHED1", FLY_SCHED1},
  {"REF", FLY_REF},
  {"PWR", FLY_PWR},
  {"PWR_CTRL", FLY_PWR_CTRL},
  {"MR4_TABLE", FLY_MR4_TABLE},
  {"SEQ_CTRL", FLY_SEQ_CTRL},
  {"SEQ_START", FLY_SEQ_START},
  {"SEQ_ENTRY01", FLY_SEQ_ENTRY01},
  {"SEQ_ENTRY2U", FLY_SEQ_ENTRY2U},
  {"UC_ADDR", FLY_UC_ADDR},
  {"UC_DATA", FLY_UC_DATA},
  {"STATUS", FLY_STATUS},
  {"REF_STATUS", FLY_REF_STATUS},
  {"SEQ_RESULT", FLY_SEQ_RESULT},
  {"IRQ_STATUS", FLY_IRQ_STATUS},
  {"IRQ_ENABLE", FLY_IRQ_ENABLE},
  {"Q_STATUS", FLY_Q_STATUS},
  {"ID", FLY_ID},
  {"TBANK0", FLY_TBANK(0)},
  {"TBANK1", FLY_TBANK(1)},
  {"TBANK2", FLY_TBANK(2)},
  {"TBANK_WORDS", FLY_TBANK_WORDS},
  {"ID_VALUE", FLY_ID_VALUE},
  {"UC_DEPTH", FLY_UC_DEPTH},
  {"IRQ_FC_DONE", FLY_IRQ_FC_DONE},
  {"IRQ_FC_ABORT", FLY_IRQ_FC_ABORT},
  {"IRQ_SEQ_FAULT", FLY_IRQ_SEQ_FAULT},
  {"IRQ_OVERTEMP", FLY_IRQ_OVERTEMP},
  {"IRQ_REF_OVERDUE", FLY_IRQ_REF_OVERDUE},
  {"UC_MRW13", FLY_UC_CMD(9, 3, 3, 1, 5, 13, 0xc0)},
  {"UC_WAIT", FLY_UC_WAIT(0x123456)},
  {"UC_POLL", FLY_UC_POLL(2, 0x01, 0x01, 0x3a5)},
  {"UC_PHY", FLY_UC_PHY(1, 1, 0x155)},
  {"UC_WREG", FLY_UC_WREG(2, 0xabcdef)},
  {"UC_BR", FLY_UC_BR(7, 1, 0x2aa)},
  {"UC_DJNZ", FLY_UC_DJNZ(4, 0x001)},
  {"UC_END_ABORT", FLY_UC_END(1)},
};

unsigned fly_header_value(const char *name) {
  for (unsigned k = 0; k < sizeof(entries) / sizeof(entries[0]); k++) {
    if (strcmp(entries[k].name, name) == 0) {
      return entries[k].value;
    }
  }
  return 0xdeadbeefu;
}
