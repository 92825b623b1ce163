// Assertions for the PTP frame builder's TX bus
module sq_ptp_tx_checker (
    input wire        clk,
    input wire        rst,
    input wire        req_valid,
    input wire        req_ready,
    input wire        busy_reg,
    input wire        m_tx_valid,
    input wire        m_tx_ready,
    input wire [15:0] m_tx_data,
    input wire        m_tx_first,
    input wire        m_tx_last,
    input wire [ 1:0] m_tx_keep,
    input wire        m_tx_tag_valid,
    input wire [ 2:0] m_tx_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // shortest frame (Layer 2 Sync) and longest (IPv6 Announce) in words
  localparam [6:0] FRAME_WORDS_MIN = 7'd29;
  localparam [6:0] FRAME_WORDS_MAX = 7'd63;

  wire transfer = m_tx_valid && m_tx_ready;

  reg in_frame_reg;
  reg [6:0] words_reg;
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      words_reg    <= 7'd0;
    end else if (transfer) begin
      in_frame_reg <= !m_tx_last;
      words_reg    <= m_tx_last ? 7'd0 : words_reg + 7'd1;
    end
  end

  // handshake
  a_hold_valid :
  assert property (m_tx_valid && !m_tx_ready |=> m_tx_valid);
  a_hold_word :
  assert property (m_tx_valid && !m_tx_ready |=> $stable(
      {m_tx_data, m_tx_first, m_tx_last, m_tx_keep, m_tx_tag_valid, m_tx_tag}
  ));
  a_request_when_idle :
  assert property (req_valid && req_ready |-> !busy_reg);

  // MAC TX cannot take an underrun, so once the first word is offered the
  // valid stays high until the last word is taken
  a_no_gap_in_frame :
  assert property (m_tx_valid && !(m_tx_ready && m_tx_last) |=> m_tx_valid);

  // framing
  a_first_outside :
  assert property (m_tx_valid && m_tx_first |-> !in_frame_reg);
  a_word_inside :
  assert property (m_tx_valid && !m_tx_first |-> in_frame_reg);
  a_first_not_last :
  assert property (m_tx_valid && m_tx_first |-> !m_tx_last);
  a_frame_long_enough :
  assert property (m_tx_valid && m_tx_last |-> words_reg + 7'd1 >= FRAME_WORDS_MIN);
  a_frame_short_enough :
  assert property (m_tx_valid && !m_tx_last |-> words_reg + 7'd1 < FRAME_WORDS_MAX);
  a_tag_on_first :
  assert property (m_tx_tag_valid |-> m_tx_valid && m_tx_first);
  a_keep_full :
  assert property (m_tx_valid |-> m_tx_keep == 2'b11);

  // a waiting request leaves exactly one idle cycle after the last word
  a_one_idle_between :
  assert property (transfer && m_tx_last && req_valid && req_ready |=> !m_tx_valid ##1 m_tx_valid && m_tx_first);

  // nothing is offered in the cycle after a reset cycle
  a_idle_after_reset :
  assert property (@(posedge clk) $past(rst) |-> !m_tx_valid);

endmodule

bind sq_ptp_tx sq_ptp_tx_checker checker_inst (
    .clk           (clk),
    .rst           (rst),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .busy_reg      (busy_reg),
    .m_tx_valid    (m_tx_valid),
    .m_tx_ready    (m_tx_ready),
    .m_tx_data     (m_tx_data),
    .m_tx_first    (m_tx_first),
    .m_tx_last     (m_tx_last),
    .m_tx_keep     (m_tx_keep),
    .m_tx_tag_valid(m_tx_tag_valid),
    .m_tx_tag      (m_tx_tag)
);
