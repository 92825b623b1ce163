// Cover points of the MAC: timestamps captured across a second rollover
module sq_mac_cover (
    input wire        clk_ref,
    input wire        rst_ref,
    input wire        tx_cpl_valid,
    input wire [93:0] tx_cpl_ts,
    input wire        m_rx_ts_valid,
    input wire [93:0] m_rx_ts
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

endmodule

bind sq_mac sq_mac_cover cover_inst (
    .clk_ref      (clk_ref),
    .rst_ref      (rst_ref),
    .tx_cpl_valid (tx_cpl_valid),
    .tx_cpl_ts    (tx_cpl_ts),
    .m_rx_ts_valid(m_rx_ts_valid),
    .m_rx_ts      (m_rx_ts)
);
