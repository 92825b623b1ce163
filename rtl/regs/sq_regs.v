// APB register block with double-buffered configuration.
// The address decode, the shadowed register file and the read path are
// modules of their own. This level holds the APB phases, the registers that
// act at once (commands, interrupt mask, time-of-day set and step) and the
// fields of the active configuration.
`include "sq_widths.vh"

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
    parameter integer PORT_COUNTERS = 30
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
    output wire                 cnt_clear,
    output wire                 time_invalidate,
    output wire                 ext_pop,
    output wire                 ext_overflow_clear,
    output wire                 evt_pop,
    output wire                 host_set_valid,
    output wire [`SQ_SEC_W-1:0] host_set_sec,
    output wire [ `SQ_NS_W-1:0] host_set_ns,
    output wire                 host_step_valid,
    output wire [         63:0] host_step_ns,
    output wire [NUM_PORTS-1:0] an_restart,

    // interrupt status, kept by the fault manager
    input  wire [`SQ_IRQ_W-1:0] sts_irq_status,
    output wire [`SQ_IRQ_W-1:0] irq_w1c_value,
    output wire                 irq_w1c_strobe,
    output wire [`SQ_IRQ_W-1:0] cfg_irq_mask,

    // global configuration
    output wire [              31:0] cfg_trim,
    output wire                      cfg_pps_enable,
    output wire [              31:0] cfg_pps_width,
    output wire [              31:0] cfg_helper_kp,
    output wire [              31:0] cfg_helper_ki,
    output wire [              31:0] cfg_main_kp,
    output wire [              31:0] cfg_main_ki,
    output wire [              31:0] cfg_time_kp,
    output wire [              31:0] cfg_time_ki,
    output wire [              15:0] cfg_main_dac_min,
    output wire [              15:0] cfg_main_dac_max,
    output wire [              15:0] cfg_helper_dac_min,
    output wire [              15:0] cfg_helper_dac_max,
    output wire [              31:0] cfg_step_threshold,
    output wire [              31:0] cfg_slew_limit,
    output wire [              31:0] cfg_helper_timeout,
    output wire [              31:0] cfg_main_timeout,
    output wire [              31:0] cfg_time_timeout,
    output wire [              31:0] cfg_helper_lock_thr,
    output wire [              15:0] cfg_helper_lock_count,
    output wire [              31:0] cfg_main_lock_thr,
    output wire [              15:0] cfg_main_lock_count,
    output wire [              31:0] cfg_time_lock_thr,
    output wire [              15:0] cfg_time_lock_count,
    output wire [              31:0] cfg_phase_jump_thr,
    output wire [              15:0] cfg_deglitch_thr,
    output wire [              31:0] cfg_rt_limit,
    output wire [              31:0] cfg_rt_outlier_thr,
    output wire [              31:0] cfg_off_outlier_thr,
    output wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    output wire [               7:0] cfg_priority1,
    output wire [               7:0] cfg_priority2,
    output wire [               7:0] cfg_clock_class,
    output wire [               7:0] cfg_clock_accuracy,
    output wire [              15:0] cfg_variance,
    output wire [               7:0] cfg_domain,
    output wire [              15:0] cfg_utc_offset,
    output wire [               7:0] cfg_time_source,
    output wire [              31:0] cfg_sync_interval,
    output wire [              31:0] cfg_announce_interval,
    output wire [               7:0] cfg_log_sync_interval,
    output wire [               7:0] cfg_log_announce_interval,
    output wire [               3:0] cfg_announce_timeout,
    output wire [              31:0] cfg_delay_req_delay,
    output wire [              15:0] cfg_max_frame_len,
    output wire [               7:0] cfg_esmc_interval,
    output wire [               7:0] cfg_esmc_timeout,
    output wire [              15:0] cfg_esmc_wait_to_restore,
    output wire [      `SQ_QL_W-1:0] cfg_min_ql,
    output wire [      `SQ_QL_W-1:0] cfg_locked_ql,
    output wire [      `SQ_QL_W-1:0] cfg_holdover_ql,
    output wire [      `SQ_QL_W-1:0] cfg_free_run_ql,
    output wire                      cfg_tc_transparent,
    output wire [              29:0] cfg_tc_max_residence,

    // port configuration
    output wire [                NUM_PORTS-1:0] cfg_port_enable,
    output wire [NUM_PORTS*`SQ_TRANSPORT_W-1:0] cfg_transport,
    output wire [                NUM_PORTS-1:0] cfg_slave_only,
    output wire [                NUM_PORTS-1:0] cfg_master_only,
    output wire [                NUM_PORTS-1:0] cfg_an_enable,
    output wire [             NUM_PORTS*16-1:0] cfg_an_ability,
    output wire [             NUM_PORTS*48-1:0] cfg_mac_addr,
    output wire [             NUM_PORTS*32-1:0] cfg_ip_addr,
    output wire [ NUM_PORTS*`SQ_IP6_ADDR_W-1:0] cfg_ip6_addr,
    output wire [NUM_PORTS*`SQ_IP6_SCOPE_W-1:0] cfg_ip6_scope,
    output wire [             NUM_PORTS*32-1:0] cfg_tx_delay_local,
    output wire [             NUM_PORTS*32-1:0] cfg_rx_delay_local,
    output wire [             NUM_PORTS*32-1:0] cfg_tx_delay_peer,
    output wire [             NUM_PORTS*32-1:0] cfg_rx_delay_peer,
    output wire [             NUM_PORTS*32-1:0] cfg_asymmetry,
    output wire [                NUM_PORTS-1:0] cfg_esmc_tx_enable,
    output wire [                NUM_PORTS-1:0] cfg_esmc_rx_enable,
    output wire [                NUM_PORTS-1:0] cfg_esmc_qualify,
    output wire [                NUM_PORTS-1:0] cfg_esmc_ext_tlv,

    // global status
    input wire                        sts_time_valid,
    input wire [     `SQ_STAGE_W-1:0] sts_stage,
    input wire                        sts_helper_lock,
    input wire                        sts_main_lock,
    input wire                        sts_time_lock,
    input wire                        sts_freq_mem_valid,
    input wire                        sts_recovery_valid,
    input wire                        sts_recovery_port,
    input wire                        sts_on_grid,
    input wire                        sts_main_engaged,
    input wire [        `SQ_TS_W-1:0] tod,
    input wire [     `SQ_EPOCH_W-1:0] tod_epoch,
    input wire                        ext_valid,
    input wire                        ext_overflow,
    input wire [        `SQ_TS_W-1:0] ext_ts,
    input wire [`SQ_EVT_LOG_ADDR_W:0] evt_level,
    input wire                        evt_empty,
    input wire                        evt_overflow,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved record bits
    input wire [`SQ_EVT_RECORD_W-1:0] evt_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                31:0] cnt_evt_coalesced,
    input wire [                31:0] cnt_evt_drop,
    input wire [                31:0] cnt_host_tx_drop_port,
    input wire [                31:0] cnt_epoch_discard,
    input wire [                31:0] cnt_outlier,
    input wire [                31:0] cnt_order_error,
    input wire [                31:0] cnt_delay_queue_drop,
    input wire [                15:0] sts_main_dac,
    input wire [                15:0] sts_helper_dac,
    input wire [                31:0] sts_setpoint,
    input wire [                15:0] sts_freq_mem,
    input wire [                31:0] sts_main_err,
    input wire [                31:0] sts_helper_err,
    input wire [        `SQ_QL_W-1:0] sts_block_ql,

    // port status and counters
    input wire [               NUM_PORTS*4-1:0] sts_port_state,
    input wire [                 NUM_PORTS-1:0] sts_link_up,
    input wire [                 NUM_PORTS-1:0] sts_sync,
    input wire [                 NUM_PORTS-1:0] sts_an_complete,
    input wire [                 NUM_PORTS-1:0] sts_delay_valid,
    input wire [               NUM_PORTS*5-1:0] sts_bitslide,
    input wire [              NUM_PORTS*16-1:0] sts_an_partner,
    input wire [   NUM_PORTS*`SQ_PORT_ID_W-1:0] sts_parent_port_id,
    input wire [        NUM_PORTS*`SQ_TI_W-1:0] sts_offset,
    input wire [        NUM_PORTS*`SQ_TI_W-1:0] sts_delay,
    input wire [        NUM_PORTS*`SQ_QL_W-1:0] sts_esmc_rx_ql,
    input wire [                 NUM_PORTS-1:0] sts_esmc_rx_valid,
    input wire [                 NUM_PORTS-1:0] sts_esmc_eligible,
    input wire [                 NUM_PORTS-1:0] sts_esmc_rx_ext_valid,
    input wire [        NUM_PORTS*`SQ_QL_W-1:0] sts_esmc_tx_ql,
    input wire [      NUM_PORTS*`SQ_ESSM_W-1:0] sts_esmc_rx_essm,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_flags,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eeec,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eec,
    input wire [  NUM_PORTS*`SQ_CLOCK_ID_W-1:0] sts_esmc_rx_identity,
    input wire [NUM_PORTS*PORT_COUNTERS*32-1:0] cnt_port,

    // transparent clock counters and residence per direction
    input wire [2*6*32-1:0] tc_counters,
    input wire [  2*64-1:0] tc_residence
);

  `include "sq_regs_map.vh"

  localparam integer NUM_SLOTS = GLOBAL_SLOTS + NUM_PORTS * PORT_SLOTS;
  localparam integer PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // APB phases
  //
  // A transfer whose setup cycle fell in reset, or whose access phase met
  // it, is refused with PSLVERR. Without that its command pulses, taken
  // from the setup cycle, and its register write could split apart.
  reg                   setup_seen_reg;
  reg  [CTRL_EVT_POP:0] ctrl_pulse_reg;
  wire                  setup_phase = s_apb_psel && !s_apb_penable;
  wire                  access_phase = s_apb_psel && s_apb_penable;
  wire                  write_access = access_phase && s_apb_pwrite && setup_seen_reg && !rst;
  wire                  write_setup = setup_phase && s_apb_pwrite && !rst;
  wire [          11:0] word_addr = {s_apb_paddr[11:2], 2'b00};

  // address decode
  wire                  in_port_block;
  wire                  port_exists;
  wire [PORT_SEL_W-1:0] port_sel;
  wire [           7:0] port_offset;
  wire                  slot_hit;
  wire [    SLOT_W-1:0] slot;
  wire                  counter_hit;
  wire [ COUNTER_W-1:0] counter_index;

  sq_regs_decode #(
      .NUM_PORTS    (NUM_PORTS),
      .PORT_COUNTERS(PORT_COUNTERS)
  ) decode (
      .addr         (word_addr),
      .in_port_block(in_port_block),
      .port_exists  (port_exists),
      .port         (port_sel),
      .port_offset  (port_offset),
      .slot_hit     (slot_hit),
      .slot         (slot),
      .counter_hit  (counter_hit),
      .counter_index(counter_index)
  );

  // shadowed configuration
  wire [            31:0] slot_data;
  wire                    commit_pending;
  wire [NUM_SLOTS*32-1:0] active;

  sq_regs_file #(
      .NUM_PORTS                  (NUM_PORTS),
      .NUM_SLOTS                  (NUM_SLOTS),
      .PPS_PERIOD_NS              (PPS_PERIOD_NS),
      .SYNC_INTERVAL_RESET        (SYNC_INTERVAL_RESET),
      .LOG_SYNC_INTERVAL_RESET    (LOG_SYNC_INTERVAL_RESET),
      .ANNOUNCE_INTERVAL_RESET    (ANNOUNCE_INTERVAL_RESET),
      .LOG_ANNOUNCE_INTERVAL_RESET(LOG_ANNOUNCE_INTERVAL_RESET),
      .ANNOUNCE_TIMEOUT_RESET     (ANNOUNCE_TIMEOUT_RESET),
      .HELPER_KP_RESET            (HELPER_KP_RESET),
      .HELPER_KI_RESET            (HELPER_KI_RESET),
      .MAIN_KP_RESET              (MAIN_KP_RESET),
      .MAIN_KI_RESET              (MAIN_KI_RESET),
      .TIME_KP_RESET              (TIME_KP_RESET),
      .TIME_KI_RESET              (TIME_KI_RESET),
      .SLEW_LIMIT_RESET           (SLEW_LIMIT_RESET),
      .DEGLITCH_THR_RESET         (DEGLITCH_THR_RESET),
      .HELPER_TIMEOUT_RESET       (HELPER_TIMEOUT_RESET),
      .MAIN_TIMEOUT_RESET         (MAIN_TIMEOUT_RESET),
      .TIME_TIMEOUT_RESET         (TIME_TIMEOUT_RESET)
  ) file (
      .clk           (clk),
      .rst           (rst),
      .write         (write_access && slot_hit),
      .write_slot    (slot),
      .write_data    (s_apb_pwdata),
      .read_slot     (slot),
      .read_data     (slot_data),
      .commit_request(ctrl_pulse_reg[CTRL_COMMIT] && !rst),
      .pps_tick      (pps_tick),
      .commit_pending(commit_pending),
      .commit        (cfg_commit),
      .active        (active)
  );

  wire [31:0] active_slot[0:NUM_SLOTS-1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin : g_active
      assign active_slot[slot_index] = active[slot_index*32+:32];
    end
  endgenerate

  // registers that act at once, and commands
  reg  [ IRQ_BITS-1:0] irq_mask_reg;
  reg  [ `SQ_NS_W-1:0] set_ns_reg;
  reg  [`SQ_SEC_W-1:0] set_sec_reg;
  reg  [         63:0] step_ns_reg;
  reg                  set_pulse_reg;
  reg                  step_pulse_reg;
  reg  [NUM_PORTS-1:0] an_restart_reg;
  wire                 pslverr_setup;

  always @(posedge clk) begin
    if (rst) begin
      irq_mask_reg   <= {IRQ_BITS{1'b0}};
      set_ns_reg     <= {`SQ_NS_W{1'b0}};
      set_sec_reg    <= {`SQ_SEC_W{1'b0}};
      step_ns_reg    <= 64'd0;
      ctrl_pulse_reg <= {(CTRL_EVT_POP + 1) {1'b0}};
      set_pulse_reg  <= 1'b0;
      step_pulse_reg <= 1'b0;
      an_restart_reg <= {NUM_PORTS{1'b0}};
    end else begin
      ctrl_pulse_reg <= {(CTRL_EVT_POP + 1) {1'b0}};
      set_pulse_reg  <= 1'b0;
      step_pulse_reg <= 1'b0;
      an_restart_reg <= {NUM_PORTS{1'b0}};

      // Command pulses are taken from the setup phase, so that they act at
      // the edge that completes the write. A read right behind the write
      // then sees their effect, a popped log head among them.
      if (write_setup) begin
        case (word_addr)
          ADDR_CTRL: ctrl_pulse_reg <= s_apb_pwdata[CTRL_EVT_POP:0];
          ADDR_TOD_CMD: begin
            set_pulse_reg  <= s_apb_pwdata[TOD_CMD_SET];
            step_pulse_reg <= s_apb_pwdata[TOD_CMD_STEP];
          end
          default:   ;
        endcase
        if (port_exists && (port_offset == PADDR_AN_CMD)) begin
          an_restart_reg[port_sel] <= s_apb_pwdata[AN_CMD_RESTART];
        end
      end

      if (write_access) begin
        case (word_addr)
          ADDR_IRQ_MASK: irq_mask_reg <= s_apb_pwdata[IRQ_BITS-1:0];
          ADDR_TOD_SET_NS: set_ns_reg <= s_apb_pwdata[`SQ_NS_W-1:0];
          ADDR_TOD_SET_SEC_LO: set_sec_reg[31:0] <= s_apb_pwdata;
          ADDR_TOD_SET_SEC_HI: set_sec_reg[47:32] <= s_apb_pwdata[15:0];
          ADDR_TOD_STEP_LO: step_ns_reg[31:0] <= s_apb_pwdata;
          ADDR_TOD_STEP_HI: step_ns_reg[63:32] <= s_apb_pwdata;
          default: ;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      setup_seen_reg <= 1'b0;
    end else begin
      setup_seen_reg <= setup_phase;
    end
  end

  // read path
  sq_regs_read #(
      .NUM_PORTS    (NUM_PORTS),
      .DMTD_LOG2N   (DMTD_LOG2N),
      .PORT_COUNTERS(PORT_COUNTERS)
  ) read_path (
      .clk                  (clk),
      .rst                  (rst),
      .setup_phase          (setup_phase),
      .read                 (!s_apb_pwrite),
      .addr                 (word_addr),
      .in_port_block        (in_port_block),
      .port_exists          (port_exists),
      .port                 (port_sel),
      .port_offset          (port_offset),
      .slot_hit             (slot_hit),
      .slot_data            (slot_data),
      .counter_hit          (counter_hit),
      .counter_index        (counter_index),
      .prdata               (s_apb_prdata),
      .pslverr              (pslverr_setup),
      .commit_pending       (commit_pending),
      .irq_mask             (irq_mask_reg),
      .set_ns               (set_ns_reg),
      .set_sec              (set_sec_reg),
      .step_ns              (step_ns_reg),
      .sts_time_valid       (sts_time_valid),
      .sts_stage            (sts_stage),
      .sts_helper_lock      (sts_helper_lock),
      .sts_main_lock        (sts_main_lock),
      .sts_time_lock        (sts_time_lock),
      .sts_freq_mem_valid   (sts_freq_mem_valid),
      .sts_recovery_valid   (sts_recovery_valid),
      .sts_recovery_port    (sts_recovery_port),
      .sts_on_grid          (sts_on_grid),
      .sts_main_engaged     (sts_main_engaged),
      .sts_irq_status       (sts_irq_status),
      .tod                  (tod),
      .tod_epoch            (tod_epoch),
      .ext_valid            (ext_valid),
      .ext_overflow         (ext_overflow),
      .ext_ts               (ext_ts),
      .evt_level            (evt_level),
      .evt_empty            (evt_empty),
      .evt_overflow         (evt_overflow),
      .evt_head             (evt_head),
      .cnt_evt_coalesced    (cnt_evt_coalesced),
      .cnt_evt_drop         (cnt_evt_drop),
      .cnt_host_tx_drop_port(cnt_host_tx_drop_port),
      .cnt_epoch_discard    (cnt_epoch_discard),
      .cnt_outlier          (cnt_outlier),
      .cnt_order_error      (cnt_order_error),
      .cnt_delay_queue_drop (cnt_delay_queue_drop),
      .sts_main_dac         (sts_main_dac),
      .sts_helper_dac       (sts_helper_dac),
      .sts_setpoint         (sts_setpoint),
      .sts_freq_mem         (sts_freq_mem),
      .sts_main_err         (sts_main_err),
      .sts_helper_err       (sts_helper_err),
      .sts_block_ql         (sts_block_ql),
      .sts_port_state       (sts_port_state),
      .sts_link_up          (sts_link_up),
      .sts_sync             (sts_sync),
      .sts_an_complete      (sts_an_complete),
      .sts_delay_valid      (sts_delay_valid),
      .sts_bitslide         (sts_bitslide),
      .sts_an_partner       (sts_an_partner),
      .sts_parent_port_id   (sts_parent_port_id),
      .sts_offset           (sts_offset),
      .sts_delay            (sts_delay),
      .sts_esmc_rx_ql       (sts_esmc_rx_ql),
      .sts_esmc_rx_valid    (sts_esmc_rx_valid),
      .sts_esmc_eligible    (sts_esmc_eligible),
      .sts_esmc_rx_ext_valid(sts_esmc_rx_ext_valid),
      .sts_esmc_tx_ql       (sts_esmc_tx_ql),
      .sts_esmc_rx_essm     (sts_esmc_rx_essm),
      .sts_esmc_rx_flags    (sts_esmc_rx_flags),
      .sts_esmc_rx_eeec     (sts_esmc_rx_eeec),
      .sts_esmc_rx_eec      (sts_esmc_rx_eec),
      .sts_esmc_rx_identity (sts_esmc_rx_identity),
      .cnt_port             (cnt_port),
      .tc_counters          (tc_counters),
      .tc_residence         (tc_residence)
  );

  assign s_apb_pready = !rst;
  assign s_apb_pslverr = access_phase && (pslverr_setup || !setup_seen_reg);

  // commands, dropped when reset meets the access phase
  assign cnt_clear = ctrl_pulse_reg[CTRL_CNT_CLEAR] && !rst;
  assign time_invalidate = ctrl_pulse_reg[CTRL_TIME_INVALIDATE] && !rst;
  assign ext_pop = ctrl_pulse_reg[CTRL_EXT_POP] && !rst;
  assign ext_overflow_clear = ctrl_pulse_reg[CTRL_EXT_OVF_CLEAR] && !rst;
  assign evt_pop = ctrl_pulse_reg[CTRL_EVT_POP] && !rst;
  assign host_set_valid = set_pulse_reg && !rst;
  assign host_set_sec = set_sec_reg;
  assign host_set_ns = set_ns_reg;
  assign host_step_valid = step_pulse_reg && !rst;
  assign host_step_ns = step_ns_reg;
  assign an_restart = an_restart_reg & {NUM_PORTS{!rst}};
  assign irq_w1c_value = s_apb_pwdata[IRQ_BITS-1:0];
  assign irq_w1c_strobe = write_access && (word_addr == ADDR_IRQ_STATUS);
  assign cfg_irq_mask = irq_mask_reg;

  // active global configuration
  assign cfg_trim = active_slot[SLOT_TRIM];
  assign cfg_pps_enable = active_slot[SLOT_PPS_CTRL][0];
  assign cfg_pps_width = active_slot[SLOT_PPS_WIDTH];
  assign cfg_helper_kp = active_slot[SLOT_HELPER_KP];
  assign cfg_helper_ki = active_slot[SLOT_HELPER_KI];
  assign cfg_main_kp = active_slot[SLOT_MAIN_KP];
  assign cfg_main_ki = active_slot[SLOT_MAIN_KI];
  assign cfg_time_kp = active_slot[SLOT_TIME_KP];
  assign cfg_time_ki = active_slot[SLOT_TIME_KI];
  assign cfg_main_dac_min = active_slot[SLOT_MAIN_DAC_RANGE][15:0];
  assign cfg_main_dac_max = active_slot[SLOT_MAIN_DAC_RANGE][31:16];
  assign cfg_helper_dac_min = active_slot[SLOT_HELPER_DAC_RANGE][15:0];
  assign cfg_helper_dac_max = active_slot[SLOT_HELPER_DAC_RANGE][31:16];
  assign cfg_step_threshold = active_slot[SLOT_STEP_THRESHOLD];
  assign cfg_slew_limit = active_slot[SLOT_SLEW_LIMIT];
  assign cfg_helper_timeout = active_slot[SLOT_HELPER_TIMEOUT];
  assign cfg_main_timeout = active_slot[SLOT_MAIN_TIMEOUT];
  assign cfg_time_timeout = active_slot[SLOT_TIME_TIMEOUT];
  assign cfg_helper_lock_thr = active_slot[SLOT_HELPER_LOCK_THR];
  assign cfg_helper_lock_count = active_slot[SLOT_HELPER_LOCK_COUNT][15:0];
  assign cfg_main_lock_thr = active_slot[SLOT_MAIN_LOCK_THR];
  assign cfg_main_lock_count = active_slot[SLOT_MAIN_LOCK_COUNT][15:0];
  assign cfg_time_lock_thr = active_slot[SLOT_TIME_LOCK_THR];
  assign cfg_time_lock_count = active_slot[SLOT_TIME_LOCK_COUNT][15:0];
  assign cfg_phase_jump_thr = active_slot[SLOT_PHASE_JUMP_THR];
  assign cfg_deglitch_thr = active_slot[SLOT_DEGLITCH_THR][15:0];
  assign cfg_rt_limit = active_slot[SLOT_RT_LIMIT];
  assign cfg_rt_outlier_thr = active_slot[SLOT_RT_OUTLIER_THR];
  assign cfg_off_outlier_thr = active_slot[SLOT_OFF_OUTLIER_THR];
  assign cfg_clock_identity = {active_slot[SLOT_CLOCK_ID_HI], active_slot[SLOT_CLOCK_ID_LO]};
  assign cfg_priority1 = active_slot[SLOT_DS_PRIORITY][7:0];
  assign cfg_priority2 = active_slot[SLOT_DS_PRIORITY][15:8];
  assign cfg_clock_class = active_slot[SLOT_DS_PRIORITY][23:16];
  assign cfg_clock_accuracy = active_slot[SLOT_DS_PRIORITY][31:24];
  assign cfg_variance = active_slot[SLOT_DS_VARIANCE][15:0];
  assign cfg_domain = active_slot[SLOT_DS_VARIANCE][23:16];
  assign cfg_utc_offset = active_slot[SLOT_TIME_PROPS][15:0];
  assign cfg_time_source = active_slot[SLOT_TIME_PROPS][23:16];
  assign cfg_sync_interval = active_slot[SLOT_SYNC_INTERVAL];
  assign cfg_announce_interval = active_slot[SLOT_ANNOUNCE_INTERVAL];
  assign cfg_log_sync_interval = active_slot[SLOT_LOG_INTERVALS][7:0];
  assign cfg_log_announce_interval = active_slot[SLOT_LOG_INTERVALS][15:8];
  assign cfg_announce_timeout = active_slot[SLOT_LOG_INTERVALS][19:16];
  assign cfg_delay_req_delay = active_slot[SLOT_DELAY_REQ_DELAY];
  assign cfg_max_frame_len = active_slot[SLOT_MAX_FRAME_LEN][15:0];
  assign cfg_esmc_interval = active_slot[SLOT_ESMC_TIMERS][ESMC_TIMERS_INTERVAL+:8];
  assign cfg_esmc_timeout = active_slot[SLOT_ESMC_TIMERS][ESMC_TIMERS_TIMEOUT+:8];
  assign cfg_esmc_wait_to_restore = active_slot[SLOT_ESMC_TIMERS][ESMC_TIMERS_WAIT_TO_RESTORE+:16];
  assign cfg_min_ql = active_slot[SLOT_ESMC_QL][ESMC_QL_MIN_QL+:`SQ_QL_W];
  assign cfg_locked_ql = active_slot[SLOT_ESMC_QL][ESMC_QL_LOCKED_QL+:`SQ_QL_W];
  assign cfg_holdover_ql = active_slot[SLOT_ESMC_QL][ESMC_QL_HOLDOVER_QL+:`SQ_QL_W];
  assign cfg_free_run_ql = active_slot[SLOT_ESMC_QL][ESMC_QL_FREE_RUN_QL+:`SQ_QL_W];

  // transparent clock
  wire [29:0] max_residence = active_slot[SLOT_TC_MAX_RESIDENCE][29:0];

  assign cfg_tc_transparent = active_slot[SLOT_TC_CTRL][TC_CTRL_MODE];
  assign cfg_tc_max_residence = (max_residence > TC_MAX_RESIDENCE_LIMIT) ?
      TC_MAX_RESIDENCE_LIMIT : max_residence;

  // active port configuration
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_cfg
      localparam integer BASE = GLOBAL_SLOTS + port * PORT_SLOTS;
      assign cfg_port_enable[port] = active_slot[BASE+PSLOT_PORT_CTRL][PORT_CTRL_ENABLE];
      assign cfg_transport[port*`SQ_TRANSPORT_W+:`SQ_TRANSPORT_W] =
          active_slot[BASE+PSLOT_PORT_CTRL][PORT_CTRL_TRANSPORT+:`SQ_TRANSPORT_W];
      assign cfg_slave_only[port] = active_slot[BASE+PSLOT_PORT_CTRL][PORT_CTRL_SLAVE_ONLY];
      assign cfg_master_only[port] = active_slot[BASE+PSLOT_PORT_CTRL][PORT_CTRL_MASTER_ONLY];
      assign cfg_an_enable[port] = active_slot[BASE+PSLOT_PORT_CTRL][PORT_CTRL_AN_ENABLE];
      assign cfg_an_ability[port*16+:16] = active_slot[BASE+PSLOT_AN_ABILITY][15:0];
      assign cfg_mac_addr[port*48+:48] = {
        active_slot[BASE+PSLOT_MAC_HI][15:0], active_slot[BASE+PSLOT_MAC_LO]
      };
      assign cfg_ip_addr[port*32+:32] = active_slot[BASE+PSLOT_IP_ADDR];
      assign cfg_ip6_addr[port*`SQ_IP6_ADDR_W+:`SQ_IP6_ADDR_W] = {
        active_slot[BASE+PSLOT_IP6_ADDR_0],
        active_slot[BASE+PSLOT_IP6_ADDR_1],
        active_slot[BASE+PSLOT_IP6_ADDR_2],
        active_slot[BASE+PSLOT_IP6_ADDR_3]
      };
      assign cfg_ip6_scope[port*`SQ_IP6_SCOPE_W+:`SQ_IP6_SCOPE_W] =
          active_slot[BASE+PSLOT_IP6_SCOPE][`SQ_IP6_SCOPE_W-1:0];
      assign cfg_tx_delay_local[port*32+:32] = active_slot[BASE+PSLOT_TX_DELAY_LOCAL];
      assign cfg_rx_delay_local[port*32+:32] = active_slot[BASE+PSLOT_RX_DELAY_LOCAL];
      assign cfg_tx_delay_peer[port*32+:32] = active_slot[BASE+PSLOT_TX_DELAY_PEER];
      assign cfg_rx_delay_peer[port*32+:32] = active_slot[BASE+PSLOT_RX_DELAY_PEER];
      assign cfg_asymmetry[port*32+:32] = active_slot[BASE+PSLOT_ASYMMETRY];
      assign cfg_esmc_tx_enable[port] = active_slot[BASE+PSLOT_ESMC_CTRL][ESMC_CTRL_TX_ENABLE];
      assign cfg_esmc_rx_enable[port] = active_slot[BASE+PSLOT_ESMC_CTRL][ESMC_CTRL_RX_ENABLE];
      assign cfg_esmc_qualify[port] = active_slot[BASE+PSLOT_ESMC_CTRL][ESMC_CTRL_QUALIFY];
      assign cfg_esmc_ext_tlv[port] = active_slot[BASE+PSLOT_ESMC_CTRL][ESMC_CTRL_EXT_TLV];
    end
  endgenerate

endmodule
