// ports and channels
localparam NUM_CAN = 16;
localparam NUM_ETH = 4;
localparam NUM_PORT = 20;
localparam NUM_CHAN = 5;
localparam CHAN_W = 3;
localparam CHAN_CAN = 4;
localparam PORT_W = 5;
localparam PORT_ETH0 = 16;

// time base and stamps
localparam TIME_W = 64;
localparam FRAC_W = 16;
localparam EPOCH_W = 2;
localparam STAMP_W = 66;
localparam STAMP_NS_LSB = 0;
localparam STAMP_EPOCH_LSB = 64;

// stream beats
localparam BEAT_W = 64;
localparam KEEP_W = 8;

// frame buffer
localparam CELL_W = 256;
localparam CELL_BYTES = 32;
localparam NUM_CELL = 4096;
localparam CELL_IDX_W = 12;
localparam LEN_W = 11;
localparam MAX_FRAME = 1536;
localparam MIN_FRAME = 60;
localparam NCELL_W = 6;

// CAN frame fields
localparam CAN_ID_W = 29;
localparam DLC_W = 4;
localparam BUS_W = 4;
localparam CAN_PRIO_W = 30;

// key layout
localparam KEY_W = 41;
localparam KEY_FIELD_LSB = 0;
localparam KEY_FIELD_W = 34;
localparam KEY_SRC_LSB = 34;
localparam KEY_TYPE_LSB = 39;
localparam KEY_TYPE_W = 2;
localparam KEY_TYPE_CAN = 2'd0;
localparam KEY_TYPE_ETH = 2'd1;
localparam KEY_TYPE_UDP = 2'd2;
localparam KEY_CAN_ID_LSB = 0;
localparam KEY_CAN_IDE_BIT = 29;
localparam KEY_CAN_BUS_LSB = 30;
localparam KEY_ETH_TYPE_LSB = 0;
localparam KEY_ETH_VID_LSB = 16;
localparam VID_W = 12;
localparam PCP_W = 3;

// action layout
localparam ACT_W = 121;
localparam ACT_DEST_LSB = 0;
localparam ACT_CAN_ID_EN_BIT = 20;
localparam ACT_CAN_ID_LSB = 21;
localparam ACT_CAN_IDE_BIT = 50;
localparam ACT_VLAN_OP_LSB = 51;
localparam ACT_VID_LSB = 53;
localparam ACT_PCP_LSB = 65;
localparam ACT_RATE_PROF_LSB = 68;
localparam ACT_SEC_PROF_LSB = 72;
localparam ACT_KEY_IDX_LSB = 76;
localparam ACT_DATA_ID_LSB = 82;
localparam ACT_DELAYED_BIT = 98;
localparam ACT_DELAY_CLASS_LSB = 99;
localparam ACT_ETH_CLASS_LSB = 102;
localparam ACT_STATE_IDX_LSB = 104;
localparam ACT_GEN_LSB = 117;
localparam PROF_W = 4;
localparam NUM_PROF = 16;
localparam RATE_MODE_W = 2;
localparam RATE_OFF = 2'd0;
localparam RATE_BUCKET_BYTES = 2'd1;
localparam RATE_BUCKET_PDUS = 2'd2;
localparam RATE_INTERVAL = 2'd3;
localparam RATE_COST_W = 32;
localparam RATE_BURST_W = 32;
localparam KEY_IDX_W = 6;
localparam NUM_KEY = 64;
localparam MAC_LEN_W = 5;
localparam MAC_LEN_MIN = 3;
localparam MAC_LEN_MAX = 16;
localparam FRESH_LEN_W = 3;
localparam FRESH_LEN_MAX = 4;
localparam FRESH_BITS_W = 6;
localparam WINDOW_W = 32;
localparam DATA_ID_W = 16;
localparam DELAY_CLASS_W = 3;
localparam DELAY_CLASSES = 8;
localparam ETH_CLASS_W = 2;
localparam STATE_IDX_W = 13;
localparam NUM_STATE = 4184;
localparam GEN_W = 4;

// vlan operations
localparam VLAN_OP_W = 2;
localparam VLAN_KEEP = 2'd0;
localparam VLAN_SET = 2'd1;
localparam VLAN_REMOVE = 2'd2;

// lookup tables
localparam EXACT_ROWS = 2048;
localparam ROW_W = 11;
localparam ENTRY_W = 163;
localparam ENTRY_VALID_BIT = 0;
localparam ENTRY_KEY_LSB = 1;
localparam ENTRY_ACT_LSB = 42;
localparam TERN_ENTRIES = 64;
localparam TERN_IDX_W = 6;
localparam NUM_DEFAULT = 24;
localparam DEFAULT_IDX_W = 5;
localparam TBL_IDX_W = 13;
localparam HIT_W = 2;
localparam HIT_NONE = 2'd0;
localparam HIT_EXACT = 2'd1;
localparam HIT_TERN = 2'd2;
localparam HIT_DEFAULT = 2'd3;

// table commands
localparam TBL_OP_W = 2;
localparam TBL_OP_WRITE = 2'd1;
localparam TBL_OP_READ = 2'd2;
localparam TBL_OP_INVALIDATE = 2'd3;
localparam TBL_TGT_W = 2;
localparam TBL_TGT_EXACT = 2'd0;
localparam TBL_TGT_TERN = 2'd1;
localparam TBL_TGT_DEFAULT = 2'd2;

// reorder queues and lookup tags
localparam ROQ_ETH_DEPTH = 64;
localparam ROQ_CAN_DEPTH = 32;
localparam ROQ_IDX_W = 6;
localparam TAG_W = 9;

// buffer descriptor layout
localparam DESC_W = 81;
localparam DESC_LEN_LSB = 0;
localparam DESC_KIND_BIT = 11;
localparam DESC_BUS_LSB = 12;
localparam DESC_IDE_BIT = 16;
localparam DESC_ID_LSB = 17;
localparam DESC_FDF_BIT = 46;
localparam DESC_BRS_BIT = 47;
localparam DESC_ESI_BIT = 48;
localparam DESC_STAMP_LSB = 49;
localparam KIND_ETH = 1'b0;
localparam KIND_PDU = 1'b1;

// egress enqueue entry layout
localparam ENQ_W = 78;
localparam ENQ_HANDLE_LSB = 0;
localparam ENQ_KIND_BIT = 12;
localparam ENQ_LEN_LSB = 13;
localparam ENQ_IDE_BIT = 24;
localparam ENQ_ID_LSB = 25;
localparam ENQ_VLAN_OP_LSB = 54;
localparam ENQ_VID_LSB = 56;
localparam ENQ_PCP_LSB = 68;
localparam ENQ_CLASS_LSB = 71;
localparam ENQ_SRC_LSB = 73;

// egress queues
localparam CANQ_DEPTH = 32;
localparam ETHQ_DEPTH = 32;
localparam NUM_CLASS = 4;
localparam TUN_MAX_PDUS = 32;
localparam TUN_MAX_PAYLOAD = 1500;
localparam TUN_PDU_HDR = 11;

// drop reasons
localparam REASON_W = 4;
localparam RSN_NONE = 4'd0;
localparam RSN_NO_ROUTE = 4'd1;
localparam RSN_RATE = 4'd2;
localparam RSN_MAC = 4'd3;
localparam RSN_FRESHNESS = 4'd4;
localparam RSN_REPLACED = 4'd5;
localparam RSN_RX_ERROR = 4'd6;
localparam RSN_TUN_FORMAT = 4'd7;
localparam RSN_LENGTH = 4'd8;
localparam RSN_SHORT_SECURED = 4'd9;
localparam RSN_INVALID_KEY = 4'd10;
localparam RSN_BUF_FULL = 4'd11;
localparam RSN_ROQ_FULL = 4'd12;
localparam RSN_EGR_FULL = 4'd13;

// buffer read requesters
localparam RD_TAG_W = 6;

// register port
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;

// route state
localparam FRESH_W = 64;
localparam RATE_TIME_W = 64;
localparam STATE_W = 132;
localparam STATE_FRESH_LSB = 0;
localparam STATE_TIME_LSB = 64;
localparam STATE_GEN_LSB = 128;
localparam ST_OP_W = 2;
localparam ST_OP_INIT = 2'd1;
localparam ST_OP_READ = 2'd2;
