#ifndef CVY_REGS_H
#define CVY_REGS_H

/* register offsets (byte addresses) */
#define CVY_REG_ID 0x0000u
#define CVY_REG_VERSION 0x0004u
#define CVY_REG_STATUS 0x0008u
#define CVY_REG_FREE_CELLS 0x000cu
#define CVY_REG_IRQ_STATUS 0x0010u
#define CVY_REG_IRQ_ENABLE 0x0014u
#define CVY_REG_TUN_CFG 0x0020u
#define CVY_REG_TUN_FLUSH 0x0024u
#define CVY_REG_TUN_CTRL 0x0028u
#define CVY_REG_DELAY_BASE 0x0270u
#define CVY_REG_RATE_BASE 0x0300u
#define CVY_REG_RATE_STRIDE 0x0010u
#define CVY_REG_RATE_MODE 0x0000u
#define CVY_REG_RATE_COST 0x0004u
#define CVY_REG_RATE_BURST 0x0008u

/* security profiles */
#define CVY_REG_SEC_BASE 0x0500u
#define CVY_REG_SEC_STRIDE 0x0010u
#define CVY_REG_SEC_CFG 0x0000u
#define CVY_REG_SEC_WINDOW 0x0004u

/* key load, write only */
#define CVY_REG_KEY_VALUE0 0x0600u
#define CVY_REG_KEY_VALUE1 0x0604u
#define CVY_REG_KEY_VALUE2 0x0608u
#define CVY_REG_KEY_VALUE3 0x060cu
#define CVY_REG_KEY_CMD 0x0610u

/* per ethernet port block */
#define CVY_REG_PORT_BASE 0x0100u
#define CVY_REG_PORT_STRIDE 0x0040u
#define CVY_REG_PORT_SPEED 0x0000u
#define CVY_REG_TPL_CTRL 0x0004u
#define CVY_REG_TPL_DMAC_LO 0x0008u
#define CVY_REG_TPL_DMAC_HI 0x000cu
#define CVY_REG_TPL_SMAC_LO 0x0010u
#define CVY_REG_TPL_SMAC_HI 0x0014u
#define CVY_REG_TPL_VLAN 0x0018u
#define CVY_REG_TPL_IP_SRC 0x001cu
#define CVY_REG_TPL_IP_DST 0x0020u
#define CVY_REG_TPL_UDP 0x0024u
#define CVY_REG_TPL_IP 0x0028u

/* table command block */
#define CVY_REG_TBL_CMD 0x0200u
#define CVY_REG_TBL_KEY0 0x0210u
#define CVY_REG_TBL_KEY1 0x0214u
#define CVY_REG_TBL_MASK0 0x0218u
#define CVY_REG_TBL_MASK1 0x021cu
#define CVY_REG_TBL_ACT0 0x0220u
#define CVY_REG_TBL_ACT1 0x0224u
#define CVY_REG_TBL_ACT2 0x0228u
#define CVY_REG_TBL_ACT3 0x022cu
#define CVY_REG_TBL_HASH 0x0230u

/* state command block */
#define CVY_REG_ST_CMD 0x0240u
#define CVY_REG_ST_FRESH0 0x0250u
#define CVY_REG_ST_FRESH1 0x0254u
#define CVY_REG_ST_TIME0 0x0258u
#define CVY_REG_ST_TIME1 0x025cu
#define CVY_REG_ST_GEN 0x0260u

/* event counters, read only */
#define CVY_REG_DROP_CNT_BASE 0x0400u
#define CVY_REG_TXDROP_CNT_BASE 0x0480u
#define CVY_REG_ACCEPT_CNT 0x04f0u

/* drop log */
#define CVY_REG_LOG_COUNT 0x0800u
#define CVY_REG_LOG_LOST 0x0804u
#define CVY_REG_LOG_POP 0x0808u
#define CVY_REG_LOG_ENTRY0 0x0810u
#define CVY_REG_LOG_ENTRY1 0x0814u
#define CVY_REG_LOG_ENTRY2 0x0818u

/* arrayed registers */
#define CVY_PORT_REG(port, reg) (CVY_REG_PORT_BASE + (port) * CVY_REG_PORT_STRIDE + (reg))
#define CVY_DROP_CNT(reason) (CVY_REG_DROP_CNT_BASE + 4u * (reason))
#define CVY_TXDROP_CNT(egress) (CVY_REG_TXDROP_CNT_BASE + 4u * (egress))
#define CVY_RATE_REG(profile, reg) (CVY_REG_RATE_BASE + (profile) * CVY_REG_RATE_STRIDE + (reg))
#define CVY_SEC_REG(profile, reg) (CVY_REG_SEC_BASE + (profile) * CVY_REG_SEC_STRIDE + (reg))

/* register values and fields */
#define CVY_ID_VALUE 0x43565947u
#define CVY_VERSION_VALUE 0x00010000u
#define CVY_STATUS_INIT_DONE_BIT 0
#define CVY_STATUS_CMD_BUSY_BIT 1
#define CVY_STATUS_CMD_VALID_BIT 2
#define CVY_STATUS_ST_BUSY_BIT 3
#define CVY_STATUS_KEY_BUSY_BIT 4
#define CVY_TUN_CFG_ETYPE_LSB 0
#define CVY_TUN_CFG_UDP_PORT_LSB 16
#define CVY_TUN_CTRL_PACK_LSB 0
#define CVY_TUN_CTRL_ETYPE_EN_BIT 8
#define CVY_TUN_CTRL_UDP_EN_BIT 9
#define CVY_TPL_CTRL_UDP_BIT 0
#define CVY_TPL_CTRL_VLAN_BIT 1
#define CVY_TPL_CTRL_CLASS_LSB 2
#define CVY_TBL_CMD_OP_LSB 0
#define CVY_TBL_CMD_TGT_LSB 4
#define CVY_TBL_CMD_INDEX_LSB 16
#define CVY_ST_CMD_OP_LSB 0
#define CVY_ST_CMD_INDEX_LSB 16
#define CVY_TBL_HASH0_LSB 0
#define CVY_TBL_HASH1_LSB 16
#define CVY_IRQ_CMD_DONE_BIT 2
#define CVY_IRQ_DROP_LOGGED_BIT 0
#define CVY_IRQ_LOG_OVERFLOW_BIT 1
#define CVY_IRQ_TIME_STEP_BIT 3
#define CVY_IRQ_KEY_DONE_BIT 4
#define CVY_SEC_CFG_MAC_LEN_LSB 0
#define CVY_SEC_CFG_FRESH_LEN_LSB 8
#define CVY_SEC_CFG_FRESH_BITS_LSB 16
#define CVY_KEY_CMD_INDEX_LSB 0
#define CVY_KEY_VALUE_W 128
#define CVY_LOG_ENTRY_VALID_BIT 0
#define CVY_LOG_ENTRY_REASON_LSB 4
#define CVY_LOG_ENTRY_SOURCE_LSB 8
#define CVY_LOG_ENTRY_STATE_IDX_LSB 16
#define CVY_LOG_DEPTH 256u

/* reset values */
#define CVY_TUN_ETYPE_RESET 0x88b5u
#define CVY_TUN_UDP_PORT_RESET 49152u
#define CVY_TUN_FLUSH_RESET 10000u
#define CVY_DELAY_MIN_NS 500u
#define CVY_DELAY_MAX_NS 20000u
#define CVY_PORT_SPEED_RESET 10u
#define CVY_TPL_TTL_RESET 64u

/* table and state commands */
#define CVY_TBL_OP_WRITE 1u
#define CVY_TBL_OP_READ 2u
#define CVY_TBL_OP_INVALIDATE 3u
#define CVY_TBL_TGT_EXACT 0u
#define CVY_TBL_TGT_TERN 1u
#define CVY_TBL_TGT_DEFAULT 2u
#define CVY_ST_OP_INIT 1u
#define CVY_ST_OP_READ 2u
#define CVY_TBL_CMD(op, target, index)                                        \
  (((op) << CVY_TBL_CMD_OP_LSB) | ((target) << CVY_TBL_CMD_TGT_LSB) |        \
   ((index) << CVY_TBL_CMD_INDEX_LSB))
#define CVY_ST_CMD(op, index) (((op) << CVY_ST_CMD_OP_LSB) | ((index) << CVY_ST_CMD_INDEX_LSB))

/* security profiles and keys */
#define CVY_NUM_PROF 16u
#define CVY_NUM_KEY 64u
#define CVY_MAC_LEN_MIN 3u
#define CVY_MAC_LEN_MAX 16u
#define CVY_FRESH_LEN_MAX 4u
#define CVY_SEC_CFG(mac_len, fresh_len, fresh_bits)                           \
  (((mac_len) << CVY_SEC_CFG_MAC_LEN_LSB) |                                   \
   ((fresh_len) << CVY_SEC_CFG_FRESH_LEN_LSB) |                               \
   ((fresh_bits) << CVY_SEC_CFG_FRESH_BITS_LSB))
#define CVY_KEY_CMD(index) ((index) << CVY_KEY_CMD_INDEX_LSB)

/* table sizes; an exact index is way * 4096 + slot * 2048 + row */
#define CVY_EXACT_ROWS 2048u
#define CVY_TERN_ENTRIES 64u
#define CVY_NUM_DEFAULT 24u
#define CVY_NUM_STATE 4184u
#define CVY_EXACT_INDEX(way, slot, row) ((way) * 4096u + (slot) * 2048u + (row))

/* ports */
#define CVY_NUM_CAN 16u
#define CVY_NUM_ETH 4u
#define CVY_NUM_PORT 20u
#define CVY_PORT_ETH0 16u

/* key layout (41 bits) */
#define CVY_KEY_W 41
#define CVY_KEY_SRC_LSB 34
#define CVY_KEY_TYPE_LSB 39
#define CVY_KEY_TYPE_CAN 0u
#define CVY_KEY_TYPE_ETH 1u
#define CVY_KEY_TYPE_UDP 2u
#define CVY_KEY_CAN_ID_LSB 0
#define CVY_KEY_CAN_IDE_BIT 29
#define CVY_KEY_CAN_BUS_LSB 30
#define CVY_KEY_ETH_TYPE_LSB 0
#define CVY_KEY_ETH_VID_LSB 16

/* action layout (121 bits) */
#define CVY_ACT_W 121
#define CVY_ACT_DEST_LSB 0
#define CVY_ACT_CAN_ID_EN_BIT 20
#define CVY_ACT_CAN_ID_LSB 21
#define CVY_ACT_CAN_IDE_BIT 50
#define CVY_ACT_VLAN_OP_LSB 51
#define CVY_ACT_VID_LSB 53
#define CVY_ACT_PCP_LSB 65
#define CVY_ACT_RATE_PROF_LSB 68
#define CVY_ACT_SEC_PROF_LSB 72
#define CVY_ACT_KEY_IDX_LSB 76
#define CVY_ACT_DATA_ID_LSB 82
#define CVY_ACT_DELAYED_BIT 98
#define CVY_ACT_DELAY_CLASS_LSB 99
#define CVY_ACT_ETH_CLASS_LSB 102
#define CVY_ACT_STATE_IDX_LSB 104
#define CVY_ACT_GEN_LSB 117
#define CVY_VLAN_KEEP 0u
#define CVY_VLAN_SET 1u
#define CVY_VLAN_REMOVE 2u

/* drop reasons, the index of DROP_CNT */
#define CVY_RSN_NONE 0u
#define CVY_RSN_NO_ROUTE 1u
#define CVY_RSN_RATE 2u
#define CVY_RSN_MAC 3u
#define CVY_RSN_FRESHNESS 4u
#define CVY_RSN_REPLACED 5u
#define CVY_RSN_RX_ERROR 6u
#define CVY_RSN_TUN_FORMAT 7u
#define CVY_RSN_LENGTH 8u
#define CVY_RSN_SHORT_SECURED 9u
#define CVY_RSN_INVALID_KEY 10u
#define CVY_RSN_BUF_FULL 11u
#define CVY_RSN_ROQ_FULL 12u
#define CVY_RSN_EGR_FULL 13u

/* banked counters */
#define CVY_REG_CNT_SNAP 0x0900u
#define CVY_REG_CNT_STATUS 0x0904u
#define CVY_REG_ROUTE_CNT_CMD 0x0908u
#define CVY_REG_ROUTE_ACCEPT 0x090cu
#define CVY_REG_ROUTE_DROP 0x0910u
#define CVY_REG_SNAP_DROP_BASE 0x0a00u
#define CVY_REG_SNAP_ACCEPT 0x0a40u
#define CVY_REG_SNAP_STEP 0x0a44u
#define CVY_REG_SNAP_TXDROP_BASE 0x0a80u
#define CVY_REG_SNAP_RX_FRAMES_BASE 0x0b00u
#define CVY_REG_SNAP_RX_BYTES_BASE 0x0b80u
#define CVY_REG_SNAP_TX_FRAMES_BASE 0x0c00u
#define CVY_REG_SNAP_TX_BYTES_BASE 0x0c80u
#define CVY_CNT_STATUS_SNAP_BUSY_BIT 0
#define CVY_CNT_STATUS_ROUTE_BUSY_BIT 1
#define CVY_COUNTER_W 32
#define CVY_SNAP_DROP(reason) (CVY_REG_SNAP_DROP_BASE + 4u * (reason))
#define CVY_SNAP_TXDROP(egress) (CVY_REG_SNAP_TXDROP_BASE + 4u * (egress))
#define CVY_SNAP_RX_FRAMES(port) (CVY_REG_SNAP_RX_FRAMES_BASE + 4u * (port))
#define CVY_SNAP_RX_BYTES(port) (CVY_REG_SNAP_RX_BYTES_BASE + 4u * (port))
#define CVY_SNAP_TX_FRAMES(port) (CVY_REG_SNAP_TX_FRAMES_BASE + 4u * (port))
#define CVY_SNAP_TX_BYTES(port) (CVY_REG_SNAP_TX_BYTES_BASE + 4u * (port))

#endif
