#ifndef HFH_REGS_H
#define HFH_REGS_H

/* GLOBAL */
#define HFH_ID                          0x0000u
#define HFH_ID_VALUE                    0x48460100u
#define HFH_ID_MINOR_SHIFT              0u
#define HFH_ID_MINOR_MASK               0x000000FFu
#define HFH_ID_MAJOR_SHIFT              8u
#define HFH_ID_MAJOR_MASK               0x0000FF00u
#define HFH_ID_CODE_SHIFT               16u
#define HFH_ID_CODE_MASK                0xFFFF0000u

#define HFH_CTRL                        0x0004u
#define HFH_CTRL_UL_RESET_SHIFT         0u
#define HFH_CTRL_UL_RESET_MASK          0x00000001u
#define HFH_CTRL_DL_RESET_SHIFT         1u
#define HFH_CTRL_DL_RESET_MASK          0x00000002u
#define HFH_CTRL_CNT_CLEAR_SHIFT        4u
#define HFH_CTRL_CNT_CLEAR_MASK         0x00000010u
#define HFH_CTRL_UL_SWITCH_SHIFT        8u
#define HFH_CTRL_UL_SWITCH_MASK         0x00000100u
#define HFH_CTRL_DL_SWITCH_SHIFT        9u
#define HFH_CTRL_DL_SWITCH_MASK         0x00000200u

#define HFH_STATUS                      0x0008u
#define HFH_STATUS_POOL_BUSY_SHIFT      0u
#define HFH_STATUS_POOL_BUSY_MASK       0x00000001u
#define HFH_STATUS_UL_CLEARED_SHIFT     1u
#define HFH_STATUS_UL_CLEARED_MASK      0x00000002u
#define HFH_STATUS_PORT_RULE_SHIFT      4u
#define HFH_STATUS_PORT_RULE_MASK       0x00000030u
#define HFH_STATUS_PORT_SHIFT           8u
#define HFH_STATUS_PORT_MASK            0x00000300u
#define HFH_STATUS_FLOW_RULE_SHIFT      12u
#define HFH_STATUS_FLOW_RULE_MASK       0x00003000u
#define HFH_STATUS_FLOW_SHIFT           16u
#define HFH_STATUS_FLOW_MASK            0x003F0000u
#define HFH_STATUS_FLOW_DL_SHIFT        23u
#define HFH_STATUS_FLOW_DL_MASK         0x00800000u

/* PORT_CTRL write results in STATUS.PORT_RULE */
#define HFH_PORT_RULE_NONE              0u
#define HFH_PORT_RULE_OPTION            1u
#define HFH_PORT_RULE_RING              2u
#define HFH_PORT_RULE_UNITS             3u

/* UL_FLOW and DL_FLOW write results in STATUS.FLOW_RULE */
#define HFH_FLOW_RULE_NONE              0u
#define HFH_FLOW_RULE_LOCKED            1u
#define HFH_FLOW_RULE_COMPRESSION       2u
#define HFH_FLOW_RULE_EXPANDS           3u

#define HFH_FREE_PAGES                  0x000Cu
#define HFH_FREE_PAGES_COUNT_SHIFT      0u
#define HFH_FREE_PAGES_COUNT_MASK       0x000007FFu

/* Bits 23:0 follow the global counter numbers below. */
#define HFH_ERR_STATUS                  0x0010u
#define HFH_ERR_GLOBAL_SHIFT            0u
#define HFH_ERR_GLOBAL_MASK             0x00FFFFFFu
#define HFH_ERR_UL_FLOW_SHIFT           24u
#define HFH_ERR_UL_FLOW_MASK            0x01000000u
#define HFH_ERR_DL_FLOW_SHIFT           25u
#define HFH_ERR_DL_FLOW_MASK            0x02000000u
#define HFH_ERR_UL_REFUSED_SHIFT        26u
#define HFH_ERR_UL_REFUSED_MASK         0x04000000u
#define HFH_ERR_DL_REFUSED_SHIFT        27u
#define HFH_ERR_DL_REFUSED_MASK         0x08000000u
#define HFH_ERR_UL_SWITCHED_SHIFT       28u
#define HFH_ERR_UL_SWITCHED_MASK        0x10000000u
#define HFH_ERR_DL_SWITCHED_SHIFT       29u
#define HFH_ERR_DL_SWITCHED_MASK        0x20000000u
#define HFH_ERR_CW_DL_SHIFT             30u
#define HFH_ERR_CW_DL_MASK              0x40000000u
#define HFH_ERR_ALL_MASK                0x7FFFFFFFu

#define HFH_IRQ_MASK                    0x0014u
#define HFH_IRQ_MASK_RESET              0x7FFFFFFFu

#define HFH_TABLE_STATUS                0x0018u
#define HFH_TABLE_STATUS_UL_COPY_SHIFT          0u
#define HFH_TABLE_STATUS_UL_COPY_MASK           0x00000001u
#define HFH_TABLE_STATUS_UL_BUSY_SHIFT          1u
#define HFH_TABLE_STATUS_UL_BUSY_MASK           0x00000002u
#define HFH_TABLE_STATUS_UL_DONE_SHIFT          2u
#define HFH_TABLE_STATUS_UL_DONE_MASK           0x00000004u
#define HFH_TABLE_STATUS_UL_REFUSED_SHIFT       3u
#define HFH_TABLE_STATUS_UL_REFUSED_MASK        0x00000008u
#define HFH_TABLE_STATUS_UL_PORT_COPY_SHIFT     4u
#define HFH_TABLE_STATUS_UL_PORT_COPY_MASK      0x000000F0u
#define HFH_TABLE_STATUS_UL_PORT_PENDING_SHIFT  8u
#define HFH_TABLE_STATUS_UL_PORT_PENDING_MASK   0x00000F00u
#define HFH_TABLE_STATUS_DL_COPY_SHIFT          16u
#define HFH_TABLE_STATUS_DL_COPY_MASK           0x00010000u
#define HFH_TABLE_STATUS_DL_BUSY_SHIFT          17u
#define HFH_TABLE_STATUS_DL_BUSY_MASK           0x00020000u
#define HFH_TABLE_STATUS_DL_DONE_SHIFT          18u
#define HFH_TABLE_STATUS_DL_DONE_MASK           0x00040000u
#define HFH_TABLE_STATUS_DL_REFUSED_SHIFT       19u
#define HFH_TABLE_STATUS_DL_REFUSED_MASK        0x00080000u
#define HFH_TABLE_STATUS_DL_PORT_COPY_SHIFT     20u
#define HFH_TABLE_STATUS_DL_PORT_COPY_MASK      0x00F00000u
#define HFH_TABLE_STATUS_DL_PORT_PENDING_SHIFT  24u
#define HFH_TABLE_STATUS_DL_PORT_PENDING_MASK   0x0F000000u

#define HFH_UL_CHECK                    0x001Cu
#define HFH_DL_CHECK                    0x0020u
#define HFH_CHECK_RULE_SHIFT            0u
#define HFH_CHECK_RULE_MASK             0x0000000Fu
#define HFH_CHECK_INDEX_SHIFT           8u
#define HFH_CHECK_INDEX_MASK            0x00003F00u

/* Table check results */
#define HFH_RULE_NONE                   0u
#define HFH_RULE_RANGE                  1u
#define HFH_RULE_RANGE_OVERLAP          2u
#define HFH_RULE_FLOW                   3u
#define HFH_RULE_FLOW_TWICE             4u
#define HFH_RULE_ODD_OFFSET             5u
#define HFH_RULE_ORDER                  6u
#define HFH_RULE_OVERLAP                7u
#define HFH_RULE_CAPACITY               8u

/* ETHERNET */
#define HFH_DEST_MAC_LO                 0x0100u
#define HFH_DEST_MAC_HI                 0x0104u
#define HFH_SRC_MAC_LO                  0x0108u
#define HFH_SRC_MAC_HI                  0x010Cu
#define HFH_LOCAL_MAC_LO                0x0110u
#define HFH_LOCAL_MAC_HI                0x0114u
#define HFH_MAC_LO_SHIFT                0u
#define HFH_MAC_LO_MASK                 0xFFFFFFFFu
#define HFH_MAC_HI_SHIFT                0u
#define HFH_MAC_HI_MASK                 0x0000FFFFu

#define HFH_VLAN                        0x0118u
#define HFH_VLAN_TCI_SHIFT              0u
#define HFH_VLAN_TCI_MASK               0x0000FFFFu
#define HFH_VLAN_ENABLE_SHIFT           16u
#define HFH_VLAN_ENABLE_MASK            0x00010000u
#define HFH_VLAN_RX_CHECK_SHIFT         17u
#define HFH_VLAN_RX_CHECK_MASK          0x00020000u

#define HFH_ETHERTYPE                   0x011Cu
#define HFH_ETHERTYPE_RESET             0x0000AEFEu
#define HFH_ETHERTYPE_VALUE_SHIFT       0u
#define HFH_ETHERTYPE_VALUE_MASK        0x0000FFFFu

#define HFH_ECPRI                       0x0120u
#define HFH_ECPRI_RESET                 0x00818001u
#define HFH_ECPRI_REVISION_SHIFT        0u
#define HFH_ECPRI_REVISION_MASK         0x0000000Fu
#define HFH_ECPRI_IQ_TYPE_SHIFT         8u
#define HFH_ECPRI_IQ_TYPE_MASK          0x0000FF00u
#define HFH_ECPRI_CW_TYPE_SHIFT         16u
#define HFH_ECPRI_CW_TYPE_MASK          0x00FF0000u

#define HFH_MAX_DATA_FIELD              0x0124u
#define HFH_MAX_DATA_FIELD_RESET        1500u
#define HFH_MAX_DATA_FIELD_MIN          46u
#define HFH_MAX_DATA_FIELD_MAX          9000u
#define HFH_MAX_DATA_FIELD_VALUE_SHIFT  0u
#define HFH_MAX_DATA_FIELD_VALUE_MASK   0x00003FFFu

/* CPRI PORTS, p = 0 to 3 */
#define HFH_PORT_BASE                   0x0200u
#define HFH_PORT_STRIDE                 0x0010u
#define HFH_PORT_CTRL_OFFSET            0x0u
#define HFH_UL_RING_OFFSET              0x4u
#define HFH_TX_OFFSET_OFFSET            0x8u
#define HFH_SUBCHANNEL2_OFFSET          0xCu
#define HFH_PORT_CTRL(p)     (HFH_PORT_BASE + HFH_PORT_STRIDE * (p) + HFH_PORT_CTRL_OFFSET)
#define HFH_UL_RING(p)       (HFH_PORT_BASE + HFH_PORT_STRIDE * (p) + HFH_UL_RING_OFFSET)
#define HFH_TX_OFFSET(p)     (HFH_PORT_BASE + HFH_PORT_STRIDE * (p) + HFH_TX_OFFSET_OFFSET)
#define HFH_SUBCHANNEL2(p)   (HFH_PORT_BASE + HFH_PORT_STRIDE * (p) + HFH_SUBCHANNEL2_OFFSET)

#define HFH_PORT_CTRL_ENABLE_SHIFT      0u
#define HFH_PORT_CTRL_ENABLE_MASK       0x00000001u
#define HFH_PORT_CTRL_OPTION_SHIFT      4u
#define HFH_PORT_CTRL_OPTION_MASK       0x000000F0u
#define HFH_PORT_CTRL_OPTION_MAX        11u
#define HFH_UL_RING_BASE_SHIFT          0u
#define HFH_UL_RING_BASE_MASK           0x000003FFu
#define HFH_UL_RING_BFS_SHIFT           16u
#define HFH_UL_RING_BFS_MASK            0x003F0000u
#define HFH_UL_RING_PAGE_LIMIT          136u
#define HFH_MAX_UNITS                   96u
#define HFH_TX_OFFSET_VALUE_SHIFT       0u
#define HFH_TX_OFFSET_VALUE_MASK        0x003FFFFFu
#define HFH_TX_OFFSET_MAX               3340799u

/* CONTROL-WORD TUNNEL, p = 0 to 3, builds with the tunnel only */
#define HFH_CW_BASE                     0x0300u
#define HFH_CW_STRIDE                   0x0010u
#define HFH_CW_NS_LOW_OFFSET            0x0u
#define HFH_CW_NS_HIGH_OFFSET           0x4u
#define HFH_CW_CTRL_OFFSET              0x8u
#define HFH_CW_NS_LOW(p)     (HFH_CW_BASE + HFH_CW_STRIDE * (p) + HFH_CW_NS_LOW_OFFSET)
#define HFH_CW_NS_HIGH(p)    (HFH_CW_BASE + HFH_CW_STRIDE * (p) + HFH_CW_NS_HIGH_OFFSET)
#define HFH_CW_CTRL(p)       (HFH_CW_BASE + HFH_CW_STRIDE * (p) + HFH_CW_CTRL_OFFSET)

#define HFH_CW_NS_LOW_NS_SHIFT          1u
#define HFH_CW_NS_LOW_NS_MASK           0xFFFFFFFEu
#define HFH_CW_NS_HIGH_NS_SHIFT         0u
#define HFH_CW_NS_HIGH_NS_MASK          0xFFFFFFFFu
#define HFH_CW_CTRL_XS_SHIFT            0u
#define HFH_CW_CTRL_XS_MASK             0x0000000Fu
#define HFH_CW_CTRL_SEQ_WINDOW_SHIFT    16u
#define HFH_CW_CTRL_SEQ_WINDOW_MASK     0xFFFF0000u

/* FLOWS, f = 0 to 63 */
#define HFH_UL_FLOW_BASE                0x1000u
#define HFH_DL_FLOW_BASE                0x2000u
#define HFH_FLOW_STRIDE                 0x0010u
#define HFH_FLOW_FORMAT_OFFSET          0x0u
#define HFH_UL_BUDGET_OFFSET            0x4u
#define HFH_DL_SLOT_OFFSET              0x4u
#define HFH_DL_MAP_OFFSET               0x8u
#define HFH_DL_SEQ_OFFSET               0xCu
#define HFH_UL_FLOW(f)       (HFH_UL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_FLOW_FORMAT_OFFSET)
#define HFH_UL_BUDGET(f)     (HFH_UL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_UL_BUDGET_OFFSET)
#define HFH_DL_FLOW(f)       (HFH_DL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_FLOW_FORMAT_OFFSET)
#define HFH_DL_SLOT(f)       (HFH_DL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_DL_SLOT_OFFSET)
#define HFH_DL_MAP(f)        (HFH_DL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_DL_MAP_OFFSET)
#define HFH_DL_SEQ(f)        (HFH_DL_FLOW_BASE + HFH_FLOW_STRIDE * (f) + HFH_DL_SEQ_OFFSET)

/* UL_FLOW and DL_FLOW share their layout, FLOW_BUSY exists in DL_FLOW only */
#define HFH_FLOW_ENABLE_SHIFT           0u
#define HFH_FLOW_ENABLE_MASK            0x00000001u
#define HFH_FLOW_COMPRESSED_SHIFT       1u
#define HFH_FLOW_COMPRESSED_MASK        0x00000002u
#define HFH_FLOW_PORT_SHIFT             2u
#define HFH_FLOW_PORT_MASK              0x0000000Cu
#define HFH_FLOW_WIDTH_SHIFT            4u
#define HFH_FLOW_WIDTH_MASK             0x000001F0u
#define HFH_FLOW_N_LOG2_SHIFT           9u
#define HFH_FLOW_N_LOG2_MASK            0x00000E00u
#define HFH_FLOW_SAMPLES_SHIFT          16u
#define HFH_FLOW_SAMPLES_MASK           0x01FF0000u
#define HFH_FLOW_MANTISSA_SHIFT         25u
#define HFH_FLOW_MANTISSA_MASK          0x3E000000u
#define HFH_FLOW_MANTISSA_MIN           8u
#define HFH_FLOW_MANTISSA_MAX           16u
#define HFH_FLOW_BUSY_SHIFT             31u
#define HFH_FLOW_BUSY_MASK              0x80000000u

#define HFH_UL_BUDGET_VALUE_SHIFT       0u
#define HFH_UL_BUDGET_VALUE_MASK        0x000000FFu
#define HFH_DL_SLOT_BYTES_SHIFT         0u
#define HFH_DL_SLOT_BYTES_MASK          0x00003FFFu
#define HFH_DL_MAP_BASE_SHIFT           0u
#define HFH_DL_MAP_BASE_MASK            0x000007FFu
#define HFH_DL_MAP_SIZE_SHIFT           16u
#define HFH_DL_MAP_SIZE_MASK            0x07FF0000u
#define HFH_DL_SEQ_WINDOW_SHIFT         0u
#define HFH_DL_SEQ_WINDOW_MASK          0x0000FFFFu

/* CONTAINER TABLES, copy c = 0 (A) or 1 (B), entry i = 0 to 63, port p = 0 to 3 */
#define HFH_UL_TABLE_BASE               0x4000u
#define HFH_DL_TABLE_BASE               0x4800u
#define HFH_TABLE_COPY_STRIDE           0x0400u
#define HFH_TABLE_ENTRY_OFFSET          0x000u
#define HFH_TABLE_RANGE_OFFSET          0x100u
#define HFH_UL_TABLE_ENTRY(c, i) \
  (HFH_UL_TABLE_BASE + HFH_TABLE_COPY_STRIDE * (c) + HFH_TABLE_ENTRY_OFFSET + 4u * (i))
#define HFH_UL_TABLE_RANGE(c, p) \
  (HFH_UL_TABLE_BASE + HFH_TABLE_COPY_STRIDE * (c) + HFH_TABLE_RANGE_OFFSET + 4u * (p))
#define HFH_DL_TABLE_ENTRY(c, i) \
  (HFH_DL_TABLE_BASE + HFH_TABLE_COPY_STRIDE * (c) + HFH_TABLE_ENTRY_OFFSET + 4u * (i))
#define HFH_DL_TABLE_RANGE(c, p) \
  (HFH_DL_TABLE_BASE + HFH_TABLE_COPY_STRIDE * (c) + HFH_TABLE_RANGE_OFFSET + 4u * (p))

#define HFH_ENTRY_FLOW_SHIFT            0u
#define HFH_ENTRY_FLOW_MASK             0x0000003Fu
#define HFH_ENTRY_OFFSET_SHIFT          16u
#define HFH_ENTRY_OFFSET_MASK           0x1FFF0000u
#define HFH_RANGE_FIRST_SHIFT           0u
#define HFH_RANGE_FIRST_MASK            0x0000003Fu
#define HFH_RANGE_COUNT_SHIFT           8u
#define HFH_RANGE_COUNT_MASK            0x00007F00u
#define HFH_RANGE_FLEXIBLE_SHIFT        16u
#define HFH_RANGE_FLEXIBLE_MASK         0x00010000u

/* COUNTERS, flow f = 0 to 63, counter n as numbered below */
#define HFH_FLOW_CNT_BASE               0x8000u
#define HFH_FLOW_CNT_STRIDE             0x0040u
#define HFH_GLOBAL_CNT_BASE             0x9000u
#define HFH_FLOW_CNT(f, n)   (HFH_FLOW_CNT_BASE + HFH_FLOW_CNT_STRIDE * (f) + 4u * (n))
#define HFH_GLOBAL_CNT(n)    (HFH_GLOBAL_CNT_BASE + 4u * (n))

#define HFH_CNT_UL_SENT                 0u
#define HFH_CNT_UL_DROPPED              1u
#define HFH_CNT_UL_DEADLINE             2u
#define HFH_CNT_DL_ACCEPTED             3u
#define HFH_CNT_DL_LATE                 4u
#define HFH_CNT_DL_EARLY                5u
#define HFH_CNT_DL_DUPLICATE            6u
#define HFH_CNT_DL_SEQUENCE             7u
#define HFH_CNT_DL_FORMAT               8u
#define HFH_CNT_DL_LOST                 9u
#define HFH_NUM_FLOW_CNT                10u

#define HFH_GCNT_RX_BAD_FRAME           0u
#define HFH_GCNT_RX_FILTERED            1u
#define HFH_GCNT_RX_OVERSIZE            2u
#define HFH_GCNT_RX_RUNT                3u
#define HFH_GCNT_RX_CHAIN_OVERRUN       4u
#define HFH_GCNT_RX_EXCESS_MSG          5u
#define HFH_GCNT_RX_UNKNOWN             6u
#define HFH_GCNT_RX_REVISION            7u
#define HFH_GCNT_POOL_EXHAUSTED         8u
#define HFH_GCNT_CW_DROPPED             9u
#define HFH_GCNT_TIMING_RESYNC          10u
#define HFH_GCNT_RX_FIFO_OVERFLOW       11u
#define HFH_GCNT_PORT0_SYNC_LOSS        12u
#define HFH_GCNT_PORT1_SYNC_LOSS        13u
#define HFH_GCNT_PORT2_SYNC_LOSS        14u
#define HFH_GCNT_PORT3_SYNC_LOSS        15u
#define HFH_GCNT_PORT0_SEQUENCE         16u
#define HFH_GCNT_PORT1_SEQUENCE         17u
#define HFH_GCNT_PORT2_SEQUENCE         18u
#define HFH_GCNT_PORT3_SEQUENCE         19u
#define HFH_GCNT_PORT0_UL_OVERRUN       20u
#define HFH_GCNT_PORT1_UL_OVERRUN       21u
#define HFH_GCNT_PORT2_UL_OVERRUN       22u
#define HFH_GCNT_PORT3_UL_OVERRUN       23u
#define HFH_NUM_GLOBAL_CNT              24u

/* CONTROL-WORD COUNTERS, p = 0 to 3, counter c as numbered below, builds with the tunnel only */
#define HFH_CW_CNT_BASE                 0x9080u
#define HFH_CW_CNT_STRIDE               0x0040u
#define HFH_CW_CNT(p, c)     (HFH_CW_CNT_BASE + HFH_CW_CNT_STRIDE * (p) + 4u * (c))

#define HFH_CW_CNT_SENT                 0u
#define HFH_CW_CNT_DROPPED              1u
#define HFH_CW_CNT_ACCEPTED             2u
#define HFH_CW_CNT_LATE                 3u
#define HFH_CW_CNT_EARLY                4u
#define HFH_CW_CNT_DUPLICATE            5u
#define HFH_CW_CNT_SEQUENCE             6u
#define HFH_CW_CNT_FORMAT               7u
#define HFH_CW_CNT_LOST                 8u
#define HFH_NUM_CW_CNT                  9u

#endif
