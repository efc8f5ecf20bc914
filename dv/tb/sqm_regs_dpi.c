/* Register header seen from the testbench */

#include "../../sw/sqm_regs.h"

/* The testbench build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* One register as the header describes it */
struct header_register {
  const char *name;
  unsigned address;
  unsigned access;
  unsigned reset;
  unsigned writable;
};

enum { GLOBAL_REGISTERS = 12, CLASS_REGISTERS = 9 };

static unsigned build_flows = 16384u;
static unsigned build_cells = 16384u;
static unsigned build_delay_classes = 4u;
static unsigned build_buckets = 4096u;

static void set(struct header_register *entry, const char *name, unsigned address,
                unsigned access, unsigned reset, unsigned writable) {
  entry->name = name;
  entry->address = address;
  entry->access = access;
  entry->reset = reset;
  entry->writable = writable;
}

static unsigned log2_of(unsigned value) {
  unsigned bits = 0;
  while ((1u << (bits + 1u)) <= value) bits++;
  return bits;
}

/* Set the build parameters that the reset values depend on */
void sqm_header_configure(int flows, int cells, int delay_classes, int buckets) {
  build_flows = (unsigned)flows;
  build_cells = (unsigned)cells;
  build_delay_classes = (unsigned)delay_classes;
  build_buckets = (unsigned)buckets;
}

int sqm_header_register_count(void) {
  return GLOBAL_REGISTERS + CLASS_REGISTERS * 2 * (int)build_delay_classes;
}

/* Describe one register, the global ones first and then each class in turn */
static struct header_register describe(int index) {
  struct header_register entry;
  unsigned class_id;
  const unsigned params = SQM_PARAMS_VALUE(log2_of(build_flows), log2_of(build_cells),
                                           build_delay_classes, log2_of(build_buckets));

  set(&entry, "", 0u, SQM_ACCESS_RO, 0u, 0u);
  switch (index) {
    case 0:
      set(&entry, "ID", SQM_ID_ADDR, SQM_ID_ACCESS, SQM_ID_VALUE, 0u);
      return entry;
    case 1:
      set(&entry, "CTRL", SQM_CTRL_ADDR, SQM_CTRL_ACCESS, SQM_CTRL_RESET, SQM_CTRL_ENABLE_MASK);
      return entry;
    case 2:
      set(&entry, "STATUS", SQM_STATUS_ADDR, SQM_STATUS_ACCESS, SQM_STATUS_RESET,
          SQM_STATUS_ERROR_MASK);
      return entry;
    case 3:
      set(&entry, "PARAMS", SQM_PARAMS_ADDR, SQM_PARAMS_ACCESS, params, 0u);
      return entry;
    case 4:
      set(&entry, "THRESHOLD", SQM_THRESHOLD_ADDR, SQM_THRESHOLD_ACCESS,
          SQM_THRESHOLD_RESET(build_cells), SQM_THRESHOLD_MASK);
      return entry;
    case 5:
      set(&entry, "TARGET_RATIO", SQM_TARGET_RATIO_ADDR, SQM_TARGET_RATIO_ACCESS,
          SQM_TARGET_RATIO_RESET, SQM_TARGET_RATIO_MASK);
      return entry;
    case 6:
      set(&entry, "CYCLE", SQM_CYCLE_ADDR, SQM_CYCLE_ACCESS, SQM_CYCLE_RESET, SQM_CYCLE_MASK);
      return entry;
    case 7:
      set(&entry, "OCCUPANCY", SQM_OCCUPANCY_ADDR, SQM_OCCUPANCY_ACCESS, SQM_OCCUPANCY_RESET, 0u);
      return entry;
    case 8:
      set(&entry, "HIGH_CELLS", SQM_HIGH_CELLS_ADDR, SQM_HIGH_CELLS_ACCESS, SQM_HIGH_CELLS_RESET,
          0u);
      return entry;
    case 9:
      set(&entry, "DISCARD_COUNT", SQM_DISCARD_COUNT_ADDR, SQM_DISCARD_COUNT_ACCESS,
          SQM_DISCARD_COUNT_RESET, 0u);
      return entry;
    case 10:
      set(&entry, "LOSS_WEIGHT", SQM_LOSS_WEIGHT_ADDR, SQM_LOSS_WEIGHT_ACCESS,
          SQM_LOSS_WEIGHT_RESET, 0u);
      return entry;
    case 11:
      set(&entry, "DISCARD_UNKNOWN", SQM_DISCARD_UNKNOWN_ADDR, SQM_COUNTER_ACCESS,
          SQM_COUNTER_RESET, 0u);
      return entry;
    default:
      break;
  }

  /* Per-class registers, class by class */
  if (index < GLOBAL_REGISTERS || index >= sqm_header_register_count()) return entry;
  class_id = (unsigned)(index - GLOBAL_REGISTERS) / CLASS_REGISTERS;
  switch ((index - GLOBAL_REGISTERS) % CLASS_REGISTERS) {
    case 0:
      set(&entry, "METER", SQM_METER_ADDR(class_id), SQM_METER_ACCESS, SQM_METER_RESET, 0u);
      break;
    case 1:
      set(&entry, "DEFICIT", SQM_DEFICIT_ADDR(class_id), SQM_DEFICIT_ACCESS, SQM_DEFICIT_RESET, 0u);
      break;
    case 2:
      set(&entry, "DELAY_BOUND", SQM_DELAY_BOUND_ADDR(class_id), SQM_DELAY_BOUND_ACCESS,
          SQM_DELAY_BOUND_RESET, SQM_DELAY_BOUND_MASK);
      break;
    case 3:
      set(&entry, "BUCKET_SHIFT", SQM_BUCKET_SHIFT_ADDR(class_id), SQM_BUCKET_SHIFT_ACCESS,
          SQM_BUCKET_SHIFT_RESET, SQM_BUCKET_SHIFT_MASK);
      break;
    case 4:
      set(&entry, "ADMITTED", SQM_ADMITTED_ADDR(class_id), SQM_COUNTER_ACCESS, SQM_COUNTER_RESET,
          0u);
      break;
    case 5:
      set(&entry, "TRANSMITTED", SQM_TRANSMITTED_ADDR(class_id), SQM_COUNTER_ACCESS,
          SQM_COUNTER_RESET, 0u);
      break;
    case 6:
      set(&entry, "PUSHED_OUT", SQM_PUSHED_OUT_ADDR(class_id), SQM_COUNTER_ACCESS,
          SQM_COUNTER_RESET, 0u);
      break;
    case 7:
      set(&entry, "DISCARD_DISABLED", SQM_DISCARD_DISABLED_ADDR(class_id), SQM_COUNTER_ACCESS,
          SQM_COUNTER_RESET, 0u);
      break;
    default:
      set(&entry, "DISCARD_LENGTH", SQM_DISCARD_LENGTH_ADDR(class_id), SQM_COUNTER_ACCESS,
          SQM_COUNTER_RESET, 0u);
      break;
  }
  return entry;
}

const char *sqm_header_name(int index) { return describe(index).name; }

int sqm_header_class(int index) {
  return (index < GLOBAL_REGISTERS) ? -1 : (index - GLOBAL_REGISTERS) / CLASS_REGISTERS;
}

unsigned sqm_header_address(int index) { return describe(index).address; }

int sqm_header_access(int index) { return (int)describe(index).access; }

unsigned sqm_header_reset(int index) { return describe(index).reset; }

unsigned sqm_header_writable(int index) { return describe(index).writable; }

/* Access type codes */
int sqm_header_access_ro(void) { return (int)SQM_ACCESS_RO; }
int sqm_header_access_rw(void) { return (int)SQM_ACCESS_RW; }
int sqm_header_access_ro_w1c(void) { return (int)SQM_ACCESS_RO_W1C; }

/* Control and status bits */
unsigned sqm_header_enable_mask(void) { return SQM_CTRL_ENABLE_MASK; }
unsigned sqm_header_init_done_mask(void) { return SQM_STATUS_INIT_DONE_MASK; }
unsigned sqm_header_error_mask(void) { return SQM_STATUS_ERROR_MASK; }

/* Flow table */
unsigned sqm_header_flow_address(int flow) { return SQM_FLOW_ADDR(flow); }

unsigned sqm_header_flow_reset(void) { return SQM_FLOW_RESET; }

unsigned sqm_header_flow_value(int enable, int class_id, unsigned weight) {
  return SQM_FLOW_VALUE(enable, class_id, weight);
}

int sqm_header_flow_enable(unsigned word) {
  return (int)((word & SQM_FLOW_ENABLE_MASK) >> SQM_FLOW_ENABLE_SHIFT);
}

int sqm_header_flow_class(unsigned word) {
  return (int)((word & SQM_FLOW_CLASS_MASK) >> SQM_FLOW_CLASS_SHIFT);
}

unsigned sqm_header_flow_weight(unsigned word) {
  return (word & SQM_FLOW_WEIGHT_MASK) >> SQM_FLOW_WEIGHT_SHIFT;
}

/* Discard reasons by index */
int sqm_header_reason(int index) {
  static const unsigned reasons[] = {SQM_REASON_PUSHOUT_FULL, SQM_REASON_PUSHOUT_THRESHOLD,
                                     SQM_REASON_UNKNOWN_FLOW, SQM_REASON_DISABLED_FLOW,
                                     SQM_REASON_BAD_LENGTH};
  return (index >= 0 && index < 5) ? (int)reasons[index] : -1;
}

#ifdef __cplusplus
}
#endif
