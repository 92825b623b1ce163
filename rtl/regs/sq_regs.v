// APB register block with double-buffered configuration.
// Shadowed registers are 32-bit slots in one array. Writes land in the shadow
// copy and the whole array is copied into the active copy at the first PPS
// tick after a commit, so a multi-register change takes effect in one cycle.
// Reads are decoded in the setup phase and registered, so every access
// completes without wait states.
module sq_regs #(
    parameter integer NUM_PORTS = 1,
    parameter integer DMTD_LOG2N = 14,
    parameter integer PPS_PERIOD_NS = 1000000000,
    parameter integer SYNC_INTERVAL_RESET = 62500000,
    parameter integer LOG_SYNC_INTERVAL_RESET = 0,
    parameter integer ANNOUNCE_INTERVAL_RESET = 125000000,
    parameter integer LOG_ANNOUNCE_INTERVAL_RESET = 1,
    parameter integer ANNOUNCE_TIMEOUT_RESET = 3,
    parameter [31:0] HELPER_KP_RESET = 32'd0,
    parameter [31:0] HELPER_KI_RESET = 32'd0,
    parameter [31:0] MAIN_KP_RESET = 32'd0,
    parameter [31:0] MAIN_KI_RESET = 32'd0,
    parameter [31:0] TIME_KP_RESET = 32'd0,
    parameter [31:0] TIME_KI_RESET = 32'd0,
    parameter [31:0] SLEW_LIMIT_RESET = 32'd0,
    parameter [31:0] DEGLITCH_THR_RESET = 32'd0,
    parameter [31:0] HELPER_TIMEOUT_RESET = 32'd0,
    parameter [31:0] MAIN_TIMEOUT_RESET = 32'd0,
    parameter [31:0] TIME_TIMEOUT_RESET = 32'd0,
    parameter integer PORT_COUNTERS = 24
) (
    input wire clk,
    input wire rst,

    // APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // bits 1:0 are ignored, every access is a whole word
    input  wire [11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // commit
    input  wire pps_tick,
    output wire cfg_commit,

    // commands
    output wire               cnt_clear,
    output wire               time_invalidate,
    output wire               ext_pop,
    output wire               ext_overflow_clear,
    output wire               evt_pop,
    output wire               host_set_valid,
    output wire [47:0]        host_set_sec,
    output wire [29:0]        host_set_ns,
    output wire               host_step_valid,
    output wire [63:0]        host_step_ns,
    output wire [NUM_PORTS-1:0] an_restart,

    // interrupt status, kept by the fault manager
    input  wire [6:0] sts_irq_status,
    output wire [6:0] irq_w1c_value,
    output wire       irq_w1c_strobe,
    output wire [6:0] cfg_irq_mask,

    // global configuration
    output wire [31:0] cfg_trim,
    output wire        cfg_pps_enable,
    output wire [31:0] cfg_pps_width,
    output wire [31:0] cfg_helper_kp,
    output wire [31:0] cfg_helper_ki,
    output wire [31:0] cfg_main_kp,
    output wire [31:0] cfg_main_ki,
    output wire [31:0] cfg_time_kp,
    output wire [31:0] cfg_time_ki,
    output wire [15:0] cfg_main_dac_min,
    output wire [15:0] cfg_main_dac_max,
    output wire [15:0] cfg_helper_dac_min,
    output wire [15:0] cfg_helper_dac_max,
    output wire [31:0] cfg_step_threshold,
    output wire [31:0] cfg_slew_limit,
    output wire [31:0] cfg_helper_timeout,
    output wire [31:0] cfg_main_timeout,
    output wire [31:0] cfg_time_timeout,
    output wire [31:0] cfg_helper_lock_thr,
    output wire [15:0] cfg_helper_lock_count,
    output wire [31:0] cfg_main_lock_thr,
    output wire [15:0] cfg_main_lock_count,
    output wire [31:0] cfg_time_lock_thr,
    output wire [15:0] cfg_time_lock_count,
    output wire [31:0] cfg_phase_jump_thr,
    output wire [15:0] cfg_deglitch_thr,
    output wire [31:0] cfg_rt_limit,
    output wire [31:0] cfg_rt_outlier_thr,
    output wire [31:0] cfg_off_outlier_thr,
    output wire [63:0] cfg_clock_identity,
    output wire [7:0]  cfg_priority1,
    output wire [7:0]  cfg_priority2,
    output wire [7:0]  cfg_clock_class,
    output wire [7:0]  cfg_clock_accuracy,
    output wire [15:0] cfg_variance,
    output wire [7:0]  cfg_domain,
    output wire [15:0] cfg_utc_offset,
    output wire [7:0]  cfg_time_source,
    output wire [31:0] cfg_sync_interval,
    output wire [31:0] cfg_announce_interval,
    output wire [7:0]  cfg_log_sync_interval,
    output wire [7:0]  cfg_log_announce_interval,
    output wire [3:0]  cfg_announce_timeout,
    output wire [31:0] cfg_delay_req_delay,
    output wire [15:0] cfg_max_frame_len,

    // port configuration
    output wire [NUM_PORTS-1:0]    cfg_port_enable,
    output wire [NUM_PORTS-1:0]    cfg_transport,
    output wire [NUM_PORTS-1:0]    cfg_slave_only,
    output wire [NUM_PORTS-1:0]    cfg_master_only,
    output wire [NUM_PORTS-1:0]    cfg_an_enable,
    output wire [NUM_PORTS*16-1:0] cfg_an_ability,
    output wire [NUM_PORTS*48-1:0] cfg_mac_addr,
    output wire [NUM_PORTS*32-1:0] cfg_ip_addr,
    output wire [NUM_PORTS*32-1:0] cfg_tx_delay_local,
    output wire [NUM_PORTS*32-1:0] cfg_rx_delay_local,
    output wire [NUM_PORTS*32-1:0] cfg_tx_delay_peer,
    output wire [NUM_PORTS*32-1:0] cfg_rx_delay_peer,
    output wire [NUM_PORTS*32-1:0] cfg_asymmetry,

    // global status
    input wire        sts_time_valid,
    input wire [2:0]  sts_stage,
    input wire        sts_helper_lock,
    input wire        sts_main_lock,
    input wire        sts_time_lock,
    input wire        sts_freq_mem_valid,
    input wire        sts_recovery_valid,
    input wire        sts_recovery_port,
    input wire        sts_on_grid,
    input wire        sts_main_engaged,
    input wire [93:0] tod,
    input wire [3:0]  tod_epoch,
    input wire        ext_valid,
    input wire        ext_overflow,
    input wire [93:0] ext_ts,
    input wire [5:0]  evt_level,
    input wire        evt_empty,
    input wire        evt_overflow,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved record bits
    input wire [127:0] evt_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] cnt_evt_coalesced,
    input wire [31:0] cnt_evt_drop,
    input wire [31:0] cnt_host_tx_drop_port,
    input wire [31:0] cnt_epoch_discard,
    input wire [31:0] cnt_outlier,
    input wire [31:0] cnt_order_error,
    input wire [31:0] cnt_delay_queue_drop,
    input wire [15:0] sts_main_dac,
    input wire [15:0] sts_helper_dac,
    input wire [31:0] sts_setpoint,
    input wire [15:0] sts_freq_mem,
    input wire [31:0] sts_main_err,
    input wire [31:0] sts_helper_err,

    // port status and counters
    input wire [NUM_PORTS*4-1:0]   sts_port_state,
    input wire [NUM_PORTS-1:0]     sts_link_up,
    input wire [NUM_PORTS-1:0]     sts_sync,
    input wire [NUM_PORTS-1:0]     sts_an_complete,
    input wire [NUM_PORTS-1:0]     sts_delay_valid,
    input wire [NUM_PORTS*5-1:0]   sts_bitslide,
    input wire [NUM_PORTS*16-1:0]  sts_an_partner,
    input wire [NUM_PORTS*80-1:0]  sts_parent_port_id,
    input wire [NUM_PORTS*64-1:0]  sts_offset,
    input wire [NUM_PORTS*64-1:0]  sts_delay,
    input wire [NUM_PORTS*PORT_COUNTERS*32-1:0] cnt_port
);


  // shadowed slots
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
  localparam integer GLOBAL_SLOTS = 37;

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
  localparam integer PORT_SLOTS = 10;

  localparam integer NUM_SLOTS = GLOBAL_SLOTS + NUM_PORTS * PORT_SLOTS;
  localparam integer SLOT_W = $clog2(NUM_SLOTS);
  localparam integer PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam integer NO_SLOT = 127;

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
  localparam [11:0] ADDR_CNT_EPOCH_DISCARD = 12'h220;
  localparam [11:0] ADDR_CNT_OUTLIER = 12'h224;
  localparam [11:0] ADDR_CNT_ORDER_ERR = 12'h228;
  localparam [11:0] ADDR_CNT_DELAY_QUEUE_DROP = 12'h22C;
  localparam [11:0] ADDR_SERVO_DAC = 12'h140;
  localparam [11:0] ADDR_SETPOINT = 12'h144;
  localparam [11:0] ADDR_FREQ_MEM = 12'h148;
  localparam [11:0] ADDR_MAIN_ERR = 12'h14C;
  localparam [11:0] ADDR_HELPER_ERR = 12'h150;

  // port addresses (offset within the port block)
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
  localparam [7:0] PADDR_COUNTERS = 8'h80;
  localparam [7:0] PADDR_COUNTERS_END = 8'hE0;

  // command bits
  localparam integer CTRL_COMMIT = 0;
  localparam integer CTRL_CNT_CLEAR = 1;
  localparam integer CTRL_TIME_INVALIDATE = 2;
  localparam integer CTRL_EXT_POP = 3;
  localparam integer CTRL_EXT_OVF_CLEAR = 4;
  localparam integer CTRL_EVT_POP = 5;
  localparam integer IRQ_BITS = 7;

  // slot decode of a global address
  function integer global_slot;
    input [11:0] addr;
    begin
      case (addr)
        12'h068: global_slot = SLOT_TRIM;
        12'h06C: global_slot = SLOT_PPS_CTRL;
        12'h070: global_slot = SLOT_PPS_WIDTH;
        12'h100: global_slot = SLOT_HELPER_KP;
        12'h104: global_slot = SLOT_HELPER_KI;
        12'h108: global_slot = SLOT_MAIN_KP;
        12'h10C: global_slot = SLOT_MAIN_KI;
        12'h110: global_slot = SLOT_TIME_KP;
        12'h114: global_slot = SLOT_TIME_KI;
        12'h118: global_slot = SLOT_MAIN_DAC_RANGE;
        12'h11C: global_slot = SLOT_HELPER_DAC_RANGE;
        12'h120: global_slot = SLOT_STEP_THRESHOLD;
        12'h124: global_slot = SLOT_SLEW_LIMIT;
        12'h180: global_slot = SLOT_HELPER_TIMEOUT;
        12'h184: global_slot = SLOT_MAIN_TIMEOUT;
        12'h188: global_slot = SLOT_TIME_TIMEOUT;
        12'h18C: global_slot = SLOT_HELPER_LOCK_THR;
        12'h190: global_slot = SLOT_HELPER_LOCK_COUNT;
        12'h194: global_slot = SLOT_MAIN_LOCK_THR;
        12'h198: global_slot = SLOT_MAIN_LOCK_COUNT;
        12'h19C: global_slot = SLOT_TIME_LOCK_THR;
        12'h1A0: global_slot = SLOT_TIME_LOCK_COUNT;
        12'h1A4: global_slot = SLOT_PHASE_JUMP_THR;
        12'h1A8: global_slot = SLOT_DEGLITCH_THR;
        12'h200: global_slot = SLOT_RT_LIMIT;
        12'h204: global_slot = SLOT_RT_OUTLIER_THR;
        12'h208: global_slot = SLOT_OFF_OUTLIER_THR;
        12'h280: global_slot = SLOT_CLOCK_ID_LO;
        12'h284: global_slot = SLOT_CLOCK_ID_HI;
        12'h288: global_slot = SLOT_DS_PRIORITY;
        12'h28C: global_slot = SLOT_DS_VARIANCE;
        12'h290: global_slot = SLOT_TIME_PROPS;
        12'h294: global_slot = SLOT_SYNC_INTERVAL;
        12'h298: global_slot = SLOT_ANNOUNCE_INTERVAL;
        12'h29C: global_slot = SLOT_LOG_INTERVALS;
        12'h2A0: global_slot = SLOT_DELAY_REQ_DELAY;
        12'h2A4: global_slot = SLOT_MAX_FRAME_LEN;
        default: global_slot = NO_SLOT;
      endcase
    end
  endfunction

  // slot decode of a port address
  function integer port_slot;
    input [7:0] offset;
    begin
      case (offset)
        8'h00:   port_slot = PSLOT_PORT_CTRL;
        8'h04:   port_slot = PSLOT_AN_ABILITY;
        8'h08:   port_slot = PSLOT_MAC_LO;
        8'h0C:   port_slot = PSLOT_MAC_HI;
        8'h10:   port_slot = PSLOT_IP_ADDR;
        8'h14:   port_slot = PSLOT_TX_DELAY_LOCAL;
        8'h18:   port_slot = PSLOT_RX_DELAY_LOCAL;
        8'h1C:   port_slot = PSLOT_TX_DELAY_PEER;
        8'h20:   port_slot = PSLOT_RX_DELAY_PEER;
        8'h24:   port_slot = PSLOT_ASYMMETRY;
        default: port_slot = NO_SLOT;
      endcase
    end
  endfunction

  // writable bits of a slot
  function [31:0] slot_mask;
    input integer slot;
    begin
      if (slot >= GLOBAL_SLOTS) begin
        case ((slot - GLOBAL_SLOTS) % PORT_SLOTS)
          PSLOT_PORT_CTRL: slot_mask = 32'h0000_001F;
          PSLOT_AN_ABILITY: slot_mask = 32'h0000_FFFF;
          PSLOT_MAC_HI: slot_mask = 32'h0000_FFFF;
          default: slot_mask = 32'hFFFF_FFFF;
        endcase
      end else begin
        case (slot)
          SLOT_PPS_CTRL: slot_mask = 32'h0000_0001;
          SLOT_HELPER_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_MAIN_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_TIME_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_DEGLITCH_THR: slot_mask = 32'h0000_FFFF;
          SLOT_DS_VARIANCE: slot_mask = 32'h00FF_FFFF;
          SLOT_TIME_PROPS: slot_mask = 32'h00FF_FFFF;
          SLOT_LOG_INTERVALS: slot_mask = 32'h000F_FFFF;
          SLOT_MAX_FRAME_LEN: slot_mask = 32'h0000_FFFF;
          default: slot_mask = 32'hFFFF_FFFF;
        endcase
      end
    end
  endfunction

  // reset value of a slot
  function [31:0] slot_reset;
    input integer slot;
    begin
      if (slot >= GLOBAL_SLOTS) begin
        case ((slot - GLOBAL_SLOTS) % PORT_SLOTS)
          PSLOT_PORT_CTRL: slot_reset = 32'h0000_0011;
          PSLOT_AN_ABILITY: slot_reset = 32'h0000_0020;
          PSLOT_MAC_LO: slot_reset = 32'h0000_0001 + (slot - GLOBAL_SLOTS) / PORT_SLOTS;
          PSLOT_MAC_HI: slot_reset = 32'h0000_0200;
          PSLOT_IP_ADDR: slot_reset = 32'hC0A8_0001 + (slot - GLOBAL_SLOTS) / PORT_SLOTS;
          default: slot_reset = 32'd0;
        endcase
      end else begin
        case (slot)
          SLOT_PPS_CTRL: slot_reset = 32'd1;
          SLOT_PPS_WIDTH: slot_reset = PPS_PERIOD_NS / 32;
          SLOT_HELPER_KP: slot_reset = HELPER_KP_RESET;
          SLOT_HELPER_KI: slot_reset = HELPER_KI_RESET;
          SLOT_MAIN_KP: slot_reset = MAIN_KP_RESET;
          SLOT_MAIN_KI: slot_reset = MAIN_KI_RESET;
          SLOT_TIME_KP: slot_reset = TIME_KP_RESET;
          SLOT_TIME_KI: slot_reset = TIME_KI_RESET;
          SLOT_MAIN_DAC_RANGE: slot_reset = 32'hFFFF_0000;
          SLOT_HELPER_DAC_RANGE: slot_reset = 32'hFFFF_0000;
          SLOT_STEP_THRESHOLD: slot_reset = 32'd64;
          SLOT_SLEW_LIMIT: slot_reset = SLEW_LIMIT_RESET;
          SLOT_HELPER_TIMEOUT: slot_reset = HELPER_TIMEOUT_RESET;
          SLOT_MAIN_TIMEOUT: slot_reset = MAIN_TIMEOUT_RESET;
          SLOT_TIME_TIMEOUT: slot_reset = TIME_TIMEOUT_RESET;
          SLOT_HELPER_LOCK_THR: slot_reset = 32'h0004_0000;
          SLOT_HELPER_LOCK_COUNT: slot_reset = 32'd16;
          SLOT_MAIN_LOCK_THR: slot_reset = 32'h0000_4000;
          SLOT_MAIN_LOCK_COUNT: slot_reset = 32'd16;
          SLOT_TIME_LOCK_THR: slot_reset = 32'h0001_0000;
          SLOT_TIME_LOCK_COUNT: slot_reset = 32'd4;
          SLOT_PHASE_JUMP_THR: slot_reset = 32'h0008_0000;
          SLOT_DEGLITCH_THR: slot_reset = DEGLITCH_THR_RESET;
          SLOT_RT_LIMIT: slot_reset = 32'd1000000;
          SLOT_RT_OUTLIER_THR: slot_reset = 32'h0064_0000;
          SLOT_OFF_OUTLIER_THR: slot_reset = 32'h0064_0000;
          SLOT_CLOCK_ID_LO: slot_reset = 32'hFE00_0001;
          SLOT_CLOCK_ID_HI: slot_reset = 32'h0200_00FF;
          SLOT_DS_PRIORITY: slot_reset = 32'hFEF8_8080;
          SLOT_DS_VARIANCE: slot_reset = 32'h0000_FFFF;
          SLOT_TIME_PROPS: slot_reset = 32'h00A0_0025;
          SLOT_SYNC_INTERVAL: slot_reset = SYNC_INTERVAL_RESET;
          SLOT_ANNOUNCE_INTERVAL: slot_reset = ANNOUNCE_INTERVAL_RESET;
          SLOT_LOG_INTERVALS: slot_reset = {
            12'd0,
            ANNOUNCE_TIMEOUT_RESET[3:0],
            LOG_ANNOUNCE_INTERVAL_RESET[7:0],
            LOG_SYNC_INTERVAL_RESET[7:0]
          };
          SLOT_DELAY_REQ_DELAY: slot_reset = 32'd1024;
          SLOT_MAX_FRAME_LEN: slot_reset = 32'd1522;
          default: slot_reset = 32'd0;
        endcase
      end
    end
  endfunction

  integer slot_index;

  // per-slot constants
  wire [31:0] slot_mask_table[0:NUM_SLOTS-1];
  wire [31:0] slot_reset_table[0:NUM_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot_constant
      assign slot_mask_table[slot] = slot_mask(slot);
      assign slot_reset_table[slot] = slot_reset(slot);
    end
  endgenerate

  // APB phases
  wire setup_phase = s_apb_psel && !s_apb_penable;
  wire write_access = s_apb_psel && s_apb_penable && s_apb_pwrite && !rst;
  wire [11:0] word_addr = {s_apb_paddr[11:2], 2'b00};

  // address decode
  wire in_port_block = word_addr >= PORT_BASE;
  wire [2:0] port_index = word_addr[10:8] - PORT_BASE[10:8];
  wire [31:0] port_index_full = {29'd0, port_index};
  wire [PORT_IDX_W-1:0] port_sel = port_index[PORT_IDX_W-1:0];
  wire [7:0] port_offset = word_addr[7:0];
  wire port_exists = in_port_block && !word_addr[11] && port_index_full < NUM_PORTS;
  wire [31:0] decoded_port_slot = port_slot(port_offset);
  wire [31:0] decoded_global_slot = global_slot(word_addr);
  wire [31:0] decoded_slot_full =
      !in_port_block ? decoded_global_slot :
      (port_exists && decoded_port_slot != NO_SLOT) ?
        GLOBAL_SLOTS + port_index_full * PORT_SLOTS + decoded_port_slot :
      NO_SLOT;
  wire slot_hit = decoded_slot_full != NO_SLOT;
  wire [SLOT_W-1:0] decoded_slot = decoded_slot_full[SLOT_W-1:0];
  wire counter_addr = port_exists && port_offset >= PADDR_COUNTERS &&
      port_offset < PADDR_COUNTERS_END;
  wire [31:0] counter_number = port_index_full * PORT_COUNTERS + {27'd0, port_offset[6:2]};

  // register state
  reg [31:0] shadow_reg[0:NUM_SLOTS-1];
  reg [31:0] active_reg[0:NUM_SLOTS-1];
  reg commit_pending_reg;
  reg commit_pulse_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg ready_reg;
  reg [IRQ_BITS-1:0] irq_mask_reg;
  reg [47:0] snapshot_sec_reg;
  reg [15:0] snapshot_frac_reg;
  reg [3:0] snapshot_epoch_reg;
  reg [29:0] set_ns_reg;
  reg [47:0] set_sec_reg;
  reg [63:0] step_ns_reg;
  reg [CTRL_EVT_POP:0] ctrl_pulse_reg;
  reg set_pulse_reg;
  reg step_pulse_reg;
  reg [NUM_PORTS-1:0] an_restart_reg;

  // shadow writes and commit copy
  always @(posedge clk) begin
    if (rst) begin
      for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin
        shadow_reg[slot_index] <= slot_reset_table[slot_index];
        active_reg[slot_index] <= slot_reset_table[slot_index];
      end
      commit_pending_reg <= 1'b0;
      commit_pulse_reg <= 1'b0;
    end else begin
      commit_pulse_reg <= 1'b0;
      if (write_access && slot_hit) begin
        shadow_reg[decoded_slot] <= s_apb_pwdata & slot_mask_table[decoded_slot];
      end

      // the copy reads the shadow values from before this cycle's write
      if (commit_pending_reg && pps_tick) begin
        for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin
          active_reg[slot_index] <= shadow_reg[slot_index];
        end
        commit_pending_reg <= 1'b0;
        commit_pulse_reg <= 1'b1;
      end else if (write_access && word_addr == ADDR_CTRL && s_apb_pwdata[CTRL_COMMIT]) begin
        commit_pending_reg <= 1'b1;
      end
    end
  end

  // immediate registers and commands
  always @(posedge clk) begin
    if (rst) begin
      irq_mask_reg <= {IRQ_BITS{1'b0}};
      set_ns_reg <= 30'd0;
      set_sec_reg <= 48'd0;
      step_ns_reg <= 64'd0;
      ctrl_pulse_reg <= {(CTRL_EVT_POP + 1) {1'b0}};
      set_pulse_reg <= 1'b0;
      step_pulse_reg <= 1'b0;
      an_restart_reg <= {NUM_PORTS{1'b0}};
    end else begin
      ctrl_pulse_reg <= {(CTRL_EVT_POP + 1) {1'b0}};
      set_pulse_reg <= 1'b0;
      step_pulse_reg <= 1'b0;
      an_restart_reg <= {NUM_PORTS{1'b0}};
      if (write_access) begin
        case (word_addr)
          ADDR_CTRL: ctrl_pulse_reg <= s_apb_pwdata[CTRL_EVT_POP:0];
          ADDR_IRQ_MASK: irq_mask_reg <= s_apb_pwdata[IRQ_BITS-1:0];
          ADDR_TOD_SET_NS: set_ns_reg <= s_apb_pwdata[29:0];
          ADDR_TOD_SET_SEC_LO: set_sec_reg[31:0] <= s_apb_pwdata;
          ADDR_TOD_SET_SEC_HI: set_sec_reg[47:32] <= s_apb_pwdata[15:0];
          ADDR_TOD_STEP_LO: step_ns_reg[31:0] <= s_apb_pwdata;
          ADDR_TOD_STEP_HI: step_ns_reg[63:32] <= s_apb_pwdata;
          ADDR_TOD_CMD: begin
            set_pulse_reg <= s_apb_pwdata[0];
            step_pulse_reg <= s_apb_pwdata[1];
          end
          default: ;
        endcase
        if (port_exists && port_offset == PADDR_AN_CMD) begin
          an_restart_reg[port_sel] <= s_apb_pwdata[0];
        end
      end
    end
  end

  // read decode
  reg [31:0] read_data;
  reg read_error;
  reg snapshot_take;
  wire [31:0] port_counter = cnt_port[counter_number*32+:32];

  always @(*) begin
    read_data = 32'd0;
    read_error = 1'b0;
    snapshot_take = 1'b0;
    if (slot_hit) begin
      read_data = shadow_reg[decoded_slot];
    end else if (counter_addr) begin
      read_data = port_counter;
    end else if (in_port_block) begin
      if (!port_exists) begin
        read_error = 1'b1;
      end else begin
        case (port_offset)
          PADDR_AN_CMD: read_data = 32'd0;
          PADDR_PORT_STATUS: begin
            read_data[3:0] = sts_port_state[port_sel*4+:4];
            read_data[4] = sts_link_up[port_sel];
            read_data[5] = sts_sync[port_sel];
            read_data[6] = sts_an_complete[port_sel];
            read_data[7] = sts_delay_valid[port_sel];
            read_data[12:8] = sts_bitslide[port_sel*5+:5];
          end
          PADDR_AN_PARTNER: read_data[15:0] = sts_an_partner[port_sel*16+:16];
          PADDR_PARENT_ID_LO: read_data = sts_parent_port_id[port_sel*80+16+:32];
          PADDR_PARENT_ID_HI: read_data = sts_parent_port_id[port_sel*80+48+:32];
          PADDR_PARENT_PORT: read_data[15:0] = sts_parent_port_id[port_sel*80+:16];
          PADDR_OFFSET_LO: read_data = sts_offset[port_sel*64+:32];
          PADDR_OFFSET_HI: read_data = sts_offset[port_sel*64+32+:32];
          PADDR_DELAY_LO: read_data = sts_delay[port_sel*64+:32];
          PADDR_DELAY_HI: read_data = sts_delay[port_sel*64+32+:32];
          default: read_error = 1'b1;
        endcase
      end
    end else begin
      case (word_addr)
        ADDR_ID: read_data = BLOCK_ID;
        ADDR_BUILD: begin
          read_data[3:0] = NUM_PORTS[3:0];
          read_data[11:8] = DMTD_LOG2N[3:0];
        end
        ADDR_CTRL: read_data = 32'd0;
        ADDR_STATUS: begin
          read_data[0] = sts_time_valid;
          read_data[3:1] = sts_stage;
          read_data[4] = sts_helper_lock;
          read_data[5] = sts_main_lock;
          read_data[6] = sts_time_lock;
          read_data[7] = sts_freq_mem_valid;
          read_data[8] = sts_recovery_valid;
          read_data[9] = sts_recovery_port;
          read_data[10] = sts_on_grid;
          read_data[11] = commit_pending_reg;
          read_data[12] = sts_main_engaged;
        end
        ADDR_IRQ_STATUS: read_data[IRQ_BITS-1:0] = sts_irq_status;
        ADDR_IRQ_MASK: read_data[IRQ_BITS-1:0] = irq_mask_reg;
        ADDR_TOD_NS: begin
          read_data[29:0] = tod[45:16];
          snapshot_take = 1'b1;
        end
        ADDR_TOD_SEC_LO: read_data = snapshot_sec_reg[31:0];
        ADDR_TOD_SEC_HI: read_data = {12'd0, snapshot_epoch_reg, snapshot_sec_reg[47:32]};
        ADDR_TOD_FRAC: read_data[15:0] = snapshot_frac_reg;
        ADDR_TOD_SET_NS: read_data[29:0] = set_ns_reg;
        ADDR_TOD_SET_SEC_LO: read_data = set_sec_reg[31:0];
        ADDR_TOD_SET_SEC_HI: read_data[15:0] = set_sec_reg[47:32];
        ADDR_TOD_STEP_LO: read_data = step_ns_reg[31:0];
        ADDR_TOD_STEP_HI: read_data = step_ns_reg[63:32];
        ADDR_TOD_CMD: read_data = 32'd0;
        ADDR_EXT_STATUS: read_data[1:0] = {ext_overflow, ext_valid};
        ADDR_EXT_TS_NS: read_data[29:0] = ext_ts[45:16];
        ADDR_EXT_TS_SEC_LO: read_data = ext_ts[77:46];
        ADDR_EXT_TS_SEC_HI: read_data[15:0] = ext_ts[93:78];
        ADDR_EXT_TS_FRAC: read_data[15:0] = ext_ts[15:0];
        ADDR_EVT_STATUS: begin
          read_data[5:0] = evt_level;
          read_data[8] = evt_empty;
          read_data[9] = evt_overflow;
        end
        ADDR_EVT_DATA: read_data = evt_head[31:0];
        ADDR_EVT_NS: read_data = evt_head[63:32];
        ADDR_EVT_SEC_LO: read_data = evt_head[95:64];
        ADDR_EVT_CODE: read_data = {evt_head[127:120], evt_head[119:116], 4'd0, evt_head[111:96]};
        ADDR_CNT_EVT_COALESCED: read_data = cnt_evt_coalesced;
        ADDR_CNT_EVT_DROP: read_data = cnt_evt_drop;
        ADDR_CNT_HOST_TX_DROP_PORT: read_data = cnt_host_tx_drop_port;
        ADDR_CNT_EPOCH_DISCARD: read_data = cnt_epoch_discard;
        ADDR_CNT_OUTLIER: read_data = cnt_outlier;
        ADDR_CNT_ORDER_ERR: read_data = cnt_order_error;
        ADDR_CNT_DELAY_QUEUE_DROP: read_data = cnt_delay_queue_drop;
        ADDR_SERVO_DAC: read_data = {sts_helper_dac, sts_main_dac};
        ADDR_SETPOINT: read_data = sts_setpoint;
        ADDR_FREQ_MEM: read_data[15:0] = sts_freq_mem;
        ADDR_MAIN_ERR: read_data = sts_main_err;
        ADDR_HELPER_ERR: read_data = sts_helper_err;
        default: read_error = 1'b1;
      endcase
    end
  end

  // registered read in the setup phase
  always @(posedge clk) begin
    if (rst) begin
      prdata_reg <= 32'd0;
      pslverr_reg <= 1'b0;
      ready_reg <= 1'b0;
      snapshot_sec_reg <= 48'd0;
      snapshot_frac_reg <= 16'd0;
      snapshot_epoch_reg <= 4'd0;
    end else begin
      ready_reg <= 1'b1;
      if (setup_phase) begin
        prdata_reg <= s_apb_pwrite ? 32'd0 : read_data;
        pslverr_reg <= read_error;
        if (snapshot_take && !s_apb_pwrite) begin
          snapshot_sec_reg <= tod[93:46];
          snapshot_frac_reg <= tod[15:0];
          snapshot_epoch_reg <= tod_epoch;
        end
      end
    end
  end

  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = ready_reg && !rst;
  assign s_apb_pslverr = pslverr_reg && s_apb_psel && s_apb_penable;

  // commands
  assign cfg_commit = commit_pulse_reg;
  assign cnt_clear = ctrl_pulse_reg[CTRL_CNT_CLEAR];
  assign time_invalidate = ctrl_pulse_reg[CTRL_TIME_INVALIDATE];
  assign ext_pop = ctrl_pulse_reg[CTRL_EXT_POP];
  assign ext_overflow_clear = ctrl_pulse_reg[CTRL_EXT_OVF_CLEAR];
  assign evt_pop = ctrl_pulse_reg[CTRL_EVT_POP];
  assign host_set_valid = set_pulse_reg;
  assign host_set_sec = set_sec_reg;
  assign host_set_ns = set_ns_reg;
  assign host_step_valid = step_pulse_reg;
  assign host_step_ns = step_ns_reg;
  assign an_restart = an_restart_reg;
  assign irq_w1c_value = s_apb_pwdata[IRQ_BITS-1:0];
  assign irq_w1c_strobe = write_access && word_addr == ADDR_IRQ_STATUS;
  assign cfg_irq_mask = irq_mask_reg;

  // active global configuration
  assign cfg_trim = active_reg[SLOT_TRIM];
  assign cfg_pps_enable = active_reg[SLOT_PPS_CTRL][0];
  assign cfg_pps_width = active_reg[SLOT_PPS_WIDTH];
  assign cfg_helper_kp = active_reg[SLOT_HELPER_KP];
  assign cfg_helper_ki = active_reg[SLOT_HELPER_KI];
  assign cfg_main_kp = active_reg[SLOT_MAIN_KP];
  assign cfg_main_ki = active_reg[SLOT_MAIN_KI];
  assign cfg_time_kp = active_reg[SLOT_TIME_KP];
  assign cfg_time_ki = active_reg[SLOT_TIME_KI];
  assign cfg_main_dac_min = active_reg[SLOT_MAIN_DAC_RANGE][15:0];
  assign cfg_main_dac_max = active_reg[SLOT_MAIN_DAC_RANGE][31:16];
  assign cfg_helper_dac_min = active_reg[SLOT_HELPER_DAC_RANGE][15:0];
  assign cfg_helper_dac_max = active_reg[SLOT_HELPER_DAC_RANGE][31:16];
  assign cfg_step_threshold = active_reg[SLOT_STEP_THRESHOLD];
  assign cfg_slew_limit = active_reg[SLOT_SLEW_LIMIT];
  assign cfg_helper_timeout = active_reg[SLOT_HELPER_TIMEOUT];
  assign cfg_main_timeout = active_reg[SLOT_MAIN_TIMEOUT];
  assign cfg_time_timeout = active_reg[SLOT_TIME_TIMEOUT];
  assign cfg_helper_lock_thr = active_reg[SLOT_HELPER_LOCK_THR];
  assign cfg_helper_lock_count = active_reg[SLOT_HELPER_LOCK_COUNT][15:0];
  assign cfg_main_lock_thr = active_reg[SLOT_MAIN_LOCK_THR];
  assign cfg_main_lock_count = active_reg[SLOT_MAIN_LOCK_COUNT][15:0];
  assign cfg_time_lock_thr = active_reg[SLOT_TIME_LOCK_THR];
  assign cfg_time_lock_count = active_reg[SLOT_TIME_LOCK_COUNT][15:0];
  assign cfg_phase_jump_thr = active_reg[SLOT_PHASE_JUMP_THR];
  assign cfg_deglitch_thr = active_reg[SLOT_DEGLITCH_THR][15:0];
  assign cfg_rt_limit = active_reg[SLOT_RT_LIMIT];
  assign cfg_rt_outlier_thr = active_reg[SLOT_RT_OUTLIER_THR];
  assign cfg_off_outlier_thr = active_reg[SLOT_OFF_OUTLIER_THR];
  assign cfg_clock_identity = {active_reg[SLOT_CLOCK_ID_HI], active_reg[SLOT_CLOCK_ID_LO]};
  assign cfg_priority1 = active_reg[SLOT_DS_PRIORITY][7:0];
  assign cfg_priority2 = active_reg[SLOT_DS_PRIORITY][15:8];
  assign cfg_clock_class = active_reg[SLOT_DS_PRIORITY][23:16];
  assign cfg_clock_accuracy = active_reg[SLOT_DS_PRIORITY][31:24];
  assign cfg_variance = active_reg[SLOT_DS_VARIANCE][15:0];
  assign cfg_domain = active_reg[SLOT_DS_VARIANCE][23:16];
  assign cfg_utc_offset = active_reg[SLOT_TIME_PROPS][15:0];
  assign cfg_time_source = active_reg[SLOT_TIME_PROPS][23:16];
  assign cfg_sync_interval = active_reg[SLOT_SYNC_INTERVAL];
  assign cfg_announce_interval = active_reg[SLOT_ANNOUNCE_INTERVAL];
  assign cfg_log_sync_interval = active_reg[SLOT_LOG_INTERVALS][7:0];
  assign cfg_log_announce_interval = active_reg[SLOT_LOG_INTERVALS][15:8];
  assign cfg_announce_timeout = active_reg[SLOT_LOG_INTERVALS][19:16];
  assign cfg_delay_req_delay = active_reg[SLOT_DELAY_REQ_DELAY];
  assign cfg_max_frame_len = active_reg[SLOT_MAX_FRAME_LEN][15:0];

  // active port configuration
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_cfg
      localparam integer BASE = GLOBAL_SLOTS + port * PORT_SLOTS;
      assign cfg_port_enable[port] = active_reg[BASE+PSLOT_PORT_CTRL][0];
      assign cfg_transport[port] = active_reg[BASE+PSLOT_PORT_CTRL][1];
      assign cfg_slave_only[port] = active_reg[BASE+PSLOT_PORT_CTRL][2];
      assign cfg_master_only[port] = active_reg[BASE+PSLOT_PORT_CTRL][3];
      assign cfg_an_enable[port] = active_reg[BASE+PSLOT_PORT_CTRL][4];
      assign cfg_an_ability[port*16+:16] = active_reg[BASE+PSLOT_AN_ABILITY][15:0];
      assign cfg_mac_addr[port*48+:48] = {
        active_reg[BASE+PSLOT_MAC_HI][15:0], active_reg[BASE+PSLOT_MAC_LO]
      };
      assign cfg_ip_addr[port*32+:32] = active_reg[BASE+PSLOT_IP_ADDR];
      assign cfg_tx_delay_local[port*32+:32] = active_reg[BASE+PSLOT_TX_DELAY_LOCAL];
      assign cfg_rx_delay_local[port*32+:32] = active_reg[BASE+PSLOT_RX_DELAY_LOCAL];
      assign cfg_tx_delay_peer[port*32+:32] = active_reg[BASE+PSLOT_TX_DELAY_PEER];
      assign cfg_rx_delay_peer[port*32+:32] = active_reg[BASE+PSLOT_RX_DELAY_PEER];
      assign cfg_asymmetry[port*32+:32] = active_reg[BASE+PSLOT_ASYMMETRY];
    end
  endgenerate

endmodule
