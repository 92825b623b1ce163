// Top level of the ordinary clock (NUM_PORTS = 1) and the boundary clock
// (NUM_PORTS = 2). Each port (sq_ptp_port) has its PCS, MAC, PTP frame
// engine and ESMC unit. The time of day, delay engine, DDMTD, servos, port selection, fault
// manager, registers and host streams are shared. The test build differs in
// the parameters only.
module sq_ptp_top #(
    parameter integer NUM_PORTS = 1,
    parameter integer DMTD_LOG2N = 14,
    parameter integer PPS_PERIOD_NS = 1000000000,
    parameter integer SYNC_INTERVAL_RESET = 62500000,
    parameter integer LOG_SYNC_INTERVAL_RESET = 0,
    parameter integer ANNOUNCE_INTERVAL_RESET = 125000000,
    parameter integer LOG_ANNOUNCE_INTERVAL_RESET = 1,
    parameter integer ANNOUNCE_TIMEOUT_RESET = 3,
    parameter integer LINK_TIMER_CYCLES = 625000,
    parameter [31:0] HELPER_KP_RESET = 32'h0010_0000,
    parameter [31:0] HELPER_KI_RESET = 32'h0001_0625,
    parameter [31:0] MAIN_KP_RESET = 32'h0010_0000,
    parameter [31:0] MAIN_KI_RESET = 32'h0001_0625,
    parameter [31:0] TIME_KP_RESET = 32'h004C_CCCD,
    parameter [31:0] TIME_KI_RESET = 32'h0000_0000,
    parameter [31:0] SLEW_LIMIT_RESET = 32'd524287,
    parameter [31:0] DEGLITCH_THR_RESET = 32'd512,
    parameter integer FREQ_MEM_LOG2 = 12
) (
    input wire clk_ref,
    input wire rst_ref,
    input wire [NUM_PORTS-1:0] clk_rx,
    input wire [NUM_PORTS-1:0] rst_rx,
    input wire clk_dmtd,
    input wire rst_dmtd,
    input wire rst_por,

    // SerDes
    output wire [NUM_PORTS*20-1:0] serdes_tx_data,
    input  wire [NUM_PORTS*20-1:0] serdes_rx_data,
    output wire [   NUM_PORTS-1:0] serdes_rx_bitslip,

    // DACs
    output wire main_dac_sclk,
    output wire main_dac_mosi,
    output wire main_dac_cs_n,
    output wire helper_dac_sclk,
    output wire helper_dac_mosi,
    output wire helper_dac_cs_n,

    // time
    output wire pps_out,
    input  wire ext_event_in,

    // APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // host TX
    input  wire [31:0] s_axis_tdata,
    input  wire [ 3:0] s_axis_tkeep,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tdest,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,

    // host RX
    output wire [31:0] m_axis_tdata,
    output wire [ 3:0] m_axis_tkeep,
    output wire        m_axis_tlast,
    output wire        m_axis_tdest,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready
);

  `include "sq_defs.vh"

  localparam integer NUM_CH = NUM_PORTS + 1;
  localparam integer BEAT_CYCLES = (1 << DMTD_LOG2N) + 1;
  localparam [31:0] HELPER_TIMEOUT_RESET = 64 * BEAT_CYCLES;
  localparam [31:0] MAIN_TIMEOUT_RESET = 128 * BEAT_CYCLES;
  // The time timeout covers a slew of 9 ns (the step limit of time acquisition)
  // at the reset slew limit and 16 Sync intervals more, so a cold start with the
  // reset values ends within the sum of the stage timeouts.
  localparam integer SLEW_UNITS_MAX = 524287;
  localparam integer COLD_SLEW_SUBNS = 9 * 65536;
  localparam integer SLEW_UNITS_RESET = (SLEW_LIMIT_RESET > SLEW_UNITS_MAX) ? SLEW_UNITS_MAX :
      (SLEW_LIMIT_RESET == 32'd0) ? 1 : SLEW_LIMIT_RESET;
  localparam integer COLD_SLEW_SYNCS = (COLD_SLEW_SUBNS + SLEW_UNITS_RESET - 1) / SLEW_UNITS_RESET;
  localparam [31:0] TIME_TIMEOUT_RESET = (16 + COLD_SLEW_SYNCS) * SYNC_INTERVAL_RESET;
  localparam integer PORT_COUNTERS = 30;

  // ---------------------------------------------------------------------
  // configuration and commands from the registers
  wire                                  cfg_commit;
  wire                                  cnt_clear;
  wire                                  time_invalidate;
  wire                                  ext_pop;
  wire                                  ext_overflow_clear;
  wire                                  evt_pop;
  wire                                  host_set_valid;
  wire [                  SQ_SEC_W-1:0] host_set_sec;
  wire [                   SQ_NS_W-1:0] host_set_ns;
  wire                                  host_step_valid;
  wire [                          63:0] host_step_ns;
  wire [                 NUM_PORTS-1:0] an_restart;
  wire [                  SQ_IRQ_W-1:0] sts_irq_status;
  wire [                  SQ_IRQ_W-1:0] irq_w1c_value;
  wire                                  irq_w1c_strobe;
  wire [                  SQ_IRQ_W-1:0] cfg_irq_mask;

  wire [                          31:0] cfg_trim;
  wire                                  cfg_pps_enable;
  wire [                          31:0] cfg_pps_width;
  wire [                          31:0] cfg_helper_kp;
  wire [                          31:0] cfg_helper_ki;
  wire [                          31:0] cfg_main_kp;
  wire [                          31:0] cfg_main_ki;
  wire [                          31:0] cfg_time_kp;
  wire [                          31:0] cfg_time_ki;
  wire [                          15:0] cfg_main_dac_min;
  wire [                          15:0] cfg_main_dac_max;
  wire [                          15:0] cfg_helper_dac_min;
  wire [                          15:0] cfg_helper_dac_max;
  wire [                          31:0] cfg_step_threshold;
  wire [                          31:0] cfg_slew_limit;
  wire [                          31:0] cfg_helper_timeout;
  wire [                          31:0] cfg_main_timeout;
  wire [                          31:0] cfg_time_timeout;
  wire [                          31:0] cfg_helper_lock_thr;
  wire [                          15:0] cfg_helper_lock_count;
  wire [                          31:0] cfg_main_lock_thr;
  wire [                          15:0] cfg_main_lock_count;
  wire [                          31:0] cfg_time_lock_thr;
  wire [                          15:0] cfg_time_lock_count;
  wire [                          31:0] cfg_phase_jump_thr;
  wire [                          15:0] cfg_deglitch_thr;
  wire [                          31:0] cfg_rt_limit;
  wire [                          31:0] cfg_rt_outlier_thr;
  wire [                          31:0] cfg_off_outlier_thr;
  wire [             SQ_CLOCK_ID_W-1:0] cfg_clock_identity;
  wire [                           7:0] cfg_priority1;
  wire [                           7:0] cfg_priority2;
  wire [                           7:0] cfg_clock_class;
  wire [                           7:0] cfg_clock_accuracy;
  wire [                          15:0] cfg_variance;
  wire [                           7:0] cfg_domain;
  wire [                          15:0] cfg_utc_offset;
  wire [                           7:0] cfg_time_source;
  wire [                          31:0] cfg_sync_interval;
  wire [                          31:0] cfg_announce_interval;
  wire [                           7:0] cfg_log_sync_interval;
  wire [                           7:0] cfg_log_announce_interval;
  wire [                           3:0] cfg_announce_timeout;
  wire [                          31:0] cfg_delay_req_delay;
  wire [                          15:0] cfg_max_frame_len;
  wire [                           7:0] cfg_esmc_interval;
  wire [                           7:0] cfg_esmc_timeout;
  wire [                          15:0] cfg_esmc_wait_to_restore;
  wire [                   SQ_QL_W-1:0] cfg_min_ql;
  wire [                   SQ_QL_W-1:0] cfg_locked_ql;
  wire [                   SQ_QL_W-1:0] cfg_holdover_ql;
  wire [                   SQ_QL_W-1:0] cfg_free_run_ql;

  wire [                 NUM_PORTS-1:0] cfg_port_enable;
  wire [  NUM_PORTS*SQ_TRANSPORT_W-1:0] cfg_transport;
  wire [                 NUM_PORTS-1:0] cfg_slave_only;
  wire [                 NUM_PORTS-1:0] cfg_master_only;
  wire [                 NUM_PORTS-1:0] cfg_an_enable;
  wire [              NUM_PORTS*16-1:0] cfg_an_ability;
  wire [              NUM_PORTS*48-1:0] cfg_mac_addr;
  wire [              NUM_PORTS*32-1:0] cfg_ip_addr;
  wire [   NUM_PORTS*SQ_IP6_ADDR_W-1:0] cfg_ip6_addr;
  wire [  NUM_PORTS*SQ_IP6_SCOPE_W-1:0] cfg_ip6_scope;
  wire [              NUM_PORTS*32-1:0] cfg_tx_delay_local;
  wire [              NUM_PORTS*32-1:0] cfg_rx_delay_local;
  wire [              NUM_PORTS*32-1:0] cfg_tx_delay_peer;
  wire [              NUM_PORTS*32-1:0] cfg_rx_delay_peer;
  wire [              NUM_PORTS*32-1:0] cfg_asymmetry;
  wire [                 NUM_PORTS-1:0] cfg_esmc_tx_enable;
  wire [                 NUM_PORTS-1:0] cfg_esmc_rx_enable;
  wire [                 NUM_PORTS-1:0] cfg_esmc_qualify;
  wire [                 NUM_PORTS-1:0] cfg_esmc_ext_tlv;

  // ---------------------------------------------------------------------
  // shared units
  wire [                   SQ_TS_W-1:0] tod;
  wire [                SQ_EPOCH_W-1:0] tod_epoch;
  wire                                  time_valid;
  wire                                  pps_tick;
  wire                                  on_grid;
  wire                                  servo_step_refused;
  wire                                  servo_step_dropped;
  wire                                  host_refused;
  wire                                  ext_valid;
  wire [                   SQ_TS_W-1:0] ext_ts;
  wire                                  ext_overflow;
  wire                                  evt_ext_event;
  wire                                  evt_ext_overflow;

  wire [                    NUM_CH-1:0] dmtd_tag_valid;
  wire [         NUM_CH*DMTD_LOG2N-1:0] dmtd_tag;
  wire [                    NUM_CH-1:0] dmtd_lost;
  wire [                 NUM_PORTS-1:0] dmtd_phase_valid;
  wire [      NUM_PORTS*DMTD_LOG2N-1:0] dmtd_phase;
  wire [                 NUM_PORTS-1:0] dmtd_phase_ok;
  wire [                    NUM_CH-1:0] evt_dmtd_glitch;
  wire [                    NUM_CH-1:0] evt_dmtd_lost;

  wire                                  xr_valid;
  wire                                  xr_port;
  wire                                  xr_kind;
  wire [           `SQ_MASTER_TS_W-1:0] xr_master_ts;
  wire [                   SQ_TS_W-1:0] xr_slave_ts;
  wire [                SQ_EPOCH_W-1:0] xr_slave_epoch;
  wire [                   SQ_TI_W-1:0] xr_correction;

  wire                                  off_valid;
  wire                                  off_port;
  wire [                          63:0] off_value;
  wire                                  off_outlier;
  wire [                SQ_EPOCH_W-1:0] off_epoch;
  wire [                 NUM_PORTS-1:0] delay_valid;
  wire [         NUM_PORTS*SQ_TI_W-1:0] delay_ms;
  wire [         NUM_PORTS*SQ_TI_W-1:0] sts_offset;
  wire                                  coarse_set_valid;
  wire [                  SQ_SEC_W-1:0] coarse_set_sec;
  wire [                   SQ_NS_W-1:0] coarse_set_ns;
  wire [                          31:0] cnt_epoch_discard;
  wire [                          31:0] cnt_outlier;
  wire [                          31:0] cnt_order_error;
  wire [                          31:0] cnt_delay_queue_drop;
  wire                                  evt_order_error;
  wire [                          31:0] evt_order_error_data;
  wire                                  evt_rt_outlier;
  wire [                          31:0] evt_rt_outlier_data;
  wire                                  evt_off_outlier;
  wire [                          31:0] evt_off_outlier_data;
  wire                                  evt_range_fault;
  wire [                          31:0] evt_range_fault_data;
  wire                                  evt_forward_set;
  wire [                          31:0] evt_forward_set_data;

  wire                                  servo_step_valid;
  wire [                          63:0] servo_step_ns;
  wire                                  helper_err_valid;
  wire [                          31:0] helper_err;
  wire                                  main_err_valid;
  wire [                          31:0] main_err;
  wire                                  helper_sat;
  wire                                  main_sat;
  wire                                  freq_mem_valid;
  wire                                  main_engaged;
  wire [                          15:0] sts_helper_dac;
  wire [                          15:0] sts_main_dac;
  wire [                          15:0] sts_freq_mem;
  wire [                          31:0] sts_setpoint;
  wire                                  evt_saturation;
  wire [                          31:0] evt_saturation_data;
  wire                                  evt_backward_slew;
  wire                                  slew_progress;

  wire [                SQ_STAGE_W-1:0] stage;
  wire                                  helper_ref_rx;
  wire                                  ref_port;
  wire                                  helper_run;
  wire                                  main_run;
  wire                                  time_run;
  wire                                  main_engage;
  wire                                  time_engage;
  wire                                  holdover;
  wire                                  step_allow;
  wire                                  align_req;
  wire                                  locked;
  wire [                   SQ_QL_W-1:0] block_ql;
  wire [          `SQ_EVT_RECORD_W-1:0] evt_head;
  wire [          `SQ_EVT_LOG_ADDR_W:0] evt_level;
  wire                                  evt_empty;
  wire                                  sts_evt_overflow;
  wire [                          31:0] cnt_evt_coalesced;
  wire [                          31:0] cnt_evt_drop;
  wire                                  sts_helper_lock;
  wire                                  sts_main_lock;
  wire                                  sts_time_lock;

  wire [         NUM_PORTS*SQ_PS_W-1:0] port_state;
  wire [    NUM_PORTS*SQ_PORT_ID_W-1:0] parent_port_id;
  wire                                  recovery_valid;
  wire                                  recovery_port;
  wire [                           7:0] ds_priority1;
  wire [                           7:0] ds_clock_class;
  wire [                           7:0] ds_clock_accuracy;
  wire [                          15:0] ds_variance;
  wire [                           7:0] ds_priority2;
  wire [             SQ_CLOCK_ID_W-1:0] ds_gm_identity;
  wire [                          15:0] ds_steps_removed;
  wire [                          15:0] ds_utc_offset;
  wire [                           7:0] ds_time_source;
  wire [                          15:0] ds_flags;
  wire [                 NUM_PORTS-1:0] clear_port;
  wire [                 NUM_PORTS-1:0] evt_master_loss;
  wire [              NUM_PORTS*32-1:0] evt_master_loss_data;
  wire [                 NUM_PORTS-1:0] evt_master_change;
  wire [              NUM_PORTS*32-1:0] evt_master_change_data;
  wire                                  evt_utc_offset_change;
  wire [                          31:0] evt_utc_offset_change_data;

  // ---------------------------------------------------------------------
  // per-port signals
  wire [                 NUM_PORTS-1:0] link_up;
  wire [                 NUM_PORTS-1:0] sts_sync;
  wire [                 NUM_PORTS-1:0] sts_an_complete;
  wire [      NUM_PORTS*SQ_SLIDE_W-1:0] sts_bitslide;
  wire [              NUM_PORTS*16-1:0] sts_an_partner;
  wire [NUM_PORTS*PORT_COUNTERS*32-1:0] cnt_port;

  wire [                 NUM_PORTS-1:0] rx_valid;
  wire [                 NUM_PORTS-1:0] rx_first;
  wire [                 NUM_PORTS-1:0] rx_last;
  wire [              NUM_PORTS*16-1:0] rx_data;
  wire [               NUM_PORTS*2-1:0] rx_keep;
  wire [  NUM_PORTS*SQ_RX_STATUS_W-1:0] rx_status;
  wire [         NUM_PORTS*SQ_TS_W-1:0] rx_ts;
  wire [                 NUM_PORTS-1:0] rx_ts_valid;
  wire [      NUM_PORTS*SQ_EPOCH_W-1:0] rx_ts_epoch;
  wire [                 NUM_PORTS-1:0] host_fwd_valid;
  wire [                 NUM_PORTS-1:0] host_fwd;

  wire [                 NUM_PORTS-1:0] host_tx_valid;
  wire [                 NUM_PORTS-1:0] host_tx_ready;
  wire [              NUM_PORTS*16-1:0] host_tx_data;
  wire [                 NUM_PORTS-1:0] host_tx_first;
  wire [                 NUM_PORTS-1:0] host_tx_last;
  wire [               NUM_PORTS*2-1:0] host_tx_keep;

  wire [                 NUM_PORTS-1:0] fwd_valid;
  wire [                 NUM_PORTS-1:0] fwd_ready;
  wire [              NUM_PORTS*16-1:0] fwd_data;
  wire [                 NUM_PORTS-1:0] fwd_first;
  wire [                 NUM_PORTS-1:0] fwd_last;
  wire [               NUM_PORTS*2-1:0] fwd_keep;
  wire [                 NUM_PORTS-1:0] fwd_select;
  wire [         NUM_PORTS*SQ_TS_W-1:0] fwd_egress_ts;

  wire [                 NUM_PORTS-1:0] port_xr_valid;
  wire [                 NUM_PORTS-1:0] port_xr_kind;
  wire [ NUM_PORTS*`SQ_MASTER_TS_W-1:0] port_xr_master_ts;
  wire [         NUM_PORTS*SQ_TS_W-1:0] port_xr_slave_ts;
  wire [      NUM_PORTS*SQ_EPOCH_W-1:0] port_xr_slave_epoch;
  wire [         NUM_PORTS*SQ_TI_W-1:0] port_xr_correction;

  wire [                 NUM_PORTS-1:0] ann_valid;
  wire [        NUM_PORTS*SQ_ANN_W-1:0] ann_record;
  wire [                 NUM_PORTS-1:0] sync_seen_valid;
  wire [    NUM_PORTS*SQ_PORT_ID_W-1:0] sync_seen_src;
  wire [                 NUM_PORTS-1:0] sync_pair_valid;
  wire [    NUM_PORTS*SQ_PORT_ID_W-1:0] sync_pair_src;

  wire [                 NUM_PORTS-1:0] evt_link_down;
  wire [                 NUM_PORTS-1:0] evt_link_up;
  wire [                 NUM_PORTS-1:0] evt_loss_of_sync;
  wire [                 NUM_PORTS-1:0] evt_remote_fault;
  wire [              NUM_PORTS*32-1:0] evt_remote_fault_data;
  wire [                 NUM_PORTS-1:0] evt_slide_change;
  wire [              NUM_PORTS*32-1:0] evt_slide_change_data;
  wire [                 NUM_PORTS-1:0] evt_crc_error;
  wire [                 NUM_PORTS-1:0] evt_ts_mismatch;
  wire [                 NUM_PORTS-1:0] evt_followup_lost;
  wire [              NUM_PORTS*32-1:0] evt_followup_lost_data;
  wire [                 NUM_PORTS-1:0] evt_seq_gap;
  wire [              NUM_PORTS*32-1:0] evt_seq_gap_data;
  wire [                 NUM_PORTS-1:0] evt_dresp_queue_full;
  wire [                 NUM_PORTS-1:0] evt_delay_resp_lost;

  wire [              NUM_PORTS*32-1:0] cnt_host_rx_frames;
  wire [              NUM_PORTS*32-1:0] cnt_host_rx_drop_crc;
  wire [              NUM_PORTS*32-1:0] cnt_host_rx_drop_long;
  wire [              NUM_PORTS*32-1:0] cnt_host_rx_drop_overflow;
  wire [              NUM_PORTS*32-1:0] cnt_host_tx_frames;
  wire [              NUM_PORTS*32-1:0] cnt_host_tx_drop_len;
  wire [              NUM_PORTS*32-1:0] cnt_host_tx_drop_full;
  wire [                          31:0] cnt_host_tx_drop_port;

  wire [         NUM_PORTS*SQ_QL_W-1:0] sts_esmc_rx_ql;
  wire [                 NUM_PORTS-1:0] sts_esmc_rx_valid;
  wire [                 NUM_PORTS-1:0] sts_esmc_eligible;
  wire [         NUM_PORTS*SQ_QL_W-1:0] sts_esmc_tx_ql;
  wire [                 NUM_PORTS-1:0] sts_esmc_rx_ext_valid;
  wire [       NUM_PORTS*SQ_ESSM_W-1:0] sts_esmc_rx_essm;
  wire [   NUM_PORTS*SQ_CLOCK_ID_W-1:0] sts_esmc_rx_identity;
  wire [               NUM_PORTS*8-1:0] sts_esmc_rx_flags;
  wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eeec;
  wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eec;
  wire [                 NUM_PORTS-1:0] esmc_ql_change;
  wire [                 NUM_PORTS-1:0] evt_esmc_timeout;
  wire [                 NUM_PORTS-1:0] evt_esmc_ql_fall;
  wire [                 NUM_PORTS-1:0] evt_esmc_ineligible;
  wire [              NUM_PORTS*32-1:0] evt_esmc_data;

  // ---------------------------------------------------------------------
  // power-on reset
  // Each domain takes rst_por through a synchronizer of its own, and the
  // copies clear the toggles of the crossings. No synchronizer flop is
  // reset, because nothing but rst_por could reset it.
  wire                                  por_ref;
  wire                                  por_dmtd;
  wire [                 NUM_PORTS-1:0] por_rx;

  sq_sync_level #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) por_ref_sync (
      .clk(clk_ref),
      .rst(1'b0),
      .d  (rst_por),
      .q  (por_ref)
  );

  sq_sync_level #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) por_dmtd_sync (
      .clk(clk_dmtd),
      .rst(1'b0),
      .d  (rst_por),
      .q  (por_dmtd)
  );

  // ---------------------------------------------------------------------
  // ESMC recovery port and the extended QL TLV it forwards
  localparam integer EXT_FIELDS_W = SQ_ESSM_W + SQ_CLOCK_ID_W + 3 * 8;

  wire [             NUM_PORTS-1:0] is_recovery;
  wire                              block_from_rx;
  wire [NUM_PORTS*EXT_FIELDS_W-1:0] rx_ext_fields;
  reg  [             NUM_PORTS-1:0] rx_ext_valid_reg;
  reg  [NUM_PORTS*EXT_FIELDS_W-1:0] rx_ext_fields_reg;
  wire                              ref_ext_valid;
  wire [          EXT_FIELDS_W-1:0] ref_ext_fields;
  reg                               fwd_ext_valid_reg;
  reg  [          EXT_FIELDS_W-1:0] fwd_ext_fields_reg;
  wire [             SQ_ESSM_W-1:0] fwd_essm;
  wire [         SQ_CLOCK_ID_W-1:0] fwd_identity;
  wire [                       7:0] fwd_flags;
  wire [                       7:0] fwd_eeec;
  wire [                       7:0] fwd_eec;

  assign is_recovery = {NUM_PORTS{recovery_valid}} &
      ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << recovery_port);

  genvar ext_port;
  generate
    for (ext_port = 0; ext_port < NUM_PORTS; ext_port = ext_port + 1) begin : g_rx_ext
      assign rx_ext_fields[ext_port*EXT_FIELDS_W+:EXT_FIELDS_W] = {
        sts_esmc_rx_essm[ext_port*SQ_ESSM_W+:SQ_ESSM_W],
        sts_esmc_rx_identity[ext_port*SQ_CLOCK_ID_W+:SQ_CLOCK_ID_W],
        sts_esmc_rx_flags[ext_port*8+:8],
        sts_esmc_rx_eeec[ext_port*8+:8],
        sts_esmc_rx_eec[ext_port*8+:8]
      };
    end

    if (NUM_PORTS > 1) begin : g_fwd_two
      assign ref_ext_valid  = rx_ext_valid_reg[ref_port];
      assign ref_ext_fields = rx_ext_fields_reg[ref_port*EXT_FIELDS_W+:EXT_FIELDS_W];
    end else begin : g_fwd_one
      assign ref_ext_valid  = rx_ext_valid_reg;
      assign ref_ext_fields = rx_ext_fields_reg;
    end
  endgenerate

  // The TLV takes the two registers of the received QL in the fault manager,
  // the one that meets the eligibility and the block QL register, and the
  // same port. It is forwarded only while the block QL is that port's
  // received QL, so a PDU never pairs one port's TLV with another QL.
  always @(posedge clk_ref) begin
    if (rst_ref) begin
      rx_ext_valid_reg  <= {NUM_PORTS{1'b0}};
      fwd_ext_valid_reg <= 1'b0;
    end else begin
      rx_ext_valid_reg  <= sts_esmc_rx_ext_valid;
      fwd_ext_valid_reg <= ref_ext_valid;
    end
    rx_ext_fields_reg  <= rx_ext_fields;
    fwd_ext_fields_reg <= ref_ext_fields;
  end

  assign {fwd_essm, fwd_identity, fwd_flags, fwd_eeec, fwd_eec} = fwd_ext_fields_reg;

  // ---------------------------------------------------------------------
  // ports
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      sq_sync_level #(
          .WIDTH      (1),
          .RESET_VALUE(1'b1)
      ) por_rx_sync (
          .clk(clk_rx[port]),
          .rst(1'b0),
          .d  (rst_por),
          .q  (por_rx[port])
      );

      sq_ptp_port #(
          .PORT             (port),
          .DMTD_LOG2N       (DMTD_LOG2N),
          .LINK_TIMER_CYCLES(LINK_TIMER_CYCLES),
          .PPS_PERIOD_NS    (PPS_PERIOD_NS),
          .PORT_COUNTERS    (PORT_COUNTERS)
      ) u_port (
          .clk_ref                  (clk_ref),
          .rst_ref                  (rst_ref),
          .por_ref                  (por_ref),
          .clk_rx                   (clk_rx[port]),
          .rst_rx                   (rst_rx[port]),
          .por_rx                   (por_rx[port]),
          .serdes_tx_data           (serdes_tx_data[port*20+:20]),
          .serdes_rx_data           (serdes_rx_data[port*20+:20]),
          .serdes_rx_bitslip        (serdes_rx_bitslip[port]),
          .cfg_an_enable            (cfg_an_enable[port]),
          .cfg_an_restart           (an_restart[port]),
          .cfg_an_ability           (cfg_an_ability[port*16+:16]),
          .cfg_max_frame_len        (cfg_max_frame_len),
          .cfg_transport            (cfg_transport[port*SQ_TRANSPORT_W+:SQ_TRANSPORT_W]),
          .cfg_domain               (cfg_domain),
          .cfg_mac_addr             (cfg_mac_addr[port*48+:48]),
          .cfg_ip_addr              (cfg_ip_addr[port*32+:32]),
          .cfg_ip6_addr             (cfg_ip6_addr[port*SQ_IP6_ADDR_W+:SQ_IP6_ADDR_W]),
          .cfg_ip6_scope            (cfg_ip6_scope[port*SQ_IP6_SCOPE_W+:SQ_IP6_SCOPE_W]),
          .cfg_clock_identity       (cfg_clock_identity),
          .cfg_sync_interval        (cfg_sync_interval),
          .cfg_announce_interval    (cfg_announce_interval),
          .cfg_log_sync_interval    (cfg_log_sync_interval),
          .cfg_log_announce_interval(cfg_log_announce_interval),
          .cfg_delay_req_delay      (cfg_delay_req_delay),
          .cfg_esmc_tx_enable       (cfg_esmc_tx_enable[port]),
          .cfg_esmc_rx_enable       (cfg_esmc_rx_enable[port]),
          .cfg_esmc_qualify         (cfg_esmc_qualify[port]),
          .cfg_esmc_ext_tlv         (cfg_esmc_ext_tlv[port]),
          .cfg_esmc_interval        (cfg_esmc_interval),
          .cfg_esmc_timeout         (cfg_esmc_timeout),
          .cfg_esmc_wait_to_restore (cfg_esmc_wait_to_restore),
          .cfg_min_ql               (cfg_min_ql),
          .cnt_clear                (cnt_clear),
          .tod                      (tod),
          .tod_epoch                (tod_epoch),
          .dmtd_phase               (dmtd_phase[port*DMTD_LOG2N+:DMTD_LOG2N]),
          .dmtd_phase_valid         (dmtd_phase_ok[port]),
          .port_state               (port_state[port*SQ_PS_W+:SQ_PS_W]),
          .parent_port_id           (parent_port_id[port*SQ_PORT_ID_W+:SQ_PORT_ID_W]),
          .ds_priority1             (ds_priority1),
          .ds_clock_class           (ds_clock_class),
          .ds_clock_accuracy        (ds_clock_accuracy),
          .ds_variance              (ds_variance),
          .ds_priority2             (ds_priority2),
          .ds_gm_identity           (ds_gm_identity),
          .ds_steps_removed         (ds_steps_removed),
          .ds_utc_offset            (ds_utc_offset),
          .ds_time_source           (ds_time_source),
          .ds_flags                 (ds_flags),
          .ann_valid                (ann_valid[port]),
          .ann_record               (ann_record[port*SQ_ANN_W+:SQ_ANN_W]),
          .sync_seen_valid          (sync_seen_valid[port]),
          .sync_seen_src            (sync_seen_src[port*SQ_PORT_ID_W+:SQ_PORT_ID_W]),
          .sync_pair_valid          (sync_pair_valid[port]),
          .sync_pair_src            (sync_pair_src[port*SQ_PORT_ID_W+:SQ_PORT_ID_W]),
          .pps_tick                 (pps_tick),
          .is_recovery              (is_recovery[port]),
          .block_ql                 (block_ql),
          .fwd_valid                (block_from_rx && fwd_ext_valid_reg),
          .fwd_essm                 (fwd_essm),
          .fwd_identity             (fwd_identity),
          .fwd_flags                (fwd_flags),
          .fwd_eeec                 (fwd_eeec),
          .fwd_eec                  (fwd_eec),
          .sts_esmc_rx_ql           (sts_esmc_rx_ql[port*SQ_QL_W+:SQ_QL_W]),
          .sts_esmc_rx_valid        (sts_esmc_rx_valid[port]),
          .sts_esmc_eligible        (sts_esmc_eligible[port]),
          .sts_esmc_tx_ql           (sts_esmc_tx_ql[port*SQ_QL_W+:SQ_QL_W]),
          .sts_esmc_rx_ext_valid    (sts_esmc_rx_ext_valid[port]),
          .sts_esmc_rx_essm         (sts_esmc_rx_essm[port*SQ_ESSM_W+:SQ_ESSM_W]),
          .sts_esmc_rx_identity     (sts_esmc_rx_identity[port*SQ_CLOCK_ID_W+:SQ_CLOCK_ID_W]),
          .sts_esmc_rx_flags        (sts_esmc_rx_flags[port*8+:8]),
          .sts_esmc_rx_eeec         (sts_esmc_rx_eeec[port*8+:8]),
          .sts_esmc_rx_eec          (sts_esmc_rx_eec[port*8+:8]),
          .esmc_ql_change           (esmc_ql_change[port]),
          .evt_esmc_timeout         (evt_esmc_timeout[port]),
          .evt_esmc_ql_fall         (evt_esmc_ql_fall[port]),
          .evt_esmc_ineligible      (evt_esmc_ineligible[port]),
          .evt_esmc_data            (evt_esmc_data[port*32+:32]),
          .s_host_valid             (host_tx_valid[port]),
          .s_host_ready             (host_tx_ready[port]),
          .s_host_data              (host_tx_data[port*16+:16]),
          .s_host_first             (host_tx_first[port]),
          .s_host_last              (host_tx_last[port]),
          .s_host_keep              (host_tx_keep[port*2+:2]),
          .m_rx_valid               (rx_valid[port]),
          .m_rx_first               (rx_first[port]),
          .m_rx_last                (rx_last[port]),
          .m_rx_data                (rx_data[port*16+:16]),
          .m_rx_keep                (rx_keep[port*2+:2]),
          .m_rx_status              (rx_status[port*SQ_RX_STATUS_W+:SQ_RX_STATUS_W]),
          .m_rx_ts                  (rx_ts[port*SQ_TS_W+:SQ_TS_W]),
          .m_rx_ts_epoch            (rx_ts_epoch[port*SQ_EPOCH_W+:SQ_EPOCH_W]),
          .m_rx_ts_valid            (rx_ts_valid[port]),
          .host_fwd_valid           (host_fwd_valid[port]),
          .host_fwd                 (host_fwd[port]),
          .s_fwd_valid              (fwd_valid[port]),
          .s_fwd_ready              (fwd_ready[port]),
          .s_fwd_data               (fwd_data[port*16+:16]),
          .s_fwd_first              (fwd_first[port]),
          .s_fwd_last               (fwd_last[port]),
          .s_fwd_keep               (fwd_keep[port*2+:2]),
          .fwd_select               (fwd_select[port]),
          .fwd_egress_ts            (fwd_egress_ts[port*SQ_TS_W+:SQ_TS_W]),
          .xr_valid                 (port_xr_valid[port]),
          .xr_kind                  (port_xr_kind[port]),
          .xr_master_ts             (port_xr_master_ts[port*`SQ_MASTER_TS_W+:`SQ_MASTER_TS_W]),
          .xr_slave_ts              (port_xr_slave_ts[port*SQ_TS_W+:SQ_TS_W]),
          .xr_slave_epoch           (port_xr_slave_epoch[port*SQ_EPOCH_W+:SQ_EPOCH_W]),
          .xr_correction            (port_xr_correction[port*SQ_TI_W+:SQ_TI_W]),
          .sts_link_up              (link_up[port]),
          .sts_sync                 (sts_sync[port]),
          .sts_bitslide             (sts_bitslide[port*SQ_SLIDE_W+:SQ_SLIDE_W]),
          .sts_an_complete          (sts_an_complete[port]),
          .sts_an_partner           (sts_an_partner[port*16+:16]),
          .evt_link_down            (evt_link_down[port]),
          .evt_link_up              (evt_link_up[port]),
          .evt_loss_of_sync         (evt_loss_of_sync[port]),
          .evt_remote_fault         (evt_remote_fault[port]),
          .evt_remote_fault_data    (evt_remote_fault_data[port*32+:32]),
          .evt_slide_change         (evt_slide_change[port]),
          .evt_slide_change_data    (evt_slide_change_data[port*32+:32]),
          .evt_crc_error            (evt_crc_error[port]),
          .evt_ts_mismatch          (evt_ts_mismatch[port]),
          .evt_followup_lost        (evt_followup_lost[port]),
          .evt_followup_lost_data   (evt_followup_lost_data[port*32+:32]),
          .evt_seq_gap              (evt_seq_gap[port]),
          .evt_seq_gap_data         (evt_seq_gap_data[port*32+:32]),
          .evt_dresp_queue_full     (evt_dresp_queue_full[port]),
          .evt_delay_resp_lost      (evt_delay_resp_lost[port]),
          .cnt_host_rx_frames       (cnt_host_rx_frames[port*32+:32]),
          .cnt_host_rx_drop_crc     (cnt_host_rx_drop_crc[port*32+:32]),
          .cnt_host_rx_drop_long    (cnt_host_rx_drop_long[port*32+:32]),
          .cnt_host_rx_drop_overflow(cnt_host_rx_drop_overflow[port*32+:32]),
          .cnt_host_tx_frames       (cnt_host_tx_frames[port*32+:32]),
          .cnt_host_tx_drop_len     (cnt_host_tx_drop_len[port*32+:32]),
          .cnt_host_tx_drop_full    (cnt_host_tx_drop_full[port*32+:32]),
          .cnt_port                 (cnt_port[port*PORT_COUNTERS*32+:PORT_COUNTERS*32])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // transparent clock
  localparam integer TC_KINDS = 6;

  wire                         cfg_tc_transparent;
  wire [SQ_TC_RESIDENCE_W-1:0] cfg_tc_max_residence;
  wire [    2*TC_KINDS*32-1:0] tc_counters;
  wire [        2*SQ_TI_W-1:0] tc_residence;
  wire                         evt_tc_drop;

  generate
    if (NUM_PORTS == 2) begin : g_tc
      wire [63:0] cnt_tc_fwd;
      wire [63:0] cnt_tc_corrected;
      wire [63:0] cnt_tc_drop_space;
      wire [63:0] cnt_tc_drop_ts;
      wire [63:0] cnt_tc_drop_age;
      wire [63:0] cnt_tc_drop_flush;

      sq_tc u_tc (
          .clk              (clk_ref),
          .rst              (rst_ref),
          .cfg_transparent  (cfg_tc_transparent),
          .cfg_max_residence(cfg_tc_max_residence),
          .cfg_tx_delay     (cfg_tx_delay_local),
          .cfg_rx_delay     (cfg_rx_delay_local),
          .tod_epoch        (tod_epoch),
          .s_rx_valid       (rx_valid),
          .s_rx_first       (rx_first),
          .s_rx_last        (rx_last),
          .s_rx_data        (rx_data),
          .s_rx_keep        (rx_keep),
          .s_rx_status      (rx_status),
          .s_rx_ts          (rx_ts),
          .s_rx_ts_epoch    (rx_ts_epoch),
          .s_rx_ts_valid    (rx_ts_valid),
          .link_up          (link_up),
          .m_fwd_valid      (fwd_valid),
          .m_fwd_ready      (fwd_ready),
          .m_fwd_data       (fwd_data),
          .m_fwd_first      (fwd_first),
          .m_fwd_last       (fwd_last),
          .m_fwd_keep       (fwd_keep),
          .fwd_select       (fwd_select),
          .fwd_egress_ts    (fwd_egress_ts),
          .cnt_clear        (cnt_clear),
          .cnt_fwd          (cnt_tc_fwd),
          .cnt_corrected    (cnt_tc_corrected),
          .cnt_drop_space   (cnt_tc_drop_space),
          .cnt_drop_ts      (cnt_tc_drop_ts),
          .cnt_drop_age     (cnt_tc_drop_age),
          .cnt_drop_flush   (cnt_tc_drop_flush),
          .sts_residence    (tc_residence),
          .evt_drop         (evt_tc_drop)
      );

      // counters of direction d at d * 6 + kind
      assign tc_counters = {
        cnt_tc_drop_flush[63:32],
        cnt_tc_drop_age[63:32],
        cnt_tc_drop_ts[63:32],
        cnt_tc_drop_space[63:32],
        cnt_tc_corrected[63:32],
        cnt_tc_fwd[63:32],
        cnt_tc_drop_flush[31:0],
        cnt_tc_drop_age[31:0],
        cnt_tc_drop_ts[31:0],
        cnt_tc_drop_space[31:0],
        cnt_tc_corrected[31:0],
        cnt_tc_fwd[31:0]
      };
    end else begin : g_no_tc
      // The one-port build forwards nothing. Its RX timestamps, MAC TX
      // selection and TC settings have no user.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NUM_PORTS-1:0] unused_ready = fwd_ready;
      wire [NUM_PORTS-1:0] unused_select = fwd_select;
      wire [NUM_PORTS*SQ_TS_W-1:0] unused_egress_ts = fwd_egress_ts;
      wire [NUM_PORTS*SQ_TS_W-1:0] unused_rx_ts = rx_ts;
      wire [NUM_PORTS-1:0] unused_rx_ts_valid = rx_ts_valid;
      wire [NUM_PORTS*SQ_EPOCH_W-1:0] unused_rx_ts_epoch = rx_ts_epoch;
      wire [SQ_TC_RESIDENCE_W-1:0] unused_max_residence = cfg_tc_max_residence;
      /* verilator lint_on UNUSEDSIGNAL */

      assign fwd_valid    = {NUM_PORTS{1'b0}};
      assign fwd_data     = {NUM_PORTS * 16{1'b0}};
      assign fwd_first    = {NUM_PORTS{1'b0}};
      assign fwd_last     = {NUM_PORTS{1'b0}};
      assign fwd_keep     = {NUM_PORTS * 2{1'b0}};
      assign tc_counters  = {2 * TC_KINDS * 32{1'b0}};
      assign tc_residence = {2 * SQ_TI_W{1'b0}};
      assign evt_tc_drop  = 1'b0;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // host streams
  sq_host_tx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_host_tx (
      .clk              (clk_ref),
      .rst              (rst_ref),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tdest     (s_axis_tdest),
      .m_tx_valid       (host_tx_valid),
      .m_tx_ready       (host_tx_ready),
      .m_tx_data        (host_tx_data),
      .m_tx_first       (host_tx_first),
      .m_tx_last        (host_tx_last),
      .m_tx_keep        (host_tx_keep),
      .cfg_max_frame_len(cfg_max_frame_len),
      .cnt_clear        (cnt_clear),
      .cnt_tx_frames    (cnt_host_tx_frames),
      .cnt_tx_drop_len  (cnt_host_tx_drop_len),
      .cnt_tx_drop_full (cnt_host_tx_drop_full),
      .cnt_tx_drop_port (cnt_host_tx_drop_port)
  );

  sq_host_rx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_host_rx (
      .clk                 (clk_ref),
      .rst                 (rst_ref),
      .s_rx_valid          (rx_valid),
      .s_rx_first          (rx_first),
      .s_rx_last           (rx_last),
      .s_rx_data           (rx_data),
      .s_rx_keep           (rx_keep),
      .s_rx_status         (rx_status),
      .host_fwd_valid      (host_fwd_valid),
      .host_fwd            (host_fwd),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tkeep        (m_axis_tkeep),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tdest        (m_axis_tdest),
      .cfg_max_frame_len   (cfg_max_frame_len),
      .cnt_clear           (cnt_clear),
      .cnt_rx_frames       (cnt_host_rx_frames),
      .cnt_rx_drop_crc     (cnt_host_rx_drop_crc),
      .cnt_rx_drop_long    (cnt_host_rx_drop_long),
      .cnt_rx_drop_overflow(cnt_host_rx_drop_overflow)
  );

  // ---------------------------------------------------------------------
  // time of day
  sq_tod #(
      .PPS_PERIOD_NS(PPS_PERIOD_NS)
  ) u_tod (
      .clk               (clk_ref),
      .rst               (rst_ref),
      .cfg_trim          (cfg_trim),
      .cfg_pps_enable    (cfg_pps_enable),
      .cfg_pps_width     (cfg_pps_width),
      .main_engaged      (main_engaged),
      .align_req         (align_req),
      .servo_step_valid  (servo_step_valid),
      .servo_step_ns     (servo_step_ns),
      .coarse_set_valid  (coarse_set_valid),
      .coarse_set_sec    (coarse_set_sec),
      .coarse_set_ns     (coarse_set_ns),
      .host_step_valid   (host_step_valid),
      .host_step_ns      (host_step_ns),
      .host_set_valid    (host_set_valid),
      .host_set_sec      (host_set_sec),
      .host_set_ns       (host_set_ns),
      .host_invalidate   (time_invalidate),
      .ext_event_in      (ext_event_in),
      .ext_pop           (ext_pop),
      .ext_overflow_clear(ext_overflow_clear),
      .tod               (tod),
      .tod_epoch         (tod_epoch),
      .time_valid        (time_valid),
      .pps_tick          (pps_tick),
      .pps_out           (pps_out),
      .on_grid           (on_grid),
      /* verilator lint_off PINCONNECTEMPTY */
      // only the tod checker watches the jump sequencer
      .sts_busy          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .servo_step_refused(servo_step_refused),
      .servo_step_dropped(servo_step_dropped),
      .host_refused      (host_refused),
      .ext_valid         (ext_valid),
      .ext_ts            (ext_ts),
      .ext_overflow      (ext_overflow),
      .evt_ext_event     (evt_ext_event),
      .evt_ext_overflow  (evt_ext_overflow)
  );

  // ---------------------------------------------------------------------
  // exchanges and delay engine
  sq_xr_arbiter #(
      .NUM_PORTS(NUM_PORTS)
  ) u_xr_arbiter (
      .clk             (clk_ref),
      .rst             (rst_ref),
      .s_xr_valid      (port_xr_valid),
      .s_xr_kind       (port_xr_kind),
      .s_xr_master_ts  (port_xr_master_ts),
      .s_xr_slave_ts   (port_xr_slave_ts),
      .s_xr_slave_epoch(port_xr_slave_epoch),
      .s_xr_correction (port_xr_correction),
      .m_xr_valid      (xr_valid),
      .m_xr_port       (xr_port),
      .m_xr_kind       (xr_kind),
      .m_xr_master_ts  (xr_master_ts),
      .m_xr_slave_ts   (xr_slave_ts),
      .m_xr_slave_epoch(xr_slave_epoch),
      .m_xr_correction (xr_correction),
      /* verilator lint_off PINCONNECTEMPTY */
      // A port makes at most one record per received frame and a record leaves
      // every cycle, so no queue can fill. The arbiter's bound checker asserts it.
      .overflow        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sq_delay_engine #(
      .NUM_PORTS(NUM_PORTS)
  ) u_delay (
      .clk                 (clk_ref),
      .rst                 (rst_ref),
      .xr_valid            (xr_valid),
      .xr_port             (xr_port),
      .xr_kind             (xr_kind),
      .xr_master_ts        (xr_master_ts),
      .xr_slave_ts         (xr_slave_ts),
      .xr_slave_epoch      (xr_slave_epoch),
      .xr_correction       (xr_correction),
      .cfg_tx_delay_local  (cfg_tx_delay_local),
      .cfg_rx_delay_local  (cfg_rx_delay_local),
      .cfg_tx_delay_peer   (cfg_tx_delay_peer),
      .cfg_rx_delay_peer   (cfg_rx_delay_peer),
      .cfg_asymmetry       (cfg_asymmetry),
      .cfg_rt_limit        (cfg_rt_limit),
      .cfg_rt_outlier_thr  (cfg_rt_outlier_thr),
      .cfg_off_outlier_thr (cfg_off_outlier_thr),
      .cfg_commit          (cfg_commit),
      .clear_port          (clear_port),
      .cnt_clear           (cnt_clear),
      .tod                 (tod),
      .tod_epoch           (tod_epoch),
      .time_valid          (time_valid),
      .off_valid           (off_valid),
      .off_port            (off_port),
      .off_value           (off_value),
      .off_outlier         (off_outlier),
      .off_epoch           (off_epoch),
      .delay_valid         (delay_valid),
      .delay_ms            (delay_ms),
      /* verilator lint_off PINCONNECTEMPTY */
      // the registers show the one-way delay only
      .round_trip          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .sts_offset          (sts_offset),
      /* verilator lint_off PINCONNECTEMPTY */
      // asymmetry factor for the delay engine's checker
      .sts_factor          (),
      /* verilator lint_on PINCONNECTEMPTY */
      /* verilator lint_off PINCONNECTEMPTY */
      // nothing waits on the delay pipeline
      .sts_busy            (),
      /* verilator lint_on PINCONNECTEMPTY */
      .set_valid           (coarse_set_valid),
      .set_sec             (coarse_set_sec),
      .set_ns              (coarse_set_ns),
      .evt_order_error     (evt_order_error),
      .evt_order_error_data(evt_order_error_data),
      .evt_rt_outlier      (evt_rt_outlier),
      .evt_rt_outlier_data (evt_rt_outlier_data),
      .evt_off_outlier     (evt_off_outlier),
      .evt_off_outlier_data(evt_off_outlier_data),
      .evt_range_fault     (evt_range_fault),
      .evt_range_fault_data(evt_range_fault_data),
      .evt_forward_set     (evt_forward_set),
      .evt_forward_set_data(evt_forward_set_data),
      .cnt_epoch_discard   (cnt_epoch_discard),
      .cnt_outlier         (cnt_outlier),
      .cnt_order_error     (cnt_order_error),
      .cnt_queue_drop      (cnt_delay_queue_drop)
  );

  // ---------------------------------------------------------------------
  // phase detector and servos
  sq_dmtd #(
      .NUM_CH    (NUM_CH),
      .DMTD_LOG2N(DMTD_LOG2N)
  ) u_dmtd (
      .ref_clk         (clk_ref),
      .ref_rst         (rst_ref),
      .ref_por         (por_ref),
      .dmtd_clk        (clk_dmtd),
      .dmtd_rst        (rst_dmtd),
      .dmtd_por        (por_dmtd),
      .rx_clk          (clk_rx),
      .cfg_deglitch_thr(cfg_deglitch_thr),
      .tag_valid       (dmtd_tag_valid),
      .tag             (dmtd_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      // glitches reach the fault manager as evt_glitch
      .glitch          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .lost            (dmtd_lost),
      .phase_valid     (dmtd_phase_valid),
      .phase           (dmtd_phase),
      .phase_ok        (dmtd_phase_ok),
      .evt_glitch      (evt_dmtd_glitch),
      .evt_channel_lost(evt_dmtd_lost)
  );

  sq_servo #(
      .NUM_PORTS    (NUM_PORTS),
      .DMTD_LOG2N   (DMTD_LOG2N),
      .FREQ_MEM_LOG2(FREQ_MEM_LOG2)
  ) u_servo (
      .clk                (clk_ref),
      .rst                (rst_ref),
      .por                (por_ref),
      .tag_valid          (dmtd_tag_valid),
      .tag                (dmtd_tag),
      .phase_valid        (dmtd_phase_valid),
      .phase              (dmtd_phase),
      .stage              (stage),
      .helper_ref_rx      (helper_ref_rx),
      .ref_port           (ref_port),
      .helper_run         (helper_run),
      .main_run           (main_run),
      .time_run           (time_run),
      .main_engage        (main_engage),
      .time_engage        (time_engage),
      .holdover           (holdover),
      .step_allow         (step_allow),
      .off_valid          (off_valid),
      .off_port           (off_port),
      .off_value          (off_value),
      .off_outlier        (off_outlier),
      .off_epoch          (off_epoch),
      .tod_epoch          (tod_epoch),
      .time_valid         (time_valid),
      .servo_step_valid   (servo_step_valid),
      .servo_step_ns      (servo_step_ns),
      .servo_step_refused (servo_step_refused),
      .servo_step_dropped (servo_step_dropped),
      .cfg_helper_kp      (cfg_helper_kp),
      .cfg_helper_ki      (cfg_helper_ki),
      .cfg_main_kp        (cfg_main_kp),
      .cfg_main_ki        (cfg_main_ki),
      .cfg_time_kp        (cfg_time_kp),
      .cfg_time_ki        (cfg_time_ki),
      .cfg_helper_dac_min (cfg_helper_dac_min),
      .cfg_helper_dac_max (cfg_helper_dac_max),
      .cfg_main_dac_min   (cfg_main_dac_min),
      .cfg_main_dac_max   (cfg_main_dac_max),
      .cfg_slew_limit     (cfg_slew_limit),
      .cfg_step_threshold (cfg_step_threshold),
      .helper_err_valid   (helper_err_valid),
      .helper_err         (helper_err),
      .main_err_valid     (main_err_valid),
      .main_err           (main_err),
      .helper_sat         (helper_sat),
      .main_sat           (main_sat),
      .freq_mem_valid     (freq_mem_valid),
      .main_engaged       (main_engaged),
      .sts_helper_dac     (sts_helper_dac),
      .sts_main_dac       (sts_main_dac),
      .sts_freq_mem       (sts_freq_mem),
      .sts_setpoint       (sts_setpoint),
      .evt_saturation     (evt_saturation),
      .evt_saturation_data(evt_saturation_data),
      .evt_backward_slew  (evt_backward_slew),
      .slew_progress      (slew_progress),
      .main_dac_sclk      (main_dac_sclk),
      .main_dac_mosi      (main_dac_mosi),
      .main_dac_cs_n      (main_dac_cs_n),
      .helper_dac_sclk    (helper_dac_sclk),
      .helper_dac_mosi    (helper_dac_mosi),
      .helper_dac_cs_n    (helper_dac_cs_n)
  );

  // ---------------------------------------------------------------------
  // port selection and fault manager
  sq_port_sel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_port_sel (
      .clk                       (clk_ref),
      .rst                       (rst_ref),
      .cfg_port_enable           (cfg_port_enable),
      .cfg_slave_only            (cfg_slave_only),
      .cfg_master_only           (cfg_master_only),
      .cfg_transparent           (cfg_tc_transparent),
      .cfg_clock_identity        (cfg_clock_identity),
      .cfg_priority1             (cfg_priority1),
      .cfg_priority2             (cfg_priority2),
      .cfg_clock_class           (cfg_clock_class),
      .cfg_clock_accuracy        (cfg_clock_accuracy),
      .cfg_variance              (cfg_variance),
      .cfg_utc_offset            (cfg_utc_offset),
      .cfg_time_source           (cfg_time_source),
      .cfg_announce_interval     (cfg_announce_interval),
      .cfg_announce_timeout      (cfg_announce_timeout),
      .cfg_sync_interval         (cfg_sync_interval),
      .link_up                   (link_up),
      .eligible                  (sts_esmc_eligible),
      .ann_valid                 (ann_valid),
      .ann_record                (ann_record),
      .sync_seen_valid           (sync_seen_valid),
      .sync_seen_src             (sync_seen_src),
      .sync_pair_valid           (sync_pair_valid),
      .sync_pair_src             (sync_pair_src),
      .locked                    (locked),
      .port_state                (port_state),
      .parent_port_id            (parent_port_id),
      .recovery_valid            (recovery_valid),
      .recovery_port             (recovery_port),
      .ds_priority1              (ds_priority1),
      .ds_clock_class            (ds_clock_class),
      .ds_clock_accuracy         (ds_clock_accuracy),
      .ds_variance               (ds_variance),
      .ds_priority2              (ds_priority2),
      .ds_gm_identity            (ds_gm_identity),
      .ds_steps_removed          (ds_steps_removed),
      .ds_utc_offset             (ds_utc_offset),
      .ds_time_source            (ds_time_source),
      .ds_flags                  (ds_flags),
      .clear_port                (clear_port),
      .evt_master_loss           (evt_master_loss),
      .evt_master_loss_data      (evt_master_loss_data),
      .evt_master_change         (evt_master_change),
      .evt_master_change_data    (evt_master_change_data),
      .evt_utc_offset_change     (evt_utc_offset_change),
      .evt_utc_offset_change_data(evt_utc_offset_change_data)
  );

  // the delay engine reports its events without a port vector
  wire [NUM_PORTS-1:0] port_of_offset = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << off_port;

  sq_fault_mgr #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fault (
      .clk                       (clk_ref),
      .rst                       (rst_ref),
      .cfg_helper_timeout        (cfg_helper_timeout),
      .cfg_main_timeout          (cfg_main_timeout),
      .cfg_time_timeout          (cfg_time_timeout),
      .cfg_phase_jump_thr        (cfg_phase_jump_thr),
      .cfg_helper_lock_thr       (cfg_helper_lock_thr),
      .cfg_helper_lock_count     (cfg_helper_lock_count),
      .cfg_main_lock_thr         (cfg_main_lock_thr),
      .cfg_main_lock_count       (cfg_main_lock_count),
      .cfg_time_lock_thr         (cfg_time_lock_thr),
      .cfg_time_lock_count       (cfg_time_lock_count),
      .cfg_irq_mask              (cfg_irq_mask),
      .cfg_locked_ql             (cfg_locked_ql),
      .cfg_holdover_ql           (cfg_holdover_ql),
      .cfg_free_run_ql           (cfg_free_run_ql),
      .recovery_valid            (recovery_valid),
      .recovery_port             (recovery_port),
      .link_up                   (link_up),
      .dmtd_lost                 (dmtd_lost),
      .helper_err_valid          (helper_err_valid),
      .helper_err                (helper_err),
      .main_err_valid            (main_err_valid),
      .main_err                  (main_err),
      .helper_sat                (helper_sat),
      .main_sat                  (main_sat),
      .freq_mem_valid            (freq_mem_valid),
      .slew_progress             (slew_progress),
      .off_valid                 (off_valid),
      .off_port                  (off_port),
      .off_value                 (off_value),
      .off_outlier               (off_outlier),
      .esmc_rx_ql                (sts_esmc_rx_ql),
      .esmc_rx_valid             (sts_esmc_rx_valid & cfg_esmc_rx_enable),
      .cfg_esmc_rx_enable        (cfg_esmc_rx_enable),
      .cfg_esmc_qualify          (cfg_esmc_qualify),
      .esmc_eligible             (sts_esmc_eligible),
      .esmc_ql_change            (esmc_ql_change),
      .tod                       (tod),
      .time_valid                (time_valid),
      .on_grid                   (on_grid),
      .pps_tick                  (pps_tick),
      .evt_link_down             (evt_link_down),
      .evt_loss_of_sync          (evt_loss_of_sync),
      .evt_remote_fault          (evt_remote_fault),
      .evt_remote_fault_data     (evt_remote_fault_data),
      .evt_crc_error             (evt_crc_error),
      .evt_ts_mismatch           (evt_ts_mismatch),
      .evt_followup_lost         (evt_followup_lost),
      .evt_followup_lost_data    (evt_followup_lost_data),
      .evt_seq_gap               (evt_seq_gap),
      .evt_seq_gap_data          (evt_seq_gap_data),
      .evt_dresp_queue_full      (evt_dresp_queue_full),
      .evt_delay_resp_lost       (evt_delay_resp_lost),
      .evt_esmc_timeout          (evt_esmc_timeout),
      .evt_esmc_ql_fall          (evt_esmc_ql_fall),
      .evt_esmc_ineligible       (evt_esmc_ineligible),
      .evt_esmc_data             (evt_esmc_data),
      .evt_order_error           (port_of_offset & {NUM_PORTS{evt_order_error}}),
      .evt_order_error_data      ({NUM_PORTS{evt_order_error_data}}),
      .evt_rt_outlier            (port_of_offset & {NUM_PORTS{evt_rt_outlier}}),
      .evt_rt_outlier_data       ({NUM_PORTS{evt_rt_outlier_data}}),
      .evt_offset_outlier        (port_of_offset & {NUM_PORTS{evt_off_outlier}}),
      .evt_offset_outlier_data   ({NUM_PORTS{evt_off_outlier_data}}),
      .evt_range_fault           (port_of_offset & {NUM_PORTS{evt_range_fault}}),
      .evt_range_fault_data      ({NUM_PORTS{evt_range_fault_data}}),
      .evt_master_loss           (evt_master_loss),
      .evt_master_loss_data      (evt_master_loss_data),
      .evt_link_up               (evt_link_up),
      .evt_slide_change          (evt_slide_change),
      .evt_slide_change_data     (evt_slide_change_data),
      .evt_forward_set           (port_of_offset & {NUM_PORTS{evt_forward_set}}),
      .evt_forward_set_data      ({NUM_PORTS{evt_forward_set_data}}),
      .evt_master_change         (evt_master_change),
      .evt_master_change_data    (evt_master_change_data),
      .evt_dmtd_glitch           (evt_dmtd_glitch),
      .evt_dmtd_lost             (evt_dmtd_lost),
      .evt_step_refused          (servo_step_refused),
      .evt_step_dropped          (servo_step_dropped),
      .evt_ext_overflow          (evt_ext_overflow),
      .evt_saturation            (evt_saturation),
      .evt_saturation_data       (evt_saturation_data),
      .evt_backward_slew         (evt_backward_slew),
      .evt_utc_offset_change     (evt_utc_offset_change),
      .evt_utc_offset_change_data(evt_utc_offset_change_data),
      .evt_ext_event             (evt_ext_event),
      .evt_time_refused          (host_refused),
      .evt_tc_drop               (evt_tc_drop),
      .evt_pop                   (evt_pop),
      .cnt_clear                 (cnt_clear),
      .sts_w1c_value             (irq_w1c_value),
      .sts_w1c_strobe            (irq_w1c_strobe),
      .stage                     (stage),
      .helper_ref_rx             (helper_ref_rx),
      .ref_port                  (ref_port),
      .helper_run                (helper_run),
      .main_run                  (main_run),
      .time_run                  (time_run),
      .main_engage               (main_engage),
      .time_engage               (time_engage),
      .holdover                  (holdover),
      .step_allow                (step_allow),
      .align_req                 (align_req),
      .locked                    (locked),
      .block_ql                  (block_ql),
      .block_from_rx             (block_from_rx),
      .evt_head                  (evt_head),
      .evt_level                 (evt_level),
      .evt_empty                 (evt_empty),
      .sts_evt_overflow          (sts_evt_overflow),
      .cnt_evt_coalesced         (cnt_evt_coalesced),
      .cnt_evt_drop              (cnt_evt_drop),
      .sts_irq_status            (sts_irq_status),
      .irq                       (irq),
      .sts_helper_lock           (sts_helper_lock),
      .sts_main_lock             (sts_main_lock),
      .sts_time_lock             (sts_time_lock)
  );

  // ---------------------------------------------------------------------
  // registers
  sq_regs #(
      .NUM_PORTS                  (NUM_PORTS),
      .DMTD_LOG2N                 (DMTD_LOG2N),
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
      .TIME_TIMEOUT_RESET         (TIME_TIMEOUT_RESET),
      .PORT_COUNTERS              (PORT_COUNTERS)
  ) u_regs (
      .clk                      (clk_ref),
      .rst                      (rst_ref),
      .s_apb_psel               (s_apb_psel),
      .s_apb_penable            (s_apb_penable),
      .s_apb_pwrite             (s_apb_pwrite),
      .s_apb_paddr              (s_apb_paddr),
      .s_apb_pwdata             (s_apb_pwdata),
      .s_apb_prdata             (s_apb_prdata),
      .s_apb_pready             (s_apb_pready),
      .s_apb_pslverr            (s_apb_pslverr),
      .pps_tick                 (pps_tick),
      .cfg_commit               (cfg_commit),
      .cnt_clear                (cnt_clear),
      .time_invalidate          (time_invalidate),
      .ext_pop                  (ext_pop),
      .ext_overflow_clear       (ext_overflow_clear),
      .evt_pop                  (evt_pop),
      .host_set_valid           (host_set_valid),
      .host_set_sec             (host_set_sec),
      .host_set_ns              (host_set_ns),
      .host_step_valid          (host_step_valid),
      .host_step_ns             (host_step_ns),
      .an_restart               (an_restart),
      .sts_irq_status           (sts_irq_status),
      .irq_w1c_value            (irq_w1c_value),
      .irq_w1c_strobe           (irq_w1c_strobe),
      .cfg_irq_mask             (cfg_irq_mask),
      .cfg_trim                 (cfg_trim),
      .cfg_pps_enable           (cfg_pps_enable),
      .cfg_pps_width            (cfg_pps_width),
      .cfg_helper_kp            (cfg_helper_kp),
      .cfg_helper_ki            (cfg_helper_ki),
      .cfg_main_kp              (cfg_main_kp),
      .cfg_main_ki              (cfg_main_ki),
      .cfg_time_kp              (cfg_time_kp),
      .cfg_time_ki              (cfg_time_ki),
      .cfg_main_dac_min         (cfg_main_dac_min),
      .cfg_main_dac_max         (cfg_main_dac_max),
      .cfg_helper_dac_min       (cfg_helper_dac_min),
      .cfg_helper_dac_max       (cfg_helper_dac_max),
      .cfg_step_threshold       (cfg_step_threshold),
      .cfg_slew_limit           (cfg_slew_limit),
      .cfg_helper_timeout       (cfg_helper_timeout),
      .cfg_main_timeout         (cfg_main_timeout),
      .cfg_time_timeout         (cfg_time_timeout),
      .cfg_helper_lock_thr      (cfg_helper_lock_thr),
      .cfg_helper_lock_count    (cfg_helper_lock_count),
      .cfg_main_lock_thr        (cfg_main_lock_thr),
      .cfg_main_lock_count      (cfg_main_lock_count),
      .cfg_time_lock_thr        (cfg_time_lock_thr),
      .cfg_time_lock_count      (cfg_time_lock_count),
      .cfg_phase_jump_thr       (cfg_phase_jump_thr),
      .cfg_deglitch_thr         (cfg_deglitch_thr),
      .cfg_rt_limit             (cfg_rt_limit),
      .cfg_rt_outlier_thr       (cfg_rt_outlier_thr),
      .cfg_off_outlier_thr      (cfg_off_outlier_thr),
      .cfg_clock_identity       (cfg_clock_identity),
      .cfg_priority1            (cfg_priority1),
      .cfg_priority2            (cfg_priority2),
      .cfg_clock_class          (cfg_clock_class),
      .cfg_clock_accuracy       (cfg_clock_accuracy),
      .cfg_variance             (cfg_variance),
      .cfg_domain               (cfg_domain),
      .cfg_utc_offset           (cfg_utc_offset),
      .cfg_time_source          (cfg_time_source),
      .cfg_sync_interval        (cfg_sync_interval),
      .cfg_announce_interval    (cfg_announce_interval),
      .cfg_log_sync_interval    (cfg_log_sync_interval),
      .cfg_log_announce_interval(cfg_log_announce_interval),
      .cfg_announce_timeout     (cfg_announce_timeout),
      .cfg_delay_req_delay      (cfg_delay_req_delay),
      .cfg_max_frame_len        (cfg_max_frame_len),
      .cfg_esmc_interval        (cfg_esmc_interval),
      .cfg_esmc_timeout         (cfg_esmc_timeout),
      .cfg_esmc_wait_to_restore (cfg_esmc_wait_to_restore),
      .cfg_min_ql               (cfg_min_ql),
      .cfg_locked_ql            (cfg_locked_ql),
      .cfg_holdover_ql          (cfg_holdover_ql),
      .cfg_free_run_ql          (cfg_free_run_ql),
      .cfg_tc_transparent       (cfg_tc_transparent),
      .cfg_tc_max_residence     (cfg_tc_max_residence),
      .cfg_port_enable          (cfg_port_enable),
      .cfg_transport            (cfg_transport),
      .cfg_slave_only           (cfg_slave_only),
      .cfg_master_only          (cfg_master_only),
      .cfg_an_enable            (cfg_an_enable),
      .cfg_an_ability           (cfg_an_ability),
      .cfg_mac_addr             (cfg_mac_addr),
      .cfg_ip_addr              (cfg_ip_addr),
      .cfg_ip6_addr             (cfg_ip6_addr),
      .cfg_ip6_scope            (cfg_ip6_scope),
      .cfg_tx_delay_local       (cfg_tx_delay_local),
      .cfg_rx_delay_local       (cfg_rx_delay_local),
      .cfg_tx_delay_peer        (cfg_tx_delay_peer),
      .cfg_rx_delay_peer        (cfg_rx_delay_peer),
      .cfg_asymmetry            (cfg_asymmetry),
      .cfg_esmc_tx_enable       (cfg_esmc_tx_enable),
      .cfg_esmc_rx_enable       (cfg_esmc_rx_enable),
      .cfg_esmc_qualify         (cfg_esmc_qualify),
      .cfg_esmc_ext_tlv         (cfg_esmc_ext_tlv),
      .sts_time_valid           (time_valid),
      .sts_stage                (stage),
      .sts_helper_lock          (sts_helper_lock),
      .sts_main_lock            (sts_main_lock),
      .sts_time_lock            (sts_time_lock),
      .sts_freq_mem_valid       (freq_mem_valid),
      .sts_recovery_valid       (recovery_valid),
      .sts_recovery_port        (recovery_port),
      .sts_on_grid              (on_grid),
      .sts_main_engaged         (main_engaged),
      .tod                      (tod),
      .tod_epoch                (tod_epoch),
      .ext_valid                (ext_valid),
      .ext_overflow             (ext_overflow),
      .ext_ts                   (ext_ts),
      .evt_level                (evt_level),
      .evt_empty                (evt_empty),
      .evt_overflow             (sts_evt_overflow),
      .evt_head                 (evt_head),
      .cnt_evt_coalesced        (cnt_evt_coalesced),
      .cnt_evt_drop             (cnt_evt_drop),
      .cnt_host_tx_drop_port    (cnt_host_tx_drop_port),
      .cnt_epoch_discard        (cnt_epoch_discard),
      .cnt_outlier              (cnt_outlier),
      .cnt_order_error          (cnt_order_error),
      .cnt_delay_queue_drop     (cnt_delay_queue_drop),
      .sts_main_dac             (sts_main_dac),
      .sts_helper_dac           (sts_helper_dac),
      .sts_setpoint             (sts_setpoint),
      .sts_freq_mem             (sts_freq_mem),
      .sts_main_err             (main_err),
      .sts_helper_err           (helper_err),
      .sts_block_ql             (block_ql),
      .sts_port_state           (port_state),
      .sts_link_up              (link_up),
      .sts_sync                 (sts_sync),
      .sts_an_complete          (sts_an_complete),
      .sts_delay_valid          (delay_valid),
      .sts_bitslide             (sts_bitslide),
      .sts_an_partner           (sts_an_partner),
      .sts_parent_port_id       (parent_port_id),
      .sts_offset               (sts_offset),
      .sts_delay                (delay_ms),
      .sts_esmc_rx_ql           (sts_esmc_rx_ql),
      .sts_esmc_rx_valid        (sts_esmc_rx_valid),
      .sts_esmc_eligible        (sts_esmc_eligible),
      .sts_esmc_rx_ext_valid    (sts_esmc_rx_ext_valid),
      .sts_esmc_tx_ql           (sts_esmc_tx_ql),
      .sts_esmc_rx_essm         (sts_esmc_rx_essm),
      .sts_esmc_rx_flags        (sts_esmc_rx_flags),
      .sts_esmc_rx_eeec         (sts_esmc_rx_eeec),
      .sts_esmc_rx_eec          (sts_esmc_rx_eec),
      .sts_esmc_rx_identity     (sts_esmc_rx_identity),
      .cnt_port                 (cnt_port),
      .tc_counters              (tc_counters),
      .tc_residence             (tc_residence)
  );

endmodule
