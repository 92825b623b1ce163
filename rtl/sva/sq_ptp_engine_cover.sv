// Cover points of one port's frame engine: message types per transport and header corners
module sq_ptp_engine_cover (
    input wire        clk,
    input wire        rst,
    input wire        s_rx_valid,
    input wire        s_rx_first,
    input wire        s_rx_last,
    input wire [15:0] s_rx_data,
    input wire [ 3:0] s_rx_status,
    input wire        m_tx_valid,
    input wire        m_tx_ready,
    input wire        m_tx_first,
    input wire        m_tx_last,
    input wire [15:0] m_tx_data
);

  localparam [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [7:0] IP_PROTOCOL_UDP = 8'd17;

  // transport codes of the cover bins
  localparam [1:0] TRANSPORT_OTHER = 2'd0;
  localparam [1:0] TRANSPORT_L2 = 2'd1;
  localparam [1:0] TRANSPORT_UDP = 2'd2;

  // Frame fields, picked from the 16-bit words as they pass (earlier byte in
  // bits 7:0). The UDP offsets assume a 20-byte IPv4 header, as the block
  // sends and accepts no options.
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
  } fields_t;

  function automatic fields_t pick(input fields_t fields, input int index, input logic [15:0] data);
    fields_t next = fields;
    case (index)
      6: next.ethertype = {data[7:0], data[15:8]};
      7: next.l2_type = data[3:0];
      11: begin
        next.l2_negative = data[7];
        next.ip_protocol = data[15:8];
      end
      18: next.udp_port = {data[7:0], data[15:8]};
      21: next.udp_type = data[3:0];
      22: next.l2_seq_id = {data[7:0], data[15:8]};
      25: next.udp_negative = data[7];
      36: next.udp_seq_id = {data[7:0], data[15:8]};
      default: ;
    endcase
    return next;
  endfunction

  function automatic logic [1:0] transport_of(input fields_t fields);
    if (fields.ethertype == ETHERTYPE_PTP) return TRANSPORT_L2;
    if (fields.ethertype == ETHERTYPE_IPV4 && fields.ip_protocol == IP_PROTOCOL_UDP &&
        (fields.udp_port == 16'd319 || fields.udp_port == 16'd320))
      return TRANSPORT_UDP;
    return TRANSPORT_OTHER;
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

  always_ff @(posedge clk) begin
    rx_done <= 1'b0;
    if (rst) begin
      rx_index  <= 0;
      rx_fields <= '0;
    end else if (s_rx_valid) begin
      if (s_rx_first) begin
        rx_fields <= pick('0, 0, s_rx_data);
        rx_index  <= 1;
      end else begin
        rx_fields <= pick(rx_fields, rx_index, s_rx_data);
        rx_index  <= rx_index + 1;
      end
      if (s_rx_last && s_rx_status == 4'd0) begin
        rx_frame <= s_rx_first ? pick('0, 0, s_rx_data) : pick(rx_fields, rx_index, s_rx_data);
        rx_done  <= 1'b1;
      end
    end
  end

  always_comb begin
    rx_transport = transport_of(rx_frame);
    rx_type      = rx_transport == TRANSPORT_UDP ? rx_frame.udp_type : rx_frame.l2_type;
    rx_negative  = rx_transport == TRANSPORT_UDP ? rx_frame.udp_negative : rx_frame.l2_negative;
    rx_seq_id    = rx_transport == TRANSPORT_UDP ? rx_frame.udp_seq_id : rx_frame.l2_seq_id;
  end

  // transmit side
  fields_t       tx_fields;
  int            tx_index;
  fields_t       tx_frame;
  logic          tx_done;
  logic    [1:0] tx_transport;
  logic    [3:0] tx_type;
  logic          tx_negative;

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
    tx_type      = tx_transport == TRANSPORT_UDP ? tx_frame.udp_type : tx_frame.l2_type;
    tx_negative  = tx_transport == TRANSPORT_UDP ? tx_frame.udp_negative : tx_frame.l2_negative;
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
    }
    negative_correction: coverpoint tx_type iff (tx_negative) {bins delay_resp = {4'h9};}
  endgroup

  covergroup cg_ptp_sequence @(posedge clk iff (sync_wrap));
    sync_id_wrap: coverpoint sync_wrap {bins wrap = {1'b1};}
  endgroup

  cg_ptp_rx_message rx_message = new();
  cg_ptp_tx_message tx_message = new();
  cg_ptp_sequence   sequence_wrap = new();

endmodule

bind sq_ptp_engine sq_ptp_engine_cover cover_inst (
    .clk        (clk),
    .rst        (rst),
    .s_rx_valid (s_rx_valid),
    .s_rx_first (s_rx_first),
    .s_rx_last  (s_rx_last),
    .s_rx_data  (s_rx_data),
    .s_rx_status(s_rx_status),
    .m_tx_valid (m_tx_valid),
    .m_tx_ready (m_tx_ready),
    .m_tx_first (m_tx_first),
    .m_tx_last  (m_tx_last),
    .m_tx_data  (m_tx_data)
);
