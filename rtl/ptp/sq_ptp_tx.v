// PTP frame builder. At the cycle it accepts a request it copies the request
// and every configuration and dataset field the frame carries into a snapshot,
// then reads the frame out one 16-bit word per cycle from a word table over
// that snapshot, behind the Layer 2, UDP/IPv4 or UDP/IPv6 headers. The IPv4
// header checksum and the IPv6 UDP checksum are summed from the snapshot in
// short pipelines that finish long before their words leave, so a register
// commit or a dataset change while a frame leaves never shows in that frame.

`include "sq_widths.vh"

module sq_ptp_tx #(
    parameter integer PORT = 0
) (
    input wire clk,
    input wire rst,

    input wire [`SQ_TRANSPORT_W-1:0] cfg_transport,
    input wire [                7:0] cfg_domain,
    input wire [               47:0] cfg_mac_addr,
    input wire [               31:0] cfg_ip_addr,
    input wire [ `SQ_IP6_ADDR_W-1:0] cfg_ip6_addr,
    input wire [`SQ_IP6_SCOPE_W-1:0] cfg_ip6_scope,
    input wire [ `SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input wire [                7:0] cfg_log_sync_interval,
    input wire [                7:0] cfg_log_announce_interval,

    input wire [7:0] ds_priority1,
    input wire [7:0] ds_clock_class,
    input wire [7:0] ds_clock_accuracy,
    input wire [15:0] ds_variance,
    input wire [7:0] ds_priority2,
    input wire [`SQ_CLOCK_ID_W-1:0] ds_gm_identity,
    input wire [15:0] ds_steps_removed,
    input wire [15:0] ds_utc_offset,
    input wire [7:0] ds_time_source,
    input wire [15:0] ds_flags,

    input  wire                     req_valid,
    output wire                     req_ready,
    input  wire [              3:0] req_type,
    input  wire [             15:0] req_seq,
    input  wire                     req_tag_valid,
    input  wire [    `SQ_TAG_W-1:0] req_tag,
    input  wire [    `SQ_SEC_W-1:0] req_ts_sec,
    input  wire [     `SQ_NS_W-1:0] req_ts_ns,
    input  wire [     `SQ_TI_W-1:0] req_correction,
    input  wire [`SQ_PORT_ID_W-1:0] req_requesting,

    output wire                 m_tx_valid,
    input  wire                 m_tx_ready,
    output wire [         15:0] m_tx_data,
    output wire                 m_tx_first,
    output wire                 m_tx_last,
    output wire [          1:0] m_tx_keep,
    output wire                 m_tx_tag_valid,
    output wire [`SQ_TAG_W-1:0] m_tx_tag
);

  `include "sq_defs.vh"

  localparam integer WORD_W = 6;
  localparam [15:0] PORT_NUMBER = 16'd1 + PORT[15:0];

  // frame word where the PTP message starts
  localparam [WORD_W-1:0] ETHERNET_WORDS = 6'd7;
  localparam [WORD_W-1:0] PTP_BASE_L2 = 6'd7;
  localparam [WORD_W-1:0] PTP_BASE_IPV4 = 6'd21;
  localparam [WORD_W-1:0] PTP_BASE_IPV6 = 6'd31;

  // message length in bytes, and the longest message in words
  localparam [15:0] LENGTH_SHORT = 16'd44;
  localparam [15:0] LENGTH_DELAY_RESP = 16'd54;
  localparam [15:0] LENGTH_ANNOUNCE = 16'd64;
  localparam integer MESSAGE_WORDS = 32;

  // Ethernet and IPv4 header constants, big-endian
  localparam [47:0] MAC_PTP_L2 = 48'h011B19000000;
  localparam [47:0] MAC_PTP_IPV4 = 48'h01005E000181;
  localparam [47:0] MAC_PTP_IPV6 = 48'h333300000181;
  localparam [31:0] IP_PTP_PRIMARY = 32'hE0000181;
  localparam [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam [15:0] IP_VERSION_TOS = 16'h4500;
  localparam [15:0] IP_IDENTIFICATION = 16'h0000;
  localparam [15:0] IP_DONT_FRAGMENT = 16'h4000;
  localparam [15:0] IP_TTL_UDP = 16'h0111;
  localparam [15:0] IP_UDP_HEADER_BYTES = 16'd28;

  // IPv6 header constants, the group is FF0X::181 with X the scope
  localparam [15:0] IP6_VERSION_CLASS = 16'h6000;
  localparam [15:0] IP6_FLOW_LABEL = 16'h0000;
  localparam [15:0] IP6_UDP_HOP_LIMIT = 16'h1101;
  localparam [11:0] IP6_GROUP_PREFIX = 12'hFF0;
  localparam [15:0] IP6_GROUP_PTP_PRIMARY = 16'h0181;
  localparam [15:0] IP6_NEXT_HEADER_UDP = 16'h0011;
  localparam [15:0] IP6_PSEUDO_CONSTANT = IP6_GROUP_PTP_PRIMARY + IP6_NEXT_HEADER_UDP;

  // UDP
  localparam [15:0] UDP_HEADER_BYTES = 16'd8;
  localparam [15:0] UDP_TRAILER_BYTES = 16'd2;
  localparam [15:0] UDP_PORT_EVENT = 16'd319;
  localparam [15:0] UDP_PORT_GENERAL = 16'd320;

  // PTP header constants
  localparam [3:0] MINOR_VERSION = 4'd1;
  localparam [3:0] VERSION = 4'd2;
  localparam [15:0] FLAG_TWO_STEP = 16'h0200;
  localparam [7:0] CONTROL_SYNC = 8'd0;
  localparam [7:0] CONTROL_DELAY_REQ = 8'd1;
  localparam [7:0] CONTROL_FOLLOW_UP = 8'd2;
  localparam [7:0] CONTROL_DELAY_RESP = 8'd3;
  localparam [7:0] CONTROL_OTHER = 8'd5;
  localparam [7:0] LOG_INTERVAL_UNSPECIFIED = 8'h7F;

  // UDP checksum adder tree, four terms an add
  localparam integer SUM_TERMS = 48;
  localparam integer STAGE1_SUMS = SUM_TERMS / 4;
  localparam integer STAGE2_SUMS = STAGE1_SUMS / 4;
  localparam integer STAGE1_W = 18;
  localparam integer STAGE2_W = 20;
  localparam integer STAGE3_W = 22;

  reg  [              15:0] m_tx_data_reg;
  reg                       m_tx_first_reg;
  reg                       m_tx_last_reg;
  reg  [     `SQ_TAG_W-1:0] m_tx_tag_reg;
  reg                       m_tx_tag_valid_reg;
  reg                       m_tx_valid_reg;
  reg                       busy_reg;
  reg  [        WORD_W-1:0] word_reg;

  // request snapshot
  reg  [               3:0] type_reg;
  reg  [              15:0] seq_reg;
  reg                       tag_valid_reg;
  reg  [      SQ_TAG_W-1:0] tag_reg;
  reg  [      SQ_SEC_W-1:0] sec_reg;
  reg  [       SQ_NS_W-1:0] ns_reg;
  reg  [       SQ_TI_W-1:0] correction_reg;
  reg  [  SQ_PORT_ID_W-1:0] requesting_reg;

  // configuration snapshot
  reg                       ipv4_reg;
  reg                       ipv6_reg;
  reg  [               7:0] domain_reg;
  reg  [              47:0] mac_addr_reg;
  reg  [              31:0] ip_addr_reg;
  reg  [ SQ_IP6_ADDR_W-1:0] ip6_addr_reg;
  reg  [SQ_IP6_SCOPE_W-1:0] ip6_scope_reg;
  reg  [ SQ_CLOCK_ID_W-1:0] clock_identity_reg;
  reg  [               7:0] log_interval_reg;

  // Announce dataset snapshot
  reg  [               7:0] ann_priority1_reg;
  reg  [               7:0] ann_clock_class_reg;
  reg  [               7:0] ann_clock_accuracy_reg;
  reg  [              15:0] ann_variance_reg;
  reg  [               7:0] ann_priority2_reg;
  reg  [ SQ_CLOCK_ID_W-1:0] ann_gm_identity_reg;
  reg  [              15:0] ann_steps_removed_reg;
  reg  [              15:0] ann_utc_offset_reg;
  reg  [               7:0] ann_time_source_reg;
  reg  [              15:0] ann_flags_reg;

  wire                      accept = req_valid && !busy_reg;
  wire                      advance = !m_tx_valid_reg || m_tx_ready;
  wire                      event_message = !type_reg[3];
  wire                      announce = type_reg == SQ_MSG_ANNOUNCE;

  assign req_ready = !busy_reg;
  assign m_tx_keep = 2'b11;

  // per-type header values
  reg [15:0] message_length;
  reg [15:0] flags;
  reg [ 7:0] control;
  always @(*) begin
    message_length = LENGTH_SHORT;
    flags          = 16'h0000;
    control        = CONTROL_OTHER;
    case (type_reg)
      SQ_MSG_SYNC: begin
        flags   = FLAG_TWO_STEP;
        control = CONTROL_SYNC;
      end
      SQ_MSG_DELAY_REQ: control = CONTROL_DELAY_REQ;
      SQ_MSG_FOLLOW_UP: control = CONTROL_FOLLOW_UP;
      SQ_MSG_DELAY_RESP: begin
        message_length = LENGTH_DELAY_RESP;
        control        = CONTROL_DELAY_RESP;
      end
      SQ_MSG_ANNOUNCE: begin
        message_length = LENGTH_ANNOUNCE;
        flags          = ann_flags_reg;
      end
      default:          ;
    endcase
  end

  // Over IPv6, Sync and Delay_Req carry two zero octets after the message
  // so that a transparent clock can fix the UDP checksum in place.
  wire trailer = ipv6_reg && event_message;

  // frame geometry
  wire [WORD_W-1:0] ptp_base = ipv6_reg ? PTP_BASE_IPV6 : ipv4_reg ? PTP_BASE_IPV4 : PTP_BASE_L2;
  wire [WORD_W-1:0] last_word = ptp_base + message_length[WORD_W:1] + {5'd0, trailer} - 6'd1;
  wire [4:0] ptp_index = word_reg[4:0] - ptp_base[4:0];
  wire [15:0] udp_length = UDP_HEADER_BYTES + message_length + (trailer ? UDP_TRAILER_BYTES : 16'd0);
  wire [15:0] ip_length = IP_UDP_HEADER_BYTES + message_length;
  wire [15:0] udp_port = event_message ? UDP_PORT_EVENT : UDP_PORT_GENERAL;
  wire [15:0] ip6_group_high = {IP6_GROUP_PREFIX, ip6_scope_reg};

  // PTP message words, zero past the message length
  reg [MESSAGE_WORDS*16-1:0] message_words;
  always @(*) begin
    message_words = {MESSAGE_WORDS * 16{1'b0}};
    message_words[0*16+:16] = {4'd0, type_reg, MINOR_VERSION, VERSION};
    message_words[1*16+:16] = message_length;
    message_words[2*16+:16] = {domain_reg, 8'd0};
    message_words[3*16+:16] = flags;
    message_words[4*16+:16] = correction_reg[63:48];
    message_words[5*16+:16] = correction_reg[47:32];
    message_words[6*16+:16] = correction_reg[31:16];
    message_words[7*16+:16] = correction_reg[15:0];
    message_words[10*16+:16] = clock_identity_reg[63:48];
    message_words[11*16+:16] = clock_identity_reg[47:32];
    message_words[12*16+:16] = clock_identity_reg[31:16];
    message_words[13*16+:16] = clock_identity_reg[15:0];
    message_words[14*16+:16] = PORT_NUMBER;
    message_words[15*16+:16] = seq_reg;
    message_words[16*16+:16] = {control, log_interval_reg};
    message_words[17*16+:16] = sec_reg[47:32];
    message_words[18*16+:16] = sec_reg[31:16];
    message_words[19*16+:16] = sec_reg[15:0];
    message_words[20*16+:16] = {2'b00, ns_reg[29:16]};
    message_words[21*16+:16] = ns_reg[15:0];
    message_words[22*16+:16] = announce ? ann_utc_offset_reg : requesting_reg[79:64];
    message_words[23*16+:16] = announce ? {8'd0, ann_priority1_reg} : requesting_reg[63:48];
    message_words[24*16+:16]  = announce ? {ann_clock_class_reg, ann_clock_accuracy_reg} :
        requesting_reg[47:32];
    message_words[25*16+:16] = announce ? ann_variance_reg : requesting_reg[31:16];
    message_words[26*16+:16]  = announce ? {ann_priority2_reg, ann_gm_identity_reg[63:56]} :
        requesting_reg[15:0];
    if (announce) begin
      message_words[27*16+:16] = ann_gm_identity_reg[55:40];
      message_words[28*16+:16] = ann_gm_identity_reg[39:24];
      message_words[29*16+:16] = ann_gm_identity_reg[23:8];
      message_words[30*16+:16] = {ann_gm_identity_reg[7:0], ann_steps_removed_reg[15:8]};
      message_words[31*16+:16] = {ann_steps_removed_reg[7:0], ann_time_source_reg};
    end
  end

  // IPv4 header checksum, first needed twelve words after the request
  wire [19:0] ip_sum = {4'd0, IP_VERSION_TOS} + {4'd0, ip_length} + {4'd0, IP_IDENTIFICATION} +
      {4'd0, IP_DONT_FRAGMENT} + {4'd0, IP_TTL_UDP} + {4'd0, ip_addr_reg[31:16]} +
      {4'd0, ip_addr_reg[15:0]} + {4'd0, IP_PTP_PRIMARY[31:16]} + {4'd0, IP_PTP_PRIMARY[15:0]};
  reg [19:0] ip_sum_reg;
  reg [15:0] ip_checksum_reg;
  wire [16:0] ip_fold = {1'b0, ip_sum_reg[15:0]} + {13'd0, ip_sum_reg[19:16]};
  always @(posedge clk) begin
    ip_sum_reg      <= ip_sum;
    ip_checksum_reg <= ~(ip_fold[15:0] +{15'd0, ip_fold[16]});
  end

  // UDP checksum terms: pseudo-header, UDP header and payload (the trailer
  // and the checksum field are zero and the destination address is folded
  // into the group word and one constant)
  wire [SUM_TERMS*16-1:0] sum_terms = {
    32'd0,
    udp_port,
    udp_port,
    udp_length,
    udp_length,
    IP6_PSEUDO_CONSTANT,
    ip6_group_high,
    ip6_addr_reg,
    message_words
  };

  // The tree sums the snapshot five registers deep, so the checksum is
  // settled six cycles after acceptance, long before word 30 leaves. Carries
  // are kept in the growing width and folded only at the end.
  reg [STAGE1_SUMS*STAGE1_W-1:0] stage1_reg;
  reg [STAGE2_SUMS*STAGE2_W-1:0] stage2_reg;
  reg [STAGE3_W-1:0] stage3_reg;
  reg [16:0] udp_fold_reg;
  reg [15:0] udp_checksum_reg;

  genvar group;
  generate
    for (group = 0; group < STAGE1_SUMS; group = group + 1) begin : g_stage1
      always @(posedge clk) begin
        stage1_reg[group*STAGE1_W+:STAGE1_W] <= {2'd0, sum_terms[(4*group+0)*16+:16]} +
            {2'd0, sum_terms[(4*group+1)*16+:16]} + {2'd0, sum_terms[(4*group+2)*16+:16]} +
            {2'd0, sum_terms[(4*group+3)*16+:16]};
      end
    end

    for (group = 0; group < STAGE2_SUMS; group = group + 1) begin : g_stage2
      always @(posedge clk) begin
        stage2_reg[group*STAGE2_W+:STAGE2_W] <=
            {2'd0, stage1_reg[(4*group+0)*STAGE1_W+:STAGE1_W]} +
            {2'd0, stage1_reg[(4*group+1)*STAGE1_W+:STAGE1_W]} +
            {2'd0, stage1_reg[(4*group+2)*STAGE1_W+:STAGE1_W]} +
            {2'd0, stage1_reg[(4*group+3)*STAGE1_W+:STAGE1_W]};
      end
    end
  endgenerate

  // A carry out of the fold leaves at most 0x3F in the low half, so this add
  // cannot carry again.
  wire [15:0] udp_sum = udp_fold_reg[15:0] + {15'd0, udp_fold_reg[16]};

  always @(posedge clk) begin
    stage3_reg <= {2'd0, stage2_reg[0*STAGE2_W+:STAGE2_W]} +
        {2'd0, stage2_reg[1*STAGE2_W+:STAGE2_W]} + {2'd0, stage2_reg[2*STAGE2_W+:STAGE2_W]};
    udp_fold_reg <= {1'b0, stage3_reg[15:0]} + {11'd0, stage3_reg[STAGE3_W-1:16]};

    // a computed zero is sent as all ones
    if (udp_sum == 16'hFFFF) begin
      udp_checksum_reg <= 16'hFFFF;
    end else begin
      udp_checksum_reg <= ~udp_sum;
    end
  end

  // Ethernet header words
  wire [47:0] dest_mac = ipv6_reg ? MAC_PTP_IPV6 : ipv4_reg ? MAC_PTP_IPV4 : MAC_PTP_L2;
  wire [15:0] ethertype = ipv6_reg ? ETHERTYPE_IPV6 : ipv4_reg ? ETHERTYPE_IPV4 : ETHERTYPE_PTP;
  reg  [15:0] ethernet_word;
  always @(*) begin
    case (word_reg)
      6'd0: ethernet_word = dest_mac[47:32];
      6'd1: ethernet_word = dest_mac[31:16];
      6'd2: ethernet_word = dest_mac[15:0];
      6'd3: ethernet_word = mac_addr_reg[47:32];
      6'd4: ethernet_word = mac_addr_reg[31:16];
      6'd5: ethernet_word = mac_addr_reg[15:0];
      default: ethernet_word = ethertype;
    endcase
  end

  // IPv4 and UDP header words
  reg [15:0] ipv4_word;
  always @(*) begin
    case (word_reg)
      6'd7: ipv4_word = IP_VERSION_TOS;
      6'd8: ipv4_word = ip_length;
      6'd9: ipv4_word = IP_IDENTIFICATION;
      6'd10: ipv4_word = IP_DONT_FRAGMENT;
      6'd11: ipv4_word = IP_TTL_UDP;
      6'd12: ipv4_word = ip_checksum_reg;
      6'd13: ipv4_word = ip_addr_reg[31:16];
      6'd14: ipv4_word = ip_addr_reg[15:0];
      6'd15: ipv4_word = IP_PTP_PRIMARY[31:16];
      6'd16: ipv4_word = IP_PTP_PRIMARY[15:0];
      6'd17: ipv4_word = udp_port;
      6'd18: ipv4_word = udp_port;
      6'd19: ipv4_word = udp_length;
      default: ipv4_word = 16'h0000;
    endcase
  end

  // IPv6 and UDP header words
  reg [15:0] ipv6_word;
  always @(*) begin
    case (word_reg)
      6'd7: ipv6_word = IP6_VERSION_CLASS;
      6'd8: ipv6_word = IP6_FLOW_LABEL;
      6'd9: ipv6_word = udp_length;
      6'd10: ipv6_word = IP6_UDP_HOP_LIMIT;
      6'd11: ipv6_word = ip6_addr_reg[127:112];
      6'd12: ipv6_word = ip6_addr_reg[111:96];
      6'd13: ipv6_word = ip6_addr_reg[95:80];
      6'd14: ipv6_word = ip6_addr_reg[79:64];
      6'd15: ipv6_word = ip6_addr_reg[63:48];
      6'd16: ipv6_word = ip6_addr_reg[47:32];
      6'd17: ipv6_word = ip6_addr_reg[31:16];
      6'd18: ipv6_word = ip6_addr_reg[15:0];
      6'd19: ipv6_word = ip6_group_high;
      6'd26: ipv6_word = IP6_GROUP_PTP_PRIMARY;
      6'd27: ipv6_word = udp_port;
      6'd28: ipv6_word = udp_port;
      6'd29: ipv6_word = udp_length;
      6'd30: ipv6_word = udp_checksum_reg;
      default: ipv6_word = 16'h0000;
    endcase
  end

  wire [15:0] header_word = word_reg < ETHERNET_WORDS ? ethernet_word :
      ipv6_reg ? ipv6_word : ipv4_word;
  wire [15:0] ptp_word = message_words[ptp_index*16+:16];
  wire [15:0] word_be = (word_reg < ptp_base) ? header_word : ptp_word;

  // snapshot at acceptance
  always @(posedge clk) begin
    if (accept) begin
      type_reg               <= req_type;
      seq_reg                <= req_seq;
      tag_valid_reg          <= req_tag_valid;
      tag_reg                <= req_tag;
      correction_reg         <= req_correction;
      ipv4_reg               <= cfg_transport == SQ_TRANSPORT_IPV4;
      ipv6_reg               <= cfg_transport == SQ_TRANSPORT_IPV6;
      domain_reg             <= cfg_domain;
      mac_addr_reg           <= cfg_mac_addr;
      ip_addr_reg            <= cfg_ip_addr;
      ip6_addr_reg           <= cfg_ip6_addr;
      ip6_scope_reg          <= cfg_ip6_scope;
      clock_identity_reg     <= cfg_clock_identity;
      ann_priority1_reg      <= ds_priority1;
      ann_clock_class_reg    <= ds_clock_class;
      ann_clock_accuracy_reg <= ds_clock_accuracy;
      ann_variance_reg       <= ds_variance;
      ann_priority2_reg      <= ds_priority2;
      ann_gm_identity_reg    <= ds_gm_identity;
      ann_steps_removed_reg  <= ds_steps_removed;
      ann_utc_offset_reg     <= ds_utc_offset;
      ann_time_source_reg    <= ds_time_source;
      ann_flags_reg          <= ds_flags;

      case (req_type)
        SQ_MSG_DELAY_REQ: log_interval_reg <= LOG_INTERVAL_UNSPECIFIED;
        SQ_MSG_ANNOUNCE:  log_interval_reg <= cfg_log_announce_interval;
        default:          log_interval_reg <= cfg_log_sync_interval;
      endcase

      // Sync, Delay_Req and Announce carry a zero originTimestamp
      if (req_type == SQ_MSG_FOLLOW_UP || req_type == SQ_MSG_DELAY_RESP) begin
        sec_reg <= req_ts_sec;
        ns_reg  <= req_ts_ns;
      end else begin
        sec_reg <= {SQ_SEC_W{1'b0}};
        ns_reg  <= {SQ_NS_W{1'b0}};
      end

      // only Delay_Resp carries requestingPortIdentity, and the checksum
      // sums it, so it is cleared for every other type
      if (req_type == SQ_MSG_DELAY_RESP) begin
        requesting_reg <= req_requesting;
      end else begin
        requesting_reg <= {SQ_PORT_ID_W{1'b0}};
      end
    end
  end

  // word sequencing
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      word_reg <= {WORD_W{1'b0}};
    end else if (accept) begin
      busy_reg <= 1'b1;
      word_reg <= {WORD_W{1'b0}};
    end else if (busy_reg && advance) begin
      word_reg <= word_reg + 6'd1;
      if (word_reg == last_word) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // output register
  always @(posedge clk) begin
    if (rst) begin
      m_tx_valid_reg     <= 1'b0;
      m_tx_first_reg     <= 1'b0;
      m_tx_last_reg      <= 1'b0;
      m_tx_tag_valid_reg <= 1'b0;
      m_tx_tag_reg       <= {SQ_TAG_W{1'b0}};
      m_tx_data_reg      <= 16'h0000;
    end else if (advance) begin
      m_tx_valid_reg     <= busy_reg;
      m_tx_first_reg     <= busy_reg && word_reg == {WORD_W{1'b0}};
      m_tx_last_reg      <= busy_reg && word_reg == last_word;
      m_tx_tag_valid_reg <= busy_reg && word_reg == {WORD_W{1'b0}} && tag_valid_reg;
      m_tx_tag_reg       <= tag_reg;
      m_tx_data_reg      <= {word_be[7:0], word_be[15:8]};
    end
  end

  assign m_tx_data = m_tx_data_reg;
  assign m_tx_first = m_tx_first_reg;
  assign m_tx_last = m_tx_last_reg;
  assign m_tx_tag = m_tx_tag_reg;
  assign m_tx_tag_valid = m_tx_tag_valid_reg;
  assign m_tx_valid = m_tx_valid_reg;

endmodule
