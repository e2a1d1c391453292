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
#define PBD_APSK_RATIO_MIN                       0x00002000u
#define PBD_APSK_RATIO_MAX                       0x00004000u
#define PBD_APSK_LABELS_LO(rate)                 (0x0280u + 8u * (rate))
#define PBD_APSK_LABELS_HI(rate)                 (0x0284u + 8u * (rate))

/* Statistics, indexed by report status code */
#define PBD_REPORT_COUNT(status)                 (0x0300u + 4u * (status))
#define PBD_REPORT_STATUSES                      9u
#define PBD_REPORTS_DISCARDED                    0x0340u
#define PBD_DROPPED_SAMPLES                      0x0344u
#define PBD_MAX_LATENCY                          0x0348u
#define PBD_PAGES_IN_USE                         0x034Cu

/* Debug window */
#define PBD_DEBUG_BASE                           0x0800u
#define PBD_DEBUG_END                            0x0FFFu
#define PBD_IRQ_DEBUG_STOPPED_MASK               0x00000010u

/* Debug run control, command bits act once per write and read as zero */
#define PBD_DBG_CTRL                             0x0800u
#define PBD_DBG_CTRL_STOP_MASK                   0x00000001u
#define PBD_DBG_CTRL_CONTINUE_MASK               0x00000002u
#define PBD_DBG_CTRL_STEP_MASK                   0x00000004u
#define PBD_DBG_CTRL_EXT_STOP_ENABLE_MASK        0x00000100u
#define PBD_DBG_CTRL_STEP_GATE_SHIFT             16
#define PBD_DBG_CTRL_STEP_GATE_MASK              0x003F0000u

#define PBD_DBG_STATUS                           0x0804u
#define PBD_DBG_STATUS_STOPPED_MASK              0x00000001u
#define PBD_DBG_STATUS_STOP_PENDING_MASK         0x00000002u
#define PBD_DBG_STATUS_CAUSE_MONITOR_SHIFT       8
#define PBD_DBG_STATUS_CAUSE_MONITOR_MASK        0x00000F00u
#define PBD_DBG_STATUS_CAUSE_COMMAND_MASK        0x00001000u
#define PBD_DBG_STATUS_CAUSE_EXTERNAL_MASK       0x00002000u
#define PBD_DBG_STATUS_CAUSE_STEP_MASK           0x00004000u

#define PBD_DBG_EVENT_OUT                        0x0808u
#define PBD_DBG_EVENT_OUT_MONITOR_MASK           0x0000000Fu
#define PBD_DBG_EVENT_OUT_COMMAND_MASK           0x00000010u
#define PBD_DBG_EVENT_OUT_EXTERNAL_MASK          0x00000020u
#define PBD_DBG_EVENT_OUT_STEP_MASK              0x00000040u
#define PBD_DBG_STEP_COUNT                       0x080Cu
#define PBD_DBG_PASS_COUNT                       0x0810u

/* Stop gates, bit b of word n is gate 32n+b, two granularity bits per gate */
#define PBD_DBG_GATES                            33u
#define PBD_DBG_GATE_STOPPED(word)               (0x0820u + 4u * (word))
#define PBD_DBG_GRANULARITY(word)                (0x0830u + 4u * (word))
#define PBD_DBG_GRANULARITY_SHIFT(gate)          (2u * ((gate) % 16u))
#define PBD_DBG_GRANULARITY_ELEMENT              0u
#define PBD_DBG_GRANULARITY_BURST                1u
#define PBD_DBG_GRANULARITY_TRANSACTION          2u

/* Gate numbers */
#define PBD_DBG_GATE_SAMPLE_IN                   0u
#define PBD_DBG_GATE_DESC_READ                   1u
#define PBD_DBG_GATE_REPORT_WRITE                2u
#define PBD_DBG_GATE_PAYLOAD_OUT                 3u
#define PBD_DBG_GATE_RATE                        4u
#define PBD_DBG_GATE_POOL_SAMPLE                 5u
#define PBD_DBG_GATE_WINDOW                      6u
#define PBD_DBG_GATE_FILL                        7u
#define PBD_DBG_GATE_DETECT_READ                 8u
#define PBD_DBG_GATE_COARSE_READ                 9u
#define PBD_DBG_GATE_DATAPATH_READ               10u
#define PBD_DBG_GATE_DETECT_RELEASE              11u
#define PBD_DBG_GATE_DATAPATH_RELEASE            12u
#define PBD_DBG_GATE_DETECT_RESULT               13u
#define PBD_DBG_GATE_COARSE_INIT                 14u
#define PBD_DBG_GATE_COARSE_METRICS              15u
#define PBD_DBG_GATE_DATAPATH_SYMBOL             16u
#define PBD_DBG_GATE_TRACK_TIMING                17u
#define PBD_DBG_GATE_TRACK_SYMBOL                18u
#define PBD_DBG_GATE_DEMAP_LLR                   19u
#define PBD_DBG_GATE_DEMAP_ESN0                  20u
#define PBD_DBG_GATE_LLR_REQUEST                 21u
#define PBD_DBG_GATE_DECODE_JOB                  22u
#define PBD_DBG_GATE_ENGINE_JOB(engine)          (23u + (engine))
#define PBD_DBG_GATE_HARD(engine)                (25u + (engine))
#define PBD_DBG_GATE_RESULT(engine)              (27u + (engine))
#define PBD_DBG_GATE_OUTCOME(source)             (29u + (source))

/* Monitors 0 to 3 */
#define PBD_MONITORS                             4u
#define PBD_MON_CTRL(monitor)                    (0x0900u + 32u * (monitor))
#define PBD_MON_CTRL_ENABLE_MASK                 0x00000001u
#define PBD_MON_CTRL_SOURCE_SHIFT                4
#define PBD_MON_CTRL_SOURCE_MASK                 0x00000070u
#define PBD_MON_CTRL_METRIC_MODE_SHIFT           8
#define PBD_MON_CTRL_METRIC_MODE_MASK            0x00000300u
#define PBD_MON_CTRL_STOP_MASK                   0x00001000u
#define PBD_MON_MATCH(monitor)                   (0x0904u + 32u * (monitor))
#define PBD_MON_MATCH_CARRIER_SHIFT              0
#define PBD_MON_MATCH_CARRIER_MASK_SHIFT         4
#define PBD_MON_MATCH_STATUS_SHIFT               8
#define PBD_MON_MATCH_STATUS_MASK_SHIFT          12
#define PBD_MON_TAG(monitor)                     (0x0908u + 32u * (monitor))
#define PBD_MON_TAG_TAG_SHIFT                    0
#define PBD_MON_TAG_TAG_MASK_SHIFT               16
#define PBD_MON_THRESHOLD(monitor)               (0x090Cu + 32u * (monitor))
#define PBD_MON_HITS(monitor)                    (0x0910u + 32u * (monitor))
#define PBD_MON_METRIC_IGNORE                    0u
#define PBD_MON_METRIC_AT_LEAST                  1u
#define PBD_MON_METRIC_BELOW                     2u
#define PBD_MON_SOURCE_DETECT                    0u
#define PBD_MON_SOURCE_COARSE                    1u
#define PBD_MON_SOURCE_ESN0                      2u
#define PBD_MON_SOURCE_DECODE_JOB                3u
#define PBD_MON_SOURCE_RESULT                    4u
#define PBD_MON_SOURCE_REPORT                    5u
#define PBD_MON_SOURCE_PAYLOAD                   6u

/* State readout, 256 bits of the selected object in eight words */
#define PBD_DBG_READ_SELECT                      0x0A00u
#define PBD_DBG_READ_SELECT_OBJECT_SHIFT         0
#define PBD_DBG_READ_SELECT_OBJECT_MASK          0x00000007u
#define PBD_DBG_READ_SELECT_INDEX_SHIFT          8
#define PBD_DBG_READ_SELECT_INDEX_MASK           0x00001F00u
#define PBD_DBG_READ_DATA(word)                  (0x0A20u + 4u * (word))
#define PBD_DBG_READ_DATA_WORDS                  8u
#define PBD_DBG_OBJECT_CONTEXT                   0u
#define PBD_DBG_OBJECT_CARRIER                   1u
#define PBD_DBG_OBJECT_POOL                      2u
#define PBD_DBG_OBJECT_BUFFERS                   3u
#define PBD_DBG_OBJECT_QUEUE                     4u
#define PBD_DBG_OBJECT_UNITS                     5u
#define PBD_DBG_OBJECT_ENGINE                    6u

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
