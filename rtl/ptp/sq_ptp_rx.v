// PTP frame parser. We follow the RX frame bus at line rate, capture the
// network headers and the PTP fields at fixed word positions, and judge the
// frame in the cycle after its last word. Over IPv6 the UDP checksum and the
// length rules are built up word by word, so the decision only combines
// registered flags. A message of our transport and domain with clean MAC
// status leaves as a record two cycles after the last word, and every frame
// gets its host decision.

`include "sq_widths.vh"

module sq_ptp_rx (
    input wire clk,
    input wire rst,

    input wire [`SQ_TRANSPORT_W-1:0] cfg_transport,
    input wire [                7:0] cfg_domain,

    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    // keep[0] is high on every word
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                1:0] s_rx_keep,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,
    input wire [       `SQ_TS_W-1:0] s_rx_ts,
    input wire [    `SQ_EPOCH_W-1:0] s_rx_ts_epoch,
    input wire                       s_rx_ts_valid,

    output wire host_fwd_valid,
    output wire host_fwd,
    output wire ip6_error,

    output wire                     msg_valid,
    output wire [              3:0] msg_type,
    output wire [             15:0] msg_seq,
    output wire [`SQ_PORT_ID_W-1:0] msg_source,
    output wire [     `SQ_TI_W-1:0] msg_correction,
    output wire [    `SQ_SEC_W-1:0] msg_ts_sec,
    output wire [             31:0] msg_ts_ns,
    output wire [`SQ_PORT_ID_W-1:0] msg_requesting,
    output wire [    `SQ_ANN_W-1:0] msg_announce,
    output wire [     `SQ_TS_W-1:0] msg_rx_ts,
    output wire [  `SQ_EPOCH_W-1:0] msg_rx_epoch,
    output wire                     msg_rx_ts_valid
);

  `include "sq_defs.vh"

  localparam integer WORD_COUNT_W = 6;
  localparam [WORD_COUNT_W-1:0] WORD_COUNT_MAX = 6'd63;

  // frame word where the PTP message starts
  localparam [WORD_COUNT_W-1:0] PTP_BASE_L2 = 6'd7;
  localparam [WORD_COUNT_W-1:0] PTP_BASE_UDP = 6'd21;
  localparam [WORD_COUNT_W-1:0] PTP_BASE_UDP6 = 6'd31;
  localparam [WORD_COUNT_W-1:0] PTP_WORDS_MAX = 6'd32;

  // IPv4 header words
  localparam [WORD_COUNT_W-1:0] WORD_ETHERTYPE = 6'd6;
  localparam [WORD_COUNT_W-1:0] WORD_IP_FIRST = 6'd7;
  localparam [WORD_COUNT_W-1:0] WORD_IP_LAST = 6'd16;
  localparam [WORD_COUNT_W-1:0] WORD_IP_FRAGMENT = 6'd10;
  localparam [WORD_COUNT_W-1:0] WORD_IP_PROTOCOL = 6'd11;
  localparam [WORD_COUNT_W-1:0] WORD_UDP_DST_PORT = 6'd18;

  // IPv6 and UDP header words
  localparam [WORD_COUNT_W-1:0] WORD_IP6_PAYLOAD_LENGTH = 6'd9;
  localparam [WORD_COUNT_W-1:0] WORD_IP6_NEXT_HEADER = 6'd10;
  localparam [WORD_COUNT_W-1:0] WORD_UDP6_SRC_PORT = 6'd27;
  localparam [WORD_COUNT_W-1:0] WORD_UDP6_DST_PORT = 6'd28;
  localparam [WORD_COUNT_W-1:0] WORD_UDP6_LENGTH = 6'd29;
  localparam [WORD_COUNT_W-1:0] WORD_UDP6_CHECKSUM = 6'd30;

  // PTP message words
  localparam [WORD_COUNT_W-1:0] PTP_TYPE = 6'd0;
  localparam [WORD_COUNT_W-1:0] PTP_LENGTH = 6'd1;
  localparam [WORD_COUNT_W-1:0] PTP_DOMAIN = 6'd2;
  localparam [WORD_COUNT_W-1:0] PTP_FLAGS = 6'd3;
  localparam [WORD_COUNT_W-1:0] PTP_CORRECTION = 6'd4;
  localparam [WORD_COUNT_W-1:0] PTP_SOURCE = 6'd10;
  localparam [WORD_COUNT_W-1:0] PTP_SEQ = 6'd15;
  localparam [WORD_COUNT_W-1:0] PTP_TS = 6'd17;
  localparam [WORD_COUNT_W-1:0] PTP_TAIL = 6'd22;

  // message length in words, header plus body
  localparam [WORD_COUNT_W-1:0] WORDS_SHORT = 6'd22;
  localparam [WORD_COUNT_W-1:0] WORDS_DELAY_RESP = 6'd27;
  localparam [WORD_COUNT_W-1:0] WORDS_ANNOUNCE = 6'd32;

  localparam [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam [7:0] IP_VERSION_IHL = 8'h45;
  localparam [3:0] IP6_VERSION = 4'd6;
  localparam [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam [15:0] UDP_PORT_EVENT = 16'd319;
  localparam [15:0] UDP_PORT_GENERAL = 16'd320;
  localparam [15:0] UDP_HEADER_BYTES = 16'd8;
  localparam [15:0] UDP_HEAD_BYTES_SEEN = 16'd6;
  localparam [3:0] PTP_VERSION = 4'd2;

  // tail holds message bytes 44 to 63, first byte in the top bits
  localparam integer TAIL_W = 160;

  // checksum accumulator, bit 16 is the end-around carry not yet added
  localparam integer SUM_W = 17;
  localparam [SUM_W-1:0] SUM_ONES = 17'h0FFFF;
  localparam [SUM_W-1:0] SUM_ONES_CARRY = 17'h1FFFE;

  reg host_fwd_reg;
  reg host_fwd_valid_reg;
  reg msg_valid_reg;
  reg ip6_error_reg;

  // word position
  reg in_frame_reg;
  reg [WORD_COUNT_W-1:0] word_count_reg;
  reg [SQ_TRANSPORT_W-1:0] transport_reg;
  reg [WORD_COUNT_W-1:0] ptp_count_reg;

  // captured fields
  reg [15:0] ethertype_reg;
  reg [7:0] ip_version_reg;
  reg [13:0] ip_fragment_reg;
  reg [7:0] ip_protocol_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [15:0] udp_port_reg;
  reg [3:0] type_reg;
  reg [3:0] version_reg;
  reg [7:0] domain_reg;
  reg [15:0] flags_reg;
  reg [SQ_TI_W-1:0] correction_reg;
  reg [SQ_PORT_ID_W-1:0] source_reg;
  reg [15:0] seq_reg;
  reg [79:0] ts_reg;
  reg [TAIL_W-1:0] tail_reg;
  reg [SQ_TS_W-1:0] rx_ts_reg;
  reg [SQ_EPOCH_W-1:0] rx_epoch_reg;
  reg rx_ts_valid_reg;

  // IPv6 lengths, followed as the words stream
  reg [15:0] payload_length_reg;
  reg [15:0] payload_left_reg;
  reg [15:0] udp_left_reg;
  reg [16:0] udp_room_reg;
  reg udp_header_reg;
  reg udp_in_payload_reg;
  reg udp_holds_message_reg;
  reg checksum_zero_reg;
  reg message_short_reg;

  // end of frame
  reg end_reg;
  reg [SQ_RX_STATUS_W-1:0] status_reg;
  reg [SQ_TS_W-1:0] hold_ts_reg;
  reg [SQ_EPOCH_W-1:0] hold_epoch_reg;
  reg hold_ts_valid_reg;

  wire accept = s_rx_valid && (s_rx_first || in_frame_reg);
  wire [WORD_COUNT_W-1:0] word_index = s_rx_first ? {WORD_COUNT_W{1'b0}} : word_count_reg;
  wire [SQ_TRANSPORT_W-1:0] transport = s_rx_first ? cfg_transport : transport_reg;
  wire transport_udp = transport == SQ_TRANSPORT_IPV4;
  wire transport_udp6 = transport == SQ_TRANSPORT_IPV6;
  wire [  WORD_COUNT_W-1:0] ptp_base =
      transport_udp6 ? PTP_BASE_UDP6 : transport_udp ? PTP_BASE_UDP : PTP_BASE_L2;
  wire [WORD_COUNT_W-1:0] ptp_index = word_index - ptp_base;
  wire in_ptp = (word_index >= ptp_base) && (ptp_index < PTP_WORDS_MAX);
  wire [15:0] word_be = {s_rx_data[7:0], s_rx_data[15:8]};
  wire [3:0] tail_slot = 4'd15 - ptp_index[3:0];

  // position tracking
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      word_count_reg <= {WORD_COUNT_W{1'b0}};
      transport_reg  <= SQ_TRANSPORT_L2;
      ptp_count_reg  <= {WORD_COUNT_W{1'b0}};
    end else if (accept) begin
      in_frame_reg <= !s_rx_last;
      if (word_index != WORD_COUNT_MAX) begin
        word_count_reg <= word_index + 6'd1;
      end else begin
        word_count_reg <= word_index;
      end
      if (s_rx_first) begin
        transport_reg <= cfg_transport;
        ptp_count_reg <= {WORD_COUNT_W{1'b0}};
      end

      // a half word at the end does not count as received
      if (in_ptp) begin
        ptp_count_reg <= ptp_index + {5'd0, s_rx_keep[1]};
      end
    end
  end

  // network headers
  always @(posedge clk) begin
    if (accept) begin
      if (word_index == WORD_ETHERTYPE) begin
        ethertype_reg <= word_be;
      end
      if (word_index == WORD_IP_FIRST) begin
        ip_version_reg <= s_rx_data[7:0];
      end
      if (transport_udp) begin
        if (word_index == WORD_IP_FRAGMENT) begin
          ip_fragment_reg <= word_be[13:0];
        end
        if (word_index == WORD_IP_PROTOCOL) begin
          ip_protocol_reg <= s_rx_data[15:8];
        end
      end
      if (transport_udp6 && word_index == WORD_IP6_NEXT_HEADER) begin
        ip_protocol_reg <= s_rx_data[7:0];
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      if ((transport_udp && word_index == WORD_UDP_DST_PORT) ||
          (transport_udp6 && word_index == WORD_UDP6_DST_PORT)) begin
        udp_port_reg <= word_be;
      end
    end
  end

  // checksum addend of this word
  reg         sum_start;
  reg         sum_add;
  reg  [15:0] sum_start_value;
  reg  [15:0] sum_addend;
  wire        udp_word_full = udp_left_reg[15:1] != 15'd0;
  wire        udp_word_half = udp_left_reg == 16'd1;

  always @(*) begin
    sum_start       = 1'b0;
    sum_add         = 1'b0;
    sum_start_value = word_be;
    sum_addend      = word_be;
    if (transport_udp) begin
      sum_start = word_index == WORD_IP_FIRST;
      sum_add   = word_index > WORD_IP_FIRST && word_index <= WORD_IP_LAST;
    end else if (transport_udp6) begin
      // next header 17 of the pseudo-header goes in first
      sum_start_value = {8'd0, IP_PROTOCOL_UDP};
      sum_start = word_index == WORD_IP6_NEXT_HEADER;
      sum_add = word_index > WORD_IP6_NEXT_HEADER;
      if (word_index == WORD_UDP6_LENGTH) begin
        // The UDP length is in the pseudo-header and the UDP header, so we add
        // it twice as one word rotated left by one bit.
        sum_addend = {word_be[14:0], word_be[15]};
      end else if (word_index >= WORD_UDP6_CHECKSUM) begin
        if (udp_word_full) begin
          sum_addend = word_be;
        end else if (udp_word_half) begin
          sum_addend = {word_be[15:8], 8'd0};
        end else begin
          sum_addend = 16'd0;
        end
      end
    end
  end

  // The end-around carry is added one word later, so each cycle holds a
  // single 16-bit adder.
  wire [SUM_W-1:0] sum_next =
      {1'b0, sum_reg[15:0]} + {1'b0, sum_addend} + {{(SUM_W - 1) {1'b0}}, sum_reg[16]};

  always @(posedge clk) begin
    if (accept) begin
      if (sum_start) begin
        sum_reg <= {1'b0, sum_start_value};
      end else if (sum_add) begin
        sum_reg <= sum_next;
      end
    end
  end

  // IPv6 payload and UDP lengths
  wire [16:0] payload_left_next = {1'b0, payload_left_reg} - {15'd0, s_rx_keep[1], !s_rx_keep[1]};
  wire [16:0] udp_left_first = {1'b0, word_be} - {1'b0, UDP_HEAD_BYTES_SEEN};

  always @(posedge clk) begin
    if (accept && transport_udp6) begin
      if (word_index == WORD_IP6_PAYLOAD_LENGTH) begin
        payload_length_reg <= word_be;
        payload_left_reg   <= word_be;
      end else if (word_index >= WORD_UDP6_SRC_PORT) begin
        payload_left_reg <= payload_left_next[16] ? 16'd0 : payload_left_next[15:0];
      end

      if (word_index == WORD_UDP6_LENGTH) begin
        udp_left_reg <= udp_left_first[16] ? 16'd0 : udp_left_first[15:0];
        udp_room_reg <= {1'b0, word_be} - {1'b0, UDP_HEADER_BYTES};
      end else if (word_index >= WORD_UDP6_CHECKSUM) begin
        udp_left_reg <= udp_word_full ? udp_left_reg - 16'd2 : 16'd0;
      end
    end
  end

  // The flags start failed, so a frame cut before a field fails its rule. A
  // frame cut inside the UDP header is never counted.
  always @(posedge clk) begin
    if (rst) begin
      udp_header_reg        <= 1'b0;
      udp_in_payload_reg    <= 1'b0;
      udp_holds_message_reg <= 1'b0;
      checksum_zero_reg     <= 1'b0;
    end else if (accept) begin
      if (s_rx_first) begin
        udp_header_reg        <= 1'b0;
        udp_in_payload_reg    <= 1'b0;
        udp_holds_message_reg <= 1'b0;
        checksum_zero_reg     <= 1'b0;
      end else if (transport_udp6) begin
        if (word_index == WORD_UDP6_LENGTH) begin
          udp_in_payload_reg <= word_be <= payload_length_reg;
        end
        if (word_index == WORD_UDP6_CHECKSUM) begin
          udp_header_reg    <= s_rx_keep[1];
          checksum_zero_reg <= word_be == 16'd0;
        end
        if (word_index == PTP_BASE_UDP6 + PTP_LENGTH) begin
          udp_holds_message_reg <= !udp_room_reg[16] && word_be <= udp_room_reg[15:0];
        end
      end
    end
  end

  // fixed length of the type
  reg                    known_type;
  reg [WORD_COUNT_W-1:0] words_needed;
  always @(*) begin
    known_type   = 1'b1;
    words_needed = WORDS_SHORT;
    case (type_reg)
      SQ_MSG_SYNC, SQ_MSG_DELAY_REQ, SQ_MSG_FOLLOW_UP: words_needed = WORDS_SHORT;
      SQ_MSG_DELAY_RESP: words_needed = WORDS_DELAY_RESP;
      SQ_MSG_ANNOUNCE: words_needed = WORDS_ANNOUNCE;
      default: known_type = 1'b0;
    endcase
  end

  // messageLength against the type, one word after the type
  always @(posedge clk) begin
    if (rst) begin
      message_short_reg <= 1'b0;
    end else if (accept) begin
      if (s_rx_first) begin
        message_short_reg <= 1'b0;
      end else if (in_ptp && ptp_index == PTP_LENGTH) begin
        message_short_reg <= known_type && word_be < {9'd0, words_needed, 1'b0};
      end
    end
  end

  // PTP fields
  always @(posedge clk) begin
    if (accept && in_ptp) begin
      case (ptp_index)
        PTP_TYPE: begin
          type_reg    <= s_rx_data[3:0];
          version_reg <= s_rx_data[11:8];
        end
        PTP_DOMAIN: domain_reg <= s_rx_data[7:0];
        PTP_FLAGS: flags_reg <= word_be;
        PTP_CORRECTION, PTP_CORRECTION + 6'd1, PTP_CORRECTION + 6'd2, PTP_CORRECTION + 6'd3: begin
          correction_reg <= {correction_reg[47:0], word_be};
        end
        PTP_SOURCE, PTP_SOURCE + 6'd1, PTP_SOURCE + 6'd2, PTP_SOURCE + 6'd3,
        PTP_SOURCE + 6'd4: begin
          source_reg <= {source_reg[63:0], word_be};
        end
        PTP_SEQ: seq_reg <= word_be;
        PTP_TS, PTP_TS + 6'd1, PTP_TS + 6'd2, PTP_TS + 6'd3, PTP_TS + 6'd4: begin
          ts_reg <= {ts_reg[63:0], word_be};
        end
        default: begin
          if (ptp_index >= PTP_TAIL) begin
            tail_reg[tail_slot*16+:16] <= word_be;
          end
        end
      endcase
    end
  end

  // RX timestamp, held again at the end because the next first overwrites it
  always @(posedge clk) begin
    if (accept && s_rx_first) begin
      rx_ts_reg    <= s_rx_ts;
      rx_epoch_reg <= s_rx_ts_epoch;
    end
    if (end_reg) begin
      hold_ts_reg    <= rx_ts_reg;
      hold_epoch_reg <= rx_epoch_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rx_ts_valid_reg   <= 1'b0;
      hold_ts_valid_reg <= 1'b0;
    end else begin
      if (accept && s_rx_first) begin
        rx_ts_valid_reg <= s_rx_ts_valid;
      end
      if (end_reg) begin
        hold_ts_valid_reg <= rx_ts_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      end_reg    <= 1'b0;
      status_reg <= {SQ_RX_STATUS_W{1'b0}};
    end else begin
      end_reg <= accept && s_rx_last;
      if (accept && s_rx_last) begin
        status_reg <= s_rx_status;
      end
    end
  end

  // transport checks
  wire sum_ok = sum_reg == SUM_ONES || sum_reg == SUM_ONES_CARRY;
  wire port_any = udp_port_reg == UDP_PORT_EVENT || udp_port_reg == UDP_PORT_GENERAL;
  wire port_ok =
      type_reg[3] ? (udp_port_reg == UDP_PORT_GENERAL) : (udp_port_reg == UDP_PORT_EVENT);
  wire l2_ok = transport_reg != SQ_TRANSPORT_IPV4 && transport_reg != SQ_TRANSPORT_IPV6 &&
      ethertype_reg == ETHERTYPE_PTP;
  wire udp_ok = transport_reg == SQ_TRANSPORT_IPV4 && ethertype_reg == ETHERTYPE_IPV4 &&
      ip_version_reg == IP_VERSION_IHL && ip_fragment_reg == 14'd0 &&
      ip_protocol_reg == IP_PROTOCOL_UDP && sum_ok && port_ok;
  wire udp6_frame = transport_reg == SQ_TRANSPORT_IPV6 && ethertype_reg == ETHERTYPE_IPV6 &&
      ip_version_reg[7:4] == IP6_VERSION && ip_protocol_reg == IP_PROTOCOL_UDP && port_any &&
      udp_header_reg;
  wire udp6_length_ok = udp_holds_message_reg && udp_in_payload_reg &&
      payload_left_reg == 16'd0 && !message_short_reg;
  wire udp6_checksum_ok = sum_ok && !checksum_zero_reg;
  wire udp6_ok = udp6_frame && port_ok && udp6_length_ok && udp6_checksum_ok;
  wire udp6_counted = udp6_frame && !(udp6_length_ok && udp6_checksum_ok);

  // frame decision
  wire header_ok = version_reg == PTP_VERSION && domain_reg == cfg_domain;
  wire length_ok = ptp_count_reg >= words_needed && !message_short_reg;
  wire handled = (l2_ok || udp_ok || udp6_ok) && header_ok && known_type && length_ok;
  wire status_clean = status_reg == {SQ_RX_STATUS_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      host_fwd_valid_reg <= 1'b0;
      host_fwd_reg       <= 1'b0;
      msg_valid_reg      <= 1'b0;
      ip6_error_reg      <= 1'b0;
    end else begin
      host_fwd_valid_reg <= end_reg;
      msg_valid_reg      <= end_reg && handled && status_clean;
      ip6_error_reg      <= end_reg && udp6_counted && status_clean;
      if (end_reg) begin
        host_fwd_reg <= !handled;
      end
    end
  end

  // record
  assign msg_type        = type_reg;
  assign msg_seq         = seq_reg;
  assign msg_source      = source_reg;
  assign msg_correction  = correction_reg;
  assign msg_ts_sec      = ts_reg[79:32];
  assign msg_ts_ns       = ts_reg[31:0];
  assign msg_requesting  = tail_reg[159:80];
  assign msg_rx_ts       = hold_ts_reg;
  assign msg_rx_epoch    = hold_epoch_reg;
  assign msg_rx_ts_valid = hold_ts_valid_reg;

  // Announce body, bytes 44 to 63
  wire [15:0] ann_utc_offset = tail_reg[159:144];
  wire [7:0] ann_priority1 = tail_reg[135:128];
  wire [7:0] ann_clock_class = tail_reg[127:120];
  wire [7:0] ann_clock_accuracy = tail_reg[119:112];
  wire [15:0] ann_variance = tail_reg[111:96];
  wire [7:0] ann_priority2 = tail_reg[95:88];
  wire [SQ_CLOCK_ID_W-1:0] ann_gm_identity = tail_reg[87:24];
  wire [15:0] ann_steps_removed = tail_reg[23:8];
  wire [7:0] ann_time_source = tail_reg[7:0];

  assign msg_announce = {
    ann_priority1,
    ann_clock_class,
    ann_clock_accuracy,
    ann_variance,
    ann_priority2,
    ann_gm_identity,
    ann_steps_removed,
    source_reg,
    ann_utc_offset,
    ann_time_source,
    flags_reg
  };

  assign host_fwd = host_fwd_reg;
  assign host_fwd_valid = host_fwd_valid_reg;
  assign ip6_error = ip6_error_reg;
  assign msg_valid = msg_valid_reg;

endmodule
