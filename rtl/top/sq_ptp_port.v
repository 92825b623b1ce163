// One port of the block: PCS, MAC with its timestamp binder, PTP frame
// engine and ESMC unit, wired to each other. The top places one per port and
// connects them to the shared units. The port's counters leave in the order
// of the port register table, with the host stream counters of this port
// passed through.
`include "sq_widths.vh"

module sq_ptp_port #(
    parameter integer PORT = 0,
    parameter integer DMTD_LOG2N = 14,
    parameter integer LINK_TIMER_CYCLES = 625000,
    parameter integer PPS_PERIOD_NS = 1000000000,
    parameter integer PORT_COUNTERS = 30
) (
    input wire clk_ref,
    input wire rst_ref,
    input wire por_ref,
    input wire clk_rx,
    input wire rst_rx,
    input wire por_rx,

    // SerDes
    output wire [19:0] serdes_tx_data,
    input  wire [19:0] serdes_rx_data,
    output wire        serdes_rx_bitslip,

    // configuration
    input wire                       cfg_an_enable,
    input wire                       cfg_an_restart,
    input wire [               15:0] cfg_an_ability,
    input wire [               15:0] cfg_max_frame_len,
    input wire [`SQ_TRANSPORT_W-1:0] cfg_transport,
    input wire [                7:0] cfg_domain,
    input wire [               47:0] cfg_mac_addr,
    input wire [               31:0] cfg_ip_addr,
    input wire [ `SQ_IP6_ADDR_W-1:0] cfg_ip6_addr,
    input wire [`SQ_IP6_SCOPE_W-1:0] cfg_ip6_scope,
    input wire [ `SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input wire [               31:0] cfg_sync_interval,
    input wire [               31:0] cfg_announce_interval,
    input wire [                7:0] cfg_log_sync_interval,
    input wire [                7:0] cfg_log_announce_interval,
    input wire [               31:0] cfg_delay_req_delay,
    input wire                       cfg_esmc_tx_enable,
    input wire                       cfg_esmc_rx_enable,
    input wire                       cfg_esmc_qualify,
    input wire                       cfg_esmc_ext_tlv,
    input wire [                7:0] cfg_esmc_interval,
    input wire [                7:0] cfg_esmc_timeout,
    input wire [               15:0] cfg_esmc_wait_to_restore,
    input wire [       `SQ_QL_W-1:0] cfg_min_ql,
    input wire                       cnt_clear,

    // time and phase
    input wire [   `SQ_TS_W-1:0] tod,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input wire [ DMTD_LOG2N-1:0] dmtd_phase,
    input wire                   dmtd_phase_valid,

    // port selection
    input  wire [      `SQ_PS_W-1:0] port_state,
    input  wire [ `SQ_PORT_ID_W-1:0] parent_port_id,
    input  wire [               7:0] ds_priority1,
    input  wire [               7:0] ds_clock_class,
    input  wire [               7:0] ds_clock_accuracy,
    input  wire [              15:0] ds_variance,
    input  wire [               7:0] ds_priority2,
    input  wire [`SQ_CLOCK_ID_W-1:0] ds_gm_identity,
    input  wire [              15:0] ds_steps_removed,
    input  wire [              15:0] ds_utc_offset,
    input  wire [               7:0] ds_time_source,
    input  wire [              15:0] ds_flags,
    output wire                      ann_valid,
    output wire [     `SQ_ANN_W-1:0] ann_record,
    output wire                      sync_seen_valid,
    output wire [ `SQ_PORT_ID_W-1:0] sync_seen_src,
    output wire                      sync_pair_valid,
    output wire [ `SQ_PORT_ID_W-1:0] sync_pair_src,

    // ESMC
    input  wire                      pps_tick,
    input  wire                      is_recovery,
    input  wire [      `SQ_QL_W-1:0] block_ql,
    input  wire                      fwd_valid,
    input  wire [    `SQ_ESSM_W-1:0] fwd_essm,
    input  wire [`SQ_CLOCK_ID_W-1:0] fwd_identity,
    input  wire [               7:0] fwd_flags,
    input  wire [               7:0] fwd_eeec,
    input  wire [               7:0] fwd_eec,
    output wire [      `SQ_QL_W-1:0] sts_esmc_rx_ql,
    output wire                      sts_esmc_rx_valid,
    output wire                      sts_esmc_eligible,
    output wire [      `SQ_QL_W-1:0] sts_esmc_tx_ql,
    output wire                      sts_esmc_rx_ext_valid,
    output wire [    `SQ_ESSM_W-1:0] sts_esmc_rx_essm,
    output wire [`SQ_CLOCK_ID_W-1:0] sts_esmc_rx_identity,
    output wire [               7:0] sts_esmc_rx_flags,
    output wire [               7:0] sts_esmc_rx_eeec,
    output wire [               7:0] sts_esmc_rx_eec,
    output wire                      esmc_ql_change,
    output wire                      evt_esmc_timeout,
    output wire                      evt_esmc_ql_fall,
    output wire                      evt_esmc_ineligible,
    output wire [              31:0] evt_esmc_data,

    // host frames
    input  wire                       s_host_valid,
    output wire                       s_host_ready,
    input  wire [               15:0] s_host_data,
    input  wire                       s_host_first,
    input  wire                       s_host_last,
    input  wire [                1:0] s_host_keep,
    output wire                       m_rx_valid,
    output wire                       m_rx_first,
    output wire                       m_rx_last,
    output wire [               15:0] m_rx_data,
    output wire [                1:0] m_rx_keep,
    output wire [`SQ_RX_STATUS_W-1:0] m_rx_status,
    output wire [       `SQ_TS_W-1:0] m_rx_ts,
    output wire [    `SQ_EPOCH_W-1:0] m_rx_ts_epoch,
    output wire                       m_rx_ts_valid,
    output wire                       host_fwd_valid,
    output wire                       host_fwd,

    // forwarded frames
    input  wire                s_fwd_valid,
    output wire                s_fwd_ready,
    input  wire [        15:0] s_fwd_data,
    input  wire                s_fwd_first,
    input  wire                s_fwd_last,
    input  wire [         1:0] s_fwd_keep,
    output wire                fwd_select,
    output wire [`SQ_TS_W-1:0] fwd_egress_ts,

    // exchange records
    output wire                       xr_valid,
    output wire                       xr_kind,
    output wire [`SQ_MASTER_TS_W-1:0] xr_master_ts,
    output wire [       `SQ_TS_W-1:0] xr_slave_ts,
    output wire [    `SQ_EPOCH_W-1:0] xr_slave_epoch,
    output wire [       `SQ_TI_W-1:0] xr_correction,

    // status
    output wire                   sts_link_up,
    output wire                   sts_sync,
    output wire [`SQ_SLIDE_W-1:0] sts_bitslide,
    output wire                   sts_an_complete,
    output wire [           15:0] sts_an_partner,

    // events
    output wire        evt_link_down,
    output wire        evt_link_up,
    output wire        evt_loss_of_sync,
    output wire        evt_remote_fault,
    output wire [31:0] evt_remote_fault_data,
    output wire        evt_slide_change,
    output wire [31:0] evt_slide_change_data,
    output wire        evt_crc_error,
    output wire        evt_ts_mismatch,
    output wire        evt_followup_lost,
    output wire [31:0] evt_followup_lost_data,
    output wire        evt_seq_gap,
    output wire [31:0] evt_seq_gap_data,
    output wire        evt_dresp_queue_full,
    output wire        evt_delay_resp_lost,

    // counters
    input  wire [                31:0] cnt_host_rx_frames,
    input  wire [                31:0] cnt_host_rx_drop_crc,
    input  wire [                31:0] cnt_host_rx_drop_long,
    input  wire [                31:0] cnt_host_rx_drop_overflow,
    input  wire [                31:0] cnt_host_tx_frames,
    input  wire [                31:0] cnt_host_tx_drop_len,
    input  wire [                31:0] cnt_host_tx_drop_full,
    output wire [PORT_COUNTERS*32-1:0] cnt_port
);

  `include "sq_defs.vh"

  wire [1:0] tx_en;
  wire [1:0] tx_er;
  wire [15:0] txd;
  wire [1:0] rx_dv;
  wire [1:0] rx_er;
  wire [15:0] rxd;
  wire [4:0] rx_bitslide;
  wire rx_sync;

  wire engine_host_fwd;
  wire esmc_rx_accept;

  wire esmc_tx_valid;
  wire esmc_tx_ready;
  wire [15:0] esmc_tx_data;
  wire esmc_tx_first;
  wire esmc_tx_last;
  wire [1:0] esmc_tx_keep;

  wire ptp_tx_valid;
  wire ptp_tx_ready;
  wire [15:0] ptp_tx_data;
  wire ptp_tx_first;
  wire ptp_tx_last;
  wire [1:0] ptp_tx_keep;
  wire ptp_tx_tag_valid;
  wire [SQ_TAG_W-1:0] ptp_tx_tag;

  wire tx_cpl_valid;
  wire [SQ_TAG_W-1:0] tx_cpl_tag;
  wire tx_cpl_abort;
  wire [SQ_TS_W-1:0] tx_cpl_ts;
  wire [SQ_EPOCH_W-1:0] tx_cpl_epoch;


  wire [31:0] cnt_code_err;
  wire [31:0] cnt_disp_err;
  wire [31:0] cnt_loss_of_sync;
  wire [31:0] cnt_tx_frames;
  wire [31:0] cnt_tx_host_drop_link;
  wire [31:0] cnt_rx_frames;
  wire [31:0] cnt_rx_crc_err;
  wire [31:0] cnt_rx_code_err;
  wire [31:0] cnt_rx_runt;
  wire [31:0] cnt_rx_long;
  wire [31:0] cnt_ts_mismatch;
  wire [31:0] cnt_rx_ptp;
  wire [31:0] cnt_tx_ptp;
  wire [31:0] cnt_followup_lost;
  wire [31:0] cnt_seq_gap;
  wire [31:0] cnt_dresp_drop;
  wire [31:0] cnt_tx_abort;
  wire [31:0] cnt_rx_ip6_err;
  wire [31:0] cnt_esmc_tx_info;
  wire [31:0] cnt_esmc_tx_event;
  wire [31:0] cnt_esmc_rx;
  wire [31:0] cnt_esmc_format_err;
  wire [31:0] cnt_esmc_timeout;

  sq_pcs #(
      .LINK_TIMER_CYCLES(LINK_TIMER_CYCLES)
  ) u_pcs (
      .clk_ref              (clk_ref),
      .rst_ref              (rst_ref),
      .por_ref              (por_ref),
      .clk_rx               (clk_rx),
      .rst_rx               (rst_rx),
      .por_rx               (por_rx),
      .tx_en                (tx_en),
      .tx_er                (tx_er),
      .txd                  (txd),
      .serdes_tx_data       (serdes_tx_data),
      .serdes_rx_data       (serdes_rx_data),
      .serdes_rx_bitslip    (serdes_rx_bitslip),
      .rx_dv                (rx_dv),
      .rx_er                (rx_er),
      .rxd                  (rxd),
      .rx_bitslide          (rx_bitslide),
      .rx_sync              (rx_sync),
      .cfg_an_enable        (cfg_an_enable),
      .cfg_an_restart       (cfg_an_restart),
      .cfg_an_ability       (cfg_an_ability),
      .cnt_clear            (cnt_clear),
      .sts_link_up          (sts_link_up),
      .sts_sync             (sts_sync),
      .sts_bitslide         (sts_bitslide),
      .sts_an_complete      (sts_an_complete),
      .sts_an_partner       (sts_an_partner),
      .cnt_code_err         (cnt_code_err),
      .cnt_disp_err         (cnt_disp_err),
      .cnt_loss_of_sync     (cnt_loss_of_sync),
      .evt_link_down        (evt_link_down),
      .evt_link_up          (evt_link_up),
      .evt_loss_of_sync     (evt_loss_of_sync),
      .evt_remote_fault     (evt_remote_fault),
      .evt_remote_fault_data(evt_remote_fault_data),
      .evt_slide_change     (evt_slide_change),
      .evt_slide_change_data(evt_slide_change_data)
  );

  sq_mac #(
      .DMTD_LOG2N(DMTD_LOG2N)
  ) u_mac (
      .clk_ref              (clk_ref),
      .rst_ref              (rst_ref),
      .por_ref              (por_ref),
      .clk_rx               (clk_rx),
      .rst_rx               (rst_rx),
      .por_rx               (por_rx),
      .s_ptp_valid          (ptp_tx_valid),
      .s_ptp_ready          (ptp_tx_ready),
      .s_ptp_data           (ptp_tx_data),
      .s_ptp_first          (ptp_tx_first),
      .s_ptp_last           (ptp_tx_last),
      .s_ptp_keep           (ptp_tx_keep),
      .s_ptp_tag_valid      (ptp_tx_tag_valid),
      .s_ptp_tag            (ptp_tx_tag),
      .s_esmc_valid         (esmc_tx_valid),
      .s_esmc_ready         (esmc_tx_ready),
      .s_esmc_data          (esmc_tx_data),
      .s_esmc_first         (esmc_tx_first),
      .s_esmc_last          (esmc_tx_last),
      .s_esmc_keep          (esmc_tx_keep),
      .s_fwd_valid          (s_fwd_valid),
      .s_fwd_ready          (s_fwd_ready),
      .s_fwd_data           (s_fwd_data),
      .s_fwd_first          (s_fwd_first),
      .s_fwd_last           (s_fwd_last),
      .s_fwd_keep           (s_fwd_keep),
      .s_host_valid         (s_host_valid),
      .s_host_ready         (s_host_ready),
      .s_host_data          (s_host_data),
      .s_host_first         (s_host_first),
      .s_host_last          (s_host_last),
      .s_host_keep          (s_host_keep),
      .link_up              (sts_link_up),
      .tod                  (tod),
      .tod_epoch            (tod_epoch),
      .tx_en                (tx_en),
      .tx_er                (tx_er),
      .txd                  (txd),
      .tx_cpl_valid         (tx_cpl_valid),
      .tx_cpl_tag           (tx_cpl_tag),
      .tx_cpl_abort         (tx_cpl_abort),
      .tx_cpl_ts            (tx_cpl_ts),
      .tx_cpl_epoch         (tx_cpl_epoch),
      .fwd_select           (fwd_select),
      .fwd_egress_ts        (fwd_egress_ts),
      .rx_dv                (rx_dv),
      .rx_er                (rx_er),
      .rxd                  (rxd),
      .rx_bitslide          (rx_bitslide),
      .rx_sync              (rx_sync),
      .dmtd_phase           (dmtd_phase),
      .dmtd_phase_valid     (dmtd_phase_valid),
      .cfg_max_frame_len    (cfg_max_frame_len),
      .m_rx_valid           (m_rx_valid),
      .m_rx_first           (m_rx_first),
      .m_rx_last            (m_rx_last),
      .m_rx_data            (m_rx_data),
      .m_rx_keep            (m_rx_keep),
      .m_rx_status          (m_rx_status),
      .m_rx_ts              (m_rx_ts),
      .m_rx_ts_epoch        (m_rx_ts_epoch),
      .m_rx_ts_valid        (m_rx_ts_valid),
      .cnt_clear            (cnt_clear),
      .cnt_tx_frames        (cnt_tx_frames),
      .cnt_tx_host_drop_link(cnt_tx_host_drop_link),
      .cnt_rx_frames        (cnt_rx_frames),
      .cnt_rx_crc_err       (cnt_rx_crc_err),
      .cnt_rx_code_err      (cnt_rx_code_err),
      .cnt_rx_runt          (cnt_rx_runt),
      .cnt_rx_long          (cnt_rx_long),
      .cnt_ts_mismatch      (cnt_ts_mismatch),
      .evt_crc_error        (evt_crc_error),
      .evt_ts_mismatch      (evt_ts_mismatch)
  );

  sq_ptp_engine #(
      .PORT(PORT)
  ) u_engine (
      .clk                      (clk_ref),
      .rst                      (rst_ref),
      .cfg_transport            (cfg_transport),
      .cfg_domain               (cfg_domain),
      .cfg_mac_addr             (cfg_mac_addr),
      .cfg_ip_addr              (cfg_ip_addr),
      .cfg_ip6_addr             (cfg_ip6_addr),
      .cfg_ip6_scope            (cfg_ip6_scope),
      .cfg_clock_identity       (cfg_clock_identity),
      .cfg_sync_interval        (cfg_sync_interval),
      .cfg_announce_interval    (cfg_announce_interval),
      .cfg_log_sync_interval    (cfg_log_sync_interval),
      .cfg_log_announce_interval(cfg_log_announce_interval),
      .cfg_delay_req_delay      (cfg_delay_req_delay),
      .port_state               (port_state),
      .parent_port_id           (parent_port_id),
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
      .ann_valid                (ann_valid),
      .ann_record               (ann_record),
      .sync_seen_valid          (sync_seen_valid),
      .sync_seen_src            (sync_seen_src),
      .sync_pair_valid          (sync_pair_valid),
      .sync_pair_src            (sync_pair_src),
      .s_rx_valid               (m_rx_valid),
      .s_rx_first               (m_rx_first),
      .s_rx_last                (m_rx_last),
      .s_rx_data                (m_rx_data),
      .s_rx_keep                (m_rx_keep),
      .s_rx_status              (m_rx_status),
      .s_rx_ts                  (m_rx_ts),
      .s_rx_ts_epoch            (m_rx_ts_epoch),
      .s_rx_ts_valid            (m_rx_ts_valid),
      .host_fwd_valid           (host_fwd_valid),
      .host_fwd                 (engine_host_fwd),
      .m_tx_valid               (ptp_tx_valid),
      .m_tx_ready               (ptp_tx_ready),
      .m_tx_data                (ptp_tx_data),
      .m_tx_first               (ptp_tx_first),
      .m_tx_last                (ptp_tx_last),
      .m_tx_keep                (ptp_tx_keep),
      .m_tx_tag_valid           (ptp_tx_tag_valid),
      .m_tx_tag                 (ptp_tx_tag),
      .tx_cpl_valid             (tx_cpl_valid),
      .tx_cpl_tag               (tx_cpl_tag),
      .tx_cpl_abort             (tx_cpl_abort),
      .tx_cpl_ts                (tx_cpl_ts),
      .tx_cpl_epoch             (tx_cpl_epoch),
      .xr_valid                 (xr_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // the top knows the port of each record by its arbiter input
      .xr_port                  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .xr_kind                  (xr_kind),
      .xr_master_ts             (xr_master_ts),
      .xr_slave_ts              (xr_slave_ts),
      .xr_slave_epoch           (xr_slave_epoch),
      .xr_correction            (xr_correction),
      .evt_followup_lost        (evt_followup_lost),
      .evt_followup_lost_data   (evt_followup_lost_data),
      .evt_seq_gap              (evt_seq_gap),
      .evt_seq_gap_data         (evt_seq_gap_data),
      .evt_dresp_queue_full     (evt_dresp_queue_full),
      .evt_delay_resp_lost      (evt_delay_resp_lost),
      /* verilator lint_off PINCONNECTEMPTY */
      // queue level for the engine's checker and unit test, no register shows it
      .sts_dresp_level          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cnt_clear                (cnt_clear),
      .cnt_rx_ptp               (cnt_rx_ptp),
      .cnt_tx_ptp               (cnt_tx_ptp),
      .cnt_followup_lost        (cnt_followup_lost),
      .cnt_seq_gap              (cnt_seq_gap),
      .cnt_dresp_drop           (cnt_dresp_drop),
      .cnt_tx_abort             (cnt_tx_abort),
      .cnt_rx_ip6_err           (cnt_rx_ip6_err)
  );

  sq_esmc #(
      .PPS_PERIOD_NS(PPS_PERIOD_NS)
  ) u_esmc (
      .clk                (clk_ref),
      .rst                (rst_ref),
      .cfg_tx_enable      (cfg_esmc_tx_enable),
      .cfg_rx_enable      (cfg_esmc_rx_enable),
      .cfg_qualify        (cfg_esmc_qualify),
      .cfg_ext_enable     (cfg_esmc_ext_tlv),
      .cfg_mac_addr       (cfg_mac_addr),
      .cfg_clock_identity (cfg_clock_identity),
      .cfg_interval       (cfg_esmc_interval),
      .cfg_timeout        (cfg_esmc_timeout),
      .cfg_wait_to_restore(cfg_esmc_wait_to_restore),
      .cfg_min_ql         (cfg_min_ql),
      .pps_tick           (pps_tick),
      .link_up            (sts_link_up),
      .rx_sync            (sts_sync),
      .is_recovery        (is_recovery),
      .block_ql           (block_ql),
      .fwd_valid          (fwd_valid),
      .fwd_essm           (fwd_essm),
      .fwd_identity       (fwd_identity),
      .fwd_flags          (fwd_flags),
      .fwd_eeec           (fwd_eeec),
      .fwd_eec            (fwd_eec),
      .s_rx_valid         (m_rx_valid),
      .s_rx_first         (m_rx_first),
      .s_rx_last          (m_rx_last),
      .s_rx_data          (m_rx_data),
      .s_rx_keep          (m_rx_keep),
      .s_rx_status        (m_rx_status),
      .rx_accept          (esmc_rx_accept),
      .m_tx_valid         (esmc_tx_valid),
      .m_tx_ready         (esmc_tx_ready),
      .m_tx_data          (esmc_tx_data),
      .m_tx_first         (esmc_tx_first),
      .m_tx_last          (esmc_tx_last),
      .m_tx_keep          (esmc_tx_keep),
      .sts_rx_ql          (sts_esmc_rx_ql),
      .sts_rx_valid       (sts_esmc_rx_valid),
      .sts_eligible       (sts_esmc_eligible),
      .sts_tx_ql          (sts_esmc_tx_ql),
      .sts_rx_ext_valid   (sts_esmc_rx_ext_valid),
      .sts_rx_essm        (sts_esmc_rx_essm),
      .sts_rx_identity    (sts_esmc_rx_identity),
      .sts_rx_flags       (sts_esmc_rx_flags),
      .sts_rx_eeec        (sts_esmc_rx_eeec),
      .sts_rx_eec         (sts_esmc_rx_eec),
      .ql_change          (esmc_ql_change),
      .evt_timeout        (evt_esmc_timeout),
      .evt_ql_fall        (evt_esmc_ql_fall),
      .evt_ineligible     (evt_esmc_ineligible),
      .evt_data           (evt_esmc_data),
      .cnt_clear          (cnt_clear),
      .cnt_tx_info        (cnt_esmc_tx_info),
      .cnt_tx_event       (cnt_esmc_tx_event),
      .cnt_rx             (cnt_esmc_rx),
      .cnt_format_err     (cnt_esmc_format_err),
      .cnt_timeout        (cnt_esmc_timeout)
  );

  // An accepted PDU ends in the cycle of the frame engine's decision for the
  // same frame, so the frame still gets exactly one decision.
  assign host_fwd = engine_host_fwd && !esmc_rx_accept;

  // counters in the order of the port register table
  assign cnt_port = {
    cnt_esmc_timeout,
    cnt_esmc_format_err,
    cnt_esmc_rx,
    cnt_esmc_tx_event,
    cnt_esmc_tx_info,
    cnt_rx_ip6_err,
    cnt_host_tx_drop_full,
    cnt_host_tx_drop_len,
    cnt_host_tx_frames,
    cnt_host_rx_drop_long,
    cnt_host_rx_drop_overflow,
    cnt_host_rx_drop_crc,
    cnt_host_rx_frames,
    cnt_tx_abort,
    cnt_dresp_drop,
    cnt_seq_gap,
    cnt_followup_lost,
    cnt_tx_ptp,
    cnt_rx_ptp,
    cnt_loss_of_sync,
    cnt_disp_err,
    cnt_code_err,
    cnt_tx_host_drop_link,
    cnt_tx_frames,
    cnt_ts_mismatch,
    cnt_rx_long,
    cnt_rx_runt,
    cnt_rx_code_err,
    cnt_rx_crc_err,
    cnt_rx_frames
  };

endmodule
