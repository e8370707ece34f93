/* Mangalia-DPI register map */
#ifndef MGD_REGS_H
#define MGD_REGS_H

#define MGD_REG_ID                 0x0000u
#define MGD_REG_CONFIG             0x0004u
#define MGD_REG_CONTROL            0x0008u
#define MGD_REG_STATUS             0x000Cu
#define MGD_REG_IRQ_STATUS         0x0010u
#define MGD_REG_IRQ_ENABLE         0x0014u
#define MGD_REG_CLASS_ACTION       0x0018u
#define MGD_REG_OVERLOAD_THRESHOLD 0x001Cu
#define MGD_REG_FLOW_SEED0         0x0020u
#define MGD_REG_FLOW_SEED1         0x0024u
#define MGD_REG_FLOW_SEED2         0x0028u
#define MGD_REG_FLOW_TIMEOUT       0x002Cu
#define MGD_REG_TABLE_ADDR_LO      0x0030u
#define MGD_REG_TABLE_ADDR_HI      0x0034u
#define MGD_REG_TABLE_LEN          0x0038u
#define MGD_REG_TABLE_CTRL         0x003Cu
#define MGD_REG_TABLE_STATUS       0x0040u
#define MGD_REG_RING_BASE_LO       0x0050u
#define MGD_REG_RING_BASE_HI       0x0054u
#define MGD_REG_RING_SIZE          0x0058u
#define MGD_REG_RING_PRODUCER      0x005Cu
#define MGD_REG_RING_CONSUMER      0x0060u
#define MGD_REG_COALESCE_COUNT     0x0064u
#define MGD_REG_COALESCE_TIME      0x0068u
#define MGD_REG_COUNTER_CLEAR      0x0070u
#define MGD_REG_SCAN_PROFILE       0x0080u
#define MGD_REG_FLOW_TABLE_BASE_LO 0x0090u
#define MGD_REG_FLOW_TABLE_BASE_HI 0x0094u
#define MGD_REG_FLOW_SWEEP_INTERVAL 0x0098u
#define MGD_REG_COUNTER(i)         (0x1000u + 8u * (i))

#define MGD_ID_VALUE               0x4D474401u

/* CONTROL */
#define MGD_CONTROL_SCAN_ENABLE    (1u << 0)
#define MGD_CONTROL_FAIL_CLOSED    (1u << 1)

/* STATUS */
#define MGD_STATUS_READY           (1u << 0)
#define MGD_STATUS_ACTIVE_EPOCH    (1u << 1)
#define MGD_STATUS_IMAGE_VALID     (1u << 2)
#define MGD_STATUS_LOAD_BUSY       (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define MGD_IRQ_LOAD_DONE          (1u << 0)
#define MGD_IRQ_LOAD_ERROR         (1u << 1)
#define MGD_IRQ_ALERT              (1u << 2)
#define MGD_IRQ_ALERT_DROP         (1u << 3)

/* TABLE_CTRL and TABLE_STATUS */
#define MGD_TABLE_CTRL_START       (1u << 0)
#define MGD_TABLE_STATUS_RESULT(v) ((v) & 0xFu)
#define MGD_TABLE_STATUS_BUSY      (1u << 8)
#define MGD_TABLE_STATUS_GEN(v)    (((v) >> 16) & 0xFFFFu)

enum mgd_table_result {
    MGD_TABLE_NONE = 0,
    MGD_TABLE_GOOD = 1,
    MGD_TABLE_BAD_MAGIC = 2,
    MGD_TABLE_BAD_GEOMETRY = 3,
    MGD_TABLE_BAD_LENGTH = 4,
    MGD_TABLE_BAD_CRC = 5,
    MGD_TABLE_BUS_ERROR = 6
};

/* Packet classes, also bit positions in CLASS_ACTION */
enum mgd_class {
    MGD_CLASS_TCP = 0,
    MGD_CLASS_UDP = 1,
    MGD_CLASS_NOT_IP = 2,
    MGD_CLASS_NOT_L4 = 3,
    MGD_CLASS_FRAGMENT = 4,
    MGD_CLASS_TRUNCATED = 5,
    MGD_CLASS_BAD_LENGTH = 6,
    MGD_CLASS_TOO_DEEP = 7,
    MGD_CLASS_MAC_ERROR = 8
};

/* Counter indices */
#define MGD_CNT_RX_PORT(p)          (0u + (p))
#define MGD_CNT_TX_PORT(p)          (4u + (p))
#define MGD_CNT_MAC_ERROR_PORT(p)   (8u + (p))
#define MGD_CNT_CLASS(c)            (12u + (c))
#define MGD_CNT_ACTION(a)           (21u + (a))
#define MGD_CNT_OVERLOAD_FORWARD    25u
#define MGD_CNT_OVERLOAD_DROP       26u
#define MGD_CNT_NO_TABLE_FORWARD    27u
#define MGD_CNT_NO_TABLE_DROP       28u
#define MGD_CNT_CLASS_DROP          29u
#define MGD_CNT_CARRY_MISMATCH      30u
#define MGD_CNT_ALERT_WRITTEN       31u
#define MGD_CNT_ALERT_DROPPED       32u
#define MGD_CNT_FLOW_COLLISION      33u
#define MGD_CNT_TCP_GAP             34u
#define MGD_CNT_TCP_RETRANSMIT      35u
#define MGD_CNT_TCP_OVERLAP         36u
#define MGD_CNT_TCP_DROPPED_RESEND  37u
#define MGD_CNT_DROP_FLOW           38u
#define MGD_CNT_UNRECORDED          39u
#define MGD_CNT_ALERT_QUEUE_DROP    54u
#define MGD_CNT_ALERT_WRITE_ERROR   55u
#define MGD_CNT_FLOW_READ_ERROR     56u
#define MGD_CNT_FLOW_WRITE_ERROR    57u
#define MGD_CNT_FLOW_AGED           58u
#define MGD_CNT_FLOW_OVERLOAD_FWD   59u
#define MGD_CNT_FLOW_OVERLOAD_DROP  60u
#define MGD_CNT_FLOW_STALE_RESTART  61u
#define MGD_CNT_STAT_GROUP(g)       (64u + (g))
#define MGD_COUNTERS                96u

/* Alert ring: a record is two entries, and the producer moves by two */
#define MGD_ALERT_ENTRY_BYTES       64u
#define MGD_ALERT_RECORD_ENTRIES    2u
#define MGD_ALERT_EVENTS            16u

/* Byte offsets in the first entry of a record */
#define MGD_ALERT_SRC_ADDR          0u
#define MGD_ALERT_DST_ADDR          16u
#define MGD_ALERT_SRC_PORT          32u
#define MGD_ALERT_DST_PORT          34u
#define MGD_ALERT_PROTOCOL          36u
#define MGD_ALERT_FLAGS             37u
#define MGD_ALERT_ACTION            38u
#define MGD_ALERT_RECORDED          39u
#define MGD_ALERT_TIMESTAMP         40u
#define MGD_ALERT_OCCURRENCES       48u
#define MGD_ALERT_QUALIFYING        52u
#define MGD_ALERT_DECIDING_SIG      56u
#define MGD_ALERT_IMAGE_GEN         58u
#define MGD_ALERT_TCP_SEQ           60u

/* Byte 37 */
#define MGD_ALERT_FLAG_IPV6         (1u << 0)
#define MGD_ALERT_FLAG_PORT(v)      (((v) >> 1) & 0x3u)

#endif
