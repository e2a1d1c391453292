/* Petropolis-BDM register map */

#ifndef PBD_REGS_H
#define PBD_REGS_H

/* Identification */
#define PBD_ID                                   0x0000u
#define PBD_ID_VALUE                             0x5042444Du
#define PBD_VERSION                              0x0004u
#define PBD_VERSION_VALUE                        0x00010000u

/* Control and status */
#define PBD_CTRL                                 0x0008u
#define PBD_CTRL_ENABLE_SHIFT                    0
#define PBD_CTRL_ENABLE_MASK                     0x00000001u
#define PBD_CTRL_EARLY_STOP_DISABLE_SHIFT        1
#define PBD_CTRL_EARLY_STOP_DISABLE_MASK         0x00000002u

#define PBD_STATUS                               0x000Cu
#define PBD_STATUS_IDLE_SHIFT                    0
#define PBD_STATUS_IDLE_MASK                     0x00000001u
#define PBD_STATUS_DESC_READ_ERROR_SHIFT         1
#define PBD_STATUS_DESC_READ_ERROR_MASK          0x00000002u
#define PBD_STATUS_REPORT_WRITE_ERROR_SHIFT      2
#define PBD_STATUS_REPORT_WRITE_ERROR_MASK       0x00000004u
#define PBD_STATUS_FRAME_MISMATCH_SHIFT          3
#define PBD_STATUS_FRAME_MISMATCH_MASK           0x00000008u
#define PBD_STATUS_UNIT_IDLE_SHIFT               16
#define PBD_STATUS_UNIT_IDLE_MASK                0x1FFF0000u

/* Interrupts, status bits are write one to clear */
#define PBD_IRQ_STATUS                           0x0010u
#define PBD_IRQ_ENABLE                           0x0014u
#define PBD_IRQ_REPORT_WRITTEN_MASK              0x00000001u
#define PBD_IRQ_DESC_READ_ERROR_MASK             0x00000002u
#define PBD_IRQ_REPORT_WRITE_ERROR_MASK          0x00000004u
#define PBD_IRQ_FRAME_MISMATCH_MASK              0x00000008u

/* Frame timing */
#define PBD_FRAME_PERIOD                         0x0018u
#define PBD_FRAME_PERIOD_MASK                    0xFFFFFF80u
#define PBD_FRAME_REF_LO                         0x0020u
#define PBD_FRAME_REF_HI                         0x0024u

/* Descriptor ring */
#define PBD_DESC_BASE_LO                         0x0030u
#define PBD_DESC_BASE_HI                         0x0034u
#define PBD_DESC_SIZE_LOG2                       0x0038u
#define PBD_DESC_PRODUCER                        0x003Cu
#define PBD_DESC_CONSUMER                        0x0040u

/* Report ring */
#define PBD_REPORT_BASE_LO                       0x0050u
#define PBD_REPORT_BASE_HI                       0x0054u
#define PBD_REPORT_SIZE_LOG2                     0x0058u
#define PBD_REPORT_PRODUCER                      0x005Cu
#define PBD_REPORT_CONSUMER                      0x0060u

#define PBD_RING_BASE_LO_MASK                    0xFFFFFFE0u
#define PBD_RING_SIZE_LOG2_MASK                  0x0000001Fu
#define PBD_RING_SIZE_LOG2_MAX                   16u
#define PBD_RING_SLOT_BYTES                      32u

/* Processing settings */
#define PBD_SETUP_MARGIN                         0x0070u
#define PBD_DETECT                               0x0074u
#define PBD_DETECT_THRESHOLD_SHIFT               0
#define PBD_DETECT_THRESHOLD_MASK                0x0000FFFFu
#define PBD_DETECT_NOISE_SHIFT_SHIFT             16
#define PBD_DETECT_NOISE_SHIFT_MASK              0x000F0000u
#define PBD_ITERATION_LIMIT                      0x0078u
#define PBD_ITERATION_LIMIT_MASK                 0x0000000Fu
#define PBD_ITERATION_LIMIT_MIN                  1u
#define PBD_ITERATION_LIMIT_MAX                  10u
#define PBD_LOOP_GAINS                           0x007Cu
#define PBD_LOOP_GAINS_GARDNER_SHIFT             0
#define PBD_LOOP_GAINS_GARDNER_MASK              0x000000FFu
#define PBD_LOOP_GAINS_DD_SHIFT                  8
#define PBD_LOOP_GAINS_DD_MASK                   0x0000FF00u

/* Unique word table, entry 0 to 7 */
#define PBD_UW_ENTRIES                           8u
#define PBD_UW_LENGTH(entry)                     (0x0080u + 4u * (entry))
#define PBD_UW_LENGTH_MASK                       0x000000FFu
#define PBD_UW_SYMBOLS(entry,                    word)     (0x0100u + 32u * (entry) + 4u * (word))
#define PBD_UW_SYMBOL_WORDS                      8u

/* Matched filter, tap 0 at the centre */
#define PBD_MF_TAPS                              9u
#define PBD_MF_TAP(tap)                          (0x00A0u + 4u * (tap))
#define PBD_MF_TAP_MASK                          0x0000FFFFu

/* 16APSK tables, rate index 0 to 15 */
#define PBD_APSK_TABLES                          16u
#define PBD_APSK_RATIO(rate)                     (0x0200u + 4u * (rate))
#define PBD_APSK_RATIO_MASK                      0x0000FFFFu
#define PBD_APSK_LABELS_LO(rate)                 (0x0280u + 8u * (rate))
#define PBD_APSK_LABELS_HI(rate)                 (0x0284u + 8u * (rate))

/* Statistics, indexed by report status code */
#define PBD_REPORT_COUNT(status)                 (0x0300u + 4u * (status))
#define PBD_REPORT_STATUSES                      9u
#define PBD_REPORTS_DISCARDED                    0x0340u
#define PBD_DROPPED_SAMPLES                      0x0344u
#define PBD_MAX_LATENCY                          0x0348u
#define PBD_PAGES_IN_USE                         0x034Cu

/* Debug window, reserved */
#define PBD_DEBUG_BASE                           0x0800u
#define PBD_DEBUG_END                            0x0FFFu

/* Report status codes */
#define PBD_REPORT_STATUS_CRC_PASS               0u
#define PBD_REPORT_STATUS_CRC_FAIL               1u
#define PBD_REPORT_STATUS_NO_DETECT              2u
#define PBD_REPORT_STATUS_OVER_CAPACITY          3u
#define PBD_REPORT_STATUS_OVERRUN                4u
#define PBD_REPORT_STATUS_INVALID                5u
#define PBD_REPORT_STATUS_LATE                   6u
#define PBD_REPORT_STATUS_OVERLAP                7u
#define PBD_REPORT_STATUS_RATE_ACK               8u

/* Report record, byte offsets in a 32-byte slot, little-endian */
#define PBD_REPORT_DESC_TYPE                     0u
#define PBD_REPORT_STATUS                        1u
#define PBD_REPORT_CARRIER                       2u
#define PBD_REPORT_ITERATIONS                    3u
#define PBD_REPORT_TAG                           4u
#define PBD_REPORT_SEQ_NUMBER                    6u
#define PBD_REPORT_DESC_INDEX                    8u
#define PBD_REPORT_ESN0_DB                       12u
#define PBD_REPORT_UW_METRIC                     14u
#define PBD_REPORT_FREQUENCY_OFFSET              16u
#define PBD_REPORT_TIMING_OFFSET                 20u
#define PBD_REPORT_LATENCY                       24u
#define PBD_REPORT_PAYLOAD_BYTES                 28u

#endif
