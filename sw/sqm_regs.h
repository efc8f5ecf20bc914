/* Slushy-QM register map */

#ifndef SQM_REGS_H
#define SQM_REGS_H

/* Byte addresses on APB */
#define SQM_ID_ADDR                    0x00000u
#define SQM_CTRL_ADDR                  0x00004u
#define SQM_STATUS_ADDR                0x00008u
#define SQM_PARAMS_ADDR                0x0000Cu
#define SQM_THRESHOLD_ADDR             0x00010u
#define SQM_TARGET_RATIO_ADDR          0x00014u
#define SQM_CYCLE_ADDR                 0x00018u
#define SQM_OCCUPANCY_ADDR             0x0001Cu
#define SQM_HIGH_CELLS_ADDR            0x00020u
#define SQM_DISCARD_COUNT_ADDR         0x00024u
#define SQM_LOSS_WEIGHT_ADDR           0x00028u
#define SQM_METER_ADDR(c)              (0x00040u + 4u * (unsigned)(c))
#define SQM_DEFICIT_ADDR(c)            (0x00060u + 4u * (unsigned)(c))
#define SQM_DELAY_BOUND_ADDR(c)        (0x00080u + 8u * (unsigned)(c))
#define SQM_BUCKET_SHIFT_ADDR(c)       (0x00084u + 8u * (unsigned)(c))
#define SQM_ADMITTED_ADDR(c)           (0x00100u + 32u * (unsigned)(c))
#define SQM_TRANSMITTED_ADDR(c)        (0x00104u + 32u * (unsigned)(c))
#define SQM_PUSHED_OUT_ADDR(c)         (0x00108u + 32u * (unsigned)(c))
#define SQM_DISCARD_DISABLED_ADDR(c)   (0x0010Cu + 32u * (unsigned)(c))
#define SQM_DISCARD_LENGTH_ADDR(c)     (0x00110u + 32u * (unsigned)(c))
#define SQM_DISCARD_UNKNOWN_ADDR       0x00300u
#define SQM_FLOW_ADDR(f)               (0x10000u + 4u * (unsigned)(f))

/* Access types */
#define SQM_ACCESS_RO                  0u
#define SQM_ACCESS_RW                  1u
#define SQM_ACCESS_RO_W1C              2u

#define SQM_ID_ACCESS                  SQM_ACCESS_RO
#define SQM_CTRL_ACCESS                SQM_ACCESS_RW
#define SQM_STATUS_ACCESS              SQM_ACCESS_RO_W1C
#define SQM_PARAMS_ACCESS              SQM_ACCESS_RO
#define SQM_THRESHOLD_ACCESS           SQM_ACCESS_RW
#define SQM_TARGET_RATIO_ACCESS        SQM_ACCESS_RW
#define SQM_CYCLE_ACCESS               SQM_ACCESS_RW
#define SQM_OCCUPANCY_ACCESS           SQM_ACCESS_RO
#define SQM_HIGH_CELLS_ACCESS          SQM_ACCESS_RO
#define SQM_DISCARD_COUNT_ACCESS       SQM_ACCESS_RO
#define SQM_LOSS_WEIGHT_ACCESS         SQM_ACCESS_RO
#define SQM_METER_ACCESS               SQM_ACCESS_RO
#define SQM_DEFICIT_ACCESS             SQM_ACCESS_RO
#define SQM_DELAY_BOUND_ACCESS         SQM_ACCESS_RW
#define SQM_BUCKET_SHIFT_ACCESS        SQM_ACCESS_RW
#define SQM_COUNTER_ACCESS             SQM_ACCESS_RO
#define SQM_FLOW_ACCESS                SQM_ACCESS_RW

/* Reset values; NUM_CELLS sets the threshold reset */
#define SQM_ID_VALUE                   0x53514D01u
#define SQM_CTRL_RESET                 0x00000000u
#define SQM_STATUS_RESET               0x00000000u
#define SQM_THRESHOLD_RESET(num_cells) ((unsigned)(num_cells))
#define SQM_TARGET_RATIO_RESET         0x00000800u
#define SQM_CYCLE_RESET                0x00000000u
#define SQM_OCCUPANCY_RESET            0x00000000u
#define SQM_HIGH_CELLS_RESET           0x00000000u
#define SQM_DISCARD_COUNT_RESET        0x00000000u
#define SQM_LOSS_WEIGHT_RESET          0x00010000u
#define SQM_METER_RESET                0x00000000u
#define SQM_DEFICIT_RESET              0x00000000u
#define SQM_DELAY_BOUND_RESET          0x00000000u
#define SQM_BUCKET_SHIFT_RESET         0x00000014u
#define SQM_COUNTER_RESET              0x00000000u
#define SQM_FLOW_RESET                 0x00000000u

/* CTRL */
#define SQM_CTRL_ENABLE_SHIFT          0u
#define SQM_CTRL_ENABLE_MASK           0x00000001u

/* STATUS; ERROR is sticky and cleared by writing 1 */
#define SQM_STATUS_INIT_DONE_SHIFT     0u
#define SQM_STATUS_INIT_DONE_MASK      0x00000001u
#define SQM_STATUS_ERROR_SHIFT         1u
#define SQM_STATUS_ERROR_MASK          0x00000002u

/* PARAMS */
#define SQM_PARAMS_LOG2_FLOWS_SHIFT    0u
#define SQM_PARAMS_LOG2_FLOWS_MASK     0x0000001Fu
#define SQM_PARAMS_LOG2_CELLS_SHIFT    8u
#define SQM_PARAMS_LOG2_CELLS_MASK     0x00001F00u
#define SQM_PARAMS_DELAY_CLASSES_SHIFT 16u
#define SQM_PARAMS_DELAY_CLASSES_MASK  0x00070000u
#define SQM_PARAMS_LOG2_BUCKETS_SHIFT  24u
#define SQM_PARAMS_LOG2_BUCKETS_MASK   0x1F000000u

/* PARAMS of a build, which is also its reset value */
#define SQM_PARAMS_VALUE(log2_flows, log2_cells, delay_classes, log2_buckets)           \
  ((((unsigned)(log2_flows) << SQM_PARAMS_LOG2_FLOWS_SHIFT) & SQM_PARAMS_LOG2_FLOWS_MASK) | \
   (((unsigned)(log2_cells) << SQM_PARAMS_LOG2_CELLS_SHIFT) & SQM_PARAMS_LOG2_CELLS_MASK) | \
   (((unsigned)(delay_classes) << SQM_PARAMS_DELAY_CLASSES_SHIFT) &                      \
    SQM_PARAMS_DELAY_CLASSES_MASK) |                                                     \
   (((unsigned)(log2_buckets) << SQM_PARAMS_LOG2_BUCKETS_SHIFT) & SQM_PARAMS_LOG2_BUCKETS_MASK))

/* THRESHOLD, in cells */
#define SQM_THRESHOLD_SHIFT            0u
#define SQM_THRESHOLD_MASK             0x0000FFFFu

/* TARGET_RATIO, 8 fraction bits */
#define SQM_TARGET_RATIO_SHIFT         0u
#define SQM_TARGET_RATIO_MASK          0x0000FFFFu
#define SQM_TARGET_RATIO_FRAC_BITS     8u

/* CYCLE */
#define SQM_CYCLE_MASK                 0xFFFFFFFFu

/* DISCARD_COUNT (signed) and LOSS_WEIGHT, 16 fraction bits */
#define SQM_DISCARD_COUNT_FRAC_BITS    16u
#define SQM_LOSS_WEIGHT_FRAC_BITS      16u
#define SQM_LOSS_WEIGHT_MAX            0x7FFFFFFFu

/* METER and DEFICIT (sign-extended from 28 bits) */
#define SQM_METER_MASK                 0x00FFFFFFu
#define SQM_DEFICIT_BITS               28u

/* DELAY_BOUND, in cycles; 2^30 or more is refused */
#define SQM_DELAY_BOUND_SHIFT          0u
#define SQM_DELAY_BOUND_MASK           0x3FFFFFFFu

/* BUCKET_SHIFT; above 31 is refused */
#define SQM_BUCKET_SHIFT_SHIFT         0u
#define SQM_BUCKET_SHIFT_MASK          0x0000001Fu

/* FLOW entry */
#define SQM_FLOW_WEIGHT_SHIFT          0u
#define SQM_FLOW_WEIGHT_MASK           0x01FFFFFFu
#define SQM_FLOW_WEIGHT_FRAC_BITS      8u
#define SQM_FLOW_CLASS_SHIFT           25u
#define SQM_FLOW_CLASS_MASK            0x0E000000u
#define SQM_FLOW_ENABLE_SHIFT          31u
#define SQM_FLOW_ENABLE_MASK           0x80000000u

/* Flow entry from its fields */
#define SQM_FLOW_VALUE(enable, class_id, weight)                              \
  ((((unsigned)(enable) << SQM_FLOW_ENABLE_SHIFT) & SQM_FLOW_ENABLE_MASK) |   \
   (((unsigned)(class_id) << SQM_FLOW_CLASS_SHIFT) & SQM_FLOW_CLASS_MASK) |   \
   (((unsigned)(weight) << SQM_FLOW_WEIGHT_SHIFT) & SQM_FLOW_WEIGHT_MASK))

/* Discard reasons on the discard stream */
#define SQM_REASON_PUSHOUT_FULL        0u
#define SQM_REASON_PUSHOUT_THRESHOLD   1u
#define SQM_REASON_UNKNOWN_FLOW        2u
#define SQM_REASON_DISABLED_FLOW       3u
#define SQM_REASON_BAD_LENGTH          4u

#endif
