// Assertions for one port's frame engine: tags, records and the queue
module sq_ptp_engine_checker (
    input wire       clk,
    input wire       rst,
    input wire       m_tx_valid,
    input wire       m_tx_ready,
    input wire       m_tx_first,
    input wire       m_tx_tag_valid,
    input wire [2:0] m_tx_tag,
    input wire       tx_cpl_valid,
    input wire [2:0] tx_cpl_tag,
    input wire       xr_valid,
    input wire       evt_dresp_queue_full,
    input wire [2:0] sts_dresp_level,
    input wire       ip6_error,
    input wire       host_fwd_valid,
    input wire       host_fwd
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire issue = m_tx_valid && m_tx_ready && m_tx_first && m_tx_tag_valid;

  // tags handed to the MAC and not yet completed
  reg [7:0] outstanding_reg;
  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= 8'd0;
    end else begin
      if (tx_cpl_valid) begin
        outstanding_reg[tx_cpl_tag] <= 1'b0;
      end
      if (issue) begin
        outstanding_reg[m_tx_tag] <= 1'b1;
      end
    end
  end

  a_tag_unique :
  assert property (issue |-> !outstanding_reg[m_tx_tag]);
  a_record_pulse :
  assert property (xr_valid |=> !xr_valid);
  a_queue_level :
  assert property (sts_dresp_level <= 3'd4);
  a_drop_when_full :
  assert property (evt_dresp_queue_full |-> sts_dresp_level == 3'd4);

  // a counted IPv6 error is a frame the host receives
  a_ip6_error_to_host :
  assert property (ip6_error |-> host_fwd_valid && host_fwd);

endmodule

bind sq_ptp_engine sq_ptp_engine_checker checker_inst (
    .clk                 (clk),
    .rst                 (rst),
    .m_tx_valid          (m_tx_valid),
    .m_tx_ready          (m_tx_ready),
    .m_tx_first          (m_tx_first),
    .m_tx_tag_valid      (m_tx_tag_valid),
    .m_tx_tag            (m_tx_tag),
    .tx_cpl_valid        (tx_cpl_valid),
    .tx_cpl_tag          (tx_cpl_tag),
    .xr_valid            (xr_valid),
    .evt_dresp_queue_full(evt_dresp_queue_full),
    .sts_dresp_level     (sts_dresp_level),
    .ip6_error           (ip6_error),
    .host_fwd_valid      (host_fwd_valid),
    .host_fwd            (host_fwd)
);
