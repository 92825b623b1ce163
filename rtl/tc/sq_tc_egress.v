// Reader of one forwarding direction. The head stage takes the oldest
// descriptor with its step mark, drops it at once when it cannot leave, and
// otherwise fetches the old correctionField and checksum words and the first
// four frame words before it offers the frame to MAC TX. At selection the
// frame moves to the send stage, which reads the rest of it a few words
// ahead of MAC TX and puts in the corrected words, while the head stage
// already fetches the next frame.
`include "sq_widths.vh"

module sq_tc_egress #(
    parameter integer ADDR_W = 10,
    parameter integer DESC_DEPTH_LOG2 = 5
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

    input  wire [         ADDR_W:0] commit_ptr,
    output wire [         ADDR_W:0] release_ptr,
    input  wire [DESC_DEPTH_LOG2:0] desc_count,

    input  wire                     head_valid,
    output wire                     head_ready,
    input  wire [`SQ_TC_DESC_W-1:0] head_desc,
    input  wire                     head_mark,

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
  localparam integer PRELOAD_WORDS = 4;
  localparam [3:0] QUEUE_DEPTH = 4'd4;

  localparam [1:0] HEAD_EMPTY = 2'd0;
  localparam [1:0] HEAD_FETCH = 2'd1;
  localparam [1:0] HEAD_READY = 2'd2;

  // head fetches: checksum, four correctionField words, four frame words
  localparam [3:0] FETCH_CHECKSUM = 4'd0;
  localparam [3:0] FETCH_CORRECTION = 4'd1;
  localparam [3:0] FETCH_DATA = 4'd5;
  localparam [3:0] FETCH_LAST = 4'd8;
  localparam [3:0] FETCH_DONE = 4'd9;

  localparam [LENGTH_W-1:0] L2_CORRECTION_WORD = 11'd11;
  localparam [LENGTH_W-1:0] IPV4_CORRECTION_WORD = 11'd25;
  localparam [LENGTH_W-1:0] IPV6_CORRECTION_WORD = 11'd35;
  localparam [LENGTH_W-1:0] IPV4_CHECKSUM_WORD = 11'd20;
  localparam [LENGTH_W-1:0] IPV6_CHECKSUM_WORD = 11'd30;

  localparam [SQ_TC_RESIDENCE_W-1:0] RESIDENCE_LIMIT = 30'd999999999;

  integer                         index;

  // head descriptor fields
  wire    [     SQ_TC_ADDR_W-1:0] desc_start;
  wire    [         LENGTH_W-1:0] desc_length;
  wire    [         LENGTH_W-1:0] desc_words;
  wire    [   SQ_TRANSPORT_W-1:0] desc_transport;
  wire                            pop;

  // head stage
  reg     [                  1:0] head_state_reg;
  reg     [            PTR_W-1:0] head_ptr_reg;
  reg     [           ADDR_W-1:0] head_start_reg;
  reg     [         LENGTH_W-1:0] head_length_reg;
  reg     [   SQ_TRANSPORT_W-1:0] head_transport_reg;
  reg                             head_correct_reg;
  reg                             head_ts_valid_reg;
  reg                             head_sec_reg;
  reg     [          SQ_NS_W-1:0] head_ns_reg;
  reg     [        SQ_FRAC_W-1:0] head_frac_reg;
  reg     [  SQ_TC_ARRIVAL_W-1:0] head_arrival_reg;
  reg                             head_mark_reg;
  reg     [                  3:0] fetch_index_reg;
  reg     [                 15:0] old_checksum_reg;
  reg     [          SQ_TI_W-1:0] old_correction_reg;
  reg     [                 15:0] preload_reg              [0:PRELOAD_WORDS-1];
  reg                             head_return_reg;
  reg     [                  3:0] head_return_index_reg;
  wire    [                  1:0] return_slot;
  reg     [           ADDR_W-1:0] fetch_offset;
  reg     [         LENGTH_W-1:0] correction_word;
  reg     [         LENGTH_W-1:0] checksum_word;
  wire                            head_udp;
  wire                            head_read;
  wire    [           ADDR_W-1:0] head_read_addr;
  reg     [            PTR_W-1:0] read_end_reg;

  // checks
  wire    [  SQ_TC_ARRIVAL_W-1:0] age;
  wire    [SQ_TC_RESIDENCE_W-1:0] limit;
  wire                            too_old;
  wire                            held;
  wire                            drop_ts;
  wire                            drop_age;
  wire                            offer;
  wire                            select;

  // send stage
  reg                             send_reg;
  reg     [            PTR_W-1:0] send_ptr_reg;
  reg     [         LENGTH_W-1:0] send_words_reg;
  reg                             send_odd_reg;
  reg                             send_correct_reg;
  reg                             send_udp_reg;
  reg     [         LENGTH_W-1:0] send_correction_word_reg;
  reg     [         LENGTH_W-1:0] send_checksum_word_reg;
  reg     [                 15:0] send_preload_reg         [0:PRELOAD_WORDS-1];
  reg     [         LENGTH_W-1:0] out_index_reg;
  reg     [           ADDR_W-1:0] read_addr_reg;
  reg     [         LENGTH_W-1:0] read_left_reg;
  reg                             send_return_reg;
  reg     [                 15:0] queue_reg                [  0:QUEUE_DEPTH-1];
  reg     [                  1:0] queue_wr_reg;
  reg     [                  1:0] queue_rd_reg;
  reg     [                  2:0] queue_count_reg;
  wire                            send_read;
  wire                            pull;
  wire    [         LENGTH_W-1:0] next_index;
  wire    [         LENGTH_W-1:0] next_offset;
  reg                             out_preload_reg;
  reg                             out_last_reg;
  reg                             out_correction_reg;
  reg     [                  1:0] out_slot_reg;
  reg                             out_checksum_reg;
  reg     [                 15:0] out_data;

  // corrected words
  wire    [          SQ_TI_W-1:0] new_correction;
  wire    [                 15:0] new_checksum;

  // descriptor fields
  assign desc_start = head_desc[SQ_TC_DESC_START_LSB+:SQ_TC_ADDR_W];
  assign desc_length = head_desc[SQ_TC_DESC_LENGTH_LSB+:LENGTH_W];
  assign desc_transport = head_desc[SQ_TC_DESC_TRANSPORT_LSB+:SQ_TRANSPORT_W];
  assign desc_words = (desc_length + 1'b1) >> 1;

  assign head_ready = (head_state_reg == HEAD_EMPTY) && !flush;
  assign pop = head_valid && head_ready;

  // checks of the head frame
  assign age = cycle - head_arrival_reg;
  // The limit changes only at a commit, so its clamp is registered.
  reg [SQ_TC_RESIDENCE_W-1:0] limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      limit_reg <= RESIDENCE_LIMIT;
    end else begin
      limit_reg <= (cfg_max_residence > RESIDENCE_LIMIT) ? RESIDENCE_LIMIT : cfg_max_residence;
    end
  end

  assign limit = limit_reg;
  assign too_old = {age, 4'd0} > limit;
  assign held = head_state_reg != HEAD_EMPTY;
  assign drop_flush = held && flush;
  // A step marks the frame from its own cycle, so it takes precedence over an
  // age drop in that cycle as the order of drop reasons asks.
  assign drop_ts = held && !flush && head_correct_reg &&
      (!head_ts_valid_reg || head_mark_reg || step);
  assign drop_age = held && !flush && !drop_ts && too_old;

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

    if (fetch_index_reg == FETCH_CHECKSUM) begin
      fetch_offset = checksum_word[ADDR_W-1:0];
    end else if (fetch_index_reg < FETCH_DATA) begin
      fetch_offset = correction_word[ADDR_W-1:0] +
          {{(ADDR_W - 4) {1'b0}}, fetch_index_reg - FETCH_CORRECTION};
    end else begin
      fetch_offset = {{(ADDR_W - 4) {1'b0}}, fetch_index_reg - FETCH_DATA};
    end
  end

  // Both groups of four fetches start at an index of 1 modulo 4.
  assign return_slot = head_return_index_reg[1:0] - FETCH_CORRECTION[1:0];
  assign head_read_addr = head_start_reg + fetch_offset;
  assign head_read = (head_state_reg == HEAD_FETCH) && (fetch_index_reg != FETCH_DONE) &&
      !send_read;

  // head stage
  always @(posedge clk) begin
    if (rst) begin
      head_state_reg        <= HEAD_EMPTY;
      head_mark_reg         <= 1'b0;
      fetch_index_reg       <= FETCH_DONE;
      head_return_reg       <= 1'b0;
      head_return_index_reg <= FETCH_CHECKSUM;
    end else begin
      head_return_reg       <= head_read;
      head_return_index_reg <= fetch_index_reg;
      head_mark_reg         <= (pop ? head_mark : head_mark_reg) || step;

      if (pop) begin
        head_state_reg <= HEAD_FETCH;
        if (!head_desc[SQ_TC_DESC_CORRECT]) begin
          fetch_index_reg <= FETCH_DATA;
        end else if (desc_transport == SQ_TRANSPORT_L2) begin
          fetch_index_reg <= FETCH_CORRECTION;
        end else begin
          fetch_index_reg <= FETCH_CHECKSUM;
        end
      end else if (drop_flush || drop_ts || drop_age || select) begin
        head_state_reg <= HEAD_EMPTY;
      end else begin
        if (head_read) begin
          fetch_index_reg <= fetch_index_reg + 1'b1;
        end
        if (head_state_reg == HEAD_FETCH && head_return_reg &&
            head_return_index_reg == FETCH_LAST) begin
          head_state_reg <= HEAD_READY;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      head_start_reg     <= desc_start[ADDR_W-1:0];
      head_ptr_reg       <= read_end_reg;
      head_length_reg    <= desc_length;
      head_transport_reg <= desc_transport;
      head_correct_reg   <= head_desc[SQ_TC_DESC_CORRECT];
      head_ts_valid_reg  <= head_desc[SQ_TC_DESC_TS_VALID];
      head_sec_reg       <= head_desc[SQ_TC_DESC_SEC_LSB];
      head_ns_reg        <= head_desc[SQ_TC_DESC_NS_LSB+:SQ_NS_W];
      head_frac_reg      <= head_desc[SQ_TC_DESC_FRAC_LSB+:SQ_FRAC_W];
      head_arrival_reg   <= head_desc[SQ_TC_DESC_ARRIVAL_LSB+:SQ_TC_ARRIVAL_W];
    end
    if (head_return_reg && head_state_reg == HEAD_FETCH) begin
      if (head_return_index_reg == FETCH_CHECKSUM) begin
        old_checksum_reg <= rd_data;
      end else if (head_return_index_reg < FETCH_DATA) begin
        old_correction_reg[16*return_slot+:16] <= rd_data;
      end else begin
        preload_reg[return_slot] <= rd_data;
      end
    end
  end

  // release pointer
  // Frames lie back to back in the buffer, so the reader follows them with
  // the end of the last descriptor it took, and falls back to commit_ptr
  // whenever the queue is empty (after a flush, for example).
  always @(posedge clk) begin
    if (rst) begin
      read_end_reg <= {PTR_W{1'b0}};
    end else if (pop) begin
      read_end_reg <= read_end_reg + desc_words[PTR_W-1:0];
    end else if (desc_count == {(DESC_DEPTH_LOG2 + 1) {1'b0}}) begin
      read_end_reg <= commit_ptr;
    end
  end

  assign release_ptr = send_reg ? send_ptr_reg : held ? head_ptr_reg : read_end_reg;

  // send stage
  assign send_read = send_reg && (read_left_reg != {LENGTH_W{1'b0}}) &&
      (({1'b0, queue_count_reg} + {3'd0, send_return_reg}) < QUEUE_DEPTH);
  assign pull = send_reg && m_fwd_ready && m_fwd_valid;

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
      out_preload_reg    <= 1'b1;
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
        read_left_reg      <= ((head_length_reg + 1'b1) >> 1) - PRELOAD_WORDS[LENGTH_W-1:0];
        out_preload_reg    <= 1'b1;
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
        if (pull && !out_preload_reg) begin
          queue_rd_reg <= queue_rd_reg + 1'b1;
        end
        queue_count_reg <= queue_count_reg + {2'd0, send_return_reg} -
            {2'd0, pull && !out_preload_reg};
        if (pull) begin
          out_index_reg <= next_index;
          out_preload_reg <= next_index < PRELOAD_WORDS[LENGTH_W-1:0];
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
      send_ptr_reg             <= head_ptr_reg;
      send_words_reg           <= (head_length_reg + 1'b1) >> 1;
      send_odd_reg             <= head_length_reg[0];
      send_correct_reg         <= head_correct_reg;
      send_udp_reg             <= head_udp;
      send_correction_word_reg <= correction_word;
      send_checksum_word_reg   <= checksum_word;
      read_addr_reg            <= head_start_reg + PRELOAD_WORDS[ADDR_W-1:0];
      for (index = 0; index < PRELOAD_WORDS; index = index + 1) begin
        send_preload_reg[index] <= preload_reg[index];
      end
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

  // stream to MAC TX
  always @* begin
    if (out_correction_reg) begin
      out_data = new_correction[16*out_slot_reg+:16];
    end else if (out_checksum_reg) begin
      out_data = new_checksum;
    end else if (out_preload_reg) begin
      out_data = send_preload_reg[out_index_reg[1:0]];
    end else begin
      out_data = queue_reg[queue_rd_reg];
    end
  end

  assign m_fwd_valid = send_reg ? (out_preload_reg || queue_count_reg != 3'd0) : offer;
  assign m_fwd_data  = send_reg ? out_data : preload_reg[0];
  assign m_fwd_first = send_reg ? (out_index_reg == {LENGTH_W{1'b0}}) : 1'b1;
  assign m_fwd_last  = send_reg && out_last_reg;
  assign m_fwd_keep  = (send_reg && out_last_reg && send_odd_reg) ? 2'b01 : 2'b11;

  // correction
  // MAC TX registers the egress time at selection, so the pipeline starts
  // one cycle later. The head fields still hold the selected frame then,
  // because a new frame taken in that cycle loads them only at its end.
  reg correct_start_reg;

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
      .ingress_sec_lsb(head_sec_reg),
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
