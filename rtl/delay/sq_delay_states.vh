// Delay engine sequencer states, shared by the sequencer and its datapath

`include "sq_widths.vh"

/* verilator lint_off UNUSEDPARAM */
localparam integer ST_W = `SQ_DELAY_STATE_W;

// idle and asymmetry factors
localparam [ST_W-1:0] ST_IDLE = 6'd0;
localparam [ST_W-1:0] ST_Q_START = 6'd1;
localparam [ST_W-1:0] ST_Q_WAIT = 6'd2;
localparam [ST_W-1:0] ST_LOAD = 6'd3;

// Sync pair
localparam [ST_W-1:0] ST_S_DIFF = 6'd4;
localparam [ST_W-1:0] ST_S_RANGE = 6'd5;
localparam [ST_W-1:0] ST_S_MUL = 6'd6;
localparam [ST_W-1:0] ST_S_INTERVAL = 6'd7;
localparam [ST_W-1:0] ST_S_OFF_CORR = 6'd8;
localparam [ST_W-1:0] ST_S_OFF_DELAY = 6'd9;
localparam [ST_W-1:0] ST_S_OOR = 6'd10;
localparam [ST_W-1:0] ST_S_STORE = 6'd11;

// agreement of forward Syncs
localparam [ST_W-1:0] ST_A_PREV = 6'd12;
localparam [ST_W-1:0] ST_A_DIFF = 6'd13;
localparam [ST_W-1:0] ST_A_RANGE = 6'd14;
localparam [ST_W-1:0] ST_A_MUL = 6'd15;
localparam [ST_W-1:0] ST_A_INTERVAL = 6'd16;
localparam [ST_W-1:0] ST_A_CHECK = 6'd17;

// coarse set
localparam [ST_W-1:0] ST_SET_DIFF = 6'd18;
localparam [ST_W-1:0] ST_SET_SPLIT = 6'd19;
localparam [ST_W-1:0] ST_SET_SUM = 6'd20;
localparam [ST_W-1:0] ST_SET_ABS = 6'd21;
localparam [ST_W-1:0] ST_SET_DIV = 6'd22;
localparam [ST_W-1:0] ST_SET_FLOOR = 6'd23;
localparam [ST_W-1:0] ST_SET_SEC = 6'd24;
localparam [ST_W-1:0] ST_SET_OUT = 6'd25;

// delay pair
localparam [ST_W-1:0] ST_D_CHECK = 6'd26;
localparam [ST_W-1:0] ST_D_DIFF = 6'd27;
localparam [ST_W-1:0] ST_D_RANGE = 6'd28;
localparam [ST_W-1:0] ST_D_MUL = 6'd29;
localparam [ST_W-1:0] ST_D_INTERVAL = 6'd30;
localparam [ST_W-1:0] ST_D_RT_SYNC = 6'd31;
localparam [ST_W-1:0] ST_D_RT_CSYNC = 6'd32;
localparam [ST_W-1:0] ST_D_RT_CDRESP = 6'd33;
localparam [ST_W-1:0] ST_D_RT_CHECK = 6'd34;

// median window
localparam [ST_W-1:0] ST_MED_START = 6'd35;
localparam [ST_W-1:0] ST_MED_WAIT = 6'd36;
localparam [ST_W-1:0] ST_DEVIATION = 6'd37;
localparam [ST_W-1:0] ST_OUTLIER = 6'd38;
localparam [ST_W-1:0] ST_COMMIT = 6'd39;

// delay from a used round trip
localparam [ST_W-1:0] ST_D_FIXED = 6'd40;
localparam [ST_W-1:0] ST_D_FIBER = 6'd41;
localparam [ST_W-1:0] ST_D_FMUL = 6'd42;
localparam [ST_W-1:0] ST_D_FWAIT = 6'd43;
localparam [ST_W-1:0] ST_D_DELAY_PEER = 6'd44;
localparam [ST_W-1:0] ST_D_DELAY_LOCAL = 6'd45;
/* verilator lint_on UNUSEDPARAM */
