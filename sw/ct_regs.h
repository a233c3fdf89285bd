#ifndef CT_REGS_H
#define CT_REGS_H

/* register byte addresses, fields as shift and in-place mask */

/* identification and status */
#define CT_ID                          0x0000u
#define CT_ID_VALUE                    0x43540100u

#define CT_STATUS                      0x0004u
#define CT_STATUS_READY_SHIFT          0u
#define CT_STATUS_READY_MASK           0x00000001u
#define CT_STATUS_ARMED_SHIFT          1u
#define CT_STATUS_ARMED_MASK           0x00000002u
#define CT_STATUS_SYNCING_SHIFT        2u
#define CT_STATUS_SYNCING_MASK         0x00000004u
#define CT_STATUS_TABLE_BUSY_SHIFT     3u
#define CT_STATUS_TABLE_BUSY_MASK      0x00000008u

/* interrupts, same bits in status (write 1 to clear) and enable */
#define CT_IRQ_STATUS                  0x0008u
#define CT_IRQ_ENABLE                  0x000cu
#define CT_IRQ_COMMIT_DONE_SHIFT       0u
#define CT_IRQ_COMMIT_DONE_MASK        0x00000001u
#define CT_IRQ_COMMIT_ERROR_SHIFT      1u
#define CT_IRQ_COMMIT_ERROR_MASK       0x00000002u
#define CT_IRQ_LATENT_ERROR_SHIFT      2u
#define CT_IRQ_LATENT_ERROR_MASK       0x00000004u
#define CT_IRQ_TABLE_DONE_SHIFT        3u
#define CT_IRQ_TABLE_DONE_MASK         0x00000008u
#define CT_IRQ_ALL_MASK                0x0000000fu

/* block time in ns, reading TIME_LO latches TIME_HI */
#define CT_TIME_LO                     0x0010u
#define CT_TIME_HI                     0x0014u

#define CT_FREE_CELLS                  0x0018u
#define CT_FREE_CELLS_COUNT_SHIFT      0u
#define CT_FREE_CELLS_COUNT_MASK       0x00001fffu

/* aging */
#define CT_AGE_CTRL                    0x0020u
#define CT_AGE_CTRL_ENABLE_SHIFT       0u
#define CT_AGE_CTRL_ENABLE_MASK        0x00000001u
#define CT_AGE_CTRL_RESET              0x00000000u
#define CT_AGE_PERIOD                  0x0024u
#define CT_AGE_PERIOD_US_SHIFT         0u
#define CT_AGE_PERIOD_US_MASK          0xffffffffu
#define CT_AGE_PERIOD_RESET            1000000u

/* commit */
#define CT_COMMIT_TIME_LO              0x0040u
#define CT_COMMIT_TIME_HI              0x0044u
#define CT_COMMIT_CYCLE                0x0048u
#define CT_COMMIT_CTRL                 0x004cu
#define CT_COMMIT_CTRL_ARM_SHIFT       0u
#define CT_COMMIT_CTRL_ARM_MASK        0x00000001u
#define CT_COMMIT_CTRL_CANCEL_SHIFT    1u
#define CT_COMMIT_CTRL_CANCEL_MASK     0x00000002u
#define CT_COMMIT_STATUS               0x0050u
#define CT_COMMIT_STATUS_ARMED_SHIFT   0u
#define CT_COMMIT_STATUS_ARMED_MASK    0x00000001u
#define CT_COMMIT_STATUS_SYNCING_SHIFT 1u
#define CT_COMMIT_STATUS_SYNCING_MASK  0x00000002u
#define CT_COMMIT_STATUS_DONE_SHIFT    2u
#define CT_COMMIT_STATUS_DONE_MASK     0x00000004u
#define CT_COMMIT_STATUS_ERROR_SHIFT   3u
#define CT_COMMIT_STATUS_ERROR_MASK    0x00000008u
#define CT_COMMIT_STATUS_LIST_REFUSED_SHIFT 4u
#define CT_COMMIT_STATUS_LIST_REFUSED_MASK 0x00000010u
#define CT_COMMIT_STATUS_ADV_REFUSED_SHIFT 5u
#define CT_COMMIT_STATUS_ADV_REFUSED_MASK 0x00000020u
#define CT_COMMIT_STATUS_PORTS_SHIFT   8u
#define CT_COMMIT_STATUS_PORTS_MASK    0x0000ff00u
#define CT_COMMIT_EFF_LO               0x0054u
#define CT_COMMIT_EFF_HI               0x0058u
#define CT_COMMIT_COUNT                0x005cu
#define CT_COMMIT_LEAD_NS              4000u

/* table command */
#define CT_TBL_CMD                     0x0080u
#define CT_TBL_CMD_TABLE_SHIFT         0u
#define CT_TBL_CMD_TABLE_MASK          0x0000000fu
#define CT_TBL_CMD_OP_SHIFT            4u
#define CT_TBL_CMD_OP_MASK             0x00000070u
#define CT_TBL_CMD_VIEW_SHIFT          7u
#define CT_TBL_CMD_VIEW_MASK           0x00000080u
#define CT_TBL_CMD_START_SHIFT         31u
#define CT_TBL_CMD_START_MASK          0x80000000u
#define CT_TBL_INDEX                   0x0084u
#define CT_TBL_INDEX_VALUE_SHIFT       0u
#define CT_TBL_INDEX_VALUE_MASK        0x0000ffffu
#define CT_TBL_STATUS                  0x0088u
#define CT_TBL_STATUS_BUSY_SHIFT       0u
#define CT_TBL_STATUS_BUSY_MASK        0x00000001u
#define CT_TBL_STATUS_CODE_SHIFT       1u
#define CT_TBL_STATUS_CODE_MASK        0x0000000eu
#define CT_TBL_STATUS_INDEX_SHIFT      16u
#define CT_TBL_STATUS_INDEX_MASK       0xffff0000u
#define CT_TBL_DATA(word)              (0x00c0u + 4u * (word))
#define CT_TBL_WORDS                   16u
#define CT_TBL_VIEW_ADMIN              0u
#define CT_TBL_VIEW_OPER               1u

/* table identifiers */
#define CT_TBL_NONE                    0u
#define CT_TBL_SID                     1u
#define CT_TBL_FDB                     2u
#define CT_TBL_VLAN                    3u
#define CT_TBL_STREAM                  4u
#define CT_TBL_GATE                    5u
#define CT_TBL_GATE_LIST               6u
#define CT_TBL_METER                   7u
#define CT_TBL_RCVY                    8u
#define CT_TBL_GCL                     9u
#define CT_TBL_STREAM_CNT              10u
#define CT_TBL_RCVY_CNT                11u

/* table operations */
#define CT_TOP_READ                    0u
#define CT_TOP_WRITE                   1u
#define CT_TOP_INSERT                  2u
#define CT_TOP_DELETE                  3u
#define CT_TOP_LOOKUP                  4u
#define CT_TOP_FLUSH                   5u

/* table command status codes */
#define CT_TST_OK                      0u
#define CT_TST_NOT_FOUND               1u
#define CT_TST_FULL                    2u
#define CT_TST_BAD_INDEX               3u
#define CT_TST_LOCKED                  4u
#define CT_TST_BAD_OP                  5u

/* maximum frame length, admin and operational copy */
#define CT_MAX_FRAME_LEN               0x0200u
#define CT_MAX_FRAME_LEN_OPER          0x0280u
#define CT_MAX_FRAME_LEN_BYTES_SHIFT   0u
#define CT_MAX_FRAME_LEN_BYTES_MASK    0x00000fffu
#define CT_MAX_FRAME_LEN_RESET         1522u

/* per-port registers, admin at the offset and operational copy at offset + CT_PORT_OPER */
#define CT_NUM_PORTS                   8u
#define CT_PORT_BASE(port)             (0x1000u + 0x100u * (port))
#define CT_PORT_OPER                   0x0080u

#define CT_PORT_VLAN                   0x00u
#define CT_PORT_VLAN_PVID_SHIFT        0u
#define CT_PORT_VLAN_PVID_MASK         0x00000fffu
#define CT_PORT_VLAN_PCP_SHIFT         12u
#define CT_PORT_VLAN_PCP_MASK          0x00007000u
#define CT_PORT_VLAN_FILTER_SHIFT      16u
#define CT_PORT_VLAN_FILTER_MASK       0x00010000u
#define CT_PORT_VLAN_LEARN_SHIFT       17u
#define CT_PORT_VLAN_LEARN_MASK        0x00020000u
#define CT_PORT_VLAN_RESET             0x00020001u

#define CT_PORT_SPEED                  0x04u
#define CT_PORT_SPEED_VALUE_SHIFT      0u
#define CT_PORT_SPEED_VALUE_MASK       0x00000003u
#define CT_PORT_SPEED_RESET(port)      ((port) < 2u ? CT_SPEED_10G : CT_SPEED_1G)
#define CT_SPEED_10G                   0u
#define CT_SPEED_1G                    1u
#define CT_SPEED_100M                  2u
#define CT_SPEED_2G5                   3u

#define CT_PORT_PRIO_MAP               0x08u
#define CT_PORT_PRIO_MAP_SHIFT(prio)   (3u * (prio))
#define CT_PORT_PRIO_MAP_MASK(prio)    (0x7u << CT_PORT_PRIO_MAP_SHIFT(prio))
#define CT_PORT_PRIO_MAP_RESET         0x00fac688u

#define CT_PORT_PREEMPT                0x0cu
#define CT_PORT_PREEMPT_CLASS_SHIFT(tc) (tc)
#define CT_PORT_PREEMPT_CLASS_MASK(tc) (0x1u << (tc))
#define CT_PORT_PREEMPT_RESET          0x00000000u

#define CT_PORT_QUEUE_LIMIT            0x10u
#define CT_PORT_QUEUE_LIMIT_CELLS_SHIFT 0u
#define CT_PORT_QUEUE_LIMIT_CELLS_MASK 0x00001fffu
#define CT_PORT_QUEUE_LIMIT_RESET      512u

#define CT_PORT_LIMIT                  0x14u
#define CT_PORT_LIMIT_CELLS_SHIFT      0u
#define CT_PORT_LIMIT_CELLS_MASK       0x00001fffu
#define CT_PORT_LIMIT_RESET            1536u

/* gate control list of the port, taken when the list starts */
#define CT_PORT_GCL_LEN                0x18u
#define CT_PORT_GCL_LEN_ENTRIES_SHIFT  0u
#define CT_PORT_GCL_LEN_ENTRIES_MASK   0x000001ffu
#define CT_PORT_GCL_LEN_RESET          0u

#define CT_PORT_CYCLE_TIME             0x1cu
#define CT_PORT_CYCLE_TIME_NS_SHIFT    0u
#define CT_PORT_CYCLE_TIME_NS_MASK     0xffffffffu
#define CT_PORT_CYCLE_TIME_RESET       0u

#define CT_PORT_CYCLE_EXT              0x20u
#define CT_PORT_CYCLE_EXT_NS_SHIFT     0u
#define CT_PORT_CYCLE_EXT_NS_MASK      0xffffffffu
#define CT_PORT_CYCLE_EXT_RESET        0u

/* hold and release advances of hold_o */
#define CT_PORT_HOLD_ADV               0x24u
#define CT_PORT_HOLD_ADV_NS_SHIFT      0u
#define CT_PORT_HOLD_ADV_NS_MASK       0x00000fffu
#define CT_PORT_HOLD_ADV_RESET         0u

#define CT_PORT_REL_ADV                0x28u
#define CT_PORT_REL_ADV_NS_SHIFT       0u
#define CT_PORT_REL_ADV_NS_MASK        0x00000fffu
#define CT_PORT_REL_ADV_RESET          0u

/* an ARM fails while any admin advance is above this */
#define CT_PORT_ADV_MAX_NS             640u

/* credit-based shapers, two per port; slopes in 2^-20 bit per ns, credit limits in bits */
#define CT_NUM_SHAPERS                 2u
#define CT_PORT_CBS_CTRL               0x2cu
#define CT_PORT_CBS_CTRL_EN_SHIFT(s)   (8u * (s))
#define CT_PORT_CBS_CTRL_EN_MASK(s)    (0x1u << CT_PORT_CBS_CTRL_EN_SHIFT(s))
#define CT_PORT_CBS_CTRL_CLASS_SHIFT(s) (8u * (s) + 4u)
#define CT_PORT_CBS_CTRL_CLASS_MASK(s) (0x7u << CT_PORT_CBS_CTRL_CLASS_SHIFT(s))
#define CT_PORT_CBS_CTRL_RESET         0u

#define CT_PORT_CBS_IDLE(s)            (0x60u + 0x10u * (s))
#define CT_PORT_CBS_IDLE_SLOPE_SHIFT   0u
#define CT_PORT_CBS_IDLE_SLOPE_MASK    0x00ffffffu
#define CT_PORT_CBS_IDLE_RESET         0u

#define CT_PORT_CBS_SEND(s)            (0x64u + 0x10u * (s))
#define CT_PORT_CBS_SEND_SLOPE_SHIFT   0u
#define CT_PORT_CBS_SEND_SLOPE_MASK    0x00ffffffu
#define CT_PORT_CBS_SEND_RESET         0u

#define CT_PORT_CBS_HI(s)              (0x68u + 0x10u * (s))
#define CT_PORT_CBS_HI_BITS_SHIFT      0u
#define CT_PORT_CBS_HI_BITS_MASK       0x000fffffu
#define CT_PORT_CBS_HI_RESET           0u

#define CT_PORT_CBS_LO(s)              (0x6cu + 0x10u * (s))
#define CT_PORT_CBS_LO_BITS_SHIFT      0u
#define CT_PORT_CBS_LO_BITS_MASK       0x000fffffu
#define CT_PORT_CBS_LO_RESET           0u

/* slope unit and port rates in it */
#define CT_CBS_SLOPE_SHIFT             20u
#define CT_CBS_RATE_10G                10485760u
#define CT_CBS_RATE_2G5                2621440u
#define CT_CBS_RATE_1G                 1048576u
#define CT_CBS_RATE_100M               104858u

/* per-class maximum SDU in bytes of the copy on the wire, 0 for no limit */
#define CT_PORT_MAX_SDU(tc)            (0x40u + 4u * (tc))
#define CT_PORT_MAX_SDU_BYTES_SHIFT    0u
#define CT_PORT_MAX_SDU_BYTES_MASK     0x00000fffu
#define CT_PORT_MAX_SDU_RESET          0u

/* per-port counters, wrapping; the byte counters are 64 bits, high word latched by the low-word read */
#define CT_CNT_BASE                    0x2000u
#define CT_CNT_ADDR(port, counter)     (CT_CNT_BASE + 0x80u * (port) + 4u * (counter))
#define CT_CNT_RX_FRAMES               0u
#define CT_CNT_RX_BYTES                1u
#define CT_CNT_RX_PASSED               2u
#define CT_CNT_DROP_ABORTED            3u
#define CT_CNT_DROP_MAC_ERROR          4u
#define CT_CNT_DROP_LENGTH             5u
#define CT_CNT_DROP_NO_BUFFER          6u
#define CT_CNT_DROP_VLAN_FILTER        7u
#define CT_CNT_DROP_NO_DEST            8u
#define CT_CNT_DROP_SDU                9u
#define CT_CNT_DROP_GATE_CLOSED        10u
#define CT_CNT_DROP_METER_RED          11u
#define CT_CNT_DROP_SEQ_DISCARD        12u
#define CT_CNT_TX_ENQUEUED             13u
#define CT_CNT_DROP_QUEUE_FULL         14u
#define CT_CNT_DROP_OVERRUN            15u
#define CT_CNT_TX_EXPRESS              16u
#define CT_CNT_TX_PREEMPT              17u
#define CT_CNT_TX_BYTES                18u
#define CT_CNT_LEARN_FAIL              19u
#define CT_CNT_RX_BYTES_HI             20u
#define CT_CNT_TX_BYTES_HI             21u
#define CT_CNT_NUM                     22u

/* per-class counters of the egress port, 32 bits, wrapping */
#define CT_CLASS_CNT_BASE              0x2400u
#define CT_CLASS_CNT_ADDR(port, word)  (CT_CLASS_CNT_BASE + 0x40u * (port) + 4u * (word))
#define CT_CLASS_CNT_TX(tc)            (tc)
#define CT_CLASS_CNT_DROP(tc)          (8u + (tc))
#define CT_CLASS_CNT_NUM               16u

/*
 * table entries in TBL_DATA: bit n of an entry is bit (n % 32) of TBL_DATA(n / 32),
 * fields as bit offset and width
 */
#define CT_TBL_ENTRY_VALID_BIT         511u

/* stream identification key types */
#define CT_SID_METHOD_IP               0u
#define CT_SID_METHOD_DEST             1u
#define CT_SID_METHOD_SOURCE           2u

/* stream identification entry */
#define CT_SID_DST_PORT_OFFSET         0u
#define CT_SID_DST_PORT_WIDTH          16u
#define CT_SID_SRC_PORT_OFFSET         16u
#define CT_SID_SRC_PORT_WIDTH          16u
#define CT_SID_PROTOCOL_OFFSET         32u
#define CT_SID_PROTOCOL_WIDTH          8u
#define CT_SID_DSCP_OFFSET             40u
#define CT_SID_DSCP_WIDTH              6u
#define CT_SID_DST_IP_OFFSET           46u
#define CT_SID_DST_IP_WIDTH            128u
#define CT_SID_SRC_IP_OFFSET           174u
#define CT_SID_SRC_IP_WIDTH            128u
#define CT_SID_IPV6_OFFSET             302u
#define CT_SID_IPV6_WIDTH              1u
#define CT_SID_VID_OFFSET              303u
#define CT_SID_VID_WIDTH               12u
#define CT_SID_MAC_OFFSET              315u
#define CT_SID_MAC_WIDTH               48u
#define CT_SID_METHOD_OFFSET           363u
#define CT_SID_METHOD_WIDTH            2u
#define CT_SID_KEY_OFFSET              0u
#define CT_SID_KEY_WIDTH               365u
#define CT_SID_STREAM_OFFSET           365u
#define CT_SID_STREAM_WIDTH            10u

/* forwarding database entry, FLUSH takes a port mask in the ports field (0 is all ports) */
#define CT_FDB_MAC_OFFSET              0u
#define CT_FDB_MAC_WIDTH               48u
#define CT_FDB_VID_OFFSET              48u
#define CT_FDB_VID_WIDTH               12u
#define CT_FDB_PORTS_OFFSET            60u
#define CT_FDB_PORTS_WIDTH             8u
#define CT_FDB_STATIC_OFFSET           68u
#define CT_FDB_STATIC_WIDTH            1u
/* age of an entry, returned by READ and LOOKUP only */
#define CT_FDB_AGE_OFFSET              69u
#define CT_FDB_AGE_WIDTH               2u

/* VLAN entry */
#define CT_VLAN_MEMBER_OFFSET          0u
#define CT_VLAN_MEMBER_WIDTH           8u
#define CT_VLAN_UNTAGGED_OFFSET        8u
#define CT_VLAN_UNTAGGED_WIDTH         8u

/* gate control list entry, index port * CT_GCL_DEPTH + entry */
#define CT_GCL_DEPTH                   256u
#define CT_GCL_INDEX(port, entry)      (CT_GCL_DEPTH * (port) + (entry))
#define CT_GCL_INTERVAL_OFFSET         0u
#define CT_GCL_INTERVAL_WIDTH          32u
#define CT_GCL_GATES_OFFSET            32u
#define CT_GCL_GATES_WIDTH             8u
#define CT_GCL_OP_OFFSET               40u
#define CT_GCL_OP_WIDTH                2u
#define CT_GCL_SET_GATES               0u
#define CT_GCL_SET_AND_HOLD            1u
#define CT_GCL_SET_AND_RELEASE         2u

/* per-stream configuration entry */
#define CT_STREAM_MAX_SDU_OFFSET       0u
#define CT_STREAM_MAX_SDU_WIDTH        12u
#define CT_STREAM_OVERSIZE_BLOCK_OFFSET 12u
#define CT_STREAM_OVERSIZE_BLOCK_WIDTH 1u
#define CT_STREAM_GATE_EN_OFFSET       13u
#define CT_STREAM_GATE_EN_WIDTH        1u
#define CT_STREAM_GATE_OFFSET          14u
#define CT_STREAM_GATE_WIDTH           8u
#define CT_STREAM_METER_EN_OFFSET      22u
#define CT_STREAM_METER_EN_WIDTH       1u
#define CT_STREAM_METER_OFFSET         23u
#define CT_STREAM_METER_WIDTH          9u
#define CT_STREAM_REWRITE_EN_OFFSET    32u
#define CT_STREAM_REWRITE_EN_WIDTH     1u
#define CT_STREAM_RW_DA_OFFSET         33u
#define CT_STREAM_RW_DA_WIDTH          48u
#define CT_STREAM_RW_VID_OFFSET        81u
#define CT_STREAM_RW_VID_WIDTH         12u
#define CT_STREAM_RW_PCP_OFFSET        93u
#define CT_STREAM_RW_PCP_WIDTH         3u
#define CT_STREAM_SEQ_GEN_EN_OFFSET    96u
#define CT_STREAM_SEQ_GEN_EN_WIDTH     1u
#define CT_STREAM_SEQ_RCVY_EN_OFFSET   97u
#define CT_STREAM_SEQ_RCVY_EN_WIDTH    1u
#define CT_STREAM_SPLIT_EN_OFFSET      98u
#define CT_STREAM_SPLIT_EN_WIDTH       1u
#define CT_STREAM_SPLIT_PORTS_OFFSET   99u
#define CT_STREAM_SPLIT_PORTS_WIDTH    8u
#define CT_STREAM_RTAG_PORTS_OFFSET    107u
#define CT_STREAM_RTAG_PORTS_WIDTH     8u

#endif
