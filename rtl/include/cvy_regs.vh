// register offsets (byte addresses)
localparam REG_ID = 16'h0000;
localparam REG_VERSION = 16'h0004;
localparam REG_STATUS = 16'h0008;
localparam REG_FREE_CELLS = 16'h000c;
localparam REG_IRQ_STATUS = 16'h0010;
localparam REG_IRQ_ENABLE = 16'h0014;
localparam REG_TUN_CFG = 16'h0020;
localparam REG_TUN_FLUSH = 16'h0024;
localparam REG_TUN_CTRL = 16'h0028;
localparam REG_DELAY_BASE = 16'h0270;

// rate profiles: base + profile * stride
localparam REG_RATE_BASE = 16'h0300;
localparam REG_RATE_STRIDE = 16'h0010;
localparam REG_RATE_MODE = 16'h0000;
localparam REG_RATE_COST = 16'h0004;
localparam REG_RATE_BURST = 16'h0008;

// security profiles: base + profile * stride
localparam REG_SEC_BASE = 16'h0500;
localparam REG_SEC_STRIDE = 16'h0010;
localparam REG_SEC_CFG = 16'h0000;
localparam REG_SEC_WINDOW = 16'h0004;

// key load, write only
localparam REG_KEY_VALUE0 = 16'h0600;
localparam REG_KEY_VALUE1 = 16'h0604;
localparam REG_KEY_VALUE2 = 16'h0608;
localparam REG_KEY_VALUE3 = 16'h060c;
localparam REG_KEY_CMD = 16'h0610;

// per ethernet port block: base + port * stride
localparam REG_PORT_BASE = 16'h0100;
localparam REG_PORT_STRIDE = 16'h0040;
localparam REG_PORT_SPEED = 16'h0000;
localparam REG_TPL_CTRL = 16'h0004;
localparam REG_TPL_DMAC_LO = 16'h0008;
localparam REG_TPL_DMAC_HI = 16'h000c;
localparam REG_TPL_SMAC_LO = 16'h0010;
localparam REG_TPL_SMAC_HI = 16'h0014;
localparam REG_TPL_VLAN = 16'h0018;
localparam REG_TPL_IP_SRC = 16'h001c;
localparam REG_TPL_IP_DST = 16'h0020;
localparam REG_TPL_UDP = 16'h0024;
localparam REG_TPL_IP = 16'h0028;

// table command block
localparam REG_TBL_CMD = 16'h0200;
localparam REG_TBL_KEY0 = 16'h0210;
localparam REG_TBL_KEY1 = 16'h0214;
localparam REG_TBL_MASK0 = 16'h0218;
localparam REG_TBL_MASK1 = 16'h021c;
localparam REG_TBL_ACT0 = 16'h0220;
localparam REG_TBL_ACT1 = 16'h0224;
localparam REG_TBL_ACT2 = 16'h0228;
localparam REG_TBL_ACT3 = 16'h022c;
localparam REG_TBL_HASH = 16'h0230;

// state command block
localparam REG_ST_CMD = 16'h0240;
localparam REG_ST_FRESH0 = 16'h0250;
localparam REG_ST_FRESH1 = 16'h0254;
localparam REG_ST_TIME0 = 16'h0258;
localparam REG_ST_TIME1 = 16'h025c;
localparam REG_ST_GEN = 16'h0260;

// simple event counters, read only
localparam REG_DROP_CNT_BASE = 16'h0400;
localparam REG_TXDROP_CNT_BASE = 16'h0480;
localparam REG_ACCEPT_CNT = 16'h04f0;

// drop log
localparam REG_LOG_COUNT = 16'h0800;
localparam REG_LOG_LOST = 16'h0804;
localparam REG_LOG_POP = 16'h0808;
localparam REG_LOG_ENTRY0 = 16'h0810;
localparam REG_LOG_ENTRY1 = 16'h0814;
localparam REG_LOG_ENTRY2 = 16'h0818;

// register values and fields
localparam ID_VALUE = 32'h43565947;
localparam VERSION_VALUE = 32'h00010000;
localparam STATUS_INIT_DONE_BIT = 0;
localparam STATUS_CMD_BUSY_BIT = 1;
localparam STATUS_CMD_VALID_BIT = 2;
localparam STATUS_ST_BUSY_BIT = 3;
localparam STATUS_KEY_BUSY_BIT = 4;
localparam TUN_CFG_ETYPE_LSB = 0;
localparam TUN_CFG_UDP_PORT_LSB = 16;
localparam TUN_CTRL_PACK_LSB = 0;
localparam TUN_CTRL_ETYPE_EN_BIT = 8;
localparam TUN_CTRL_UDP_EN_BIT = 9;
localparam TPL_CTRL_UDP_BIT = 0;
localparam TPL_CTRL_VLAN_BIT = 1;
localparam TPL_CTRL_CLASS_LSB = 2;
localparam TBL_CMD_OP_LSB = 0;
localparam TBL_CMD_TGT_LSB = 4;
localparam TBL_CMD_INDEX_LSB = 16;
localparam ST_CMD_OP_LSB = 0;
localparam ST_CMD_INDEX_LSB = 16;
localparam TBL_HASH0_LSB = 0;
localparam TBL_HASH1_LSB = 16;
localparam IRQ_CMD_DONE_BIT = 2;
localparam IRQ_DROP_LOGGED_BIT = 0;
localparam IRQ_LOG_OVERFLOW_BIT = 1;
localparam IRQ_TIME_STEP_BIT = 3;
localparam IRQ_KEY_DONE_BIT = 4;
localparam SEC_CFG_MAC_LEN_LSB = 0;
localparam SEC_CFG_FRESH_LEN_LSB = 8;
localparam SEC_CFG_FRESH_BITS_LSB = 16;
localparam KEY_CMD_INDEX_LSB = 0;
localparam KEY_VALUE_W = 128;
localparam LOG_ENTRY_VALID_BIT = 0;
localparam LOG_ENTRY_REASON_LSB = 4;
localparam LOG_ENTRY_SOURCE_LSB = 8;
localparam LOG_ENTRY_STATE_IDX_LSB = 16;
localparam LOG_DEPTH = 256;

// reset values
localparam TUN_ETYPE_RESET = 16'h88b5;
localparam TUN_UDP_PORT_RESET = 16'd49152;
localparam TUN_FLUSH_RESET = 32'd10000;
localparam PORT_SPEED_RESET = 4'd10;
localparam TPL_TTL_RESET = 8'd64;
localparam DELAY_MIN_NS = 32'd500;
localparam DELAY_MAX_NS = 32'd20000;

// banked counters
localparam REG_CNT_SNAP = 16'h0900;
localparam REG_CNT_STATUS = 16'h0904;
localparam REG_ROUTE_CNT_CMD = 16'h0908;
localparam REG_ROUTE_ACCEPT = 16'h090C;
localparam REG_ROUTE_DROP = 16'h0910;
localparam REG_SNAP_DROP_BASE = 16'h0A00;
localparam REG_SNAP_ACCEPT = 16'h0A40;
localparam REG_SNAP_STEP = 16'h0A44;
localparam REG_SNAP_TXDROP_BASE = 16'h0A80;
localparam REG_SNAP_RX_FRAMES_BASE = 16'h0B00;
localparam REG_SNAP_RX_BYTES_BASE = 16'h0B80;
localparam REG_SNAP_TX_FRAMES_BASE = 16'h0C00;
localparam REG_SNAP_TX_BYTES_BASE = 16'h0C80;
localparam CNT_STATUS_SNAP_BUSY_BIT = 0;
localparam CNT_STATUS_ROUTE_BUSY_BIT = 1;
localparam COUNTER_W = 32;
