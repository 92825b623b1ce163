// Assertions for the PTP frame parser
module sq_ptp_rx_checker (
    input wire       clk,
    input wire       rst,
    input wire       s_rx_valid,
    input wire       s_rx_last,
    input wire [1:0] s_rx_keep,
    input wire       accept,
    input wire       end_reg,
    input wire [3:0] status_reg,
    input wire       host_fwd_valid,
    input wire       host_fwd,
    input wire       msg_valid,

    // IPv6 rules
    input wire [ 1:0] transport_reg,
    input wire        udp_holds_message_reg,
    input wire        udp_in_payload_reg,
    input wire [15:0] payload_left_reg,
    input wire        checksum_zero_reg,
    input wire        sum_ok,
    input wire        ip6_error
);

  localparam [1:0] TRANSPORT_IPV6 = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // bus from the MAC
  a_keep_full :
  assert property (s_rx_valid && !s_rx_last |-> s_rx_keep == 2'b11);
  a_keep_nonzero :
  assert property (s_rx_valid |-> s_rx_keep[0]);

  // one decision per frame, two cycles after last
  a_decision_follows_last :
  assert property (accept && s_rx_last |-> ##2 host_fwd_valid);
  a_decision_has_frame :
  assert property (host_fwd_valid |-> $past(accept && s_rx_last, 2));

  // records only for consumed frames with clean status
  a_record_consumed :
  assert property (msg_valid |-> host_fwd_valid && !host_fwd);
  a_record_clean :
  assert property (msg_valid |-> $past(end_reg && status_reg == 4'd0));

  // An IPv6 record comes only from a datagram that holds the message, sits in
  // the frame and has a good checksum.
  a_ip6_record_checked :
  assert property (msg_valid && $past(
      transport_reg == TRANSPORT_IPV6
  ) |-> $past(
      udp_holds_message_reg && udp_in_payload_reg && payload_left_reg == 16'd0 &&
      sum_ok && !checksum_zero_reg
  ));

  // error pulse rides on the decision of a clean IPv6 frame
  a_ip6_error_decision :
  assert property (ip6_error |-> host_fwd_valid && host_fwd);
  a_ip6_error_no_record :
  assert property (ip6_error |-> !msg_valid);
  a_ip6_error_frame :
  assert property (ip6_error |-> $past(
      end_reg && status_reg == 4'd0 && transport_reg == TRANSPORT_IPV6
  ));

  // a counted frame has at least 31 words, so two pulses never touch
  a_ip6_error_single :
  assert property (ip6_error |=> !ip6_error);

endmodule

bind sq_ptp_rx sq_ptp_rx_checker checker_inst (
    .clk                  (clk),
    .rst                  (rst),
    .s_rx_valid           (s_rx_valid),
    .s_rx_last            (s_rx_last),
    .s_rx_keep            (s_rx_keep),
    .accept               (accept),
    .end_reg              (end_reg),
    .status_reg           (status_reg),
    .host_fwd_valid       (host_fwd_valid),
    .host_fwd             (host_fwd),
    .msg_valid            (msg_valid),
    .transport_reg        (transport_reg),
    .udp_holds_message_reg(udp_holds_message_reg),
    .udp_in_payload_reg   (udp_in_payload_reg),
    .payload_left_reg     (payload_left_reg),
    .checksum_zero_reg    (checksum_zero_reg),
    .sum_ok               (sum_ok),
    .ip6_error            (ip6_error)
);
