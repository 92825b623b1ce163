// Register map of sq_regs: shadow slots, addresses and command bits
// (Interface, Registers)

`include "sq_widths.vh"

/* verilator lint_off UNUSEDPARAM */

// slot, counter and port index widths, and the slot code of no slot
localparam integer SLOT_W = `SQ_REG_SLOT_W;
localparam integer COUNTER_W = `SQ_REG_COUNTER_W;
localparam integer PORT_W = 3;
localparam integer NO_SLOT = 127;

// shadowed global slots
localparam integer SLOT_TRIM = 0;
localparam integer SLOT_PPS_CTRL = 1;
localparam integer SLOT_PPS_WIDTH = 2;
localparam integer SLOT_HELPER_KP = 3;
localparam integer SLOT_HELPER_KI = 4;
localparam integer SLOT_MAIN_KP = 5;
localparam integer SLOT_MAIN_KI = 6;
localparam integer SLOT_TIME_KP = 7;
localparam integer SLOT_TIME_KI = 8;
localparam integer SLOT_MAIN_DAC_RANGE = 9;
localparam integer SLOT_HELPER_DAC_RANGE = 10;
localparam integer SLOT_STEP_THRESHOLD = 11;
localparam integer SLOT_SLEW_LIMIT = 12;
localparam integer SLOT_HELPER_TIMEOUT = 13;
localparam integer SLOT_MAIN_TIMEOUT = 14;
localparam integer SLOT_TIME_TIMEOUT = 15;
localparam integer SLOT_HELPER_LOCK_THR = 16;
localparam integer SLOT_HELPER_LOCK_COUNT = 17;
localparam integer SLOT_MAIN_LOCK_THR = 18;
localparam integer SLOT_MAIN_LOCK_COUNT = 19;
localparam integer SLOT_TIME_LOCK_THR = 20;
localparam integer SLOT_TIME_LOCK_COUNT = 21;
localparam integer SLOT_PHASE_JUMP_THR = 22;
localparam integer SLOT_DEGLITCH_THR = 23;
localparam integer SLOT_RT_LIMIT = 24;
localparam integer SLOT_RT_OUTLIER_THR = 25;
localparam integer SLOT_OFF_OUTLIER_THR = 26;
localparam integer SLOT_CLOCK_ID_LO = 27;
localparam integer SLOT_CLOCK_ID_HI = 28;
localparam integer SLOT_DS_PRIORITY = 29;
localparam integer SLOT_DS_VARIANCE = 30;
localparam integer SLOT_TIME_PROPS = 31;
localparam integer SLOT_SYNC_INTERVAL = 32;
localparam integer SLOT_ANNOUNCE_INTERVAL = 33;
localparam integer SLOT_LOG_INTERVALS = 34;
localparam integer SLOT_DELAY_REQ_DELAY = 35;
localparam integer SLOT_MAX_FRAME_LEN = 36;
localparam integer SLOT_ESMC_TIMERS = 37;
localparam integer SLOT_ESMC_QL = 38;
localparam integer SLOT_TC_CTRL = 39;
localparam integer SLOT_TC_MAX_RESIDENCE = 40;
localparam integer GLOBAL_SLOTS = 41;

// shadowed port slots, after the global ones, port by port
localparam integer PSLOT_PORT_CTRL = 0;
localparam integer PSLOT_AN_ABILITY = 1;
localparam integer PSLOT_MAC_LO = 2;
localparam integer PSLOT_MAC_HI = 3;
localparam integer PSLOT_IP_ADDR = 4;
localparam integer PSLOT_TX_DELAY_LOCAL = 5;
localparam integer PSLOT_RX_DELAY_LOCAL = 6;
localparam integer PSLOT_TX_DELAY_PEER = 7;
localparam integer PSLOT_RX_DELAY_PEER = 8;
localparam integer PSLOT_ASYMMETRY = 9;
localparam integer PSLOT_IP6_ADDR_0 = 10;
localparam integer PSLOT_IP6_ADDR_1 = 11;
localparam integer PSLOT_IP6_ADDR_2 = 12;
localparam integer PSLOT_IP6_ADDR_3 = 13;
localparam integer PSLOT_IP6_SCOPE = 14;
localparam integer PSLOT_ESMC_CTRL = 15;
localparam integer PORT_SLOTS = 16;

localparam [11:0] PORT_BASE = 12'h400;
localparam [31:0] BLOCK_ID = 32'h5351_0100;

// global addresses that are not shadowed slots
localparam [11:0] ADDR_ID = 12'h000;
localparam [11:0] ADDR_BUILD = 12'h004;
localparam [11:0] ADDR_CTRL = 12'h008;
localparam [11:0] ADDR_STATUS = 12'h00C;
localparam [11:0] ADDR_IRQ_STATUS = 12'h010;
localparam [11:0] ADDR_IRQ_MASK = 12'h014;
localparam [11:0] ADDR_TOD_NS = 12'h040;
localparam [11:0] ADDR_TOD_SEC_LO = 12'h044;
localparam [11:0] ADDR_TOD_SEC_HI = 12'h048;
localparam [11:0] ADDR_TOD_FRAC = 12'h04C;
localparam [11:0] ADDR_TOD_SET_NS = 12'h050;
localparam [11:0] ADDR_TOD_SET_SEC_LO = 12'h054;
localparam [11:0] ADDR_TOD_SET_SEC_HI = 12'h058;
localparam [11:0] ADDR_TOD_STEP_LO = 12'h05C;
localparam [11:0] ADDR_TOD_STEP_HI = 12'h060;
localparam [11:0] ADDR_TOD_CMD = 12'h064;
localparam [11:0] ADDR_EXT_STATUS = 12'h074;
localparam [11:0] ADDR_EXT_TS_NS = 12'h078;
localparam [11:0] ADDR_EXT_TS_SEC_LO = 12'h07C;
localparam [11:0] ADDR_EXT_TS_SEC_HI = 12'h080;
localparam [11:0] ADDR_EXT_TS_FRAC = 12'h084;
localparam [11:0] ADDR_EVT_STATUS = 12'h0A0;
localparam [11:0] ADDR_EVT_DATA = 12'h0A4;
localparam [11:0] ADDR_EVT_NS = 12'h0A8;
localparam [11:0] ADDR_EVT_SEC_LO = 12'h0AC;
localparam [11:0] ADDR_EVT_CODE = 12'h0B0;
localparam [11:0] ADDR_CNT_EVT_COALESCED = 12'h0B4;
localparam [11:0] ADDR_CNT_EVT_DROP = 12'h0B8;
localparam [11:0] ADDR_CNT_HOST_TX_DROP_PORT = 12'h0BC;
localparam [11:0] ADDR_ESMC_STATUS = 12'h0C0;
localparam [11:0] ADDR_CNT_EPOCH_DISCARD = 12'h220;
localparam [11:0] ADDR_CNT_OUTLIER = 12'h224;
localparam [11:0] ADDR_CNT_ORDER_ERR = 12'h228;
localparam [11:0] ADDR_CNT_DELAY_QUEUE_DROP = 12'h22C;
localparam [11:0] ADDR_SERVO_DAC = 12'h140;
localparam [11:0] ADDR_SETPOINT = 12'h144;
localparam [11:0] ADDR_FREQ_MEM = 12'h148;
localparam [11:0] ADDR_MAIN_ERR = 12'h14C;
localparam [11:0] ADDR_HELPER_ERR = 12'h150;

// transparent clock counters and residence, 0x20 bytes per direction
localparam [11:0] ADDR_TC_FIRST = 12'h320;
localparam [11:0] ADDR_TC_END = 12'h360;
localparam integer TC_COUNTERS = 6;
localparam integer TC_WORD_RESIDENCE_LO = 6;
localparam integer TC_WORD_RESIDENCE_HI = 7;

// port addresses, offset within the port block
localparam [7:0] PADDR_AN_CMD = 8'h28;
localparam [7:0] PADDR_PORT_STATUS = 8'h40;
localparam [7:0] PADDR_AN_PARTNER = 8'h44;
localparam [7:0] PADDR_PARENT_ID_LO = 8'h48;
localparam [7:0] PADDR_PARENT_ID_HI = 8'h4C;
localparam [7:0] PADDR_PARENT_PORT = 8'h50;
localparam [7:0] PADDR_OFFSET_LO = 8'h54;
localparam [7:0] PADDR_OFFSET_HI = 8'h58;
localparam [7:0] PADDR_DELAY_LO = 8'h5C;
localparam [7:0] PADDR_DELAY_HI = 8'h60;
localparam [7:0] PADDR_ESMC_STATUS = 8'h68;
localparam [7:0] PADDR_ESMC_RX_EXT = 8'h6C;
localparam [7:0] PADDR_ESMC_RX_ID_LO = 8'h70;
localparam [7:0] PADDR_ESMC_RX_ID_HI = 8'h74;
localparam [7:0] PADDR_COUNTERS = 8'h80;
localparam [7:0] PADDR_COUNTERS_END = 8'hF8;

// command bits of CTRL
localparam integer CTRL_COMMIT = 0;
localparam integer CTRL_CNT_CLEAR = 1;
localparam integer CTRL_TIME_INVALIDATE = 2;
localparam integer CTRL_EXT_POP = 3;
localparam integer CTRL_EXT_OVF_CLEAR = 4;
localparam integer CTRL_EVT_POP = 5;
localparam integer IRQ_BITS = `SQ_IRQ_W;

// fields of the port's PORT_CTRL
localparam integer PORT_CTRL_ENABLE = 0;
localparam integer PORT_CTRL_SLAVE_ONLY = 2;
localparam integer PORT_CTRL_MASTER_ONLY = 3;
localparam integer PORT_CTRL_AN_ENABLE = 4;
localparam integer PORT_CTRL_TRANSPORT = 5;

// fields of ESMC_TIMERS and ESMC_QL
localparam integer ESMC_TIMERS_INTERVAL = 0;
localparam integer ESMC_TIMERS_TIMEOUT = 8;
localparam integer ESMC_TIMERS_WAIT_TO_RESTORE = 16;
localparam integer ESMC_QL_MIN_QL = 0;
localparam integer ESMC_QL_LOCKED_QL = 4;
localparam integer ESMC_QL_HOLDOVER_QL = 8;
localparam integer ESMC_QL_FREE_RUN_QL = 12;

// fields of the port's ESMC_CTRL and ESMC_STATUS
localparam integer ESMC_CTRL_TX_ENABLE = 0;
localparam integer ESMC_CTRL_RX_ENABLE = 1;
localparam integer ESMC_CTRL_QUALIFY = 2;
localparam integer ESMC_CTRL_EXT_TLV = 3;
localparam integer ESMC_STATUS_RX_QL = 0;
localparam integer ESMC_STATUS_RX_VALID = 4;
localparam integer ESMC_STATUS_ELIGIBLE = 5;
localparam integer ESMC_STATUS_RX_EXT_VALID = 6;
localparam integer ESMC_STATUS_TX_QL = 8;

// field of TC_CTRL, and the largest maximum residence in ns
localparam integer TC_CTRL_MODE = 0;
localparam [29:0] TC_MAX_RESIDENCE_LIMIT = 30'd999_999_999;

// command bits of TOD_CMD and of the port's AN_CMD
localparam integer TOD_CMD_SET = 0;
localparam integer TOD_CMD_STEP = 1;
localparam integer AN_CMD_RESTART = 0;

/* verilator lint_on UNUSEDPARAM */
