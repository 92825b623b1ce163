// ESMC unit of one port: the PDU parser on the RX frame bus, the received QL
// state with eligibility and fault events, the transmit scheduler with its
// rate limit, the PDU builder towards MAC TX, and the five counters.

`include "sq_widths.vh"

module sq_esmc #(
    parameter integer PPS_PERIOD_NS = 0
) (
    input wire clk,
    input wire rst,

    // configuration in force
    input wire                      cfg_tx_enable,
    input wire                      cfg_rx_enable,
    input wire                      cfg_qualify,
    input wire                      cfg_ext_enable,
    input wire [              47:0] cfg_mac_addr,
    input wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input wire [               7:0] cfg_interval,
    input wire [               7:0] cfg_timeout,
    input wire [              15:0] cfg_wait_to_restore,
    input wire [      `SQ_QL_W-1:0] cfg_min_ql,

    input wire pps_tick,
    input wire link_up,
    input wire rx_sync,
    input wire is_recovery,
    input wire [`SQ_QL_W-1:0] block_ql,

    // extended TLV of the recovery port
    input wire                      fwd_valid,
    input wire [    `SQ_ESSM_W-1:0] fwd_essm,
    input wire [`SQ_CLOCK_ID_W-1:0] fwd_identity,
    input wire [               7:0] fwd_flags,
    input wire [               7:0] fwd_eeec,
    input wire [               7:0] fwd_eec,

    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    input wire [                1:0] s_rx_keep,
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,

    output wire rx_accept,

    output wire        m_tx_valid,
    input  wire        m_tx_ready,
    output wire [15:0] m_tx_data,
    output wire        m_tx_first,
    output wire        m_tx_last,
    output wire [ 1:0] m_tx_keep,

    output wire [      `SQ_QL_W-1:0] sts_rx_ql,
    output wire                      sts_rx_valid,
    output wire                      sts_eligible,
    output wire [      `SQ_QL_W-1:0] sts_tx_ql,
    output wire                      sts_rx_ext_valid,
    output wire [    `SQ_ESSM_W-1:0] sts_rx_essm,
    output wire [`SQ_CLOCK_ID_W-1:0] sts_rx_identity,
    output wire [               7:0] sts_rx_flags,
    output wire [               7:0] sts_rx_eeec,
    output wire [               7:0] sts_rx_eec,

    output wire        ql_change,
    output wire        evt_timeout,
    output wire        evt_ql_fall,
    output wire        evt_ineligible,
    output wire [31:0] evt_data,

    input  wire        cnt_clear,
    output wire [31:0] cnt_tx_info,
    output wire [31:0] cnt_tx_event,
    output wire [31:0] cnt_rx,
    output wire [31:0] cnt_format_err,
    output wire [31:0] cnt_timeout
);

  `include "sq_defs.vh"

  wire                     format_error;
  wire [      SQ_QL_W-1:0] pdu_ql;
  wire                     pdu_ext_valid;
  wire [    SQ_ESSM_W-1:0] pdu_essm;
  wire [SQ_CLOCK_ID_W-1:0] pdu_identity;
  wire [              7:0] pdu_flags;
  wire [              7:0] pdu_eeec;
  wire [              7:0] pdu_eec;

  wire                     req_valid;
  wire                     req_ready;
  wire                     req_event;
  wire [      SQ_QL_W-1:0] req_ql;
  wire                     pdu_event;
  wire [      SQ_QL_W-1:0] pdu_tx_ql;

  // The timers count PPS periods of elapsed time. A forward jump of the time
  // of day (a coarse set, for example) fires pps_tick at once, so with the
  // period given a tick less than half a period after the last counted one
  // is not counted. The builder still holds at every tick, as commits land on
  // all of them.
  wire                     period_tick;

  generate
    if (PPS_PERIOD_NS == 0) begin : g_every_tick
      assign period_tick = pps_tick;
    end else begin : g_spaced_tick
      localparam integer SPACING_W = 26;
      localparam integer HALF_PERIOD_CYCLES = PPS_PERIOD_NS / 32;
      localparam [SPACING_W-1:0] HALF_PERIOD = HALF_PERIOD_CYCLES[SPACING_W-1:0];

      reg [SPACING_W-1:0] since_tick_reg;

      assign period_tick = pps_tick && since_tick_reg >= HALF_PERIOD;

      always @(posedge clk) begin
        if (rst) begin
          since_tick_reg <= HALF_PERIOD;
        end else if (period_tick) begin
          since_tick_reg <= {{(SPACING_W - 1) {1'b0}}, 1'b1};
        end else if (since_tick_reg < HALF_PERIOD) begin
          since_tick_reg <= since_tick_reg + 1'b1;
        end
      end
    end
  endgenerate

  // The forwarded TLV takes one register, like the transmit QL in the
  // scheduler, so a snapshot pairs the QL and the TLV of the same cycle.
  reg                     fwd_valid_reg;
  reg [    SQ_ESSM_W-1:0] fwd_essm_reg;
  reg [SQ_CLOCK_ID_W-1:0] fwd_identity_reg;
  reg [              7:0] fwd_flags_reg;
  reg [              7:0] fwd_eeec_reg;
  reg [              7:0] fwd_eec_reg;

  always @(posedge clk) begin
    if (rst) begin
      fwd_valid_reg <= 1'b0;
    end else begin
      fwd_valid_reg <= fwd_valid;
    end
  end

  always @(posedge clk) begin
    fwd_essm_reg     <= fwd_essm;
    fwd_identity_reg <= fwd_identity;
    fwd_flags_reg    <= fwd_flags;
    fwd_eeec_reg     <= fwd_eeec;
    fwd_eec_reg      <= fwd_eec;
  end

  // a PDU is counted and charged when the MAC takes its first word
  wire pdu_start = m_tx_valid && m_tx_ready && m_tx_first;

  sq_esmc_rx parser (
      .clk          (clk),
      .rst          (rst),
      .cfg_rx_enable(cfg_rx_enable),
      .s_rx_valid   (s_rx_valid),
      .s_rx_first   (s_rx_first),
      .s_rx_last    (s_rx_last),
      .s_rx_data    (s_rx_data),
      .s_rx_keep    (s_rx_keep),
      .s_rx_status  (s_rx_status),
      .rx_accept    (rx_accept),
      .format_error (format_error),
      .pdu_ql       (pdu_ql),
      .pdu_ext_valid(pdu_ext_valid),
      .pdu_essm     (pdu_essm),
      .pdu_identity (pdu_identity),
      .pdu_flags    (pdu_flags),
      .pdu_eeec     (pdu_eeec),
      .pdu_eec      (pdu_eec)
  );

  sq_esmc_state state (
      .clk                (clk),
      .rst                (rst),
      .cfg_rx_enable      (cfg_rx_enable),
      .cfg_qualify        (cfg_qualify),
      .cfg_timeout        (cfg_timeout),
      .cfg_wait_to_restore(cfg_wait_to_restore),
      .cfg_min_ql         (cfg_min_ql),
      .pps_tick           (period_tick),
      .link_up            (link_up),
      .rx_sync            (rx_sync),
      .is_recovery        (is_recovery),
      .pdu_valid          (rx_accept),
      .pdu_ql             (pdu_ql),
      .pdu_ext_valid      (pdu_ext_valid),
      .pdu_essm           (pdu_essm),
      .pdu_identity       (pdu_identity),
      .pdu_flags          (pdu_flags),
      .pdu_eeec           (pdu_eeec),
      .pdu_eec            (pdu_eec),
      .sts_rx_ql          (sts_rx_ql),
      .sts_rx_valid       (sts_rx_valid),
      .sts_eligible       (sts_eligible),
      .sts_rx_ext_valid   (sts_rx_ext_valid),
      .sts_rx_essm        (sts_rx_essm),
      .sts_rx_identity    (sts_rx_identity),
      .sts_rx_flags       (sts_rx_flags),
      .sts_rx_eeec        (sts_rx_eeec),
      .sts_rx_eec         (sts_rx_eec),
      .ql_change          (ql_change),
      .evt_timeout        (evt_timeout),
      .evt_ql_fall        (evt_ql_fall),
      .evt_ineligible     (evt_ineligible),
      .evt_data           (evt_data)
  );

  sq_esmc_tx scheduler (
      .clk          (clk),
      .rst          (rst),
      .cfg_tx_enable(cfg_tx_enable),
      .cfg_interval (cfg_interval),
      .pps_tick     (period_tick),
      .link_up      (link_up),
      .is_recovery  (is_recovery),
      .block_ql     (block_ql),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_event    (req_event),
      .req_ql       (req_ql),
      .pdu_start    (pdu_start),
      .pdu_ql       (pdu_tx_ql),
      .sts_tx_ql    (sts_tx_ql)
  );

  sq_esmc_build builder (
      .clk               (clk),
      .rst               (rst),
      .pps_tick          (pps_tick),
      .cfg_ext_enable    (cfg_ext_enable),
      .cfg_mac_addr      (cfg_mac_addr),
      .cfg_clock_identity(cfg_clock_identity),
      .fwd_valid         (fwd_valid_reg),
      .fwd_essm          (fwd_essm_reg),
      .fwd_identity      (fwd_identity_reg),
      .fwd_flags         (fwd_flags_reg),
      .fwd_eeec          (fwd_eeec_reg),
      .fwd_eec           (fwd_eec_reg),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_event         (req_event),
      .req_ql            (req_ql),
      .m_tx_valid        (m_tx_valid),
      .m_tx_ready        (m_tx_ready),
      .m_tx_data         (m_tx_data),
      .m_tx_first        (m_tx_first),
      .m_tx_last         (m_tx_last),
      .m_tx_keep         (m_tx_keep),
      .pdu_event         (pdu_event),
      .pdu_ql            (pdu_tx_ql)
  );

  // counters
  sq_counter tx_info_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(pdu_start && !pdu_event),
      .count    (cnt_tx_info)
  );

  sq_counter tx_event_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(pdu_start && pdu_event),
      .count    (cnt_tx_event)
  );

  sq_counter rx_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(rx_accept),
      .count    (cnt_rx)
  );

  sq_counter format_error_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(format_error),
      .count    (cnt_format_err)
  );

  sq_counter timeout_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(evt_timeout),
      .count    (cnt_timeout)
  );

endmodule
