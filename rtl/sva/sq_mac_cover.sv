// Cover points of the MAC: timestamps across a second rollover, TX arbitration
module sq_mac_cover (
    input wire        clk_ref,
    input wire        rst_ref,
    input wire        tx_cpl_valid,
    input wire [93:0] tx_cpl_ts,
    input wire        m_rx_ts_valid,
    input wire [93:0] m_rx_ts,
    input wire        s_ptp_valid,
    input wire        s_ptp_ready,
    input wire        s_ptp_first,
    input wire        s_esmc_valid,
    input wire        s_esmc_ready,
    input wire        s_esmc_first,
    input wire        s_fwd_valid,
    input wire        fwd_select,
    input wire        s_host_valid,
    input wire        link_up
);

  // A timestamp in the first 16 ns of a second was taken in the cycle that
  // held the rollover, or its lane and slide terms carried it across.
  localparam [29:0] FIRST_CYCLE_NS = 30'd16;

  covergroup cg_mac_rollover @(posedge clk_ref iff (!rst_ref));
    tx_capture: coverpoint tx_cpl_valid && tx_cpl_ts[45:16] < FIRST_CYCLE_NS {
      bins rollover = {1'b1};
    }
    rx_capture: coverpoint m_rx_ts_valid && m_rx_ts[45:16] < FIRST_CYCLE_NS {
      bins rollover = {1'b1};
    }
  endgroup

  cg_mac_rollover mac_rollover = new();

  // first words taken while a lower input waits
  wire ptp_start = s_ptp_valid && s_ptp_ready && s_ptp_first;
  wire esmc_start = s_esmc_valid && s_esmc_ready && s_esmc_first;

  covergroup cg_mac_tx_arbitration @(posedge clk_ref iff (!rst_ref));
    ptp_over_esmc: coverpoint ptp_start && s_esmc_valid {bins met = {1'b1};}
    ptp_over_host: coverpoint ptp_start && s_host_valid {bins met = {1'b1};}
    esmc_over_host: coverpoint esmc_start && s_host_valid {bins met = {1'b1};}
    ptp_over_fwd: coverpoint ptp_start && s_fwd_valid {bins met = {1'b1};}
    esmc_over_fwd: coverpoint esmc_start && s_fwd_valid {bins met = {1'b1};}
    fwd_over_host: coverpoint fwd_select && s_host_valid {bins met = {1'b1};}
    esmc_discarded: coverpoint esmc_start && !link_up {bins met = {1'b1};}
  endgroup

  cg_mac_tx_arbitration mac_tx_arbitration = new();

endmodule

bind sq_mac sq_mac_cover cover_inst (
    .clk_ref      (clk_ref),
    .rst_ref      (rst_ref),
    .tx_cpl_valid (tx_cpl_valid),
    .tx_cpl_ts    (tx_cpl_ts),
    .m_rx_ts_valid(m_rx_ts_valid),
    .m_rx_ts      (m_rx_ts),
    .s_ptp_valid  (s_ptp_valid),
    .s_ptp_ready  (s_ptp_ready),
    .s_ptp_first  (s_ptp_first),
    .s_esmc_valid (s_esmc_valid),
    .s_esmc_ready (s_esmc_ready),
    .s_esmc_first (s_esmc_first),
    .s_fwd_valid  (s_fwd_valid),
    .fwd_select   (fwd_select),
    .s_host_valid (s_host_valid),
    .link_up      (link_up)
);
