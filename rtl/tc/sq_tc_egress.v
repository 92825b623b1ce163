// Reader of one forwarding direction. The head stage takes the oldest frame
// with its step mark, reads its two header words and arrival word from the
// buffer, and for an event frame also its timestamp, checksum and
// correctionField words, then checks it in every cycle and offers it to MAC
// TX. At selection the frame moves to the send stage, which gives the
// transport's address and Ethertype words from constants and reads the rest
// a few words ahead of MAC TX with the corrected words put in, while the head
// stage fetches the next frame in the cycles the send stage leaves free.
`include "sq_widths.vh"

module sq_tc_egress #(
    parameter integer ADDR_W = 10,
    parameter integer SLOTS_LOG2 = 5
) (
    input wire clk,
    input wire rst,

    input wire                          cfg_transparent,
    input wire [`SQ_TC_RESIDENCE_W-1:0] cfg_max_residence,
    input wire [                  31:0] cfg_tx_delay,
    input wire [                  31:0] cfg_rx_delay,
    input wire                          egress_link_up,
    input wire                          step,
    input wire [  `SQ_TC_ARRIVAL_W-1:0] cycle,
    input wire                          flush,

    input  wire [    ADDR_W:0] commit_ptr,
    output wire [    ADDR_W:0] release_ptr,
    input  wire [SLOTS_LOG2:0] frame_count,

    input  wire head_valid,
    output wire head_ready,
    input  wire head_mark,

    output wire              rd_en,
    output wire [ADDR_W-1:0] rd_addr,
    input  wire [      15:0] rd_data,

    output wire        m_fwd_valid,
    input  wire        m_fwd_ready,
    output wire [15:0] m_fwd_data,
    output wire        m_fwd_first,
    output wire        m_fwd_last,
    output wire [ 1:0] m_fwd_keep,

    input wire                fwd_select,
    input wire [`SQ_TS_W-1:0] fwd_egress_ts,

    output wire                inc_fwd,
    output wire                inc_corrected,
    output wire                inc_drop_ts,
    output wire                inc_drop_age,
    output wire                drop_flush,
    output wire                residence_valid,
    output wire [`SQ_TI_W-1:0] residence,

    output wire reader_held,
    output wire reader_sending
);

  `include "sq_defs.vh"

  localparam integer PTR_W = ADDR_W + 1;
  localparam integer LENGTH_W = SQ_TC_LENGTH_W;
  localparam integer NS_LOW_W = 16;
  localparam integer NS_HIGH_W = SQ_NS_W - NS_LOW_W;
  localparam integer TIME_SEC_LSB = NS_HIGH_W;
  localparam [3:0] QUEUE_DEPTH = 4'd4;
  localparam [LENGTH_W-1:0] HEADER_WORDS = SQ_TC_HEADER_WORDS[LENGTH_W-1:0];

  // frame words held in the buffer in place of fixed ones
  localparam [LENGTH_W-1:0] FRAC_WORD = SQ_TC_WORD_TS_FRAC[LENGTH_W-1:0];
  localparam [LENGTH_W-1:0] NS_LOW_WORD = SQ_TC_WORD_TS_NS_LOW[LENGTH_W-1:0];
  localparam [LENGTH_W-1:0] NS_HIGH_WORD = SQ_TC_WORD_TS_NS_HIGH[LENGTH_W-1:0];
  localparam [LENGTH_W-1:0] TYPE_WORD = SQ_TC_WORD_ARRIVAL[LENGTH_W-1:0];
  localparam [LENGTH_W-1:0] ADDRESS_WORDS = 11'd3;

  localparam [LENGTH_W-1:0] L2_CORRECTION_WORD = 11'd11;
  localparam [LENGTH_W-1:0] IPV4_CORRECTION_WORD = 11'd25;
  localparam [LENGTH_W-1:0] IPV6_CORRECTION_WORD = 11'd35;
  localparam [LENGTH_W-1:0] IPV4_CHECKSUM_WORD = 11'd20;
  localparam [LENGTH_W-1:0] IPV6_CHECKSUM_WORD = 11'd30;

  // group addresses and Ethertypes, earlier byte low
  localparam [15:0] L2_ADDRESS_0 = 16'h1B01;
  localparam [15:0] L2_ADDRESS_1 = 16'h0019;
  localparam [15:0] L2_ADDRESS_2 = 16'h0000;
  localparam [15:0] L2_TYPE = 16'hF788;
  localparam [15:0] IPV4_ADDRESS_0 = 16'h0001;
  localparam [15:0] IPV4_ADDRESS_1 = 16'h005E;
  localparam [15:0] IPV4_ADDRESS_2 = 16'h8101;
  localparam [15:0] IPV4_TYPE = 16'h0008;
  localparam [15:0] IPV6_ADDRESS_0 = 16'h3333;
  localparam [15:0] IPV6_ADDRESS_1 = 16'h0000;
  localparam [15:0] IPV6_ADDRESS_2 = 16'h8101;
  localparam [15:0] IPV6_TYPE = 16'hDD86;

  localparam [1:0] HEAD_EMPTY = 2'd0;
  localparam [1:0] HEAD_HEADER = 2'd1;
  localparam [1:0] HEAD_FETCH = 2'd2;
  localparam [1:0] HEAD_READY = 2'd3;

  // head fetches in order, the event words only for an event frame
  localparam [3:0] FETCH_HEADER = 4'd0;
  localparam [3:0] FETCH_ARRIVAL_HIGH = 4'd1;
  localparam [3:0] FETCH_ARRIVAL_LOW = 4'd2;
  localparam [3:0] FETCH_FRAC = 4'd3;
  localparam [3:0] FETCH_NS_LOW = 4'd4;
  localparam [3:0] FETCH_NS_HIGH = 4'd5;
  localparam [3:0] FETCH_CHECKSUM = 4'd6;
  localparam [3:0] FETCH_CORRECTION = 4'd7;
  localparam [3:0] FETCH_LAST = 4'd10;
  localparam [3:0] FETCH_DONE = 4'd11;

  localparam [SQ_TC_RESIDENCE_W-1:0] RESIDENCE_LIMIT = 30'd999999999;

  // head stage
  reg  [                  1:0] head_state_reg;
  reg  [            PTR_W-1:0] head_ptr_reg;
  reg  [           ADDR_W-1:0] head_start_reg;
  reg  [         LENGTH_W-1:0] head_length_reg;
  reg  [   SQ_TRANSPORT_W-1:0] head_transport_reg;
  reg                          head_correct_reg;
  reg                          head_ts_valid_reg;
  reg  [   SQ_TC_TS_SEC_W-1:0] head_sec_reg;
  reg  [          SQ_NS_W-1:0] head_ns_reg;
  reg  [        SQ_FRAC_W-1:0] head_frac_reg;
  reg  [  SQ_TC_ARRIVAL_W-1:0] head_arrival_reg;
  reg                          head_mark_reg;
  reg  [                  3:0] fetch_index_reg;
  reg  [                  3:0] fetch_next;
  reg  [                 15:0] old_checksum_reg;
  reg  [          SQ_TI_W-1:0] old_correction_reg;
  reg                          head_return_reg;
  reg  [                  3:0] head_return_index_reg;
  wire [                  1:0] return_slot;
  reg  [           ADDR_W-1:0] fetch_offset;
  reg  [         LENGTH_W-1:0] correction_word;
  reg  [         LENGTH_W-1:0] checksum_word;
  wire                         head_udp;
  wire                         pop;
  wire                         head_read;
  wire [           ADDR_W-1:0] head_base;
  wire [           ADDR_W-1:0] head_read_addr;
  wire                         header_return;
  wire [         LENGTH_W-1:0] return_length;
  wire [         LENGTH_W-1:0] return_words;
  reg  [            PTR_W-1:0] read_end_reg;

  // checks
  reg  [SQ_TC_RESIDENCE_W-1:0] limit_reg;
  wire [  SQ_TC_ARRIVAL_W-1:0] age;
  wire                         too_old;
  wire                         held;
  wire                         checked;
  wire                         drop_ts;
  wire                         drop_age;
  wire                         offer;
  wire                         select;

  // send stage
  reg                          send_reg;
  reg  [            PTR_W-1:0] send_ptr_reg;
  reg  [         LENGTH_W-1:0] send_words_reg;
  reg                          send_odd_reg;
  reg                          send_correct_reg;
  reg                          send_udp_reg;
  reg  [   SQ_TRANSPORT_W-1:0] send_transport_reg;
  reg  [         LENGTH_W-1:0] send_correction_word_reg;
  reg  [         LENGTH_W-1:0] send_checksum_word_reg;
  reg  [         LENGTH_W-1:0] out_index_reg;
  reg  [           ADDR_W-1:0] read_addr_reg;
  reg  [         LENGTH_W-1:0] read_left_reg;
  reg                          send_return_reg;
  reg  [                 15:0] queue_reg                [0:QUEUE_DEPTH-1];
  reg  [                  1:0] queue_wr_reg;
  reg  [                  1:0] queue_rd_reg;
  reg  [                  2:0] queue_count_reg;
  wire                         send_read;
  wire                         pull;
  wire                         queue_pop;
  wire [         LENGTH_W-1:0] next_index;
  wire [         LENGTH_W-1:0] next_offset;
  reg                          out_address_reg;
  reg                          out_type_reg;
  reg                          out_last_reg;
  reg                          out_correction_reg;
  reg  [                  1:0] out_slot_reg;
  reg                          out_checksum_reg;
  reg  [                 15:0] out_data;
  reg  [                 15:0] send_address;
  reg  [                 15:0] send_type;
  reg  [                 15:0] head_address;

  // corrected words
  reg                          correct_start_reg;
  wire [          SQ_TI_W-1:0] new_correction;
  wire [                 15:0] new_checksum;

  // checks of the head frame
  // The limit changes only at a commit, so its clamp is registered.
  always @(posedge clk) begin
    if (rst) begin
      limit_reg <= RESIDENCE_LIMIT;
    end else begin
      limit_reg <= (cfg_max_residence > RESIDENCE_LIMIT) ? RESIDENCE_LIMIT : cfg_max_residence;
    end
  end

  assign age = cycle - head_arrival_reg;
  assign too_old = {age, 4'd0} > limit_reg;
  assign held = head_state_reg != HEAD_EMPTY;
  assign checked = head_state_reg == HEAD_FETCH || head_state_reg == HEAD_READY;
  assign drop_flush = held && flush;
  // A step marks the frame from its own cycle, so it takes precedence over an
  // age drop in that cycle as the order of drop reasons asks.
  assign drop_ts = checked && !flush && head_correct_reg &&
      (!head_ts_valid_reg || head_mark_reg || step);
  assign drop_age = checked && !flush && !drop_ts && too_old;

  assign offer = (head_state_reg == HEAD_READY) && !send_reg && cfg_transparent &&
      egress_link_up && !flush && !too_old &&
      !(head_correct_reg && (step || head_mark_reg || !head_ts_valid_reg));
  assign select = fwd_select && offer;

  // head fetch addresses
  assign head_udp = head_transport_reg != SQ_TRANSPORT_L2;

  always @* begin
    case (head_transport_reg)
      SQ_TRANSPORT_IPV4: begin
        correction_word = IPV4_CORRECTION_WORD;
        checksum_word   = IPV4_CHECKSUM_WORD;
      end
      SQ_TRANSPORT_IPV6: begin
        correction_word = IPV6_CORRECTION_WORD;
        checksum_word   = IPV6_CHECKSUM_WORD;
      end
      default: begin
        correction_word = L2_CORRECTION_WORD;
        checksum_word   = L2_CORRECTION_WORD;
      end
    endcase

    case (fetch_index_reg)
      FETCH_HEADER: fetch_offset = {ADDR_W{1'b0}};
      FETCH_ARRIVAL_HIGH: fetch_offset = {{(ADDR_W - 1) {1'b0}}, 1'b1};
      FETCH_ARRIVAL_LOW: fetch_offset = HEADER_WORDS[ADDR_W-1:0] + TYPE_WORD[ADDR_W-1:0];
      FETCH_FRAC: fetch_offset = HEADER_WORDS[ADDR_W-1:0] + FRAC_WORD[ADDR_W-1:0];
      FETCH_NS_LOW: fetch_offset = HEADER_WORDS[ADDR_W-1:0] + NS_LOW_WORD[ADDR_W-1:0];
      FETCH_NS_HIGH: fetch_offset = HEADER_WORDS[ADDR_W-1:0] + NS_HIGH_WORD[ADDR_W-1:0];
      FETCH_CHECKSUM: fetch_offset = HEADER_WORDS[ADDR_W-1:0] + checksum_word[ADDR_W-1:0];
      default:
      fetch_offset = HEADER_WORDS[ADDR_W-1:0] + correction_word[ADDR_W-1:0] +
          {{(ADDR_W - 4) {1'b0}}, fetch_index_reg - FETCH_CORRECTION};
    endcase

    // The header word is back before the arrival word is read, so the frame
    // kind is known when the event words would start.
    case (fetch_index_reg)
      FETCH_ARRIVAL_LOW: fetch_next = head_correct_reg ? FETCH_FRAC : FETCH_DONE;
      FETCH_NS_HIGH: fetch_next = head_udp ? FETCH_CHECKSUM : FETCH_CORRECTION;
      FETCH_LAST: fetch_next = FETCH_DONE;
      default: fetch_next = fetch_index_reg + 1'b1;
    endcase
  end

  // A frame taken in this cycle is read at once from the next-frame pointer.
  assign head_ready = (head_state_reg == HEAD_EMPTY) && !flush;
  assign pop = head_valid && head_ready;
  assign head_base = held ? head_start_reg : read_end_reg[ADDR_W-1:0];
  assign head_read_addr = head_base + fetch_offset;
  assign head_read = (pop || head_state_reg == HEAD_HEADER || head_state_reg == HEAD_FETCH) &&
      fetch_index_reg != FETCH_DONE && !send_read;

  // correctionField word of a return
  assign return_slot = head_return_index_reg[1:0] - FETCH_CORRECTION[1:0];
  assign header_return = head_return_reg && head_state_reg == HEAD_HEADER &&
      head_return_index_reg == FETCH_HEADER;
  assign return_length = rd_data[SQ_TC_H0_LENGTH_LSB+:LENGTH_W];
  assign return_words = (return_length + 1'b1) >> 1;

  // head stage
  always @(posedge clk) begin
    if (rst) begin
      head_state_reg        <= HEAD_EMPTY;
      head_mark_reg         <= 1'b0;
      fetch_index_reg       <= FETCH_HEADER;
      head_return_reg       <= 1'b0;
      head_return_index_reg <= FETCH_HEADER;
    end else begin
      head_return_reg       <= head_read;
      head_return_index_reg <= fetch_index_reg;
      head_mark_reg         <= (pop ? head_mark : head_mark_reg) || step;

      if (pop) begin
        head_state_reg <= HEAD_HEADER;
      end else if (drop_flush || drop_ts || drop_age || select) begin
        head_state_reg <= HEAD_EMPTY;
      end else if (head_return_reg && head_state_reg == HEAD_HEADER &&
                   head_return_index_reg == FETCH_ARRIVAL_LOW) begin
        head_state_reg <= head_correct_reg ? HEAD_FETCH : HEAD_READY;
      end else if (head_return_reg && head_state_reg == HEAD_FETCH &&
                   head_return_index_reg == FETCH_LAST) begin
        head_state_reg <= HEAD_READY;
      end

      if (held && (drop_flush || drop_ts || drop_age || select)) begin
        fetch_index_reg <= FETCH_HEADER;
      end else if (head_read) begin
        fetch_index_reg <= fetch_next;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      head_ptr_reg   <= read_end_reg;
      head_start_reg <= read_end_reg[ADDR_W-1:0];
    end
    if (head_return_reg && (head_state_reg == HEAD_HEADER || head_state_reg == HEAD_FETCH)) begin
      case (head_return_index_reg)
        FETCH_HEADER: begin
          head_length_reg    <= return_length;
          head_transport_reg <= rd_data[SQ_TC_H0_TRANSPORT_LSB+:SQ_TRANSPORT_W];
          head_correct_reg   <= rd_data[SQ_TC_H0_CORRECT];
          head_ts_valid_reg  <= rd_data[SQ_TC_H0_TS_VALID];
        end
        FETCH_ARRIVAL_HIGH: begin
          head_arrival_reg[SQ_TC_ARRIVAL_LOW_W+:SQ_TC_ARRIVAL_HIGH_W] <= rd_data[SQ_TC_ARRIVAL_HIGH_W-1:0];
        end
        FETCH_ARRIVAL_LOW: begin
          head_arrival_reg[SQ_TC_ARRIVAL_LOW_W-1:0] <= rd_data;
        end
        FETCH_FRAC: begin
          head_frac_reg <= rd_data;
        end
        FETCH_NS_LOW: begin
          head_ns_reg[NS_LOW_W-1:0] <= rd_data;
        end
        FETCH_NS_HIGH: begin
          head_ns_reg[NS_LOW_W+:NS_HIGH_W] <= rd_data[NS_HIGH_W-1:0];
          head_sec_reg <= rd_data[TIME_SEC_LSB+:SQ_TC_TS_SEC_W];
        end
        FETCH_CHECKSUM: begin
          old_checksum_reg <= rd_data;
        end
        default: begin
          old_correction_reg[16*return_slot+:16] <= rd_data;
        end
      endcase
    end
  end

  // next-frame pointer
  // Frames lie back to back, so the next one starts after the header words
  // and the length of the one taken. With no frame waiting the pointer
  // follows commit_ptr, which also brings it past the frames of a flush.
  always @(posedge clk) begin
    if (rst) begin
      read_end_reg <= {PTR_W{1'b0}};
    end else if (frame_count == {(SLOTS_LOG2 + 1) {1'b0}}) begin
      read_end_reg <= commit_ptr;
    end else if (header_return) begin
      read_end_reg <= head_ptr_reg + {1'b0, HEADER_WORDS[ADDR_W-1:0]} + return_words[PTR_W-1:0];
    end
  end

  assign release_ptr = send_reg ? send_ptr_reg : held ? head_ptr_reg : read_end_reg;

  // send stage
  assign send_read = send_reg && (read_left_reg != {LENGTH_W{1'b0}}) &&
      (({1'b0, queue_count_reg} + {3'd0, send_return_reg}) < QUEUE_DEPTH);
  assign pull = send_reg && m_fwd_ready && m_fwd_valid;
  assign queue_pop = pull && !out_address_reg;

  // The flags of the next word are registered one pull ahead, which keeps
  // the index compares off the data path to MAC TX.
  assign next_index = out_index_reg + 1'b1;
  assign next_offset = next_index - send_correction_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      send_reg           <= 1'b0;
      send_return_reg    <= 1'b0;
      queue_wr_reg       <= 2'd0;
      queue_rd_reg       <= 2'd0;
      queue_count_reg    <= 3'd0;
      out_index_reg      <= {LENGTH_W{1'b0}};
      read_left_reg      <= {LENGTH_W{1'b0}};
      out_address_reg    <= 1'b1;
      out_type_reg       <= 1'b0;
      out_last_reg       <= 1'b0;
      out_correction_reg <= 1'b0;
      out_slot_reg       <= 2'd0;
      out_checksum_reg   <= 1'b0;
    end else begin
      send_return_reg <= send_read;
      if (select) begin
        send_reg           <= 1'b1;
        queue_wr_reg       <= 2'd0;
        queue_rd_reg       <= 2'd0;
        queue_count_reg    <= 3'd0;
        out_index_reg      <= {LENGTH_W{1'b0}};
        read_left_reg      <= ((head_length_reg + 1'b1) >> 1) - ADDRESS_WORDS;
        out_address_reg    <= 1'b1;
        out_type_reg       <= 1'b0;
        out_last_reg       <= 1'b0;
        out_correction_reg <= 1'b0;
        out_checksum_reg   <= 1'b0;
      end else begin
        if (send_read) begin
          read_left_reg <= read_left_reg - 1'b1;
        end
        if (send_return_reg) begin
          queue_wr_reg <= queue_wr_reg + 1'b1;
        end
        if (queue_pop) begin
          queue_rd_reg <= queue_rd_reg + 1'b1;
        end
        queue_count_reg <= queue_count_reg + {2'd0, send_return_reg} - {2'd0, queue_pop};
        if (pull) begin
          out_index_reg <= next_index;
          out_address_reg <= next_index < ADDRESS_WORDS;
          out_type_reg <= next_index == TYPE_WORD;
          out_last_reg <= next_index == send_words_reg - 1'b1;
          out_correction_reg <= send_correct_reg && (next_offset < 11'd4);
          out_slot_reg <= next_offset[1:0];
          out_checksum_reg <= send_correct_reg && send_udp_reg &&
              (next_index == send_checksum_word_reg);
          if (out_last_reg) begin
            send_reg <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (select) begin
      send_ptr_reg <= head_ptr_reg;
      send_words_reg <= (head_length_reg + 1'b1) >> 1;
      send_odd_reg <= head_length_reg[0];
      send_correct_reg <= head_correct_reg;
      send_udp_reg <= head_udp;
      send_transport_reg <= head_transport_reg;
      send_correction_word_reg <= correction_word;
      send_checksum_word_reg <= checksum_word;
      read_addr_reg <= head_start_reg + HEADER_WORDS[ADDR_W-1:0] + ADDRESS_WORDS[ADDR_W-1:0];
    end else if (send_read) begin
      read_addr_reg <= read_addr_reg + 1'b1;
    end
    if (send_return_reg) begin
      queue_reg[queue_wr_reg] <= rd_data;
    end
  end

  // buffer read port, the send stage first
  assign rd_en   = send_read || head_read;
  assign rd_addr = send_read ? read_addr_reg : head_read_addr;

  // fixed words of each transport
  always @* begin
    case (send_transport_reg)
      SQ_TRANSPORT_IPV4: begin
        send_type = IPV4_TYPE;
        case (out_index_reg[1:0])
          2'd0: send_address = IPV4_ADDRESS_0;
          2'd1: send_address = IPV4_ADDRESS_1;
          default: send_address = IPV4_ADDRESS_2;
        endcase
      end
      SQ_TRANSPORT_IPV6: begin
        send_type = IPV6_TYPE;
        case (out_index_reg[1:0])
          2'd0: send_address = IPV6_ADDRESS_0;
          2'd1: send_address = IPV6_ADDRESS_1;
          default: send_address = IPV6_ADDRESS_2;
        endcase
      end
      default: begin
        send_type = L2_TYPE;
        case (out_index_reg[1:0])
          2'd0: send_address = L2_ADDRESS_0;
          2'd1: send_address = L2_ADDRESS_1;
          default: send_address = L2_ADDRESS_2;
        endcase
      end
    endcase

    case (head_transport_reg)
      SQ_TRANSPORT_IPV4: head_address = IPV4_ADDRESS_0;
      SQ_TRANSPORT_IPV6: head_address = IPV6_ADDRESS_0;
      default: head_address = L2_ADDRESS_0;
    endcase
  end

  // stream to MAC TX
  always @* begin
    if (out_correction_reg) begin
      out_data = new_correction[16*out_slot_reg+:16];
    end else if (out_checksum_reg) begin
      out_data = new_checksum;
    end else if (out_address_reg) begin
      out_data = send_address;
    end else if (out_type_reg) begin
      out_data = send_type;
    end else begin
      out_data = queue_reg[queue_rd_reg];
    end
  end

  assign m_fwd_valid = send_reg ? (out_address_reg || queue_count_reg != 3'd0) : offer;
  assign m_fwd_data  = send_reg ? out_data : head_address;
  assign m_fwd_first = send_reg ? (out_index_reg == {LENGTH_W{1'b0}}) : 1'b1;
  assign m_fwd_last  = send_reg && out_last_reg;
  assign m_fwd_keep  = (send_reg && out_last_reg && send_odd_reg) ? 2'b01 : 2'b11;

  // correction
  // MAC TX registers the egress time at selection, so the pipeline starts
  // one cycle later. The head fields still hold the selected frame then,
  // because the next frame's words come back from the buffer no earlier
  // than the cycle after its pop.
  always @(posedge clk) begin
    if (rst) begin
      correct_start_reg <= 1'b0;
    end else begin
      correct_start_reg <= select && head_correct_reg;
    end
  end

  sq_tc_correct correct (
      .clk            (clk),
      .rst            (rst),
      .start          (correct_start_reg),
      .udp            (head_udp),
      .egress_ts      (fwd_egress_ts),
      .ingress_sec    (head_sec_reg),
      .ingress_ns     (head_ns_reg),
      .ingress_frac   (head_frac_reg),
      .tx_delay       (cfg_tx_delay),
      .rx_delay       (cfg_rx_delay),
      .old_correction (old_correction_reg),
      .old_checksum   (old_checksum_reg),
      .new_correction (new_correction),
      .new_checksum   (new_checksum),
      .residence_valid(residence_valid),
      .residence      (residence)
  );

  // counts
  assign inc_fwd        = select;
  assign inc_corrected  = select && head_correct_reg;
  assign inc_drop_ts    = drop_ts;
  assign inc_drop_age   = drop_age;
  assign reader_held    = held;
  assign reader_sending = send_reg;

endmodule
