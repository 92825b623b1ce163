// PTP frame engine of one port: parser, master and slave sides, builder and
// counters. The master side has priority at the builder, because the slave
// side only sends Delay_Req and the two are rarely active together.

`include "sq_widths.vh"

module sq_ptp_engine #(
    parameter integer PORT = 0
) (
    input wire clk,
    input wire rst,

    // configuration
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

    // RX frame bus from the MAC
    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    input wire [                1:0] s_rx_keep,
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,
    input wire [       `SQ_TS_W-1:0] s_rx_ts,
    input wire [    `SQ_EPOCH_W-1:0] s_rx_ts_epoch,
    input wire                       s_rx_ts_valid,

    // host decision
    output wire host_fwd_valid,
    output wire host_fwd,

    // TX frame bus to the MAC
    output wire                 m_tx_valid,
    input  wire                 m_tx_ready,
    output wire [         15:0] m_tx_data,
    output wire                 m_tx_first,
    output wire                 m_tx_last,
    output wire [          1:0] m_tx_keep,
    output wire                 m_tx_tag_valid,
    output wire [`SQ_TAG_W-1:0] m_tx_tag,

    // TX completions
    input wire                   tx_cpl_valid,
    input wire [  `SQ_TAG_W-1:0] tx_cpl_tag,
    input wire                   tx_cpl_abort,
    input wire [   `SQ_TS_W-1:0] tx_cpl_ts,
    input wire [`SQ_EPOCH_W-1:0] tx_cpl_epoch,

    // exchange records to the delay engine
    output wire                            xr_valid,
    output wire                            xr_port,
    output wire                            xr_kind,
    output wire [`SQ_SEC_W + `SQ_NS_W-1:0] xr_master_ts,
    output wire [            `SQ_TS_W-1:0] xr_slave_ts,
    output wire [         `SQ_EPOCH_W-1:0] xr_slave_epoch,
    output wire [            `SQ_TI_W-1:0] xr_correction,

    // events
    output wire        evt_followup_lost,
    output wire [31:0] evt_followup_lost_data,
    output wire        evt_seq_gap,
    output wire [31:0] evt_seq_gap_data,
    output wire        evt_dresp_queue_full,
    output wire        evt_delay_resp_lost,

    // status and counters
    output wire [ 2:0] sts_dresp_level,
    input  wire        cnt_clear,
    output wire [31:0] cnt_rx_ptp,
    output wire [31:0] cnt_tx_ptp,
    output wire [31:0] cnt_followup_lost,
    output wire [31:0] cnt_seq_gap,
    output wire [31:0] cnt_dresp_drop,
    output wire [31:0] cnt_tx_abort,
    output wire [31:0] cnt_rx_ip6_err
);

  `include "sq_defs.vh"

  reg  [   `SQ_ANN_W-1:0] ann_record_reg;
  reg                     ann_valid_reg;

  // parsed message
  wire                    msg_valid;
  wire [             3:0] msg_type;
  wire [            15:0] msg_seq;
  wire [SQ_PORT_ID_W-1:0] msg_source;
  wire [     SQ_TI_W-1:0] msg_correction;
  wire [    SQ_SEC_W-1:0] msg_ts_sec;
  wire [            31:0] msg_ts_ns;
  wire [SQ_PORT_ID_W-1:0] msg_requesting;
  wire [    SQ_ANN_W-1:0] msg_announce;
  wire [     SQ_TS_W-1:0] msg_rx_ts;
  wire [  SQ_EPOCH_W-1:0] msg_rx_epoch;
  wire                    msg_rx_ts_valid;

  // builder requests
  wire                    master_req_valid;
  wire                    master_req_ready;
  wire [             3:0] master_req_type;
  wire [            15:0] master_req_seq;
  wire                    master_req_tag_valid;
  wire [    SQ_TAG_W-1:0] master_req_tag;
  wire [    SQ_SEC_W-1:0] master_req_ts_sec;
  wire [     SQ_NS_W-1:0] master_req_ts_ns;
  wire [     SQ_TI_W-1:0] master_req_correction;
  wire [SQ_PORT_ID_W-1:0] master_req_requesting;
  wire                    dreq_valid;
  wire                    dreq_ready;
  wire [            15:0] dreq_seq;
  wire [    SQ_TAG_W-1:0] dreq_tag;
  wire                    req_ready;
  wire                    dresp_drop;
  wire                    ip6_error;

  sq_ptp_rx parser (
      .clk            (clk),
      .rst            (rst),
      .cfg_transport  (cfg_transport),
      .cfg_domain     (cfg_domain),
      .s_rx_valid     (s_rx_valid),
      .s_rx_first     (s_rx_first),
      .s_rx_last      (s_rx_last),
      .s_rx_data      (s_rx_data),
      .s_rx_keep      (s_rx_keep),
      .s_rx_status    (s_rx_status),
      .s_rx_ts        (s_rx_ts),
      .s_rx_ts_epoch  (s_rx_ts_epoch),
      .s_rx_ts_valid  (s_rx_ts_valid),
      .host_fwd_valid (host_fwd_valid),
      .host_fwd       (host_fwd),
      .ip6_error      (ip6_error),
      .msg_valid      (msg_valid),
      .msg_type       (msg_type),
      .msg_seq        (msg_seq),
      .msg_source     (msg_source),
      .msg_correction (msg_correction),
      .msg_ts_sec     (msg_ts_sec),
      .msg_ts_ns      (msg_ts_ns),
      .msg_requesting (msg_requesting),
      .msg_announce   (msg_announce),
      .msg_rx_ts      (msg_rx_ts),
      .msg_rx_epoch   (msg_rx_epoch),
      .msg_rx_ts_valid(msg_rx_ts_valid)
  );

  // Announce records go to port selection in every state
  always @(posedge clk) begin
    if (rst) begin
      ann_valid_reg <= 1'b0;
    end else begin
      ann_valid_reg <= msg_valid && msg_type == SQ_MSG_ANNOUNCE;
    end
  end

  always @(posedge clk) begin
    if (msg_valid && msg_type == SQ_MSG_ANNOUNCE) begin
      ann_record_reg <= msg_announce;
    end
  end

  sq_ptp_slave #(
      .PORT(PORT)
  ) slave (
      .clk                   (clk),
      .rst                   (rst),
      .port_state            (port_state),
      .parent_port_id        (parent_port_id),
      .cfg_clock_identity    (cfg_clock_identity),
      .cfg_sync_interval     (cfg_sync_interval),
      .cfg_delay_req_delay   (cfg_delay_req_delay),
      .msg_valid             (msg_valid),
      .msg_type              (msg_type),
      .msg_seq               (msg_seq),
      .msg_source            (msg_source),
      .msg_correction        (msg_correction),
      .msg_ts_sec            (msg_ts_sec),
      .msg_ts_ns             (msg_ts_ns),
      .msg_requesting        (msg_requesting),
      .msg_rx_ts             (msg_rx_ts),
      .msg_rx_epoch          (msg_rx_epoch),
      .msg_rx_ts_valid       (msg_rx_ts_valid),
      .tx_cpl_valid          (tx_cpl_valid),
      .tx_cpl_tag            (tx_cpl_tag),
      .tx_cpl_abort          (tx_cpl_abort),
      .tx_cpl_ts             (tx_cpl_ts),
      .tx_cpl_epoch          (tx_cpl_epoch),
      .dreq_valid            (dreq_valid),
      .dreq_ready            (dreq_ready),
      .dreq_seq              (dreq_seq),
      .dreq_tag              (dreq_tag),
      .xr_valid              (xr_valid),
      .xr_kind               (xr_kind),
      .xr_master_ts          (xr_master_ts),
      .xr_slave_ts           (xr_slave_ts),
      .xr_slave_epoch        (xr_slave_epoch),
      .xr_correction         (xr_correction),
      .sync_seen_valid       (sync_seen_valid),
      .sync_seen_src         (sync_seen_src),
      .sync_pair_valid       (sync_pair_valid),
      .sync_pair_src         (sync_pair_src),
      .evt_followup_lost     (evt_followup_lost),
      .evt_followup_lost_data(evt_followup_lost_data),
      .evt_seq_gap           (evt_seq_gap),
      .evt_seq_gap_data      (evt_seq_gap_data),
      .evt_delay_resp_lost   (evt_delay_resp_lost)
  );

  assign xr_port = PORT[0];

  sq_ptp_master master (
      .clk                  (clk),
      .rst                  (rst),
      .port_state           (port_state),
      .cfg_sync_interval    (cfg_sync_interval),
      .cfg_announce_interval(cfg_announce_interval),
      .msg_valid            (msg_valid),
      .msg_type             (msg_type),
      .msg_seq              (msg_seq),
      .msg_source           (msg_source),
      .msg_correction       (msg_correction),
      .msg_rx_ts            (msg_rx_ts),
      .msg_rx_ts_valid      (msg_rx_ts_valid),
      .tx_cpl_valid         (tx_cpl_valid),
      .tx_cpl_tag           (tx_cpl_tag),
      .tx_cpl_abort         (tx_cpl_abort),
      .tx_cpl_ts            (tx_cpl_ts),
      .req_valid            (master_req_valid),
      .req_ready            (master_req_ready),
      .req_type             (master_req_type),
      .req_seq              (master_req_seq),
      .req_tag_valid        (master_req_tag_valid),
      .req_tag              (master_req_tag),
      .req_ts_sec           (master_req_ts_sec),
      .req_ts_ns            (master_req_ts_ns),
      .req_correction       (master_req_correction),
      .req_requesting       (master_req_requesting),
      .dresp_drop           (dresp_drop),
      .dresp_level          (sts_dresp_level)
  );

  assign evt_dresp_queue_full = dresp_drop;

  // builder arbitration
  assign master_req_ready = req_ready;
  assign dreq_ready = req_ready && !master_req_valid;

  sq_ptp_tx #(
      .PORT(PORT)
  ) builder (
      .clk                      (clk),
      .rst                      (rst),
      .cfg_transport            (cfg_transport),
      .cfg_domain               (cfg_domain),
      .cfg_mac_addr             (cfg_mac_addr),
      .cfg_ip_addr              (cfg_ip_addr),
      .cfg_ip6_addr             (cfg_ip6_addr),
      .cfg_ip6_scope            (cfg_ip6_scope),
      .cfg_clock_identity       (cfg_clock_identity),
      .cfg_log_sync_interval    (cfg_log_sync_interval),
      .cfg_log_announce_interval(cfg_log_announce_interval),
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
      .req_valid                (master_req_valid || dreq_valid),
      .req_ready                (req_ready),
      .req_type                 (master_req_valid ? master_req_type : SQ_MSG_DELAY_REQ),
      .req_seq                  (master_req_valid ? master_req_seq : dreq_seq),
      .req_tag_valid            (master_req_valid ? master_req_tag_valid : 1'b1),
      .req_tag                  (master_req_valid ? master_req_tag : dreq_tag),
      .req_ts_sec               (master_req_ts_sec),
      .req_ts_ns                (master_req_ts_ns),
      .req_correction           (master_req_valid ? master_req_correction : {SQ_TI_W{1'b0}}),
      .req_requesting           (master_req_requesting),
      .m_tx_valid               (m_tx_valid),
      .m_tx_ready               (m_tx_ready),
      .m_tx_data                (m_tx_data),
      .m_tx_first               (m_tx_first),
      .m_tx_last                (m_tx_last),
      .m_tx_keep                (m_tx_keep),
      .m_tx_tag_valid           (m_tx_tag_valid),
      .m_tx_tag                 (m_tx_tag)
  );

  // counters
  sq_counter rx_ptp_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(msg_valid),
      .count    (cnt_rx_ptp)
  );

  sq_counter tx_ptp_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(m_tx_valid && m_tx_ready && m_tx_last),
      .count    (cnt_tx_ptp)
  );

  sq_counter followup_lost_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(evt_followup_lost),
      .count    (cnt_followup_lost)
  );

  sq_counter seq_gap_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(evt_seq_gap),
      .count    (cnt_seq_gap)
  );

  sq_counter dresp_drop_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(dresp_drop),
      .count    (cnt_dresp_drop)
  );

  sq_counter tx_abort_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(tx_cpl_valid && tx_cpl_abort),
      .count    (cnt_tx_abort)
  );

  sq_counter rx_ip6_err_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(ip6_error),
      .count    (cnt_rx_ip6_err)
  );

  assign ann_record = ann_record_reg;
  assign ann_valid  = ann_valid_reg;

endmodule
