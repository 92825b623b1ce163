// Assertions for the ESMC unit: rate limit, accept timing, TX bus and counters
module sq_esmc_checker (
    input wire        clk,
    input wire        rst,
    input wire        pps_tick,
    input wire        cfg_rx_enable,
    input wire        s_rx_valid,
    input wire        s_rx_last,
    input wire [ 3:0] s_rx_status,
    input wire        rx_accept,
    input wire        req_valid,
    input wire        req_ready,
    input wire        ql_change,
    input wire        evt_timeout,
    input wire        evt_ql_fall,
    input wire        evt_ineligible,
    input wire        m_tx_valid,
    input wire        m_tx_ready,
    input wire [15:0] m_tx_data,
    input wire        m_tx_first,
    input wire        m_tx_last,
    input wire [ 1:0] m_tx_keep,
    input wire        cnt_clear,
    input wire [31:0] cnt_tx_info,
    input wire [31:0] cnt_tx_event,
    input wire [31:0] cnt_rx,
    input wire [31:0] cnt_format_err,
    input wire [31:0] cnt_timeout
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam [4:0] PDU_WORDS = 5'd30;
  localparam [4:0] PERIOD_LIMIT = 5'd10;
  localparam [4:0] WORD_VERSION = 5'd10;
  localparam [4:0] WORD_QL = 5'd13;
  localparam [3:0] QL_DNU = 4'hF;

  wire transfer = m_tx_valid && m_tx_ready;
  wire pdu_start = transfer && m_tx_first;

  // words of the frame on the bus, and PDUs started since the last tick,
  // the tick cycle opening the new period
  reg in_frame_reg;
  reg [4:0] words_reg;
  reg [4:0] period_reg;
  reg tenth_reg;
  reg [1:0] after_tick_reg;
  wire [4:0] period_next = (pps_tick ? 5'd0 : period_reg) + {4'd0, pdu_start};

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      words_reg    <= 5'd0;
      period_reg   <= 5'd0;
      tenth_reg    <= 1'b0;
    end else begin
      period_reg <= period_next;
      if (transfer) begin
        in_frame_reg <= !m_tx_last;
        words_reg    <= m_tx_last ? 5'd0 : words_reg + 5'd1;
      end
      if (pdu_start) begin
        tenth_reg <= period_next == PERIOD_LIMIT;
      end
    end
  end

  // rate limit
  a_ten_per_period :
  assert property (period_next <= PERIOD_LIMIT);
  a_tenth_is_event :
  assert property (transfer && tenth_reg && words_reg == WORD_VERSION |-> m_tx_data[3]);
  a_tenth_is_dnu :
  assert property (transfer && tenth_reg && words_reg == WORD_QL |-> m_tx_data[11:8] == QL_DNU);

  // accept two cycles after a clean last word, never twice in a row
  a_accept_after_last :
  assert property (rx_accept |-> $past(s_rx_valid && s_rx_last, 2));
  a_accept_clean :
  assert property (rx_accept |-> $past(s_rx_status, 2) == 4'd0);
  a_accept_enabled :
  assert property (rx_accept |-> $past(cfg_rx_enable));
  a_accept_single :
  assert property (rx_accept |=> !rx_accept);

  // the two cycles after a tick
  always @(posedge clk) begin
    if (rst) begin
      after_tick_reg <= 2'b00;
    end else begin
      after_tick_reg <= {after_tick_reg[0], pps_tick};
    end
  end

  // no request taken in a tick cycle or the two after it, so a commit at
  // that tick never meets the QL of the commit before
  a_no_request_near_tick :
  assert property (req_valid && req_ready |-> !pps_tick && after_tick_reg == 2'b00);

  // every fault is also a change of the received state or the eligibility
  a_fault_is_change :
  assert property (evt_timeout || evt_ql_fall || evt_ineligible |-> ql_change);

  // TX handshake
  a_hold_valid :
  assert property (m_tx_valid && !m_tx_ready |=> m_tx_valid);
  a_hold_word :
  assert property (m_tx_valid && !m_tx_ready |=> $stable(
      {m_tx_data, m_tx_first, m_tx_last, m_tx_keep}
  ));
  a_no_gap_in_frame :
  assert property (m_tx_valid && !(m_tx_ready && m_tx_last) |=> m_tx_valid);
  a_keep_full :
  assert property (m_tx_valid |-> m_tx_keep == 2'b11);
  a_idle_after_reset :
  assert property (@(posedge clk) $past(rst) |-> !m_tx_valid);

  // framing, every PDU is 30 words
  a_first_outside :
  assert property (m_tx_valid && m_tx_first |-> !in_frame_reg);
  a_word_inside :
  assert property (m_tx_valid && !m_tx_first |-> in_frame_reg);
  a_last_word :
  assert property (m_tx_valid && m_tx_last |-> words_reg == PDU_WORDS - 5'd1);
  a_not_last_word :
  assert property (m_tx_valid && !m_tx_last |-> words_reg < PDU_WORDS - 5'd1);

  // counters move up by at most one, and only a clear takes them down
  wire [159:0] counters = {cnt_tx_info, cnt_tx_event, cnt_rx, cnt_format_err, cnt_timeout};

  genvar index;
  generate
    for (index = 0; index < 5; index = index + 1) begin : g_counter
      a_counter_rises :
      assert property (!cnt_clear |=> counters[index*32+:32] >= $past(counters[index*32+:32]));
      a_counter_step :
      assert property (!cnt_clear |=> counters[index*32+:32] - $past(
          counters[index*32+:32]
      ) <= 32'd1);
      a_counter_clear :
      assert property (cnt_clear |=> counters[index*32+:32] <= 32'd1);
    end
  endgenerate

endmodule

bind sq_esmc sq_esmc_checker checker_inst (
    .clk           (clk),
    .rst           (rst),
    .pps_tick      (pps_tick),
    .cfg_rx_enable (cfg_rx_enable),
    .s_rx_valid    (s_rx_valid),
    .s_rx_last     (s_rx_last),
    .s_rx_status   (s_rx_status),
    .rx_accept     (rx_accept),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .ql_change     (ql_change),
    .evt_timeout   (evt_timeout),
    .evt_ql_fall   (evt_ql_fall),
    .evt_ineligible(evt_ineligible),
    .m_tx_valid    (m_tx_valid),
    .m_tx_ready    (m_tx_ready),
    .m_tx_data     (m_tx_data),
    .m_tx_first    (m_tx_first),
    .m_tx_last     (m_tx_last),
    .m_tx_keep     (m_tx_keep),
    .cnt_clear     (cnt_clear),
    .cnt_tx_info   (cnt_tx_info),
    .cnt_tx_event  (cnt_tx_event),
    .cnt_rx        (cnt_rx),
    .cnt_format_err(cnt_format_err),
    .cnt_timeout   (cnt_timeout)
);
