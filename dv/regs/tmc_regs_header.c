#include "tmc_regs.h"

/* the register header as the testbench sees it: offset, expected reset value, mask of
   bits whose reset value the header fixes */
struct header_entry {
  unsigned offset;
  unsigned reset;
  unsigned mask;
};

static const struct header_entry entries[] = {
  {TMC_ID, TMC_ID_VALUE, 0xFFFFFFFFu},
  {TMC_VERSION, TMC_VERSION_VALUE, 0xFFFFFFFFu},
  {TMC_CAPABILITY, TMC_CAPABILITY_VALUE, 0xFFFFFFFFu},
  {TMC_CTRL, 0, 0xFFFFFFFFu},
  {TMC_STATUS, TMC_STATUS_IDLE, TMC_STATUS_IDLE},
  {TMC_WDOG_LIMIT, 0, 0xFFFFFFFFu},
  {TMC_LANE_CTRL, 0, 0xFFFFFFFFu},
  {TMC_LANE_STATUS, 0, 0xFFFFFFFFu},
  {TMC_IRQ_STATUS, 0, 0xFFFFFFFFu},
  {TMC_ERR_STATUS, 0, 0xFFFFFFFFu},
  {TMC_CNT_ECC_CORR, 0, 0xFFFFFFFFu},
  {TMC_CNT_PARITY, 0, 0xFFFFFFFFu},
  {TMC_LOG_STATUS, 0, 0xFFFFFFFFu},
  {TMC_LOG_DATA, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(0) + TMC_Q_SQ_BASE_LO, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(1) + TMC_Q_SQ_BASE_HI, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(2) + TMC_Q_CQ_BASE_LO, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(3) + TMC_Q_CQ_BASE_HI, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(4) + TMC_Q_RING_SIZE, TMC_Q_RING_SIZE_SQ(1) | TMC_Q_RING_SIZE_CQ(1), 0xFFFFFFFFu},
  {TMC_Q_BASE(5) + TMC_Q_CTRL, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(6) + TMC_Q_STATUS, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(7) + TMC_Q_WEIGHT, 1, 0xFFFFFFFFu},
  {TMC_Q_BASE(8) + TMC_Q_SQ_TAIL, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(9) + TMC_Q_SQ_HEAD, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(10) + TMC_Q_CQ_HEAD, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(11) + TMC_Q_CQ_TAIL, TMC_Q_CQ_TAIL_PHASE, 0xFFFFFFFFu},
  {TMC_Q_BASE(12) + TMC_Q_IRQ_COUNT, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(13) + TMC_Q_IRQ_TIME, 0, 0xFFFFFFFFu},
  {TMC_Q_BASE(15) + TMC_Q_IRQ_STATUS, 0, 0xFFFFFFFFu},
};

int tmc_header_entries(void) {
  return (int)(sizeof(entries) / sizeof(entries[0]));
}

void tmc_header_entry(int index, int *offset, int *reset, int *mask) {
  *offset = (int)entries[index].offset;
  *reset = (int)entries[index].reset;
  *mask = (int)entries[index].mask;
}
