/* Registers and fields of include/esn_regs.h, for the register header test of both testbenches */
#include "esn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int esn_header_registers(void);
const char *esn_header_register(int index, unsigned int *offset, unsigned int *reset, int *access, int *sensor_only);
int esn_header_fields(void);
const char *esn_header_field(int index, unsigned int *offset, unsigned int *mask, int *sensor_only,
                             int *others_zero);
unsigned int esn_header_value(int which);

#ifdef __cplusplus
}
#endif

/* Access types of the register table in doc/interface.rst */
enum { ACCESS_RO, ACCESS_RW, ACCESS_W, ACCESS_W1C };

typedef struct {
  const char *name;
  unsigned int offset;
  unsigned int reset;
  int access;
  int sensor_only;
} header_register;

/* Every register the header names, with the header's reset value */
static const header_register registers[] = {
    {"ID", ESN_REG_ID, ESN_REG_ID_RESET, ACCESS_RO, 0},
    {"CTRL", ESN_REG_CTRL, ESN_REG_CTRL_RESET, ACCESS_W, 0},
    {"STATUS", ESN_REG_STATUS, ESN_REG_STATUS_RESET, ACCESS_RO, 0},
    {"IRQ_STATUS", ESN_REG_IRQ_STATUS, ESN_REG_IRQ_STATUS_RESET, ACCESS_W1C, 0},
    {"IRQ_ENABLE", ESN_REG_IRQ_ENABLE, ESN_REG_IRQ_ENABLE_RESET, ACCESS_RW, 0},
    {"CHAIN_BASE", ESN_REG_CHAIN_BASE, ESN_REG_CHAIN_BASE_RESET, ACCESS_RW, 0},
    {"ERR_CODE", ESN_REG_ERR_CODE, ESN_REG_ERR_CODE_RESET, ACCESS_RO, 0},
    {"ERR_ADDR", ESN_REG_ERR_ADDR, ESN_REG_ERR_ADDR_RESET, ACCESS_RO, 0},
    {"MALFORMED_ROWS", ESN_REG_MALFORMED_ROWS, ESN_REG_MALFORMED_ROWS_RESET, ACCESS_RO, 0},
    {"LAYERS_DONE", ESN_REG_LAYERS_DONE, ESN_REG_LAYERS_DONE_RESET, ACCESS_RO, 0},
    {"CYCLES_LO", ESN_REG_CYCLES_LO, ESN_REG_CYCLES_LO_RESET, ACCESS_RO, 0},
    {"CYCLES_HI", ESN_REG_CYCLES_HI, ESN_REG_CYCLES_HI_RESET, ACCESS_RO, 0},
    {"EVENTS_LO", ESN_REG_EVENTS_LO, ESN_REG_EVENTS_LO_RESET, ACCESS_RO, 0},
    {"EVENTS_HI", ESN_REG_EVENTS_HI, ESN_REG_EVENTS_HI_RESET, ACCESS_RO, 0},
    {"ADDS_LO", ESN_REG_ADDS_LO, ESN_REG_ADDS_LO_RESET, ACCESS_RO, 0},
    {"ADDS_HI", ESN_REG_ADDS_HI, ESN_REG_ADDS_HI_RESET, ACCESS_RO, 0},
    {"SPU_BUSY0", ESN_REG_SPU_BUSY(0), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY1", ESN_REG_SPU_BUSY(1), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY2", ESN_REG_SPU_BUSY(2), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY3", ESN_REG_SPU_BUSY(3), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY4", ESN_REG_SPU_BUSY(4), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY5", ESN_REG_SPU_BUSY(5), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY6", ESN_REG_SPU_BUSY(6), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"SPU_BUSY7", ESN_REG_SPU_BUSY(ESN_NUM_SPUS - 1u), ESN_REG_SPU_BUSY_RESET, ACCESS_RO, 0},
    {"BIN_CTRL", ESN_REG_BIN_CTRL, ESN_REG_BIN_CTRL_RESET, ACCESS_RW, 1},
    {"BIN_STATUS", ESN_REG_BIN_STATUS, ESN_REG_BIN_STATUS_RESET, ACCESS_RO, 1},
    {"BIN_WINDOW", ESN_REG_BIN_WINDOW, ESN_REG_BIN_WINDOW_RESET, ACCESS_RW, 1},
    {"BIN_IDLE", ESN_REG_BIN_IDLE, ESN_REG_BIN_IDLE_RESET, ACCESS_RW, 1},
    {"BIN_SHAPE", ESN_REG_BIN_SHAPE, ESN_REG_BIN_SHAPE_RESET, ACCESS_RW, 1},
    {"BIN_SET0_BASE", ESN_REG_BIN_SET0_BASE, ESN_REG_BIN_SET0_BASE_RESET, ACCESS_RW, 1},
    {"BIN_SET1_BASE", ESN_REG_BIN_SET1_BASE, ESN_REG_BIN_SET1_BASE_RESET, ACCESS_RW, 1},
    {"BIN_T_STRIDE", ESN_REG_BIN_T_STRIDE, ESN_REG_BIN_T_STRIDE_RESET, ACCESS_RW, 1},
    {"BIN_CHAIN0", ESN_REG_BIN_CHAIN0, ESN_REG_BIN_CHAIN0_RESET, ACCESS_RW, 1},
    {"BIN_CHAIN1", ESN_REG_BIN_CHAIN1, ESN_REG_BIN_CHAIN1_RESET, ACCESS_RW, 1},
    {"BIN_EVENTS", ESN_REG_BIN_EVENTS, ESN_REG_BIN_EVENTS_RESET, ACCESS_RO, 1},
    {"BIN_BACKWARD", ESN_REG_BIN_BACKWARD, ESN_REG_BIN_BACKWARD_RESET, ACCESS_RO, 1},
    {"BIN_RANGE", ESN_REG_BIN_RANGE, ESN_REG_BIN_RANGE_RESET, ACCESS_RO, 1},
    {"BIN_WINDOWS", ESN_REG_BIN_WINDOWS, ESN_REG_BIN_WINDOWS_RESET, ACCESS_RO, 1},
    {"BIN_STARTS", ESN_REG_BIN_STARTS, ESN_REG_BIN_STARTS_RESET, ACCESS_RO, 1},
    {"RES_INFO", ESN_REG_RES_INFO, ESN_REG_RES_INFO_RESET, ACCESS_RO, 1},
    {"RES_ERR_ADDR", ESN_REG_RES_ERR_ADDR, ESN_REG_RES_ERR_ADDR_RESET, ACCESS_RO, 1},
    {"RES_LAYERS_DONE", ESN_REG_RES_LAYERS_DONE, ESN_REG_RES_LAYERS_DONE_RESET, ACCESS_RO, 1},
    {"RES_MALFORMED_ROWS", ESN_REG_RES_MALFORMED_ROWS, ESN_REG_RES_MALFORMED_ROWS_RESET, ACCESS_RO, 1},
    {"RES_CYCLES_LO", ESN_REG_RES_CYCLES_LO, ESN_REG_RES_CYCLES_LO_RESET, ACCESS_RO, 1},
    {"RES_CYCLES_HI", ESN_REG_RES_CYCLES_HI, ESN_REG_RES_CYCLES_HI_RESET, ACCESS_RO, 1},
    {"RES_EVENTS_LO", ESN_REG_RES_EVENTS_LO, ESN_REG_RES_EVENTS_LO_RESET, ACCESS_RO, 1},
    {"RES_EVENTS_HI", ESN_REG_RES_EVENTS_HI, ESN_REG_RES_EVENTS_HI_RESET, ACCESS_RO, 1},
    {"RES_ADDS_LO", ESN_REG_RES_ADDS_LO, ESN_REG_RES_ADDS_LO_RESET, ACCESS_RO, 1},
    {"RES_ADDS_HI", ESN_REG_RES_ADDS_HI, ESN_REG_RES_ADDS_HI_RESET, ACCESS_RO, 1},
    {"RES_CHAINS", ESN_REG_RES_CHAINS, ESN_REG_RES_CHAINS_RESET, ACCESS_RO, 1},
    {"RES_ERROR", ESN_REG_RES_ERROR, ESN_REG_RES_ERROR_RESET, ACCESS_W, 1},
};

typedef struct {
  const char *name;
  unsigned int offset;
  unsigned int mask;
  int sensor_only;
  int others_zero;
} header_field;

/* Fields of the read-write registers, each checked by writing it alone. A register whose bits
   outside its fields read zero is also written with all ones; BIN_WINDOW is not, because a
   window of 2^31 or more is outside its range. */
#define FIELD(name, reg, shift, mask, sensor) {name, reg, (unsigned int)(mask) << (shift), sensor, (reg) != ESN_REG_BIN_WINDOW}
#define ADDRESS_MASK (~(ESN_ALIGN - 1u))

static const header_field fields[] = {
    FIELD("IRQ_ENABLE.DONE", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_DONE, 0),
    FIELD("IRQ_ENABLE.ERROR", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_ERROR, 0),
    FIELD("IRQ_ENABLE.ABORTED", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_ABORTED, 0),
    FIELD("IRQ_ENABLE.STREAM", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_STREAM, 0),
    FIELD("IRQ_ENABLE.CLASS", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_CLASS, 1),
    FIELD("IRQ_ENABLE.RESULT", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_RESULT, 1),
    FIELD("IRQ_ENABLE.OVERRUN", ESN_REG_IRQ_ENABLE, 0, ESN_IRQ_OVERRUN, 1),
    FIELD("CHAIN_BASE", ESN_REG_CHAIN_BASE, 0, ESN_CHAIN_BASE_MASK, 0),
    FIELD("BIN_WINDOW", ESN_REG_BIN_WINDOW, 0, ESN_BIN_WINDOW_MAX, 1),
    FIELD("BIN_IDLE", ESN_REG_BIN_IDLE, 0, 0xFFFFFFFFu, 1),
    FIELD("BIN_SHAPE.WIDTH", ESN_REG_BIN_SHAPE, ESN_BIN_SHAPE_WIDTH_SHIFT, ESN_BIN_SHAPE_WIDTH_MASK, 1),
    FIELD("BIN_SHAPE.HEIGHT", ESN_REG_BIN_SHAPE, ESN_BIN_SHAPE_HEIGHT_SHIFT, ESN_BIN_SHAPE_HEIGHT_MASK, 1),
    FIELD("BIN_SHAPE.TIMESTEPS", ESN_REG_BIN_SHAPE, ESN_BIN_SHAPE_TIMESTEPS_SHIFT, ESN_BIN_SHAPE_TIMESTEPS_MASK, 1),
    FIELD("BIN_SHAPE.CODE_WIDTH", ESN_REG_BIN_SHAPE, ESN_BIN_SHAPE_CODE_WIDTH_SHIFT, ESN_BIN_SHAPE_CODE_WIDTH_MASK,
          1),
    FIELD("BIN_SET0_BASE", ESN_REG_BIN_SET0_BASE, 0, ADDRESS_MASK, 1),
    FIELD("BIN_SET1_BASE", ESN_REG_BIN_SET1_BASE, 0, ADDRESS_MASK, 1),
    FIELD("BIN_T_STRIDE", ESN_REG_BIN_T_STRIDE, 0, ADDRESS_MASK, 1),
    FIELD("BIN_CHAIN0", ESN_REG_BIN_CHAIN0, 0, ADDRESS_MASK, 1),
    FIELD("BIN_CHAIN1", ESN_REG_BIN_CHAIN1, 0, ADDRESS_MASK, 1),
};

#define COUNT(table) ((int)(sizeof(table) / sizeof((table)[0])))

int esn_header_registers(void) { return COUNT(registers); }

const char *esn_header_register(int index, unsigned int *offset, unsigned int *reset, int *access, int *sensor_only) {
  if (index < 0 || index >= COUNT(registers)) return "";
  *offset = registers[index].offset;
  *reset = registers[index].reset;
  *access = registers[index].access;
  *sensor_only = registers[index].sensor_only;
  return registers[index].name;
}

int esn_header_fields(void) { return COUNT(fields); }

const char *esn_header_field(int index, unsigned int *offset, unsigned int *mask, int *sensor_only,
                             int *others_zero) {
  if (index < 0 || index >= COUNT(fields)) return "";
  *offset = fields[index].offset;
  *mask = fields[index].mask;
  *sensor_only = fields[index].sensor_only;
  *others_zero = fields[index].others_zero;
  return fields[index].name;
}

/* Single values that the test uses on their own */
unsigned int esn_header_value(int which) {
  switch (which) {
    case 0: return ESN_ID_RELEASE;
    case 1: return ESN_CTRL_START;
    case 2: return ESN_CTRL_ABORT;
    case 3: return ESN_STATUS_BUSY;
    case 4: return ESN_STATUS_FLUSHING;
    case 5: return ESN_IRQ_ABORTED;
    case 6: return ESN_ERR_ABORTED;
    case 7: return ESN_IRQ_MEM_BITS;
    case 8: return ESN_IRQ_SENSOR_BITS;
    case 9: return ESN_BIN_CTRL_ENABLE;
    case 10: return ESN_BIN_STATUS_SWEEPING;
    case 11: return ESN_IRQ_DONE;
    case 12: return ESN_ERR_NONE;
    default: return 0;
  }
}
