// One MAC port: TX on clk_ref, RX on clk_rx, and the crossing between them
`include "sq_widths.vh"

module sq_mac #(
    parameter integer DMTD_LOG2N = 14
) (
    input wire clk_ref,
    input wire rst_ref,
    input wire por_ref,
    input wire clk_rx,
    input wire rst_rx,
    input wire por_rx,

    input  wire                 s_ptp_valid,
    output wire                 s_ptp_ready,
    input  wire [         15:0] s_ptp_data,
    input  wire                 s_ptp_first,
    input  wire                 s_ptp_last,
    input  wire [          1:0] s_ptp_keep,
    input  wire                 s_ptp_tag_valid,
    input  wire [`SQ_TAG_W-1:0] s_ptp_tag,

    input  wire        s_esmc_valid,
    output wire        s_esmc_ready,
    input  wire [15:0] s_esmc_data,
    input  wire        s_esmc_first,
    input  wire        s_esmc_last,
    input  wire [ 1:0] s_esmc_keep,

    input  wire        s_fwd_valid,
    output wire        s_fwd_ready,
    input  wire [15:0] s_fwd_data,
    input  wire        s_fwd_first,
    input  wire        s_fwd_last,
    input  wire [ 1:0] s_fwd_keep,

    input  wire        s_host_valid,
    output wire        s_host_ready,
    input  wire [15:0] s_host_data,
    input  wire        s_host_first,
    input  wire        s_host_last,
    input  wire [ 1:0] s_host_keep,

    input wire                   link_up,
    input wire [   `SQ_TS_W-1:0] tod,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,

    output wire [ 1:0] tx_en,
    output wire [ 1:0] tx_er,
    output wire [15:0] txd,

    output wire                   tx_cpl_valid,
    output wire [  `SQ_TAG_W-1:0] tx_cpl_tag,
    output wire                   tx_cpl_abort,
    output wire [   `SQ_TS_W-1:0] tx_cpl_ts,
    output wire [`SQ_EPOCH_W-1:0] tx_cpl_epoch,

    output wire                fwd_select,
    output wire [`SQ_TS_W-1:0] fwd_egress_ts,

    input wire [            1:0] rx_dv,
    input wire [            1:0] rx_er,
    input wire [           15:0] rxd,
    input wire [`SQ_SLIDE_W-1:0] rx_bitslide,
    input wire                   rx_sync,

    input wire [DMTD_LOG2N-1:0] dmtd_phase,
    input wire                  dmtd_phase_valid,
    input wire [          15:0] cfg_max_frame_len,

    output wire                       m_rx_valid,
    output wire                       m_rx_first,
    output wire                       m_rx_last,
    output wire [               15:0] m_rx_data,
    output wire [                1:0] m_rx_keep,
    output wire [`SQ_RX_STATUS_W-1:0] m_rx_status,
    output wire [       `SQ_TS_W-1:0] m_rx_ts,
    output wire [    `SQ_EPOCH_W-1:0] m_rx_ts_epoch,
    output wire                       m_rx_ts_valid,

    input  wire        cnt_clear,
    output wire [31:0] cnt_tx_frames,
    output wire [31:0] cnt_tx_host_drop_link,
    output wire [31:0] cnt_rx_frames,
    output wire [31:0] cnt_rx_crc_err,
    output wire [31:0] cnt_rx_code_err,
    output wire [31:0] cnt_rx_runt,
    output wire [31:0] cnt_rx_long,
    output wire [31:0] cnt_ts_mismatch,
    output wire        evt_crc_error,
    output wire        evt_ts_mismatch
);

  `include "sq_defs.vh"

  // RX FIFO entry {first, last, status, keep, data, sfd_num, sfd_lane, slide}
  localparam integer ENTRY_W = 2 + SQ_RX_STATUS_W + 2 + 16 + SQ_SFD_NUM_W + 1 + SQ_SLIDE_W;
  localparam integer FIFO_ADDR_W = 4;

  wire               fifo_wr_valid;
  wire               fifo_wr_ready;
  wire [ENTRY_W-1:0] fifo_wr_data;
  wire               fifo_wr_active;
  wire               fifo_rd_valid;
  wire               fifo_rd_ready;
  wire [ENTRY_W-1:0] fifo_rd_data;
  wire               fifo_rd_active;
  wire               sfd_toggle;

  sq_mac_tx tx (
      .clk                  (clk_ref),
      .rst                  (rst_ref),
      .s_ptp_valid          (s_ptp_valid),
      .s_ptp_ready          (s_ptp_ready),
      .s_ptp_data           (s_ptp_data),
      .s_ptp_first          (s_ptp_first),
      .s_ptp_last           (s_ptp_last),
      .s_ptp_keep           (s_ptp_keep),
      .s_ptp_tag_valid      (s_ptp_tag_valid),
      .s_ptp_tag            (s_ptp_tag),
      .s_esmc_valid         (s_esmc_valid),
      .s_esmc_ready         (s_esmc_ready),
      .s_esmc_data          (s_esmc_data),
      .s_esmc_first         (s_esmc_first),
      .s_esmc_last          (s_esmc_last),
      .s_esmc_keep          (s_esmc_keep),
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
      .link_up              (link_up),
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
      .cnt_clear            (cnt_clear),
      .cnt_tx_frames        (cnt_tx_frames),
      .cnt_tx_host_drop_link(cnt_tx_host_drop_link)
  );

  sq_mac_rx rx (
      .clk           (clk_rx),
      .rst           (rst_rx),
      .rx_dv         (rx_dv),
      .rx_er         (rx_er),
      .rxd           (rxd),
      .rx_bitslide   (rx_bitslide),
      .rx_sync       (rx_sync),
      .fifo_wr_valid (fifo_wr_valid),
      .fifo_wr_ready (fifo_wr_ready),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_active(fifo_wr_active),
      .sfd_toggle    (sfd_toggle)
  );

  sq_async_fifo #(
      .WIDTH (ENTRY_W),
      .ADDR_W(FIFO_ADDR_W)
  ) rx_fifo (
      .wr_clk   (clk_rx),
      .wr_rst   (rst_rx),
      .wr_por   (por_rx),
      .wr_valid (fifo_wr_valid),
      .wr_ready (fifo_wr_ready),
      .wr_data  (fifo_wr_data),
      .wr_active(fifo_wr_active),
      .rd_clk   (clk_ref),
      .rd_rst   (rst_ref),
      .rd_por   (por_ref),
      .rd_valid (fifo_rd_valid),
      .rd_ready (fifo_rd_ready),
      .rd_data  (fifo_rd_data),
      .rd_active(fifo_rd_active)
  );

  sq_mac_rx_ts #(
      .DMTD_LOG2N(DMTD_LOG2N)
  ) rx_ts (
      .clk              (clk_ref),
      .rst              (rst_ref),
      .sfd_toggle       (sfd_toggle),
      .fifo_rd_valid    (fifo_rd_valid),
      .fifo_rd_ready    (fifo_rd_ready),
      .fifo_rd_data     (fifo_rd_data),
      .fifo_rd_active   (fifo_rd_active),
      .tod              (tod),
      .tod_epoch        (tod_epoch),
      .dmtd_phase       (dmtd_phase),
      .dmtd_phase_valid (dmtd_phase_valid),
      .cfg_max_frame_len(cfg_max_frame_len),
      .m_rx_valid       (m_rx_valid),
      .m_rx_first       (m_rx_first),
      .m_rx_last        (m_rx_last),
      .m_rx_data        (m_rx_data),
      .m_rx_keep        (m_rx_keep),
      .m_rx_status      (m_rx_status),
      .m_rx_ts          (m_rx_ts),
      .m_rx_ts_epoch    (m_rx_ts_epoch),
      .m_rx_ts_valid    (m_rx_ts_valid),
      .cnt_clear        (cnt_clear),
      .cnt_rx_frames    (cnt_rx_frames),
      .cnt_rx_crc_err   (cnt_rx_crc_err),
      .cnt_rx_code_err  (cnt_rx_code_err),
      .cnt_rx_runt      (cnt_rx_runt),
      .cnt_rx_long      (cnt_rx_long),
      .cnt_ts_mismatch  (cnt_ts_mismatch),
      .evt_crc_error    (evt_crc_error),
      .evt_ts_mismatch  (evt_ts_mismatch)
  );

endmodule
