/* Suttungr-ROC register map, command codes and link frame codes */
#ifndef SGR_REGS_H
#define SGR_REGS_H

/* Registers are 16 bits at 5-bit addresses */
#define SGR_REG_ADDR_BITS 5u
#define SGR_REG_DATA_BITS 16u

/* Register addresses */
#define SGR_REG_CHIP_ID                 0x00u
#define SGR_REG_LATENCY                 0x01u
#define SGR_REG_CTRL                    0x02u
#define SGR_REG_SERVICE_RATIO           0x03u
#define SGR_REG_INJ_CONF                0x04u
#define SGR_REG_SELFTRIG                0x05u
#define SGR_REG_PIXCFG_CTRL             0x06u
#define SGR_REG_PIXCFG_DATA             0x07u
#define SGR_REG_STATUS                  0x08u
#define SGR_REG_CNT_TRIGGERS            0x10u
#define SGR_REG_CNT_DROPPED             0x11u
#define SGR_REG_CNT_LOST                0x12u
#define SGR_REG_CNT_INCOMPLETE          0x13u
#define SGR_REG_CNT_LOST_RECORDS        0x14u
#define SGR_REG_CNT_TRUNCATED           0x15u
#define SGR_REG_CNT_CMD_ERRORS          0x16u
#define SGR_REG_CNT_LOCK_LOSSES         0x17u
#define SGR_REG_CNT_TMR_CORRECTIONS     0x18u
#define SGR_REG_CNT_STROBE_ERRORS       0x19u
#define SGR_REG_CNT_LATENCY_REJECTS     0x1Au
#define SGR_REG_CNT_INTERNAL_ERRORS     0x1Bu
#define SGR_REG_CNT_REPLY_DROPS         0x1Cu

/* Reset values. LATENCY and CTRL depend on the build parameters */
#define SGR_CHIP_ID_VALUE               0x5347u
#define SGR_LATENCY_DEFAULT             400u
#define SGR_LATENCY_RESET(max_latency) \
  ((max_latency) < SGR_LATENCY_DEFAULT ? (max_latency) : SGR_LATENCY_DEFAULT)
#define SGR_CTRL_RESET(n_lanes)         ((unsigned)(n_lanes) - 1u)
#define SGR_SERVICE_RATIO_RESET         64u
#define SGR_INJ_CONF_RESET              0x0010u
#define SGR_SELFTRIG_RESET              0x0000u
#define SGR_PIXCFG_CTRL_RESET           0x0000u
#define SGR_STATUS_RESET                0x0000u
#define SGR_COUNTER_RESET               0x0000u

/* LATENCY */
#define SGR_LATENCY_MASK                0x01FFu
#define SGR_LATENCY_SHIFT               0u
#define SGR_LATENCY_MIN                 32u
#define SGR_LATENCY_MAX_LIMIT           511u

/* CTRL */
#define SGR_CTRL_ACTIVE_LANES_M1_MASK   0x0003u
#define SGR_CTRL_ACTIVE_LANES_M1_SHIFT  0u
#define SGR_CTRL_PRBS_MASK              0x0004u
#define SGR_CTRL_PRBS_SHIFT             2u
#define SGR_CTRL_AUTOTRIG_MASK          0x0008u
#define SGR_CTRL_AUTOTRIG_SHIFT         3u
#define SGR_CTRL_SELFTRIG_MASK          0x0010u
#define SGR_CTRL_SELFTRIG_SHIFT         4u
#define SGR_CTRL_FINE_MASK              0x0020u
#define SGR_CTRL_FINE_SHIFT             5u
#define SGR_CTRL_CLUSTER_MASK           0x0040u
#define SGR_CTRL_CLUSTER_SHIFT          6u

/* SERVICE_RATIO: 0 disables the periodic service frame, 1 to 3 act as 4 */
#define SGR_SERVICE_RATIO_MASK          0xFFFFu
#define SGR_SERVICE_RATIO_SHIFT         0u
#define SGR_SERVICE_RATIO_MIN           4u

/* INJ_CONF: delays below 4 act as 4, phases above 8 act as 8 */
#define SGR_INJ_CONF_DELAY_MASK         0x00FFu
#define SGR_INJ_CONF_DELAY_SHIFT        0u
#define SGR_INJ_CONF_PHASE_MASK         0xF000u
#define SGR_INJ_CONF_PHASE_SHIFT        12u
#define SGR_INJ_DELAY_MIN               4u
#define SGR_INJ_PHASE_MAX               8u

/* SELFTRIG: bit h set fires on hit-OR index h */
#define SGR_SELFTRIG_TABLE_MASK         0xFFFFu
#define SGR_SELFTRIG_TABLE_SHIFT        0u

/* PIXCFG_CTRL */
#define SGR_PIXCFG_CTRL_COLUMN_MASK     0x007Fu
#define SGR_PIXCFG_CTRL_COLUMN_SHIFT    0u
#define SGR_PIXCFG_CTRL_ALL_MASK        0x0080u
#define SGR_PIXCFG_CTRL_ALL_SHIFT       7u

/* PIXCFG_DATA: 16 chain bits, bit 15 first */
#define SGR_PIXCFG_DATA_MASK            0xFFFFu
#define SGR_PIXCFG_DATA_SHIFT           0u
#define SGR_PIXCFG_REGION_BITS          34u
#define SGR_PIXCFG_READ_PERIOD          32u

/* STATUS */
#define SGR_STATUS_LOCKED_MASK          0x0001u
#define SGR_STATUS_LOCKED_SHIFT         0u
#define SGR_STATUS_LATENCY_REJECT_MASK  0x0002u
#define SGR_STATUS_LATENCY_REJECT_SHIFT 1u
#define SGR_STATUS_CLEAR_BUSY_MASK      0x0004u
#define SGR_STATUS_CLEAR_BUSY_SHIFT     2u
#define SGR_STATUS_PIXCFG_BUSY_MASK     0x0008u
#define SGR_STATUS_PIXCFG_BUSY_SHIFT    3u

/* Counters: index is the address minus SGR_COUNTER_BASE */
#define SGR_COUNTER_BASE                0x10u
#define SGR_N_COUNTERS                  13u
#define SGR_COUNTER_MAX                 0xFFFFu
#define SGR_CNT_TRIGGERS                0u
#define SGR_CNT_DROPPED                 1u
#define SGR_CNT_LOST                    2u
#define SGR_CNT_INCOMPLETE              3u
#define SGR_CNT_LOST_RECORDS            4u
#define SGR_CNT_TRUNCATED               5u
#define SGR_CNT_CMD_ERRORS              6u
#define SGR_CNT_LOCK_LOSSES             7u
#define SGR_CNT_TMR_CORRECTIONS         8u
#define SGR_CNT_STROBE_ERRORS           9u
#define SGR_CNT_LATENCY_REJECTS         10u
#define SGR_CNT_INTERNAL_ERRORS         11u
#define SGR_CNT_REPLY_DROPS             12u

/* Command link: value of the first symbol of a frame */
#define SGR_CMD_NOOP                    0u
#define SGR_CMD_TRIGGER_FIRST           1u
#define SGR_CMD_TRIGGER_LAST            15u
#define SGR_CMD_SYNC                    16u
#define SGR_CMD_BCR                     17u
#define SGR_CMD_ECR                     18u
#define SGR_CMD_CLEAR                   19u
#define SGR_CMD_WRREG                   20u
#define SGR_CMD_RDREG                   21u
#define SGR_CMD_INJECT                  22u
#define SGR_CMD_GPULSE                  23u
#define SGR_CMD_CONT0                   24u
#define SGR_CMD_CONT1                   25u
#define SGR_CMD_CONT2                   26u
#define SGR_CMD_CONT3                   27u
#define SGR_CMD_SYNC_SECOND             31u

/* Second symbol of a trigger frame */
#define SGR_TRIG_BCR_MASK               0x10u
#define SGR_TRIG_TAG_MASK               0x0Fu
#define SGR_CONT_NIBBLE_MASK            0x0Fu

/* Sync frame bytes, first symbol first */
#define SGR_SYNC_FRAME                  0x93D4u

/* Symbol byte of each 5-bit value, for an array initializer */
#define SGR_SYMBOL_TABLE_INIT                                              \
  {0x2Bu, 0x2Du, 0x33u, 0x35u, 0x36u, 0x4Bu, 0x4Du, 0x53u,                 \
   0x56u, 0x59u, 0x5Au, 0x65u, 0x66u, 0x69u, 0x6Au, 0x6Cu,                 \
   0x93u, 0x95u, 0x96u, 0x99u, 0x9Au, 0xA5u, 0xA6u, 0xA9u,                 \
   0xACu, 0xB2u, 0xB4u, 0xC9u, 0xCAu, 0xCCu, 0xD2u, 0xD4u}

/* Global pulse targets, bits of the second symbol */
#define SGR_GPULSE_CLEAR_COUNTERS       0x01u
#define SGR_GPULSE_CLEAR_STATUS         0x02u
#define SGR_GPULSE_PIXCFG_LOAD          0x04u
#define SGR_GPULSE_PIXCFG_CAPTURE       0x08u

/* Output link: 2-bit frame sync, sent sync[1] first */
#define SGR_FRAME_BITS                  66u
#define SGR_SYNC_DATA                   0x1u
#define SGR_SYNC_CTRL                   0x2u

/* Control frame types, payload bits 63:62 */
#define SGR_CTRL_TYPE_SHIFT             62u
#define SGR_CTRL_TYPE_IDLE              0x0u
#define SGR_CTRL_TYPE_HEADER            0x1u
#define SGR_CTRL_TYPE_SERVICE           0x2u
#define SGR_CTRL_TYPE_ALIGN             0x3u
#define SGR_ALIGN_INTERVAL              256u

/* Service frame payload */
#define SGR_SERVICE_REPLY_BIT           61u
#define SGR_SERVICE_ADDR_SHIFT          20u
#define SGR_SERVICE_ADDR_MASK           0x1Fu
#define SGR_SERVICE_VALUE_SHIFT         0u
#define SGR_SERVICE_VALUE_MASK          0xFFFFu
#define SGR_REPLY_FIFO_DEPTH            8u

/* Event header payload */
#define SGR_HDR_COUNT_SHIFT             30u
#define SGR_HDR_COUNT_MASK              0xFFFFFFFFu
#define SGR_HDR_TAG_SHIFT               24u
#define SGR_HDR_TAG_MASK                0x3Fu
#define SGR_HDR_FINE_BIT                23u
#define SGR_HDR_EVENT_NUM_SHIFT         17u
#define SGR_HDR_EVENT_NUM_MASK          0x3Fu
#define SGR_HDR_DROPPED_BIT             16u
#define SGR_HDR_OVERFLOW_BIT            15u
#define SGR_HDR_TRUNCATED_BIT           14u
#define SGR_HDR_INTERNAL_BIT            13u
#define SGR_HDR_LOST_BIT                12u
#define SGR_HDR_INCOMPLETE_BIT          11u
#define SGR_HDR_RECORD_COUNT_SHIFT      0u
#define SGR_HDR_RECORD_COUNT_MASK       0x7FFu
#define SGR_MAX_RECORDS                 1024u

/* Fine-time record field, FINE_W bits per fired pixel in events with the
   header's fine-time flag. FINE_W is a build parameter. */
#define SGR_FINE_W_DEFAULT              4u
#define SGR_FINE_W_MIN                  1u
#define SGR_FINE_W_MAX                  6u

/* Event data begin with one format bit, then records or clusters */
#define SGR_FORMAT_RECORDS              0u
#define SGR_FORMAT_CLUSTERS             1u

/* Output scrambler x^58 + x^39 + 1 and PRBS-31 x^31 + x^28 + 1 taps */
#define SGR_SCRAMBLER_TAP_NEAR          39u
#define SGR_SCRAMBLER_TAP_FAR           58u
#define SGR_PRBS_TAP_NEAR               28u
#define SGR_PRBS_TAP_FAR                31u

#endif /* SGR_REGS_H */
