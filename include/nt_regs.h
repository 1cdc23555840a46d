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
#define NT_IRQ_STREAM_GATE_SWAP   NT_BIT(5)
#define NT_IRQ_STREAM_GATE_ERROR  NT_BIT(6)
#define NT_IRQ_EGRESS_GATE_SWAP   NT_BIT(7)
#define NT_IRQ_EGRESS_GATE_ERROR  NT_BIT(8)
#define NT_IRQ_FRER_LATENT        NT_BIT(9)
#define NT_IRQ_MM_VERIFY          NT_BIT(10)
#define NT_IRQ_STREAM_TABLE       NT_BIT(11)
#define NT_IRQ_ALL                0xFFFu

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
#define NT_TBL_STREAM             2u
#define NT_TBL_FILTER             3u
#define NT_TBL_GATE               4u
#define NT_TBL_GATE_LIST          5u
#define NT_TBL_METER              6u
#define NT_TBL_SEQGEN             7u
#define NT_TBL_RECOVERY           8u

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
#define NT_COUNTER(p, n)          (0x2000u + 0x100u * (p) + 8u * (n))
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
#define NT_CNT_DROP_FILTER        16u
#define NT_CNT_DROP_GATE          17u
#define NT_CNT_DROP_METER         18u
#define NT_CNT_DROP_FRER          19u
#define NT_CNT_MM_ASSEMBLY_ERR    20u
#define NT_CNT_MM_SMD_ERR         21u
#define NT_CNT_MM_ASSEMBLY_OK     22u
#define NT_CNT_MM_FRAG_RX         23u
#define NT_CNT_MM_FRAG_TX         24u
#define NT_CNT_MM_HOLD            25u
#define NT_CNT_TX_OVERRUN         26u
#define NT_CNT_TC_NO_UPDATE       27u
#define NT_CNT_PER_PORT           32u

/* counter families; a write of FAMILY_SELECT copies the whole row into FAMILY_COUNT */
#define NT_FAMILY_BASE            0x3000u
#define NT_FAMILY_SELECT          (NT_FAMILY_BASE + 0x000u)
#define NT_FAMILY_COUNT_LO(n)     (NT_FAMILY_BASE + 0x100u + 8u * (n))
#define NT_FAMILY_COUNT_HI(n)     (NT_FAMILY_BASE + 0x104u + 8u * (n))
#define NT_FAMILY_COUNTERS        8u

#define NT_FAMILY_SELECT_MAKE(family, row) ((((family) & 0x3u) << 16) | ((row) & 0x1FFFu))

#define NT_FAMILY_FILTER          0u
#define NT_FAMILY_METER           1u
#define NT_FAMILY_RECOVERY        2u
#define NT_FAMILY_SEQGEN          3u

#define NT_FILTER_CNT_MATCHING    0u
#define NT_FILTER_CNT_PASSING     1u
#define NT_FILTER_CNT_NOT_PASSING 2u
#define NT_FILTER_CNT_NOT_PASSING_SDU 3u
#define NT_FILTER_CNT_RED         4u
#define NT_FILTER_CNT_PASSING_SDU 5u

#define NT_METER_CNT_GREEN_FRAMES 0u
#define NT_METER_CNT_GREEN_BYTES  1u
#define NT_METER_CNT_YELLOW_FRAMES 2u
#define NT_METER_CNT_YELLOW_BYTES 3u
#define NT_METER_CNT_RED_FRAMES   4u
#define NT_METER_CNT_RED_BYTES    5u
#define NT_METER_CNT_DROP_FRAMES  6u
#define NT_METER_CNT_DROP_BYTES   7u

#define NT_RECOVERY_CNT_PASSED        0u
#define NT_RECOVERY_CNT_DISCARDED     1u
#define NT_RECOVERY_CNT_OUT_OF_ORDER  2u
#define NT_RECOVERY_CNT_ROGUE         3u
#define NT_RECOVERY_CNT_LOST          4u
#define NT_RECOVERY_CNT_TAGLESS       5u
#define NT_RECOVERY_CNT_RESETS        6u
#define NT_RECOVERY_CNT_LATENT_RESETS 7u

#define NT_SEQGEN_CNT_GENERATED   0u

/* stream identification */
#define NT_STREAM_ID_BASE         0x4000u
#define NT_ID_PORT_CFG(p)         (NT_STREAM_ID_BASE + 4u * (p))
#define NT_ID_KEY_CTRL            (NT_STREAM_ID_BASE + 0x040u)
#define NT_ID_KEY_PORTS           (NT_STREAM_ID_BASE + 0x044u)
#define NT_ID_KEY_HANDLE          (NT_STREAM_ID_BASE + 0x048u)
#define NT_ID_TABLE_STATUS        (NT_STREAM_ID_BASE + 0x04Cu)

#define NT_ID_PORT_CFG_MAC_TYPE_MASK 0x3u
#define NT_ID_PORT_CFG_IP_ENABLE  NT_BIT(4)
#define NT_ID_PORT_CFG_IP_PORTS   NT_BIT(5)

#define NT_ID_TYPE_NONE           0u
#define NT_ID_TYPE_NULL_STREAM    1u
#define NT_ID_TYPE_SOURCE_MAC     2u
#define NT_ID_TYPE_IP             3u

#define NT_ID_KEY_CTRL_TYPE(v)    NT_FIELD(v, 0, 0x3u)
#define NT_ID_KEY_CTRL_IPV6       NT_BIT(2)
#define NT_ID_KEY_CTRL_DSCP(v)    NT_FIELD(v, 8, 0x3Fu)
#define NT_ID_KEY_CTRL_PROTOCOL(v) NT_FIELD(v, 16, 0xFFu)
#define NT_ID_KEY_CTRL_MAKE(type, dscp, protocol) \
  ((((protocol) & 0xFFu) << 16) | (((dscp) & 0x3Fu) << 8) | ((type) & 0x3u))

#define NT_ID_KEY_PORTS_DESTINATION(v) NT_FIELD(v, 0, 0xFFFFu)
#define NT_ID_KEY_PORTS_SOURCE(v) NT_FIELD(v, 16, 0xFFFFu)
#define NT_ID_KEY_PORTS_MAKE(source, destination) \
  ((((source) & 0xFFFFu) << 16) | ((destination) & 0xFFFFu))

#define NT_ID_KEY_HANDLE_MASK     0x1FFFu
#define NT_ID_KEY_HANDLE_VALID    NT_BIT(31)

#define NT_ID_TABLE_STATUS_ENTRIES(v) NT_FIELD(v, 0, 0x3FFFu)
#define NT_ID_TABLE_STATUS_STASH(v)   NT_FIELD(v, 16, 0x1Fu)

#define NT_STREAM_STASH_SLOTS     16u
#define NT_STREAM_RECORD(handle)  (0x8000u + (handle))

/* stream handle record */
#define NT_RECORD_DATA0_FILTER(v)      NT_FIELD(v, 0, 0x3FFu)
#define NT_RECORD_DATA1_SEQGEN(v)      NT_FIELD(v, 0, 0x1FFu)
#define NT_RECORD_DATA2_INDIVIDUAL(v)  NT_FIELD(v, 0, 0x1FFu)
#define NT_RECORD_DATA3_RECOVERY(v)    NT_FIELD(v, 0, 0x1FFu)
#define NT_RECORD_FUNCTION_ENABLE      NT_BIT(31)
#define NT_RECORD_DATA4_RTAG_INSERT(v) NT_FIELD(v, 0, 0x1FFu)
#define NT_RECORD_DATA4_RTAG_STRIP(v)  NT_FIELD(v, 16, 0x1FFu)
#define NT_RECORD_DATA5_SPLIT(v)       NT_FIELD(v, 0, 0x1FFu)

/* stream filters and gates */
#define NT_FILTER_BASE            0x5000u
#define NT_FILTER_PORT(p)         (NT_FILTER_BASE + 4u * (p))
#define NT_FILTER_PORT_NO_MATCH_DROP NT_BIT(0)

#define NT_FILTER_COUNT           1024u
#define NT_GATE_COUNT             256u

#define NT_FILTER_DATA0_MAX_SDU(v)     NT_FIELD(v, 0, 0xFFFFu)
#define NT_FILTER_DATA1_GATE(v)        NT_FIELD(v, 0, 0xFFu)
#define NT_FILTER_DATA2_METER(v)       NT_FIELD(v, 0, 0xFFFu)
#define NT_FILTER_DATA2_METER_ENABLE   NT_BIT(16)
#define NT_FILTER_DATA3_BLOCK_OVERSIZE NT_BIT(0)
#define NT_FILTER_DATA3_BLOCKED        NT_BIT(1)

#define NT_GATE_DATA0_ENABLE           NT_BIT(0)
#define NT_GATE_DATA0_ADMIN_OPEN       NT_BIT(1)
#define NT_GATE_DATA0_IPV_SHIFT        2u
#define NT_GATE_DATA0_IPV(v)           NT_FIELD(v, 2, 0x7u)
#define NT_GATE_DATA0_IPV_VALID        NT_BIT(5)
#define NT_GATE_DATA0_CLOSE_ON_INVALID NT_BIT(8)
#define NT_GATE_DATA0_CLOSED_INVALID   NT_BIT(9)
#define NT_GATE_DATA0_CONFIG_CHANGE    NT_BIT(16)
#define NT_GATE_DATA1_LIST_LENGTH(v)   NT_FIELD(v, 0, 0x1FFu)
#define NT_GATE_DATA1_RUNNING          NT_BIT(16)
#define NT_GATE_DATA1_PENDING          NT_BIT(17)
#define NT_GATE_DATA1_RESYNC           NT_BIT(18)
#define NT_GATE_DATA1_ERROR            NT_BIT(19)
#define NT_GATE_DATA5_BASE_SEC_HI(v)   NT_FIELD(v, 0, 0xFFFFu)
#define NT_GATE_DATA5_SWAP_SEC_HI(v)   NT_FIELD(v, 16, 0xFFFFu)
#define NT_GATE_NS_MASK                0x3FFFFFFFu

#define NT_GATE_LIST_INDEX(gate, entry) (256u * (gate) + (entry))
#define NT_GATE_LIST_DATA0_OPEN         NT_BIT(0)
#define NT_GATE_LIST_DATA0_IPV_SHIFT    1u
#define NT_GATE_LIST_DATA0_IPV(v)       NT_FIELD(v, 1, 0x7u)
#define NT_GATE_LIST_DATA0_IPV_VALID    NT_BIT(4)

/* flow meters */
#define NT_METER_BASE             0x6000u
#define NT_METER_INFO             (NT_METER_BASE + 0x000u)
#define NT_METER_READ_TIME        (NT_METER_BASE + 0x004u)

#define NT_METER_INFO_COUNT(v)         NT_FIELD(v, 0, 0xFFFFu)
#define NT_METER_INFO_FRACTION_BITS(v) NT_FIELD(v, 16, 0xFFu)
#define NT_METER_INFO_BURST_BITS(v)    NT_FIELD(v, 24, 0xFFu)

#define NT_METER_RATE_MASK        0xFFFFFFFu
#define NT_METER_BURST_MASK       0xFFFFFu

#define NT_METER_DATA4_COLOR_AWARE      NT_BIT(0)
#define NT_METER_DATA4_COUPLING         NT_BIT(1)
#define NT_METER_DATA4_DROP_YELLOW      NT_BIT(2)
#define NT_METER_DATA4_MARK_RED_ENABLE  NT_BIT(3)
#define NT_METER_DATA4_DEI_YELLOW       NT_BIT(4)
#define NT_METER_DATA4_YELLOW_PCP_SHIFT 8u
#define NT_METER_DATA4_YELLOW_PCP(v)    NT_FIELD(v, 8, 0xFFu)
#define NT_METER_DATA4_MARK_RED         NT_BIT(16)
#define NT_METER_DATA7_COMMITTED_HI(v)  NT_FIELD(v, 0, 0xFFFu)
#define NT_METER_DATA7_EXCESS_HI(v)     NT_FIELD(v, 16, 0xFFFu)

/* frame replication and elimination */
#define NT_FRER_BASE              0x7000u
#define NT_FRER_TICK              (NT_FRER_BASE + 0x000u)
#define NT_FRER_LATENT            (NT_FRER_BASE + 0x004u)
#define NT_FRER_SWEEPS            (NT_FRER_BASE + 0x008u)
#define NT_FRER_TIME              (NT_FRER_BASE + 0x00Cu)

#define NT_FRER_COUNT             512u
#define NT_FRER_TICK_MASK         0xFFFFFFu
#define NT_FRER_TIME_MASK         0xFFFFFFu
#define NT_FRER_LATENT_FUNCTION(v) NT_FIELD(v, 0, 0x1FFu)
#define NT_FRER_LATENT_SET        NT_BIT(31)

#define NT_SEQGEN_DATA0_NEXT(v)   NT_FIELD(v, 0, 0xFFFFu)

#define NT_RECOVERY_DATA0_MATCH                  NT_BIT(0)
#define NT_RECOVERY_DATA0_TAKE_NO_SEQUENCE       NT_BIT(1)
#define NT_RECOVERY_DATA0_LATENT_ENABLE          NT_BIT(2)
#define NT_RECOVERY_DATA0_HISTORY_SHIFT          8u
#define NT_RECOVERY_DATA0_HISTORY(v)             NT_FIELD(v, 8, 0x3Fu)
#define NT_RECOVERY_DATA0_PATHS_SHIFT            16u
#define NT_RECOVERY_DATA0_PATHS(v)               NT_FIELD(v, 16, 0x7u)
#define NT_RECOVERY_DATA1_RESET_PERIOD(v)        NT_FIELD(v, 0, 0xFFFFu)
#define NT_RECOVERY_DATA1_LATENT_DIFFERENCE(v)   NT_FIELD(v, 16, 0xFFFFu)
#define NT_RECOVERY_DATA2_LATENT_PERIOD(v)       NT_FIELD(v, 0, 0xFFFFu)
#define NT_RECOVERY_DATA2_LATENT_RESET_PERIOD(v) NT_FIELD(v, 16, 0xFFFFu)
#define NT_RECOVERY_DATA3_SEQUENCE(v)            NT_FIELD(v, 0, 0xFFFFu)
#define NT_RECOVERY_DATA3_TAKE_ANY               NT_BIT(16)
#define NT_RECOVERY_DATA3_LATENT_ERROR           NT_BIT(17)
#define NT_RECOVERY_DATA7_INDIVIDUAL             NT_BIT(0)

/* egress scheduler, network ports */
#define NT_SCHED_BASE(p)          (0x8000u + 0x100u * (p))

#define NT_SCHED_GATE_CTRL         0x00u
#define NT_SCHED_GATE_STATUS       0x04u
#define NT_SCHED_ADMIN_BASE_NS     0x08u
#define NT_SCHED_ADMIN_BASE_SEC_LO 0x0Cu
#define NT_SCHED_ADMIN_BASE_SEC_HI 0x10u
#define NT_SCHED_ADMIN_CYCLE_TIME  0x14u
#define NT_SCHED_ADMIN_CYCLE_EXT   0x18u
#define NT_SCHED_ADMIN_LIST_LENGTH 0x1Cu
#define NT_SCHED_GCL_INDEX         0x20u
#define NT_SCHED_GCL_DATA0         0x24u
#define NT_SCHED_GCL_DATA1         0x28u
#define NT_SCHED_OPER_CYCLE_TIME   0x2Cu
#define NT_SCHED_IDLE_SLOPE(c)     (0x40u + 4u * (c))
#define NT_SCHED_HI_CREDIT(c)      (0x60u + 4u * (c))
#define NT_SCHED_LO_CREDIT(c)      (0x80u + 4u * (c))
#define NT_SCHED_CREDIT(c)         (0xA0u + 4u * (c))

#define NT_SCHED_REG(p, offset)   (NT_SCHED_BASE(p) + (offset))

#define NT_SCHED_GATE_CTRL_ENABLE NT_BIT(0)
#define NT_SCHED_GATE_CTRL_CONFIG_CHANGE NT_BIT(1)

#define NT_SCHED_GATE_STATUS_STATES(v)      NT_FIELD(v, 0, 0xFFu)
#define NT_SCHED_GATE_STATUS_CONFIG_PENDING NT_BIT(8)
#define NT_SCHED_GATE_STATUS_RUNNING        NT_BIT(9)
#define NT_SCHED_GATE_STATUS_ERROR          NT_BIT(10)
#define NT_SCHED_GATE_STATUS_HOLD           NT_BIT(11)
#define NT_SCHED_GATE_STATUS_ENTRY(v)       NT_FIELD(v, 16, 0xFFu)

#define NT_SCHED_NS_MASK          0x3FFFFFFFu
#define NT_SCHED_SEC_HI_MASK      0xFFFFu

/* a write of GCL_DATA1 stores the entry at GCL_INDEX and advances GCL_INDEX */
#define NT_SCHED_GCL_DATA0_MAKE(states, op) ((((op) & 0x3u) << 8) | ((states) & 0xFFu))

#define NT_GCL_OP_SET_GATE_STATES 0u
#define NT_GCL_OP_SET_AND_HOLD    1u
#define NT_GCL_OP_SET_AND_RELEASE 2u

#define NT_SCHED_IDLE_SLOPE_MASK       0x7FFFFFu
#define NT_SCHED_IDLE_SLOPE_CBS_ENABLE NT_BIT(31)
#define NT_SCHED_CREDIT_LIMIT_MASK     0xFFFFFFu

/* MAC merge sublayer, network ports */
#define NT_MM_BASE(p)             (0x9000u + 0x100u * (p))

#define NT_MM_CTRL                0x00u
#define NT_MM_VERIFY_TIME         0x04u
#define NT_MM_STATUS              0x08u

#define NT_MM_REG(p, offset)      (NT_MM_BASE(p) + (offset))

#define NT_MM_CTRL_PREEMPT_ENABLE      NT_BIT(0)
#define NT_MM_CTRL_VERIFY_DISABLE      NT_BIT(1)
#define NT_MM_CTRL_ADD_FRAG_SIZE_SHIFT 4u
#define NT_MM_CTRL_ADD_FRAG_SIZE_MASK  (0x3u << NT_MM_CTRL_ADD_FRAG_SIZE_SHIFT)
#define NT_MM_CTRL_FAST_TIMER          NT_BIT(8)

#define NT_MM_VERIFY_TIME_MASK    0xFFu

#define NT_MM_STATUS_VERIFY(v)    NT_FIELD(v, 0, 0x7u)
#define NT_MM_STATUS_PREEMPT_ACTIVE NT_BIT(4)
#define NT_MM_STATUS_HOLD         NT_BIT(5)

#define NT_MM_VERIFY_DISABLED     0u
#define NT_MM_VERIFY_INITIAL      1u
#define NT_MM_VERIFY_VERIFYING    2u
#define NT_MM_VERIFY_SUCCEEDED    3u
#define NT_MM_VERIFY_FAILED       4u

/* color remarking, network ports */
#define NT_REMARK_BASE(p)         (0xA000u + 0x100u * (p))

#define NT_REMARK_CTRL            0x00u
#define NT_REMARK_GREEN           0x04u
#define NT_REMARK_YELLOW          0x08u

#define NT_REMARK_REG(p, offset)  (NT_REMARK_BASE(p) + (offset))

#define NT_REMARK_CTRL_GREEN      NT_BIT(0)
#define NT_REMARK_CTRL_YELLOW     NT_BIT(1)

#define NT_REMARK_PCP_SHIFT(k)    (4u * (k))
#define NT_REMARK_DEI(k)          NT_BIT(4u * (k) + 3u)

#endif
