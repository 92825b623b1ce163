// Cover points of one port's frame engine: message types, header corners, IPv6 rules
module sq_ptp_engine_cover (
    input wire        clk,
    input wire        rst,
    input wire [ 1:0] cfg_transport,
    input wire        s_rx_valid,
    input wire        s_rx_first,
    input wire        s_rx_last,
    input wire [15:0] s_rx_data,
    input wire [ 1:0] s_rx_keep,
    input wire [ 3:0] s_rx_status,
    input wire        host_fwd_valid,
    input wire        host_fwd,
    input wire        m_tx_valid,
    input wire        m_tx_ready,
    input wire        m_tx_first,
    input wire        m_tx_last,
    input wire [15:0] m_tx_data
);

  localparam [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam [7:0] IP_PROTOCOL_UDP = 8'd17;

  // transport codes of the cover bins
  localparam [1:0] TRANSPORT_OTHER = 2'd0;
  localparam [1:0] TRANSPORT_L2 = 2'd1;
  localparam [1:0] TRANSPORT_UDP = 2'd2;
  localparam [1:0] TRANSPORT_UDP6 = 2'd3;

  // cfg_transport of a UDP/IPv6 port
  localparam [1:0] PORT_UDP6 = 2'd2;

  // IPv6 frame words kept for the checksum, enough for a full-size frame
  localparam int RX_WORDS_MAX = 1024;
  localparam int UDP6_FIRST_WORD = 27;

  // Frame fields, picked from the 16-bit words as they pass (earlier byte in
  // bits 7:0). The UDP offsets assume a 20-byte IPv4 header, as the block
  // sends and accepts no options, and an IPv6 header with no extension.
  typedef struct packed {
    logic [15:0] ethertype;
    logic [7:0]  ip_protocol;
    logic [15:0] udp_port;
    logic [3:0]  l2_type;
    logic        l2_negative;
    logic [15:0] l2_seq_id;
    logic [3:0]  udp_type;
    logic        udp_negative;
    logic [15:0] udp_seq_id;
    logic [3:0]  ip6_version;
    logic [15:0] ip6_payload_length;
    logic [7:0]  ip6_next_header;
    logic [15:0] udp6_port;
    logic [15:0] udp6_length;
    logic [15:0] udp6_checksum;
    logic [3:0]  udp6_type;
    logic [15:0] udp6_message_length;
    logic        udp6_negative;
    logic [15:0] udp6_seq_id;
  } fields_t;

  function automatic fields_t pick(input fields_t fields, input int index, input logic [15:0] data);
    fields_t next = fields;
    case (index)
      6: next.ethertype = {data[7:0], data[15:8]};
      7: begin
        next.l2_type = data[3:0];
        next.ip6_version = data[7:4];
      end
      9: next.ip6_payload_length = {data[7:0], data[15:8]};
      10: next.ip6_next_header = data[7:0];
      11: begin
        next.l2_negative = data[7];
        next.ip_protocol = data[15:8];
      end
      18: next.udp_port = {data[7:0], data[15:8]};
      21: next.udp_type = data[3:0];
      22: next.l2_seq_id = {data[7:0], data[15:8]};
      25: next.udp_negative = data[7];
      28: next.udp6_port = {data[7:0], data[15:8]};
      29: next.udp6_length = {data[7:0], data[15:8]};
      30: next.udp6_checksum = {data[7:0], data[15:8]};
      31: next.udp6_type = data[3:0];
      32: next.udp6_message_length = {data[7:0], data[15:8]};
      35: next.udp6_negative = data[7];
      36: next.udp_seq_id = {data[7:0], data[15:8]};
      46: next.udp6_seq_id = {data[7:0], data[15:8]};
      default: ;
    endcase
    return next;
  endfunction

  function automatic logic [1:0] transport_of(input fields_t fields);
    if (fields.ethertype == ETHERTYPE_PTP) return TRANSPORT_L2;
    if (fields.ethertype == ETHERTYPE_IPV4 && fields.ip_protocol == IP_PROTOCOL_UDP &&
        (fields.udp_port == 16'd319 || fields.udp_port == 16'd320))
      return TRANSPORT_UDP;
    if (fields.ethertype == ETHERTYPE_IPV6 && fields.ip6_next_header == IP_PROTOCOL_UDP &&
        (fields.udp6_port == 16'd319 || fields.udp6_port == 16'd320))
      return TRANSPORT_UDP6;
    return TRANSPORT_OTHER;
  endfunction

  function automatic logic [3:0] type_of(input fields_t fields, input logic [1:0] transport);
    case (transport)
      TRANSPORT_UDP: return fields.udp_type;
      TRANSPORT_UDP6: return fields.udp6_type;
      default: return fields.l2_type;
    endcase
  endfunction

  function automatic logic negative_of(input fields_t fields, input logic [1:0] transport);
    case (transport)
      TRANSPORT_UDP: return fields.udp_negative;
      TRANSPORT_UDP6: return fields.udp6_negative;
      default: return fields.l2_negative;
    endcase
  endfunction

  function automatic int fixed_length(input logic [3:0] message_type);
    case (message_type)
      4'h0, 4'h1, 4'h8: return 44;
      4'h9: return 54;
      4'hB: return 64;
      default: return 0;
    endcase
  endfunction

  // receive side
  fields_t        rx_fields;
  int             rx_index;
  fields_t        rx_frame;
  logic           rx_done;
  logic    [ 1:0] rx_transport;
  logic    [ 3:0] rx_type;
  logic           rx_negative;
  logic    [15:0] rx_seq_id;
  logic    [15:0] rx_words           [RX_WORDS_MAX];
  int             rx_bytes;
  logic    [ 1:0] rx_port_transport;
  logic    [ 1:0] rx_frame_transport;

  always_ff @(posedge clk) begin
    rx_done <= 1'b0;
    if (rst) begin
      rx_index  <= 0;
      rx_fields <= '0;
    end else if (s_rx_valid) begin
      if (s_rx_first) begin
        rx_fields <= pick('0, 0, s_rx_data);
        rx_index <= 1;
        rx_port_transport <= cfg_transport;
      end else begin
        rx_fields <= pick(rx_fields, rx_index, s_rx_data);
        rx_index  <= rx_index + 1;
      end
      if (!s_rx_first && rx_index < RX_WORDS_MAX) begin
        rx_words[rx_index] <= s_rx_data;
      end
      if (s_rx_last && s_rx_status == 4'd0) begin
        rx_frame <= s_rx_first ? pick('0, 0, s_rx_data) : pick(rx_fields, rx_index, s_rx_data);
        rx_bytes <= (s_rx_first ? 0 : 2 * rx_index) + (s_rx_keep[1] ? 2 : 1);
        rx_frame_transport <= s_rx_first ? cfg_transport : rx_port_transport;
        rx_done <= 1'b1;
      end
    end
  end

  always_comb begin
    rx_transport = transport_of(rx_frame);
    rx_type      = type_of(rx_frame, rx_transport);
    rx_negative  = negative_of(rx_frame, rx_transport);
    case (rx_transport)
      TRANSPORT_UDP: rx_seq_id = rx_frame.udp_seq_id;
      TRANSPORT_UDP6: rx_seq_id = rx_frame.udp6_seq_id;
      default: rx_seq_id = rx_frame.l2_seq_id;
    endcase
  end

  // UDP checksum over the pseudo-header and UDP-length bytes, read back from
  // the kept words once the frame has ended
  function automatic logic [15:0] udp6_sum(input int udp_length, input int frame_bytes);
    logic [31:0] total = 32'(udp_length) + 32'd17;
    logic [15:0] word;
    for (int index = 11; index < UDP6_FIRST_WORD; index++) begin
      total += {16'd0, rx_words[index][7:0], rx_words[index][15:8]};
    end
    for (int offset = 0; offset < udp_length && offset < frame_bytes - 54; offset += 2) begin
      if (UDP6_FIRST_WORD + offset / 2 >= RX_WORDS_MAX) break;
      word = rx_words[UDP6_FIRST_WORD+offset/2];
      total += {16'd0, word[7:0], offset + 1 < udp_length ? word[15:8] : 8'd0};
    end
    while (total[31:16] != 16'd0) total = {16'd0, total[15:0]} + {16'd0, total[31:16]};
    return total[15:0];
  endfunction

  // IPv6 rules of a frame on a UDP/IPv6 port, ready in the cycle of its host decision
  logic       rx6_done;
  logic       rx6_bad_version;
  logic       rx6_bad_next_header;
  logic       rx6_bad_port;
  logic       rx6_zero_checksum;
  logic       rx6_bad_checksum;
  logic       rx6_udp_short;
  logic       rx6_payload_short;
  logic       rx6_frame_short;
  logic       rx6_message_short;
  logic       rx6_odd_length;
  logic       rx6_trailing;
  logic       rx6_trailer;
  logic       rx6_no_trailer;
  logic [3:0] rx6_type;

  always_ff @(posedge clk) begin
    int message_length;
    int udp_length;
    int payload_length;
    int after_header;
    rx6_done <= 1'b0;
    if (rst) begin
      rx6_done <= 1'b0;
    end else if (rx_done && rx_frame_transport == PORT_UDP6 &&
                 rx_frame.ethertype == ETHERTYPE_IPV6) begin
      message_length = int'(rx_frame.udp6_message_length);
      udp_length = int'(rx_frame.udp6_length);
      payload_length = int'(rx_frame.ip6_payload_length);
      after_header = rx_bytes - 54;
      rx6_done <= 1'b1;
      rx6_type <= rx_frame.udp6_type;
      rx6_bad_version <= rx_frame.ip6_version != 4'd6;
      rx6_bad_next_header <= rx_frame.ip6_next_header != IP_PROTOCOL_UDP;
      rx6_bad_port <= rx_frame.udp6_port != (rx_frame.udp6_type[3] ? 16'd320 : 16'd319);
      rx6_zero_checksum <= rx_frame.udp6_checksum == 16'd0;
      rx6_bad_checksum <= udp6_sum(udp_length, rx_bytes) != 16'hFFFF;
      rx6_udp_short <= udp_length < 8 + message_length;
      rx6_payload_short <= payload_length < udp_length;
      rx6_frame_short <= after_header < payload_length;
      rx6_message_short <= message_length < fixed_length(rx_frame.udp6_type);
      rx6_odd_length <= udp_length[0];
      rx6_trailing <= after_header > udp_length;
      rx6_trailer <= udp_length == 8 + message_length + 2;
      rx6_no_trailer <= udp_length == 8 + message_length;
    end
  end

  wire rx6_decided = rx6_done && host_fwd_valid;
  wire rx6_lengths_ok = !rx6_udp_short && !rx6_payload_short && !rx6_frame_short &&
      !rx6_message_short;
  wire rx6_checksum_only = rx6_bad_checksum && !rx6_zero_checksum && rx6_lengths_ok;

  // transmit side
  fields_t tx_fields;
  int tx_index;
  fields_t tx_frame;
  logic tx_done;
  logic [1:0] tx_transport;
  logic [3:0] tx_type;
  logic tx_negative;

  always_ff @(posedge clk) begin
    tx_done <= 1'b0;
    if (rst) begin
      tx_index  <= 0;
      tx_fields <= '0;
    end else if (m_tx_valid && m_tx_ready) begin
      if (m_tx_first) begin
        tx_fields <= pick('0, 0, m_tx_data);
        tx_index  <= 1;
      end else begin
        tx_fields <= pick(tx_fields, tx_index, m_tx_data);
        tx_index  <= tx_index + 1;
      end
      if (m_tx_last) begin
        tx_frame <= m_tx_first ? pick('0, 0, m_tx_data) : pick(tx_fields, tx_index, m_tx_data);
        tx_done  <= 1'b1;
      end
    end
  end

  always_comb begin
    tx_transport = transport_of(tx_frame);
    tx_type      = type_of(tx_frame, tx_transport);
    tx_negative  = negative_of(tx_frame, tx_transport);
  end

  // Sync sequenceId of the previous good Sync
  logic        sync_seen;
  logic [15:0] sync_last_id;
  logic        sync_wrap;

  always_comb begin
    sync_wrap = rx_done && rx_transport != TRANSPORT_OTHER && rx_type == 4'h0 && sync_seen &&
                sync_last_id == 16'hFFFF && rx_seq_id == 16'h0000;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sync_seen <= 1'b0;
      sync_last_id <= 16'd0;
    end else if (rx_done && rx_transport != TRANSPORT_OTHER && rx_type == 4'h0) begin
      sync_seen <= 1'b1;
      sync_last_id <= rx_seq_id;
    end
  end

  covergroup cg_ptp_rx_message @(posedge clk iff (rx_done && rx_transport != TRANSPORT_OTHER));
    message: coverpoint {
      rx_transport, rx_type
    } {
      bins l2_sync = {{TRANSPORT_L2, 4'h0}};
      bins l2_delay_req = {{TRANSPORT_L2, 4'h1}};
      bins l2_follow_up = {{TRANSPORT_L2, 4'h8}};
      bins l2_delay_resp = {{TRANSPORT_L2, 4'h9}};
      bins l2_announce = {{TRANSPORT_L2, 4'hB}};
      bins udp_sync = {{TRANSPORT_UDP, 4'h0}};
      bins udp_delay_req = {{TRANSPORT_UDP, 4'h1}};
      bins udp_follow_up = {{TRANSPORT_UDP, 4'h8}};
      bins udp_delay_resp = {{TRANSPORT_UDP, 4'h9}};
      bins udp_announce = {{TRANSPORT_UDP, 4'hB}};
      bins udp6_sync = {{TRANSPORT_UDP6, 4'h0}};
      bins udp6_delay_req = {{TRANSPORT_UDP6, 4'h1}};
      bins udp6_follow_up = {{TRANSPORT_UDP6, 4'h8}};
      bins udp6_delay_resp = {{TRANSPORT_UDP6, 4'h9}};
      bins udp6_announce = {{TRANSPORT_UDP6, 4'hB}};
    }
    negative_correction: coverpoint rx_type iff (rx_negative) {
      bins delay_req = {4'h1}; bins delay_resp = {4'h9};
    }
  endgroup

  covergroup cg_ptp_tx_message @(posedge clk iff (tx_done && tx_transport != TRANSPORT_OTHER));
    message: coverpoint {
      tx_transport, tx_type
    } {
      bins l2_sync = {{TRANSPORT_L2, 4'h0}};
      bins l2_delay_req = {{TRANSPORT_L2, 4'h1}};
      bins l2_follow_up = {{TRANSPORT_L2, 4'h8}};
      bins l2_delay_resp = {{TRANSPORT_L2, 4'h9}};
      bins l2_announce = {{TRANSPORT_L2, 4'hB}};
      bins udp_sync = {{TRANSPORT_UDP, 4'h0}};
      bins udp_delay_req = {{TRANSPORT_UDP, 4'h1}};
      bins udp_follow_up = {{TRANSPORT_UDP, 4'h8}};
      bins udp_delay_resp = {{TRANSPORT_UDP, 4'h9}};
      bins udp_announce = {{TRANSPORT_UDP, 4'hB}};
      bins udp6_sync = {{TRANSPORT_UDP6, 4'h0}};
      bins udp6_delay_req = {{TRANSPORT_UDP6, 4'h1}};
      bins udp6_follow_up = {{TRANSPORT_UDP6, 4'h8}};
      bins udp6_delay_resp = {{TRANSPORT_UDP6, 4'h9}};
      bins udp6_announce = {{TRANSPORT_UDP6, 4'hB}};
    }
    negative_correction: coverpoint tx_type iff (tx_negative) {bins delay_resp = {4'h9};}
  endgroup

  covergroup cg_ptp_sequence @(posedge clk iff (sync_wrap));
    sync_id_wrap: coverpoint sync_wrap {bins wrap = {1'b1};}
  endgroup

  // IPv6 frames sent to the host for each rule, and accepted corners
  covergroup cg_ptp_rx_udp6 @(posedge clk iff (rx6_decided));
    bad_checksum: coverpoint rx6_checksum_only iff (host_fwd) {bins rejected = {1'b1};}
    zero_checksum: coverpoint rx6_zero_checksum iff (host_fwd) {bins rejected = {1'b1};}
    next_header: coverpoint rx6_bad_next_header iff (host_fwd) {bins rejected = {1'b1};}
    version: coverpoint rx6_bad_version iff (host_fwd) {bins rejected = {1'b1};}
    port: coverpoint rx6_bad_port iff (host_fwd) {bins rejected = {1'b1};}
    udp_short: coverpoint rx6_udp_short iff (host_fwd) {bins rejected = {1'b1};}
    payload_short: coverpoint rx6_payload_short iff (host_fwd) {bins rejected = {1'b1};}
    frame_short: coverpoint rx6_frame_short iff (host_fwd) {bins rejected = {1'b1};}
    message_short: coverpoint rx6_message_short iff (host_fwd) {bins rejected = {1'b1};}
    odd_length: coverpoint rx6_odd_length iff (!host_fwd) {bins accepted = {1'b1};}
    trailing_bytes: coverpoint rx6_trailing iff (!host_fwd) {bins accepted = {1'b1};}
    trailer: coverpoint {
      rx6_trailer, rx6_no_trailer
    } iff (!host_fwd) {
      bins with_trailer = {2'b10}; bins without_trailer = {2'b01};
    }
    accepted_type: coverpoint rx6_type iff (!host_fwd) {
      bins sync = {4'h0};
      bins delay_req = {4'h1};
      bins follow_up = {4'h8};
      bins delay_resp = {4'h9};
      bins announce = {4'hB};
    }
  endgroup

  cg_ptp_rx_message rx_message = new();
  cg_ptp_rx_udp6    rx_udp6 = new();
  cg_ptp_tx_message tx_message = new();
  cg_ptp_sequence   sequence_wrap = new();

endmodule

bind sq_ptp_engine sq_ptp_engine_cover cover_inst (
    .clk           (clk),
    .rst           (rst),
    .cfg_transport (cfg_transport),
    .s_rx_valid    (s_rx_valid),
    .s_rx_first    (s_rx_first),
    .s_rx_last     (s_rx_last),
    .s_rx_data     (s_rx_data),
    .s_rx_keep     (s_rx_keep),
    .s_rx_status   (s_rx_status),
    .host_fwd_valid(host_fwd_valid),
    .host_fwd      (host_fwd),
    .m_tx_valid    (m_tx_valid),
    .m_tx_ready    (m_tx_ready),
    .m_tx_first    (m_tx_first),
    .m_tx_last     (m_tx_last),
    .m_tx_data     (m_tx_data)
);
