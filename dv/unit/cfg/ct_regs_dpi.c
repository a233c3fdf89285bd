#include <string.h>

#include "ct_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum access { ACC_RW, ACC_RO, ACC_W1C, ACC_WO, ACC_VOLATILE, ACC_COUNTER, ACC_CLASS_COUNTER };

struct reg {
  unsigned addr;
  unsigned reset;
  unsigned mask;
  unsigned access;
  unsigned port;
  unsigned index;
};

struct named {
  const char *name;
  unsigned value;
};

struct field {
  const char *entry;
  const char *name;
  unsigned offset;
  unsigned width;
};

struct reg_field {
  const char *name;
  unsigned offset;
  unsigned shift;
  unsigned mask;
};

#define MAX_REGS 1024
static struct reg regs[MAX_REGS];
static int reg_count = -1;

static void add(unsigned addr, unsigned reset, unsigned mask, unsigned access) {
  regs[reg_count].addr = addr;
  regs[reg_count].reset = reset;
  regs[reg_count].mask = mask;
  regs[reg_count].access = access;
  regs[reg_count].port = 0;
  regs[reg_count].index = 0;
  reg_count++;
}

static void build(void) {
  unsigned port, word, counter, prio_mask = 0, preempt_mask = 0;
  if (reg_count >= 0) return;
  reg_count = 0;

  add(CT_ID, CT_ID_VALUE, 0, ACC_RO);
  add(CT_STATUS, CT_STATUS_READY_MASK,
      CT_STATUS_READY_MASK | CT_STATUS_ARMED_MASK | CT_STATUS_SYNCING_MASK |
          CT_STATUS_TABLE_BUSY_MASK,
      ACC_RO);
  add(CT_IRQ_STATUS, 0, CT_IRQ_ALL_MASK, ACC_W1C);
  add(CT_IRQ_ENABLE, 0,
      CT_IRQ_COMMIT_DONE_MASK | CT_IRQ_COMMIT_ERROR_MASK | CT_IRQ_LATENT_ERROR_MASK |
          CT_IRQ_TABLE_DONE_MASK,
      ACC_RW);
  add(CT_TIME_LO, 0, 0xffffffffu, ACC_VOLATILE);
  add(CT_TIME_HI, 0, 0xffffffffu, ACC_VOLATILE);
  add(CT_FREE_CELLS, CT_FREE_CELLS_COUNT_MASK, CT_FREE_CELLS_COUNT_MASK, ACC_RO);
  add(CT_AGE_CTRL, CT_AGE_CTRL_RESET, CT_AGE_CTRL_ENABLE_MASK, ACC_RW);
  add(CT_AGE_PERIOD, CT_AGE_PERIOD_RESET, CT_AGE_PERIOD_US_MASK, ACC_RW);
  add(CT_COMMIT_TIME_LO, 0, 0xffffffffu, ACC_RW);
  add(CT_COMMIT_TIME_HI, 0, 0xffffffffu, ACC_RW);
  add(CT_COMMIT_CYCLE, 0, 0xffffffffu, ACC_RW);
  add(CT_COMMIT_CTRL, 0, CT_COMMIT_CTRL_ARM_MASK | CT_COMMIT_CTRL_CANCEL_MASK, ACC_WO);
  add(CT_COMMIT_STATUS, 0,
      CT_COMMIT_STATUS_ARMED_MASK | CT_COMMIT_STATUS_SYNCING_MASK | CT_COMMIT_STATUS_DONE_MASK |
          CT_COMMIT_STATUS_ERROR_MASK | CT_COMMIT_STATUS_LIST_REFUSED_MASK |
          CT_COMMIT_STATUS_ADV_REFUSED_MASK | CT_COMMIT_STATUS_PORTS_MASK,
      ACC_RO);
  add(CT_COMMIT_EFF_LO, 0, 0xffffffffu, ACC_RO);
  add(CT_COMMIT_EFF_HI, 0, 0xffffffffu, ACC_RO);
  add(CT_COMMIT_COUNT, 0, 0xffffffffu, ACC_RO);
  add(CT_TBL_CMD, 0, CT_TBL_CMD_TABLE_MASK | CT_TBL_CMD_OP_MASK | CT_TBL_CMD_VIEW_MASK, ACC_RW);
  add(CT_TBL_INDEX, 0, CT_TBL_INDEX_VALUE_MASK, ACC_RW);
  add(CT_TBL_STATUS, 0,
      CT_TBL_STATUS_BUSY_MASK | CT_TBL_STATUS_CODE_MASK | CT_TBL_STATUS_INDEX_MASK, ACC_RO);
  for (word = 0; word < CT_TBL_WORDS; word++) add(CT_TBL_DATA(word), 0, 0xffffffffu, ACC_RW);
  add(CT_MAX_FRAME_LEN, CT_MAX_FRAME_LEN_RESET, CT_MAX_FRAME_LEN_BYTES_MASK, ACC_RW);
  add(CT_MAX_FRAME_LEN_OPER, CT_MAX_FRAME_LEN_RESET, CT_MAX_FRAME_LEN_BYTES_MASK, ACC_RO);

  for (word = 0; word < 8; word++) {
    prio_mask |= CT_PORT_PRIO_MAP_MASK(word);
    preempt_mask |= CT_PORT_PREEMPT_CLASS_MASK(word);
  }
  for (port = 0; port < CT_NUM_PORTS; port++) {
    unsigned view;
    for (view = 0; view < 2; view++) {
      unsigned base = CT_PORT_BASE(port) + view * CT_PORT_OPER;
      unsigned access = view ? ACC_RO : ACC_RW;
      add(base + CT_PORT_VLAN, CT_PORT_VLAN_RESET,
          CT_PORT_VLAN_PVID_MASK | CT_PORT_VLAN_PCP_MASK | CT_PORT_VLAN_FILTER_MASK |
              CT_PORT_VLAN_LEARN_MASK,
          access);
      add(base + CT_PORT_SPEED, CT_PORT_SPEED_RESET(port), CT_PORT_SPEED_VALUE_MASK, access);
      add(base + CT_PORT_PRIO_MAP, CT_PORT_PRIO_MAP_RESET, prio_mask, access);
      add(base + CT_PORT_PREEMPT, CT_PORT_PREEMPT_RESET, preempt_mask, access);
      add(base + CT_PORT_QUEUE_LIMIT, CT_PORT_QUEUE_LIMIT_RESET, CT_PORT_QUEUE_LIMIT_CELLS_MASK,
          access);
      add(base + CT_PORT_LIMIT, CT_PORT_LIMIT_RESET, CT_PORT_LIMIT_CELLS_MASK, access);
      add(base + CT_PORT_GCL_LEN, CT_PORT_GCL_LEN_RESET, CT_PORT_GCL_LEN_ENTRIES_MASK, access);
      add(base + CT_PORT_CYCLE_TIME, CT_PORT_CYCLE_TIME_RESET, CT_PORT_CYCLE_TIME_NS_MASK,
          access);
      add(base + CT_PORT_CYCLE_EXT, CT_PORT_CYCLE_EXT_RESET, CT_PORT_CYCLE_EXT_NS_MASK, access);
      add(base + CT_PORT_HOLD_ADV, CT_PORT_HOLD_ADV_RESET, CT_PORT_HOLD_ADV_NS_MASK, access);
      add(base + CT_PORT_REL_ADV, CT_PORT_REL_ADV_RESET, CT_PORT_REL_ADV_NS_MASK, access);
      add(base + CT_PORT_CBS_CTRL, CT_PORT_CBS_CTRL_RESET,
          CT_PORT_CBS_CTRL_EN_MASK(0) | CT_PORT_CBS_CTRL_CLASS_MASK(0) |
              CT_PORT_CBS_CTRL_EN_MASK(1) | CT_PORT_CBS_CTRL_CLASS_MASK(1),
          access);
      for (word = 0; word < 8; word++)
        add(base + CT_PORT_MAX_SDU(word), CT_PORT_MAX_SDU_RESET, CT_PORT_MAX_SDU_BYTES_MASK,
            access);
      for (word = 0; word < CT_NUM_SHAPERS; word++) {
        add(base + CT_PORT_CBS_IDLE(word), CT_PORT_CBS_IDLE_RESET, CT_PORT_CBS_IDLE_SLOPE_MASK,
            access);
        add(base + CT_PORT_CBS_SEND(word), CT_PORT_CBS_SEND_RESET, CT_PORT_CBS_SEND_SLOPE_MASK,
            access);
        add(base + CT_PORT_CBS_HI(word), CT_PORT_CBS_HI_RESET, CT_PORT_CBS_HI_BITS_MASK, access);
        add(base + CT_PORT_CBS_LO(word), CT_PORT_CBS_LO_RESET, CT_PORT_CBS_LO_BITS_MASK, access);
      }
    }
    for (counter = 0; counter < CT_CNT_NUM; counter++) {
      add(CT_CNT_ADDR(port, counter), 0, 0xffffffffu, ACC_COUNTER);
      regs[reg_count - 1].port = port;
      regs[reg_count - 1].index = counter;
    }
    for (counter = 0; counter < CT_CLASS_CNT_NUM; counter++) {
      add(CT_CLASS_CNT_ADDR(port, counter), 0, 0xffffffffu, ACC_CLASS_COUNTER);
      regs[reg_count - 1].port = port;
      regs[reg_count - 1].index = counter;
    }
  }
}

int hdr_reg_count(void) {
  build();
  return reg_count;
}

void hdr_reg(int i, int *addr, int *reset, int *mask, int *access, int *port, int *index) {
  build();
  *addr = (int)regs[i].addr;
  *reset = (int)regs[i].reset;
  *mask = (int)regs[i].mask;
  *access = (int)regs[i].access;
  *port = (int)regs[i].port;
  *index = (int)regs[i].index;
}

/* enumerations, by group: table, op, status, counter, speed, method */
#define E(prefix, name) {#name, prefix##name}

static const struct named tables[] = {
    E(CT_TBL_, NONE), E(CT_TBL_, SID),       E(CT_TBL_, FDB),        E(CT_TBL_, VLAN),
    E(CT_TBL_, STREAM), E(CT_TBL_, GATE),    E(CT_TBL_, GATE_LIST),  E(CT_TBL_, METER),
    E(CT_TBL_, RCVY), E(CT_TBL_, GCL),       E(CT_TBL_, STREAM_CNT), E(CT_TBL_, RCVY_CNT)};
static const struct named ops[] = {E(CT_TOP_, READ),   E(CT_TOP_, WRITE),  E(CT_TOP_, INSERT),
                                   E(CT_TOP_, DELETE), E(CT_TOP_, LOOKUP), E(CT_TOP_, FLUSH)};
static const struct named codes[] = {E(CT_TST_, OK),        E(CT_TST_, NOT_FOUND),
                                     E(CT_TST_, FULL),      E(CT_TST_, BAD_INDEX),
                                     E(CT_TST_, LOCKED),    E(CT_TST_, BAD_OP)};
static const struct named counters[] = {
    E(CT_CNT_, RX_FRAMES),        E(CT_CNT_, RX_BYTES),        E(CT_CNT_, RX_PASSED),
    E(CT_CNT_, DROP_ABORTED),     E(CT_CNT_, DROP_MAC_ERROR),  E(CT_CNT_, DROP_LENGTH),
    E(CT_CNT_, DROP_NO_BUFFER),   E(CT_CNT_, DROP_VLAN_FILTER), E(CT_CNT_, DROP_NO_DEST),
    E(CT_CNT_, DROP_SDU),         E(CT_CNT_, DROP_GATE_CLOSED), E(CT_CNT_, DROP_METER_RED),
    E(CT_CNT_, DROP_SEQ_DISCARD), E(CT_CNT_, TX_ENQUEUED),     E(CT_CNT_, DROP_QUEUE_FULL),
    E(CT_CNT_, DROP_OVERRUN),     E(CT_CNT_, TX_EXPRESS),      E(CT_CNT_, TX_PREEMPT),
    E(CT_CNT_, TX_BYTES),         E(CT_CNT_, LEARN_FAIL),      E(CT_CNT_, RX_BYTES_HI),
    E(CT_CNT_, TX_BYTES_HI)};
static const struct named speeds[] = {E(CT_SPEED_, 10G), E(CT_SPEED_, 1G), E(CT_SPEED_, 100M),
                                      E(CT_SPEED_, 2G5)};
static const struct named methods[] = {E(CT_SID_METHOD_, IP), E(CT_SID_METHOD_, DEST),
                                       E(CT_SID_METHOD_, SOURCE)};

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

static const struct named *group_list(int group, int *size) {
  switch (group) {
    case 0: *size = COUNT(tables); return tables;
    case 1: *size = COUNT(ops); return ops;
    case 2: *size = COUNT(codes); return codes;
    case 3: *size = COUNT(counters); return counters;
    case 4: *size = COUNT(speeds); return speeds;
    default: *size = COUNT(methods); return methods;
  }
}

int hdr_enum_size(int group) {
  int size;
  group_list(group, &size);
  return size;
}

/* value of a name in a group, or -1 when the header lacks it */
int hdr_enum_value(int group, const char *name) {
  int size, i;
  const struct named *list = group_list(group, &size);
  for (i = 0; i < size; i++) {
    if (strcmp(list[i].name, name) == 0) return (int)list[i].value;
  }
  return -1;
}

/* table entry fields */
#define F(entry, prefix, name) {#entry, #name, prefix##name##_OFFSET, prefix##name##_WIDTH}

static const struct field fields[] = {
    F(SID, CT_SID_, DST_PORT),    F(SID, CT_SID_, SRC_PORT),   F(SID, CT_SID_, PROTOCOL),
    F(SID, CT_SID_, DSCP),        F(SID, CT_SID_, DST_IP),     F(SID, CT_SID_, SRC_IP),
    F(SID, CT_SID_, IPV6),        F(SID, CT_SID_, VID),        F(SID, CT_SID_, MAC),
    F(SID, CT_SID_, METHOD),      F(SID, CT_SID_, KEY),        F(SID, CT_SID_, STREAM),
    F(FDB, CT_FDB_, MAC),         F(FDB, CT_FDB_, VID),        F(FDB, CT_FDB_, PORTS),
    F(FDB, CT_FDB_, STATIC),      F(VLAN, CT_VLAN_, MEMBER),   F(VLAN, CT_VLAN_, UNTAGGED),
    F(STREAM, CT_STREAM_, MAX_SDU),      F(STREAM, CT_STREAM_, OVERSIZE_BLOCK),
    F(STREAM, CT_STREAM_, GATE_EN),      F(STREAM, CT_STREAM_, GATE),
    F(STREAM, CT_STREAM_, METER_EN),     F(STREAM, CT_STREAM_, METER),
    F(STREAM, CT_STREAM_, REWRITE_EN),   F(STREAM, CT_STREAM_, RW_DA),
    F(STREAM, CT_STREAM_, RW_VID),       F(STREAM, CT_STREAM_, RW_PCP),
    F(STREAM, CT_STREAM_, SEQ_GEN_EN),   F(STREAM, CT_STREAM_, SEQ_RCVY_EN),
    F(STREAM, CT_STREAM_, SPLIT_EN),     F(STREAM, CT_STREAM_, SPLIT_PORTS),
    F(STREAM, CT_STREAM_, RTAG_PORTS)};

int hdr_field_count(void) { return COUNT(fields); }

void hdr_field(int i, const char **entry, const char **name, int *offset, int *width) {
  *entry = fields[i].entry;
  *name = fields[i].name;
  *offset = (int)fields[i].offset;
  *width = (int)fields[i].width;
}

/* register fields that reach the configuration outputs */
#define R(reg, name) {#reg "." #name, CT_##reg, CT_##reg##_##name##_SHIFT, CT_##reg##_##name##_MASK}

#define IRQ(name) {"IRQ." #name, CT_IRQ_STATUS, CT_IRQ_##name##_SHIFT, CT_IRQ_##name##_MASK}

static const struct reg_field reg_fields[] = {
    R(PORT_VLAN, PVID),          R(PORT_VLAN, PCP),          R(PORT_VLAN, FILTER),
    R(PORT_VLAN, LEARN),         R(PORT_SPEED, VALUE),       R(PORT_QUEUE_LIMIT, CELLS),
    R(PORT_LIMIT, CELLS),        R(MAX_FRAME_LEN, BYTES),    R(AGE_CTRL, ENABLE),
    R(AGE_PERIOD, US),           R(TBL_CMD, TABLE),          R(TBL_CMD, OP),
    R(TBL_CMD, VIEW),            R(TBL_INDEX, VALUE),        R(TBL_STATUS, CODE),
    R(TBL_STATUS, INDEX),        R(TBL_STATUS, BUSY),        R(STATUS, READY),
    R(STATUS, ARMED),            R(STATUS, SYNCING),         R(STATUS, TABLE_BUSY),
    R(COMMIT_STATUS, ARMED),     R(COMMIT_STATUS, SYNCING),  R(COMMIT_STATUS, DONE),
    R(COMMIT_STATUS, ERROR),     IRQ(COMMIT_DONE),           IRQ(COMMIT_ERROR),
    IRQ(TABLE_DONE),             R(COMMIT_CTRL, ARM),        R(COMMIT_CTRL, CANCEL),
    R(TBL_CMD, START),           R(FREE_CELLS, COUNT),       R(COMMIT_STATUS, LIST_REFUSED),
    R(COMMIT_STATUS, ADV_REFUSED), R(COMMIT_STATUS, PORTS),  R(PORT_HOLD_ADV, NS),
    R(PORT_REL_ADV, NS)};

int hdr_reg_field_count(void) { return COUNT(reg_fields); }

void hdr_reg_field(int i, const char **name, int *offset, int *shift, int *mask) {
  *name = reg_fields[i].name;
  *offset = (int)reg_fields[i].offset;
  *shift = (int)reg_fields[i].shift;
  *mask = (int)reg_fields[i].mask;
}

/* addresses of whole registers */
#define A(name) {#name, CT_##name}

static const struct named addresses[] = {
    A(COMMIT_TIME_LO), A(COMMIT_TIME_HI), A(COMMIT_CYCLE), A(COMMIT_CTRL), A(PORT_PRIO_MAP),
    A(PORT_PREEMPT),   A(TBL_CMD)};

int hdr_addr(const char *name) {
  int i;
  for (i = 0; i < COUNT(addresses); i++) {
    if (strcmp(addresses[i].name, name) == 0) return (int)addresses[i].value;
  }
  return -1;
}

/* indexed fields and constants */
int hdr_prio_map_shift(int prio) { return (int)CT_PORT_PRIO_MAP_SHIFT((unsigned)prio); }
int hdr_preempt_shift(int tc) { return (int)CT_PORT_PREEMPT_CLASS_SHIFT((unsigned)tc); }
int hdr_port_base(int port) { return (int)CT_PORT_BASE((unsigned)port); }
int hdr_port_oper(void) { return (int)CT_PORT_OPER; }
int hdr_commit_lead(void) { return (int)CT_COMMIT_LEAD_NS; }
int hdr_adv_max(void) { return (int)CT_PORT_ADV_MAX_NS; }
int hdr_tbl_words(void) { return (int)CT_TBL_WORDS; }
int hdr_valid_bit(void) { return (int)CT_TBL_ENTRY_VALID_BIT; }
int hdr_num_ports(void) { return (int)CT_NUM_PORTS; }
int hdr_cnt_num(void) { return (int)CT_CNT_NUM; }
int hdr_view_oper(void) { return (int)CT_TBL_VIEW_OPER; }
int hdr_fdb_age_offset(void) { return (int)CT_FDB_AGE_OFFSET; }
int hdr_fdb_age_width(void) { return (int)CT_FDB_AGE_WIDTH; }

#ifdef __cplusplus
}
#endif
