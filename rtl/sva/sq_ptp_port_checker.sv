// Assertions for one port: the host decision of a frame that ESMC consumes
module sq_ptp_port_checker (
    input wire clk,
    input wire rst,
    input wire engine_host_fwd_valid,
    input wire esmc_rx_accept,
    input wire host_fwd
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // an accepted PDU meets the frame engine's decision for the same frame
  a_pdu_in_decision :
  assert property (esmc_rx_accept |-> engine_host_fwd_valid);
  a_pdu_consumed :
  assert property (esmc_rx_accept |-> !host_fwd);

endmodule

bind sq_ptp_port sq_ptp_port_checker checker_inst (
    .clk                  (clk_ref),
    .rst                  (rst_ref),
    .engine_host_fwd_valid(host_fwd_valid),
    .esmc_rx_accept       (esmc_rx_accept),
    .host_fwd             (host_fwd)
);
