#ifndef NT_REGS_H
#define NT_REGS_H

#define NT_BIT(n) (1u << (n))
#define NT_FIELD(value, shift, mask) (((value) >> (shift)) & (mask))

/* global registers */
#define NT_ID                     0x0000u
#define NT_BUILD                  0x0004u
#define NT_STATUS                 0x0008u
#define NT_SCRATCH                0x000Cu
#define NT_IRQ_STATUS             0x0010u
#define NT_IRQ_ENABLE             0x0014u
#define NT_FDB_CTRL               0x0018u
#define NT_AGING_PERIOD           0x001Cu
#define NT_POOL_CELLS             0x0020u
#define NT_HEADROOM_CELLS         0x0024u

#define NT_ID_VALUE               0x4E540001u

#define NT_BUILD_PORTS(v)         NT_FIELD(v, 0, 0xFu)
#define NT_BUILD_BANKS(v)         NT_FIELD(v, 4, 0xFu)
#define NT_BUILD_LOG2_STREAMS(v)  NT_FIELD(v, 8, 0xFu)
#define NT_BUILD_LOG2_METERS(v)   NT_FIELD(v, 12, 0xFu)
#define NT_BUILD_FRER_HISTORY(v)  NT_FIELD(v, 16, 0x3Fu)
#define NT_BUILD_LOG2_GCL(v)      NT_FIELD(v, 24, 0xFFu)

#define NT_STATUS_INIT_DONE       NT_BIT(0)

#define NT_IRQ_TXTS               NT_BIT(0)
#define NT_IRQ_TXTS_OVERFLOW      NT_BIT(1)
#define NT_IRQ_TBL_DONE           NT_BIT(2)
#define NT_IRQ_LINK_FAULT         NT_BIT(3)
#define NT_IRQ_INIT_DONE          NT_BIT(4)
#define NT_IRQ_ALL                0x1Fu

#define NT_FDB_CTRL_LEARN         NT_BIT(0)
#define NT_FDB_CTRL_AGING         NT_BIT(1)

#define NT_CELLS_MASK             0x1FFFFu

/* time */
#define NT_TIME_INC_NS            0x0100u
#define NT_TIME_INC_FRAC          0x0104u
#define NT_TIME_SET_NS            0x0108u
#define NT_TIME_SET_SEC_LO        0x010Cu
#define NT_TIME_SET_SEC_HI        0x0110u
#define NT_TIME_ADJUST_NS         0x0114u
#define NT_TIME_CMD               0x0118u
#define NT_TIME_NS                0x0120u
#define NT_TIME_SEC_LO            0x0124u
#define NT_TIME_SEC_HI            0x0128u

#define NT_TIME_CMD_SET           NT_BIT(0)
#define NT_TIME_CMD_ADJUST        NT_BIT(1)
#define NT_TIME_SET_NS_MASK       0x3FFFFFFFu
#define NT_TIME_SEC_HI_MASK       0xFFFFu

/* transmit timestamp fifo; a read of TXTS_INFO with the valid bit set pops the entry */
#define NT_TXTS_INFO              0x0180u
#define NT_TXTS_NS                0x0184u
#define NT_TXTS_SEC_LO            0x0188u
#define NT_TXTS_SEC_HI            0x018Cu
#define NT_TXTS_DEPTH             16u

#define NT_TXTS_INFO_VALID        NT_BIT(31)
#define NT_TXTS_INFO_PORT(v)      NT_FIELD(v, 8, 0xFu)
#define NT_TXTS_INFO_TAG(v)       NT_FIELD(v, 0, 0xFFu)

/* table commands */
#define NT_TBL_CMD                0x0200u
#define NT_TBL_INDEX              0x0204u
#define NT_TBL_STATUS             0x0208u
#define NT_TBL_DATA(w)            (0x0220u + 4u * (w))
#define NT_TBL_DATA_WORDS         8u

#define NT_TBL_CMD_START          NT_BIT(31)
#define NT_TBL_CMD_BUSY           NT_BIT(31)
#define NT_TBL_CMD_MAKE(table, op) \
  (NT_TBL_CMD_START | (((op) & 0x7u) << 4) | ((table) & 0xFu))

#define NT_TBL_MAC                0u
#define NT_TBL_VLAN               1u

#define NT_TBL_OP_READ            0u
#define NT_TBL_OP_WRITE           1u
#define NT_TBL_OP_ADD             2u
#define NT_TBL_OP_DELETE          3u
#define NT_TBL_OP_LOOKUP          4u
#define NT_TBL_OP_FLUSH           5u

#define NT_TBL_STATUS_BUSY        NT_BIT(0)
#define NT_TBL_STATUS_CODE(v)     NT_FIELD(v, 1, 0x3u)
#define NT_TBL_STATUS_INDEX(v)    NT_FIELD(v, 16, 0xFFFFu)

#define NT_TBL_DONE               0u
#define NT_TBL_NOT_FOUND          1u
#define NT_TBL_FULL               2u
#define NT_TBL_BAD_ARGUMENT       3u

/* MAC table entry data */
#define NT_MAC_DATA1_VID(v)       NT_FIELD(v, 16, 0xFFFu)
#define NT_MAC_DATA2_PORTS(v)     NT_FIELD(v, 0, 0x1FFu)
#define NT_MAC_DATA2_STATIC       NT_BIT(16)
#define NT_MAC_DATA2_VALID        NT_BIT(17)
#define NT_MAC_DATA2_HIT          NT_BIT(18)
#define NT_MAC_FLUSH_ONE_PORT     NT_BIT(31)

/* VLAN table entry data */
#define NT_VLAN_DATA0_MEMBERS(v)  NT_FIELD(v, 0, 0x1FFu)
#define NT_VLAN_DATA0_UNTAGGED(v) NT_FIELD(v, 16, 0x1FFu)

/* ports 0 to 7, and 8 for the host */
#define NT_HOST_PORT              8u
#define NT_PORT_BASE(p)           (0x1000u + 0x100u * (p))

#define NT_PORT_CTRL              0x00u
#define NT_PORT_VLAN              0x04u
#define NT_PORT_MAX_FRAME         0x08u
#define NT_PORT_RX_TS_OFFSET      0x0Cu
#define NT_PORT_TX_TS_OFFSET      0x10u
#define NT_PORT_PCP_CLASS         0x14u
#define NT_PORT_PREEMPT_CLASSES   0x18u
#define NT_PORT_STATUS            0x1Cu
#define NT_PORT_MAX_CELLS         0x20u
#define NT_PORT_CLASS_MIN_CELLS(c) (0x40u + 4u * (c))
#define NT_PORT_CLASS_MAX_CELLS(c) (0x60u + 4u * (c))

#define NT_PORT_REG(p, offset)    (NT_PORT_BASE(p) + (offset))

#define NT_PORT_CTRL_RX_ENABLE       NT_BIT(0)
#define NT_PORT_CTRL_TX_ENABLE       NT_BIT(1)
#define NT_PORT_CTRL_LEARN_ENABLE    NT_BIT(2)
#define NT_PORT_CTRL_INGRESS_FILTER  NT_BIT(3)
#define NT_PORT_CTRL_ACCEPT_SHIFT    4u
#define NT_PORT_CTRL_ACCEPT_MASK     (0x3u << NT_PORT_CTRL_ACCEPT_SHIFT)
#define NT_PORT_CTRL_TRAP_PTP        NT_BIT(8)
#define NT_PORT_CTRL_TRAP_LINK_LOCAL NT_BIT(9)

#define NT_ACCEPT_ALL             0u
#define NT_ACCEPT_TAGGED          1u
#define NT_ACCEPT_UNTAGGED        2u

#define NT_PORT_VLAN_PVID(v)      NT_FIELD(v, 0, 0xFFFu)
#define NT_PORT_VLAN_PCP(v)       NT_FIELD(v, 12, 0x7u)
#define NT_PORT_VLAN_MAKE(pvid, pcp) ((((pcp) & 0x7u) << 12) | ((pvid) & 0xFFFu))

#define NT_MAX_FRAME_LIMIT        2048u
#define NT_PCP_CLASS_SHIFT(k)     (3u * (k))
#define NT_PORT_STATUS_LINK_FAULT NT_BIT(0)

/*
 * Counters are 64 bits. Reading the low word latches the high word of the same value in one
 * latch shared by every counter, so read the low word first and the high word next.
 */
#define NT_COUNTER(p, n)          (0x2000u + 0x80u * (p) + 8u * (n))
#define NT_COUNTER_LO(p, n)       NT_COUNTER(p, n)
#define NT_COUNTER_HI(p, n)       (NT_COUNTER(p, n) + 4u)

#define NT_CNT_RX_FRAMES          0u
#define NT_CNT_RX_BYTES           1u
#define NT_CNT_RX_FCS_ERR         2u
#define NT_CNT_RX_RUNT            3u
#define NT_CNT_RX_OVERSIZE        4u
#define NT_CNT_RX_CODE_ERR        5u
#define NT_CNT_RX_PREAMBLE        6u
#define NT_CNT_TX_FRAMES          7u
#define NT_CNT_TX_BYTES           8u
#define NT_CNT_TX_UNDERRUN        9u
#define NT_CNT_DROP_VLAN          10u
#define NT_CNT_DROP_NO_BUFFER     11u
#define NT_CNT_DROP_ADMISSION     12u
#define NT_CNT_DROP_NO_DEST       13u
#define NT_CNT_DROP_LINK          14u
#define NT_CNT_HOST_TRAP          15u
#define NT_CNT_PER_PORT           16u

#endif
