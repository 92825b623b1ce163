// Shared widths, record layouts and codes, included inside module bodies

`include "sq_widths.vh"

// Every module includes the whole table and uses a few entries of it.
/* verilator lint_off UNUSEDPARAM */

// time of day and timestamps
localparam integer SQ_SEC_W = `SQ_SEC_W;
localparam integer SQ_NS_W = `SQ_NS_W;
localparam integer SQ_FRAC_W = `SQ_FRAC_W;
localparam integer SQ_TS_W = SQ_SEC_W + SQ_NS_W + SQ_FRAC_W;
localparam integer SQ_TS_SEC_LSB = SQ_NS_W + SQ_FRAC_W;
localparam integer SQ_TS_NS_LSB = SQ_FRAC_W;
localparam integer SQ_EPOCH_W = `SQ_EPOCH_W;
localparam integer SQ_TI_W = `SQ_TI_W;
localparam [SQ_NS_W-1:0] SQ_NS_PER_SEC = 30'd1000000000;
localparam [SQ_NS_W-1:0] SQ_NS_PER_CYCLE = 30'd16;

// one cycle and one bit time in 2^-16 ns
localparam integer SQ_CYCLE_SUBNS_LOG2 = 20;
localparam [31:0] SQ_LANE_OFFSET_SUBNS = 32'd524288;

// frame path
localparam integer SQ_TAG_W = `SQ_TAG_W;
localparam integer SQ_SFD_NUM_W = `SQ_SFD_NUM_W;
localparam integer SQ_SLIDE_W = `SQ_SLIDE_W;
localparam integer SQ_RX_STATUS_W = `SQ_RX_STATUS_W;
localparam integer SQ_RX_STATUS_CRC = 0;
localparam integer SQ_RX_STATUS_CODE = 1;
localparam integer SQ_RX_STATUS_RUNT = 2;
localparam integer SQ_RX_STATUS_LONG = 3;

// PTP transports of a port
localparam integer SQ_TRANSPORT_W = `SQ_TRANSPORT_W;
localparam [SQ_TRANSPORT_W-1:0] SQ_TRANSPORT_L2 = 2'd0;
localparam [SQ_TRANSPORT_W-1:0] SQ_TRANSPORT_IPV4 = 2'd1;
localparam [SQ_TRANSPORT_W-1:0] SQ_TRANSPORT_IPV6 = 2'd2;
localparam integer SQ_IP6_ADDR_W = `SQ_IP6_ADDR_W;
localparam integer SQ_IP6_SCOPE_W = `SQ_IP6_SCOPE_W;

// fixed pipeline latencies in cycles
// TX: the SerDes samples the code group at the edge that starts cycle
// c + SQ_PCS_TX_LATENCY, where c is the cycle MAC TX drives it to the PCS.
// RX: the PCS drives the decoded octets SQ_PCS_RX_LATENCY edges after its
// input register samples the word, and MAC RX flips the SFD toggle
// SQ_RX_SFD_LATENCY edges after that sampling edge.
localparam integer SQ_PCS_TX_LATENCY = 4;
localparam integer SQ_PCS_RX_LATENCY = 3;
localparam integer SQ_RX_SFD_LATENCY = SQ_PCS_RX_LATENCY + 1;

// transparent clock buffer
localparam integer SQ_TC_ARRIVAL_W = `SQ_TC_ARRIVAL_W;
localparam integer SQ_TC_RESIDENCE_W = `SQ_TC_RESIDENCE_W;
localparam integer SQ_TC_ADDR_W = 10;
localparam integer SQ_TC_PTR_W = SQ_TC_ADDR_W + 1;
localparam integer SQ_TC_LENGTH_W = 11;

// Two header words lead every stored frame. The first holds length,
// transport, correct and ts_valid from bit 0 up, the second arrival[25:16].
localparam integer SQ_TC_HEADER_WORDS = 2;
localparam integer SQ_TC_H0_LENGTH_LSB = 0;
localparam integer SQ_TC_H0_TRANSPORT_LSB = SQ_TC_H0_LENGTH_LSB + SQ_TC_LENGTH_W;
localparam integer SQ_TC_H0_CORRECT = SQ_TC_H0_TRANSPORT_LSB + SQ_TRANSPORT_W;
localparam integer SQ_TC_H0_TS_VALID = SQ_TC_H0_CORRECT + 1;
localparam integer SQ_TC_H1_ARRIVAL_LSB = 0;
localparam integer SQ_TC_ARRIVAL_LOW_W = 16;
localparam integer SQ_TC_ARRIVAL_HIGH_W = SQ_TC_ARRIVAL_W - SQ_TC_ARRIVAL_LOW_W;

// frame words that carry the RX timestamp and arrival in place of the data
localparam integer SQ_TC_TS_SEC_W = 2;
localparam integer SQ_TC_WORD_TS_FRAC = 0;
localparam integer SQ_TC_WORD_TS_NS_LOW = 1;
localparam integer SQ_TC_WORD_TS_NS_HIGH = 2;
localparam integer SQ_TC_WORD_ARRIVAL = 6;

// PTP identities
localparam integer SQ_CLOCK_ID_W = `SQ_CLOCK_ID_W;
localparam integer SQ_PORT_ID_W = `SQ_PORT_ID_W;

// 1588 port states
localparam integer SQ_PS_W = `SQ_PS_W;
localparam [SQ_PS_W-1:0] SQ_PS_INITIALIZING = 4'd1;
localparam [SQ_PS_W-1:0] SQ_PS_FAULTY = 4'd2;
localparam [SQ_PS_W-1:0] SQ_PS_DISABLED = 4'd3;
localparam [SQ_PS_W-1:0] SQ_PS_LISTENING = 4'd4;
localparam [SQ_PS_W-1:0] SQ_PS_PRE_MASTER = 4'd5;
localparam [SQ_PS_W-1:0] SQ_PS_MASTER = 4'd6;
localparam [SQ_PS_W-1:0] SQ_PS_PASSIVE = 4'd7;
localparam [SQ_PS_W-1:0] SQ_PS_UNCALIBRATED = 4'd8;
localparam [SQ_PS_W-1:0] SQ_PS_SLAVE = 4'd9;

// re-lock sequencer stages
localparam integer SQ_STAGE_W = `SQ_STAGE_W;
localparam integer SQ_IRQ_W = `SQ_IRQ_W;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_FREE_RUN = 3'd0;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_HELPER_ACQUIRE = 3'd1;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_MAIN_ACQUIRE = 3'd2;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_TIME_ACQUIRE = 3'd3;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_LOCKED = 3'd4;
localparam [SQ_STAGE_W-1:0] SQ_STAGE_HOLDOVER = 3'd5;

// PTP message types
localparam [3:0] SQ_MSG_SYNC = 4'h0;
localparam [3:0] SQ_MSG_DELAY_REQ = 4'h1;
localparam [3:0] SQ_MSG_FOLLOW_UP = 4'h8;
localparam [3:0] SQ_MSG_DELAY_RESP = 4'h9;
localparam [3:0] SQ_MSG_ANNOUNCE = 4'hB;

// ESMC SSM codes of ITU-T G.781 option I, and the enhanced codes we originate
localparam integer SQ_QL_W = `SQ_QL_W;
localparam [SQ_QL_W-1:0] SQ_QL_PRC = 4'h2;
localparam [SQ_QL_W-1:0] SQ_QL_SSU_A = 4'h4;
localparam [SQ_QL_W-1:0] SQ_QL_SSU_B = 4'h8;
localparam [SQ_QL_W-1:0] SQ_QL_SEC = 4'hB;
localparam [SQ_QL_W-1:0] SQ_QL_DNU = 4'hF;
localparam integer SQ_ESSM_W = `SQ_ESSM_W;
localparam [SQ_ESSM_W-1:0] SQ_ESSM_EEEC = 8'h22;
localparam [SQ_ESSM_W-1:0] SQ_ESSM_NONE = 8'hFF;

// Announce record, most significant field first
localparam integer SQ_ANN_W = `SQ_ANN_W;
/* verilator lint_on UNUSEDPARAM */
