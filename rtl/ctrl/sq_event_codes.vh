// Event log codes. Faults are 8'h01 to 8'h7F, informational events 8'h80 and up.

`include "sq_widths.vh"

localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_FAULT_LIMIT = 8'h80;

// faults
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_LINK_DOWN = 8'h01;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_LOSS_OF_SYNC = 8'h02;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_REMOTE_FAULT = 8'h03;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_CRC_ERROR = 8'h10;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_TS_MISMATCH = 8'h11;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_FOLLOWUP_LOST = 8'h20;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_SEQ_GAP = 8'h21;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_DRESP_QUEUE_FULL = 8'h22;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_DELAY_RESP_LOST = 8'h23;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_ESMC_TIMEOUT = 8'h24;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_ESMC_QL_FALL = 8'h25;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_ESMC_INELIGIBLE = 8'h26;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_ORDER_ERROR = 8'h30;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_RT_OUTLIER = 8'h31;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_OFFSET_OUTLIER = 8'h32;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_RANGE_FAULT = 8'h33;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_STEP_REFUSED = 8'h40;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_STEP_DROPPED = 8'h41;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_EXT_OVERFLOW = 8'h42;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_DMTD_GLITCH = 8'h50;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_DMTD_LOST = 8'h51;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_SATURATION = 8'h60;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_MASTER_LOSS = 8'h70;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_STAGE_TIMEOUT = 8'h78;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_LOCK_LOST = 8'h79;

// informational
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_LINK_UP = 8'h80;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_SLIDE_CHANGE = 8'h81;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_FORWARD_SET = 8'h90;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_BACKWARD_SLEW = 8'hA0;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_MASTER_CHANGE = 8'hB0;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_UTC_OFFSET_CHANGE = 8'hB1;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_HOLDOVER_ENTRY = 8'hC0;
localparam [`SQ_EVT_CODE_W-1:0] SQ_EVT_LOCKED = 8'hC1;
