// PTP frame builder. A request is latched whole and the frame is then read
// out one 16-bit word per cycle from a word table over the latched fields,
// behind the L2 or the Ethernet, IPv4 and UDP headers. The IPv4 header
// checksum is summed from the latched length and the configured source
// address, and the UDP checksum is sent as zero.

`include "sq_widths.vh"

module sq_ptp_tx #(
    parameter integer PORT = 0
) (
    input wire clk,
    input wire rst,

    input wire                      cfg_transport,
    input wire [               7:0] cfg_domain,
    input wire [              47:0] cfg_mac_addr,
    input wire [              31:0] cfg_ip_addr,
    input wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input wire [               7:0] cfg_log_sync_interval,
    input wire [               7:0] cfg_log_announce_interval,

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
  localparam [WORD_W-1:0] PTP_BASE_L2 = 6'd7;
  localparam [WORD_W-1:0] PTP_BASE_UDP = 6'd21;

  // message length in bytes
  localparam [15:0] LENGTH_SHORT = 16'd44;
  localparam [15:0] LENGTH_DELAY_RESP = 16'd54;
  localparam [15:0] LENGTH_ANNOUNCE = 16'd64;

  // header constants, big-endian
  localparam [47:0] MAC_PTP_L2 = 48'h011B19000000;
  localparam [47:0] MAC_PTP_IPV4 = 48'h01005E000181;
  localparam [31:0] IP_PTP_PRIMARY = 32'hE0000181;
  localparam [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] IP_VERSION_TOS = 16'h4500;
  localparam [15:0] IP_IDENTIFICATION = 16'h0000;
  localparam [15:0] IP_DONT_FRAGMENT = 16'h4000;
  localparam [15:0] IP_TTL_UDP = 16'h0111;
  localparam [15:0] IP_UDP_HEADER_BYTES = 16'd28;
  localparam [15:0] UDP_HEADER_BYTES = 16'd8;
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

  reg  [             15:0] m_tx_data_reg;
  reg                      m_tx_first_reg;
  reg                      m_tx_last_reg;
  reg  [    `SQ_TAG_W-1:0] m_tx_tag_reg;
  reg                      m_tx_tag_valid_reg;
  reg                      m_tx_valid_reg;

  // latched request
  reg                      busy_reg;
  reg                      transport_reg;
  reg  [              3:0] type_reg;
  reg  [             15:0] seq_reg;
  reg                      tag_valid_reg;
  reg  [     SQ_TAG_W-1:0] tag_reg;
  reg  [     SQ_SEC_W-1:0] sec_reg;
  reg  [      SQ_NS_W-1:0] ns_reg;
  reg  [      SQ_TI_W-1:0] correction_reg;
  reg  [ SQ_PORT_ID_W-1:0] requesting_reg;
  reg  [       WORD_W-1:0] word_reg;

  // latched Announce dataset
  reg  [              7:0] ann_priority1_reg;
  reg  [              7:0] ann_clock_class_reg;
  reg  [              7:0] ann_clock_accuracy_reg;
  reg  [             15:0] ann_variance_reg;
  reg  [              7:0] ann_priority2_reg;
  reg  [SQ_CLOCK_ID_W-1:0] ann_gm_identity_reg;
  reg  [             15:0] ann_steps_removed_reg;
  reg  [             15:0] ann_utc_offset_reg;
  reg  [              7:0] ann_time_source_reg;
  reg  [             15:0] ann_flags_reg;

  wire                     accept = req_valid && !busy_reg;
  wire                     advance = !m_tx_valid_reg || m_tx_ready;
  wire                     event_message = !type_reg[3];

  assign req_ready = !busy_reg;
  assign m_tx_keep = 2'b11;

  // per-type header values
  reg [15:0] message_length;
  reg [15:0] flags;
  reg [ 7:0] control;
  reg [ 7:0] log_interval;
  always @(*) begin
    message_length = LENGTH_SHORT;
    flags          = 16'h0000;
    control        = CONTROL_OTHER;
    log_interval   = cfg_log_sync_interval;
    case (type_reg)
      SQ_MSG_SYNC: begin
        flags   = FLAG_TWO_STEP;
        control = CONTROL_SYNC;
      end
      SQ_MSG_DELAY_REQ: begin
        control      = CONTROL_DELAY_REQ;
        log_interval = LOG_INTERVAL_UNSPECIFIED;
      end
      SQ_MSG_FOLLOW_UP: control = CONTROL_FOLLOW_UP;
      SQ_MSG_DELAY_RESP: begin
        message_length = LENGTH_DELAY_RESP;
        control        = CONTROL_DELAY_RESP;
      end
      SQ_MSG_ANNOUNCE: begin
        message_length = LENGTH_ANNOUNCE;
        flags          = ann_flags_reg;
        log_interval   = cfg_log_announce_interval;
      end
      default:          ;
    endcase
  end

  // frame geometry
  wire [WORD_W-1:0] ptp_base = transport_reg ? PTP_BASE_UDP : PTP_BASE_L2;
  wire [WORD_W-1:0] last_word = ptp_base + message_length[WORD_W:1] - 6'd1;
  wire [WORD_W-1:0] ptp_index = word_reg - ptp_base;
  wire [15:0] udp_length = UDP_HEADER_BYTES + message_length;
  wire [15:0] ip_length = IP_UDP_HEADER_BYTES + message_length;
  wire [15:0] udp_port = event_message ? UDP_PORT_EVENT : UDP_PORT_GENERAL;

  // IPv4 header checksum
  wire [19:0] ip_sum = {4'd0, IP_VERSION_TOS} + {4'd0, ip_length} + {4'd0, IP_IDENTIFICATION} +
      {4'd0, IP_DONT_FRAGMENT} + {4'd0, IP_TTL_UDP} + {4'd0, cfg_ip_addr[31:16]} +
      {4'd0, cfg_ip_addr[15:0]} + {4'd0, IP_PTP_PRIMARY[31:16]} + {4'd0, IP_PTP_PRIMARY[15:0]};
  wire [16:0] ip_fold = {1'b0, ip_sum[15:0]} + {13'd0, ip_sum[19:16]};

  // registered off the word path, it is first needed twelve words after the request
  reg [15:0] ip_checksum_reg;
  always @(posedge clk) begin
    ip_checksum_reg <= ~(ip_fold[15:0] +{15'd0, ip_fold[16]});
  end

  // network header words
  wire [47:0] dest_mac = transport_reg ? MAC_PTP_IPV4 : MAC_PTP_L2;
  reg  [15:0] header_word;
  always @(*) begin
    case (word_reg)
      6'd0: header_word = dest_mac[47:32];
      6'd1: header_word = dest_mac[31:16];
      6'd2: header_word = dest_mac[15:0];
      6'd3: header_word = cfg_mac_addr[47:32];
      6'd4: header_word = cfg_mac_addr[31:16];
      6'd5: header_word = cfg_mac_addr[15:0];
      6'd6: header_word = transport_reg ? ETHERTYPE_IPV4 : ETHERTYPE_PTP;
      6'd7: header_word = IP_VERSION_TOS;
      6'd8: header_word = ip_length;
      6'd9: header_word = IP_IDENTIFICATION;
      6'd10: header_word = IP_DONT_FRAGMENT;
      6'd11: header_word = IP_TTL_UDP;
      6'd12: header_word = ip_checksum_reg;
      6'd13: header_word = cfg_ip_addr[31:16];
      6'd14: header_word = cfg_ip_addr[15:0];
      6'd15: header_word = IP_PTP_PRIMARY[31:16];
      6'd16: header_word = IP_PTP_PRIMARY[15:0];
      6'd17: header_word = udp_port;
      6'd18: header_word = udp_port;
      6'd19: header_word = udp_length;
      default: header_word = 16'h0000;
    endcase
  end

  // PTP message words
  wire announce = type_reg == SQ_MSG_ANNOUNCE;
  reg [15:0] ptp_word;
  always @(*) begin
    case (ptp_index)
      6'd0: ptp_word = {4'd0, type_reg, MINOR_VERSION, VERSION};
      6'd1: ptp_word = message_length;
      6'd2: ptp_word = {cfg_domain, 8'd0};
      6'd3: ptp_word = flags;
      6'd4: ptp_word = correction_reg[63:48];
      6'd5: ptp_word = correction_reg[47:32];
      6'd6: ptp_word = correction_reg[31:16];
      6'd7: ptp_word = correction_reg[15:0];
      6'd10: ptp_word = cfg_clock_identity[63:48];
      6'd11: ptp_word = cfg_clock_identity[47:32];
      6'd12: ptp_word = cfg_clock_identity[31:16];
      6'd13: ptp_word = cfg_clock_identity[15:0];
      6'd14: ptp_word = PORT_NUMBER;
      6'd15: ptp_word = seq_reg;
      6'd16: ptp_word = {control, log_interval};
      6'd17: ptp_word = sec_reg[47:32];
      6'd18: ptp_word = sec_reg[31:16];
      6'd19: ptp_word = sec_reg[15:0];
      6'd20: ptp_word = {2'b00, ns_reg[29:16]};
      6'd21: ptp_word = ns_reg[15:0];
      6'd22: ptp_word = announce ? ann_utc_offset_reg : requesting_reg[79:64];
      6'd23: ptp_word = announce ? {8'd0, ann_priority1_reg} : requesting_reg[63:48];
      6'd24:
      ptp_word = announce ? {ann_clock_class_reg, ann_clock_accuracy_reg} : requesting_reg[47:32];
      6'd25: ptp_word = announce ? ann_variance_reg : requesting_reg[31:16];
      6'd26:
      ptp_word = announce ? {ann_priority2_reg, ann_gm_identity_reg[63:56]} : requesting_reg[15:0];
      6'd27: ptp_word = ann_gm_identity_reg[55:40];
      6'd28: ptp_word = ann_gm_identity_reg[39:24];
      6'd29: ptp_word = ann_gm_identity_reg[23:8];
      6'd30: ptp_word = {ann_gm_identity_reg[7:0], ann_steps_removed_reg[15:8]};
      6'd31: ptp_word = {ann_steps_removed_reg[7:0], ann_time_source_reg};
      default: ptp_word = 16'h0000;
    endcase
  end

  wire [15:0] word_be = (word_reg < ptp_base) ? header_word : ptp_word;

  // request latch
  always @(posedge clk) begin
    if (accept) begin
      transport_reg          <= cfg_transport;
      type_reg               <= req_type;
      seq_reg                <= req_seq;
      tag_valid_reg          <= req_tag_valid;
      tag_reg                <= req_tag;
      correction_reg         <= req_correction;
      requesting_reg         <= req_requesting;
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

      // Sync, Delay_Req and Announce carry a zero originTimestamp
      if (req_type == SQ_MSG_FOLLOW_UP || req_type == SQ_MSG_DELAY_RESP) begin
        sec_reg <= req_ts_sec;
        ns_reg  <= req_ts_ns;
      end else begin
        sec_reg <= 48'd0;
        ns_reg  <= 30'd0;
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
      m_tx_tag_reg       <= 3'd0;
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
