// Transparent clock writer of one direction. We write every frame that starts
// in transparent mode with the egress link up into the buffer two words past
// commit_ptr, one buffer word per bus word, with the RX timestamp and arrival
// cycle in place of the address and Ethertype words, and classify it on the
// way with one registered compare per word. In the cycle after the last word
// the registered flags decide. A frame we commit gets its two header words in
// front in the next two cycles and is pushed with the second, every other
// frame is rolled back, and a forwardable frame that is lost is counted once,
// flush before space.

`include "sq_widths.vh"

module sq_tc_ingress #(
    parameter integer ADDR_W = 10
) (
    input wire clk,
    input wire rst,

    input wire                        cfg_transparent,
    input wire                        egress_link_up,
    input wire                        flush,
    input wire                        step,
    input wire [`SQ_TC_ARRIVAL_W-1:0] cycle,

    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    // keep[0] is high on every word
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                1:0] s_rx_keep,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,
    // the buffer takes bits 1:0 of the seconds only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `SQ_TS_W-1:0] s_rx_ts,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       s_rx_ts_valid,

    input  wire [ADDR_W:0] release_ptr,
    output wire [ADDR_W:0] commit_ptr,

    output wire              wr_en,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [      15:0] wr_data,

    input  wire slots_full,
    output wire push_valid,
    output wire push_mark,

    output wire drop_space,
    output wire drop_flush
);

  `include "sq_defs.vh"

  localparam integer PTR_W = ADDR_W + 1;
  localparam integer WORDS_W = SQ_TC_LENGTH_W;
  localparam [WORDS_W-1:0] WORDS_MAX = {WORDS_W{1'b1}};

  // a frame of this many words fits the length field only with a half last word
  localparam [WORDS_W-1:0] WORDS_LIMIT = 11'd1024;

  // Frame word n holds bytes 2n and 2n + 1 with the earlier byte in bits 7:0,
  // so the constants below are the field bytes swapped.
  localparam [WORDS_W-1:0] WORD_DST_MID = 11'd1;
  localparam [WORDS_W-1:0] WORD_DST_LOW = 11'd2;
  localparam [WORDS_W-1:0] WORD_ETHERTYPE = 11'd6;
  localparam [WORDS_W-1:0] WORD_IP_FIRST = 11'd7;
  localparam [WORDS_W-1:0] WORD_IP_FRAGMENT = 11'd10;
  localparam [WORDS_W-1:0] WORD_IP_PROTOCOL = 11'd11;
  localparam [WORDS_W-1:0] WORD_IP_DST_HIGH = 11'd15;
  localparam [WORDS_W-1:0] WORD_IP_DST_LOW = 11'd16;
  localparam [WORDS_W-1:0] WORD_UDP_PORT_IPV4 = 11'd18;
  localparam [WORDS_W-1:0] WORD_IP6_NEXT_HEADER = 11'd10;
  localparam [WORDS_W-1:0] WORD_IP6_DST_SCOPE = 11'd19;
  localparam [WORDS_W-1:0] WORD_IP6_DST_LOW = 11'd26;
  localparam [WORDS_W-1:0] WORD_UDP_PORT_IPV6 = 11'd28;

  // destination, first word
  localparam [15:0] BUS_DST_HIGH_L2 = 16'h1B01;
  localparam [15:0] BUS_DST_HIGH_IPV4 = 16'h0001;
  localparam [15:0] BUS_DST_HIGH_IPV6 = 16'h3333;

  // Layer 2
  localparam [15:0] BUS_DST_MID_L2 = 16'h0019;
  localparam [15:0] BUS_DST_LOW_L2 = 16'h0000;
  localparam [15:0] BUS_ETHERTYPE_L2 = 16'hF788;

  // UDP/IPv4, 224.0.1.129
  localparam [15:0] BUS_DST_MID_IPV4 = 16'h005E;
  localparam [15:0] BUS_DST_LOW_IPV4 = 16'h8101;
  localparam [15:0] BUS_ETHERTYPE_IPV4 = 16'h0008;
  localparam [15:0] BUS_IP_VERSION_IHL = 16'h0045;
  localparam [15:0] MASK_IP_VERSION_IHL = 16'h00FF;
  // a whole datagram, more-fragments flag and offset 0, DF free
  localparam [15:0] BUS_IP_FRAGMENT = 16'h0000;
  localparam [15:0] MASK_IP_FRAGMENT = 16'hFF3F;
  localparam [15:0] BUS_IP_PROTOCOL = 16'h1100;
  localparam [15:0] MASK_IP_PROTOCOL = 16'hFF00;
  localparam [15:0] BUS_IP_DST_HIGH = 16'h00E0;
  localparam [15:0] BUS_IP_DST_LOW = 16'h8101;

  // UDP/IPv6, FF0X::181 with any scope X
  localparam [15:0] BUS_DST_MID_IPV6 = 16'h0000;
  localparam [15:0] BUS_DST_LOW_IPV6 = 16'h8101;
  localparam [15:0] BUS_ETHERTYPE_IPV6 = 16'hDD86;
  localparam [15:0] BUS_IP6_VERSION = 16'h0060;
  localparam [15:0] MASK_IP6_VERSION = 16'h00F0;
  localparam [15:0] BUS_IP6_NEXT_HEADER = 16'h0011;
  localparam [15:0] MASK_IP6_NEXT_HEADER = 16'h00FF;
  localparam [15:0] BUS_IP6_DST_SCOPE = 16'h00FF;
  localparam [15:0] MASK_IP6_DST_SCOPE = 16'hF0FF;
  localparam [15:0] BUS_IP6_DST_LOW = 16'h8101;

  // UDP ports 319 and 320, versionPTP 2
  localparam [15:0] BUS_PORT_EVENT = 16'h3F01;
  localparam [15:0] BUS_PORT_GENERAL = 16'h4001;
  localparam [15:0] BUS_PTP_VERSION = 16'h0200;
  localparam [15:0] MASK_PTP_VERSION = 16'h0F00;

  // frame words written with the RX timestamp and arrival
  localparam [WORDS_W-1:0] WORD_TS_NS_LOW = SQ_TC_WORD_TS_NS_LOW[WORDS_W-1:0];
  localparam [WORDS_W-1:0] WORD_TS_NS_HIGH = SQ_TC_WORD_TS_NS_HIGH[WORDS_W-1:0];
  localparam [WORDS_W-1:0] WORD_ARRIVAL = SQ_TC_WORD_ARRIVAL[WORDS_W-1:0];

  // word of the PTP header's first two bytes
  localparam [WORDS_W-1:0] WORD_PTP_L2 = 11'd7;
  localparam [WORDS_W-1:0] WORD_PTP_IPV4 = 11'd21;
  localparam [WORDS_W-1:0] WORD_PTP_IPV6 = 11'd31;

  // word of the last byte of the common header, and of the whole event message
  localparam [WORDS_W-1:0] WORD_HEADER_END_L2 = 11'd23;
  localparam [WORDS_W-1:0] WORD_HEADER_END_IPV4 = 11'd37;
  localparam [WORDS_W-1:0] WORD_HEADER_END_IPV6 = 11'd47;
  localparam [WORDS_W-1:0] WORD_EVENT_END_L2 = 11'd28;
  localparam [WORDS_W-1:0] WORD_EVENT_END_IPV4 = 11'd42;
  localparam [WORDS_W-1:0] WORD_EVENT_END_IPV6 = 11'd52;

  // frame tracking
  reg in_frame_reg;
  reg end_reg;
  reg [WORDS_W-1:0] word_count_reg;
  reg half_reg;
  reg status_clean_reg;

  // classification
  reg [SQ_TRANSPORT_W-1:0] transport_reg;
  reg match_reg;
  reg event_reg;
  reg header_whole_reg;
  reg event_whole_reg;

  // storage and loss
  reg tracked_reg;
  reg link_down_reg;
  reg blocked_reg;
  reg storing_reg;
  reg full_reg;
  reg flushed_reg;
  reg mark_reg;
  reg [PTR_W-1:0] commit_ptr_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [ADDR_W-1:0] start_ptr_reg;
  reg wr_en_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [15:0] wr_data_reg;

  // header writes of the frame being committed
  reg header_first_reg;
  reg header_second_reg;
  reg header_live_reg;
  reg commit_mark_reg;

  // taken with the first word stored
  reg ts_valid_reg;
  reg [SQ_TC_TS_SEC_W-1:0] ts_sec_reg;
  reg [SQ_NS_W-1:0] ts_ns_reg;
  reg [SQ_TC_ARRIVAL_W-1:0] arrival_reg;

  wire accept = s_rx_valid && (s_rx_first || in_frame_reg);
  wire accept_first = s_rx_valid && s_rx_first;
  wire accept_next = s_rx_valid && !s_rx_first && in_frame_reg;

  // decision on the frame that ended last cycle
  wire oversize = word_count_reg > WORDS_LIMIT || (word_count_reg == WORDS_LIMIT && !half_reg);
  wire forwardable = tracked_reg && match_reg && header_whole_reg && status_clean_reg;
  wire flush_hit = link_down_reg || flushed_reg || flush;
  wire space_hit = full_reg || blocked_reg || oversize || slots_full;
  wire commit_now = end_reg && forwardable && !flush_hit && !space_hit;

  // The header writes take the write port in the two cycles after the
  // decision, and a frame that starts in the decision cycle would need it in
  // the first of them, so no frame starts to be stored in any of the three.
  wire header_busy = commit_now || header_first_reg || header_second_reg;
  wire header_flush = header_live_reg && (header_first_reg || header_second_reg) && flush;

  // The first frame word goes after the two header words, so the room check
  // of the first word covers all three.
  wire [PTR_W-1:0] first_ptr = commit_ptr_reg + SQ_TC_HEADER_WORDS[PTR_W-1:0];
  wire [PTR_W-1:0] word_ptr = s_rx_first ? first_ptr : write_ptr_reg;
  wire [PTR_W-1:0] word_room = word_ptr - release_ptr;
  wire buffer_full = word_room[ADDR_W];
  wire store_wanted = s_rx_first ? cfg_transparent && egress_link_up && !header_busy : storing_reg;
  wire store_word = accept && store_wanted && !flush && !buffer_full;
  wire store_first = store_word && s_rx_first;

  // frame position
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg     <= 1'b0;
      end_reg          <= 1'b0;
      word_count_reg   <= {WORDS_W{1'b0}};
      half_reg         <= 1'b0;
      status_clean_reg <= 1'b0;
    end else begin
      end_reg <= accept && s_rx_last;
      if (accept) begin
        in_frame_reg <= !s_rx_last;
        if (s_rx_first) begin
          word_count_reg <= {{(WORDS_W - 1) {1'b0}}, 1'b1};
        end else if (word_count_reg != WORDS_MAX) begin
          word_count_reg <= word_count_reg + 1'b1;
        end
        if (s_rx_last) begin
          half_reg         <= !s_rx_keep[1];
          status_clean_reg <= s_rx_status == {SQ_RX_STATUS_W{1'b0}};
        end
      end
    end
  end

  // expected bus word of the transport found at word 0
  reg        check;
  reg [15:0] expected;
  reg [15:0] expected_mask;
  reg        port_word;
  reg        ptp_word;
  reg        header_end_word;
  reg        event_end_word;

  always @(*) begin
    check           = 1'b1;
    expected        = 16'h0000;
    expected_mask   = 16'hFFFF;
    port_word       = 1'b0;
    ptp_word        = 1'b0;
    header_end_word = 1'b0;
    event_end_word  = 1'b0;
    case (transport_reg)
      SQ_TRANSPORT_IPV4: begin
        ptp_word        = word_count_reg == WORD_PTP_IPV4;
        header_end_word = word_count_reg == WORD_HEADER_END_IPV4;
        event_end_word  = word_count_reg == WORD_EVENT_END_IPV4;
        case (word_count_reg)
          WORD_DST_MID:     expected = BUS_DST_MID_IPV4;
          WORD_DST_LOW:     expected = BUS_DST_LOW_IPV4;
          WORD_ETHERTYPE:   expected = BUS_ETHERTYPE_IPV4;
          WORD_IP_FIRST: begin
            expected      = BUS_IP_VERSION_IHL;
            expected_mask = MASK_IP_VERSION_IHL;
          end
          WORD_IP_FRAGMENT: begin
            expected      = BUS_IP_FRAGMENT;
            expected_mask = MASK_IP_FRAGMENT;
          end
          WORD_IP_PROTOCOL: begin
            expected      = BUS_IP_PROTOCOL;
            expected_mask = MASK_IP_PROTOCOL;
          end
          WORD_IP_DST_HIGH: expected = BUS_IP_DST_HIGH;
          WORD_IP_DST_LOW:  expected = BUS_IP_DST_LOW;
          WORD_UDP_PORT_IPV4: begin
            expected  = BUS_PORT_EVENT;
            port_word = 1'b1;
          end
          WORD_PTP_IPV4: begin
            expected      = BUS_PTP_VERSION;
            expected_mask = MASK_PTP_VERSION;
          end
          default:          check = 1'b0;
        endcase
      end
      SQ_TRANSPORT_IPV6: begin
        ptp_word        = word_count_reg == WORD_PTP_IPV6;
        header_end_word = word_count_reg == WORD_HEADER_END_IPV6;
        event_end_word  = word_count_reg == WORD_EVENT_END_IPV6;
        case (word_count_reg)
          WORD_DST_MID:     expected = BUS_DST_MID_IPV6;
          WORD_DST_LOW:     expected = BUS_DST_LOW_IPV6;
          WORD_ETHERTYPE:   expected = BUS_ETHERTYPE_IPV6;
          WORD_IP_FIRST: begin
            expected      = BUS_IP6_VERSION;
            expected_mask = MASK_IP6_VERSION;
          end
          WORD_IP6_NEXT_HEADER: begin
            expected      = BUS_IP6_NEXT_HEADER;
            expected_mask = MASK_IP6_NEXT_HEADER;
          end
          WORD_IP6_DST_SCOPE: begin
            expected      = BUS_IP6_DST_SCOPE;
            expected_mask = MASK_IP6_DST_SCOPE;
          end
          WORD_IP6_DST_LOW: expected = BUS_IP6_DST_LOW;
          WORD_UDP_PORT_IPV6: begin
            expected  = BUS_PORT_EVENT;
            port_word = 1'b1;
          end
          WORD_PTP_IPV6: begin
            expected      = BUS_PTP_VERSION;
            expected_mask = MASK_PTP_VERSION;
          end
          // zero words of the group address
          default: begin
            check = word_count_reg > WORD_IP6_DST_SCOPE && word_count_reg < WORD_IP6_DST_LOW;
          end
        endcase
      end
      default: begin
        ptp_word        = word_count_reg == WORD_PTP_L2;
        header_end_word = word_count_reg == WORD_HEADER_END_L2;
        event_end_word  = word_count_reg == WORD_EVENT_END_L2;
        case (word_count_reg)
          WORD_DST_MID:   expected = BUS_DST_MID_L2;
          WORD_DST_LOW:   expected = BUS_DST_LOW_L2;
          WORD_ETHERTYPE: expected = BUS_ETHERTYPE_L2;
          WORD_PTP_L2: begin
            expected      = BUS_PTP_VERSION;
            expected_mask = MASK_PTP_VERSION;
          end
          default:        check = 1'b0;
        endcase
      end
    endcase
  end

  wire word_match = ((s_rx_data ^ expected) & expected_mask) == 16'h0000 ||
      (port_word && s_rx_data == BUS_PORT_GENERAL);

  // classification, one compare per word
  always @(posedge clk) begin
    if (rst) begin
      transport_reg    <= SQ_TRANSPORT_L2;
      match_reg        <= 1'b0;
      event_reg        <= 1'b0;
      header_whole_reg <= 1'b0;
      event_whole_reg  <= 1'b0;
    end else if (accept_first) begin
      header_whole_reg <= 1'b0;
      event_whole_reg  <= 1'b0;
      event_reg        <= 1'b0;
      match_reg        <= 1'b1;
      case (s_rx_data)
        BUS_DST_HIGH_L2: transport_reg <= SQ_TRANSPORT_L2;
        BUS_DST_HIGH_IPV4: transport_reg <= SQ_TRANSPORT_IPV4;
        BUS_DST_HIGH_IPV6: transport_reg <= SQ_TRANSPORT_IPV6;
        default: match_reg <= 1'b0;
      endcase
    end else if (accept_next) begin
      if (check && !word_match) begin
        match_reg <= 1'b0;
      end
      if (ptp_word) begin
        event_reg <= s_rx_data[3:1] == 3'd0;
      end
      if (header_end_word) begin
        header_whole_reg <= s_rx_keep[1];
      end
      if (event_end_word) begin
        event_whole_reg <= s_rx_keep[1];
      end
    end
  end

  // storage, and what the frame met on the way
  always @(posedge clk) begin
    if (rst) begin
      tracked_reg   <= 1'b0;
      link_down_reg <= 1'b0;
      blocked_reg   <= 1'b0;
      storing_reg   <= 1'b0;
      full_reg      <= 1'b0;
      flushed_reg   <= 1'b0;
      mark_reg      <= 1'b0;
    end else begin
      if (accept_first) begin
        tracked_reg   <= cfg_transparent;
        link_down_reg <= cfg_transparent && !egress_link_up;
        blocked_reg   <= header_busy;
        flushed_reg   <= flush;
        mark_reg      <= step;
      end else begin
        flushed_reg <= flushed_reg || flush;
        mark_reg    <= mark_reg || step;
      end
      if (accept) begin
        storing_reg <= store_word;
        if (s_rx_first) begin
          full_reg <= store_wanted && buffer_full;
        end else if (store_wanted && buffer_full) begin
          full_reg <= 1'b1;
        end
      end
    end
  end

  // header writes and push
  always @(posedge clk) begin
    if (rst) begin
      header_first_reg  <= 1'b0;
      header_second_reg <= 1'b0;
      header_live_reg   <= 1'b0;
      commit_mark_reg   <= 1'b0;
    end else begin
      header_first_reg  <= commit_now;
      header_second_reg <= header_first_reg;
      if (commit_now) begin
        header_live_reg <= 1'b1;
        commit_mark_reg <= mark_reg || step;
      end else begin
        header_live_reg <= header_live_reg && header_first_reg && !flush;
        commit_mark_reg <= commit_mark_reg || step;
      end
    end
  end

  // frame word contents
  wire [SQ_TC_ARRIVAL_HIGH_W-1:0] arrival_high =
      arrival_reg[SQ_TC_ARRIVAL_LOW_W+:SQ_TC_ARRIVAL_HIGH_W];
  wire [15:0] header_first_word;
  wire [15:0] header_second_word;
  reg [15:0] frame_word;

  always @(*) begin
    if (s_rx_first) begin
      frame_word = s_rx_ts[SQ_FRAC_W-1:0];
    end else begin
      case (word_count_reg)
        WORD_TS_NS_LOW:  frame_word = ts_ns_reg[15:0];
        WORD_TS_NS_HIGH: frame_word = {ts_sec_reg, ts_ns_reg[SQ_NS_W-1:16]};
        WORD_ARRIVAL:    frame_word = arrival_reg[SQ_TC_ARRIVAL_LOW_W-1:0];
        default:         frame_word = s_rx_data;
      endcase
    end
  end

  // write port
  always @(posedge clk) begin
    if (rst) begin
      commit_ptr_reg <= {PTR_W{1'b0}};
      write_ptr_reg  <= {PTR_W{1'b0}};
      start_ptr_reg  <= {ADDR_W{1'b0}};
      wr_en_reg      <= 1'b0;
    end else begin
      wr_en_reg <= store_word || commit_now || (header_live_reg && header_first_reg && !flush);
      if (push_valid) begin
        commit_ptr_reg <= write_ptr_reg;
      end
      if (store_first) begin
        start_ptr_reg <= commit_ptr_reg[ADDR_W-1:0];
      end
      if (store_word) begin
        write_ptr_reg <= word_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_now) begin
      wr_addr_reg <= start_ptr_reg;
      wr_data_reg <= header_first_word;
    end else if (header_first_reg) begin
      wr_addr_reg <= start_ptr_reg + 1'b1;
      wr_data_reg <= header_second_word;
    end else if (store_word) begin
      wr_addr_reg <= word_ptr[ADDR_W-1:0];
      wr_data_reg <= frame_word;
    end
  end

  // RX timestamp and arrival cycle
  // They change only with a stored first word, so a frame turned away during
  // the header writes leaves the ones of the frame being committed.
  always @(posedge clk) begin
    if (rst) begin
      ts_valid_reg <= 1'b0;
    end else if (store_first) begin
      ts_valid_reg <= s_rx_ts_valid;
    end
  end

  always @(posedge clk) begin
    if (store_first) begin
      ts_sec_reg  <= s_rx_ts[SQ_TS_SEC_LSB+:SQ_TC_TS_SEC_W];
      ts_ns_reg   <= s_rx_ts[SQ_TS_NS_LSB+:SQ_NS_W];
      arrival_reg <= cycle;
    end
  end

  // header words
  // Modulo the field width, which holds every frame that is not oversize.
  wire [SQ_TC_LENGTH_W-1:0] length_bytes =
      {word_count_reg[WORDS_W-2:0], 1'b0} - {{(SQ_TC_LENGTH_W - 1) {1'b0}}, half_reg};

  assign header_first_word[SQ_TC_H0_LENGTH_LSB+:SQ_TC_LENGTH_W] = length_bytes;
  assign header_first_word[SQ_TC_H0_TRANSPORT_LSB+:SQ_TRANSPORT_W] = transport_reg;
  assign header_first_word[SQ_TC_H0_CORRECT] = event_reg && event_whole_reg;
  assign header_first_word[SQ_TC_H0_TS_VALID] = ts_valid_reg;
  assign header_first_word[15] = 1'b0;
  assign header_second_word = {{(16 - SQ_TC_ARRIVAL_HIGH_W) {1'b0}}, arrival_high};

  assign push_valid = header_live_reg && header_second_reg && !flush;
  assign push_mark = commit_mark_reg || step;
  assign drop_flush = (end_reg && forwardable && flush_hit) || header_flush;
  assign drop_space = end_reg && forwardable && !flush_hit && space_hit;

  // A flush in a header cycle takes back the header write already on the
  // port, because the frame will not be committed.
  assign commit_ptr = commit_ptr_reg;
  assign wr_en = wr_en_reg && !header_flush;
  assign wr_addr = wr_addr_reg;
  assign wr_data = wr_data_reg;

endmodule
