// Formal wrapper for sq_tc_path, one side at a time
`include "sq_widths.vh"

module sq_tc_path_props #(
    parameter integer ADDR_W       = 6,
    parameter integer SLOTS_LOG2   = 1,
    // 0: writer with the reader cut, 1: reader with the writer cut
    parameter integer SIDE         = 0,
    parameter integer MIN_WORDS    = 7,
    parameter integer MAX_WORDS    = 32,
    parameter integer EVENTS       = 1,
    parameter integer EVENT_MIN    = 15,
    parameter integer EVENT_MAX    = 16,
    // the reader model writes the arrival words, which the age check needs
    parameter integer ARRIVAL      = 1,
    // a step in the cycle of an age drop makes it a timestamp drop
    parameter integer STRICT_ORDER = 1,
    // reader properties: 1 frames and stream, 2 checks of the head frame
    parameter integer GROUP        = 1
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          cfg_transparent,
    input logic [                  31:0] cfg_tx_delay,
    input logic [                  31:0] cfg_rx_delay,
    input logic                          egress_link_up,
    input logic                          step,
    input logic [  `SQ_TC_ARRIVAL_W-1:0] cycle,
    input logic [`SQ_TC_RESIDENCE_W-1:0] cfg_max_residence,
    input logic                          flush,
    input logic                          rx_valid,
    input logic                          rx_last,
    input logic [                  15:0] rx_data,
    input logic                          rx_half,
    input logic [   `SQ_RX_STATUS_W-1:0] rx_status,
    input logic [          `SQ_TS_W-1:0] rx_ts,
    input logic                          rx_ts_valid,
    input logic [          `SQ_TS_W-1:0] fwd_egress_ts,
    input logic                          select_pick,
    input logic                          tx_early,
    input logic                          watch_pick,
    input logic                          watch_word_pick,
    input logic [                   6:0] watch_index,
    input logic [                  15:0] watch_data,
    input logic                          write_start,
    input logic [                   6:0] write_words,
    input logic                          write_event,
    input logic [                   1:0] write_transport,
    input logic [                   6:0] write_offset,
    input logic                          write_end,
    input logic                          write_drop
);

  `include "sq_defs.vh"

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer SLOTS = 1 << SLOTS_LOG2;
  localparam integer FLUSH_W = SLOTS_LOG2 + 2;
  localparam integer PTR_W = ADDR_W + 1;
  localparam integer ARRIVAL_W = `SQ_TC_ARRIVAL_W;
  localparam integer RESIDENCE_W = `SQ_TC_RESIDENCE_W;
  localparam integer HELD_W = SLOTS_LOG2 + 2;
  localparam integer WORDS_W = 7;
  localparam integer LENGTH_W = 11;

  // Layer 2 PTP frame: header words, sizes in bytes
  localparam [WORDS_W-1:0] WORD_PTP = 7'd7;
  localparam [WORDS_W-1:0] WORD_CORRECTION_FIRST = 7'd11;
  localparam [WORDS_W-1:0] WORD_CORRECTION_LAST = 7'd14;
  localparam [WORDS_W:0] HEADER_BYTES = 8'd48;
  localparam [WORDS_W:0] EVENT_BYTES = 8'd58;
  localparam [RESIDENCE_W-1:0] RESIDENCE_CAP = 30'd999_999_999;

  // buffer header in front of every frame, and the frame words it replaces
  localparam [PTR_W-1:0] HEADER_WORDS = 2;
  localparam [WORDS_W-1:0] WORD_ARRIVAL = 7'd6;

  // group address and Ethertype of each transport, in bus order
  function automatic logic [15:0] fixed_word(input logic [1:0] transport,
                                             input logic [WORDS_W-1:0] index);
    case (transport)
      SQ_TRANSPORT_IPV4:
      case (index)
        7'd0: fixed_word = 16'h0001;
        7'd1: fixed_word = 16'h005E;
        7'd2: fixed_word = 16'h8101;
        default: fixed_word = 16'h0008;
      endcase
      SQ_TRANSPORT_IPV6:
      case (index)
        7'd0: fixed_word = 16'h3333;
        7'd1: fixed_word = 16'h0000;
        7'd2: fixed_word = 16'h8101;
        default: fixed_word = 16'hDD86;
      endcase
      default:
      case (index)
        7'd0: fixed_word = 16'h1B01;
        7'd1: fixed_word = 16'h0019;
        7'd2: fixed_word = 16'h0000;
        default: fixed_word = 16'hF788;
      endcase
    endcase
  endfunction

  function automatic logic is_fixed(input logic [WORDS_W-1:0] index);
    is_fixed = index <= 7'd2 || index == WORD_ARRIVAL;
  endfunction

  // start in reset
  logic started = 1'b0;
  logic rst_last;

  always @(posedge clk) begin
    started  <= 1'b1;
    rst_last <= rst;
  end

  always @(*) begin
    if (!started) assume (rst);
  end

  // The cycle count starts from 0 after a reset, as in the unit, and the
  // maximum residence keeps its value, as the shadowed register does.
  logic [  ARRIVAL_W-1:0] cycle_last;
  logic [RESIDENCE_W-1:0] max_residence_last;

  always @(posedge clk) begin
    cycle_last         <= cycle;
    max_residence_last <= cfg_max_residence;
  end

  always @(*) begin
    if (started) begin
      assume (cycle == (rst_last ? '0 : cycle_last + 1'b1));
      assume (cfg_max_residence == max_residence_last);
    end
  end

  // The unit raises flush when the egress link falls and at a commit of
  // boundary mode, and may raise it at other times.
  logic link_last;
  logic mode_last;

  always @(posedge clk) begin
    if (rst) begin
      link_last <= 1'b0;
      mode_last <= 1'b0;
    end else begin
      link_last <= egress_link_up;
      mode_last <= cfg_transparent;
    end
  end

  always @(*) begin
    if (link_last && !egress_link_up) assume (flush);
    if (mode_last && !cfg_transparent) assume (flush);
  end

  // RX frame bus: no stall, gaps allowed inside a frame, status with last
  logic               rx_in_frame;
  logic [WORDS_W-1:0] rx_count;
  logic               rx_take;
  logic               rx_first;
  logic               rx_end;
  logic [        1:0] rx_keep;
  logic [WORDS_W-1:0] rx_index;

  assign rx_take  = rx_valid && !rst && SIDE == 0;
  assign rx_first = rx_take && !rx_in_frame;
  assign rx_index = rx_in_frame ? rx_count : '0;
  assign rx_end   = rx_take && (rx_last || rx_index == WORDS_W'(MAX_WORDS - 1));
  assign rx_keep  = (rx_end && rx_half) ? 2'b01 : 2'b11;

  always @(posedge clk) begin
    if (rst) begin
      rx_in_frame <= 1'b0;
      rx_count    <= '0;
    end else if (rx_take) begin
      rx_in_frame <= !rx_end;
      rx_count    <= rx_index + 1'b1;
    end
  end

  // DUT
  logic                m_fwd_valid;
  logic                m_fwd_ready;
  logic [        15:0] m_fwd_data;
  logic                m_fwd_first;
  logic                m_fwd_last;
  logic [         1:0] m_fwd_keep;
  logic                fwd_select;
  logic                inc_fwd;
  logic                inc_corrected;
  logic                inc_drop_space;
  logic                inc_drop_ts;
  logic                inc_drop_age;
  logic [ FLUSH_W-1:0] inc_drop_flush;
  logic                residence_valid;
  logic [`SQ_TI_W-1:0] residence;
  logic [SLOTS_LOG2:0] frame_count;
  logic [   PTR_W-1:0] commit_ptr;
  logic [   PTR_W-1:0] release_ptr;
  logic                reader_held;
  logic                reader_sending;

  sq_tc_path #(
      .ADDR_W    (ADDR_W),
      .SLOTS_LOG2(SLOTS_LOG2)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_transparent  (cfg_transparent),
      .cfg_max_residence(cfg_max_residence),
      .cfg_tx_delay     (cfg_tx_delay),
      .cfg_rx_delay     (cfg_rx_delay),
      .egress_link_up   (egress_link_up),
      .step             (step),
      .cycle            (cycle),
      .flush            (flush),
      .s_rx_valid       (rx_take),
      .s_rx_first       (rx_first),
      .s_rx_last        (rx_end),
      .s_rx_data        (rx_data),
      .s_rx_keep        (rx_keep),
      .s_rx_status      (rx_status),
      .s_rx_ts          (rx_ts),
      .s_rx_ts_valid    (rx_ts_valid),
      .m_fwd_valid      (m_fwd_valid),
      .m_fwd_ready      (m_fwd_ready),
      .m_fwd_data       (m_fwd_data),
      .m_fwd_first      (m_fwd_first),
      .m_fwd_last       (m_fwd_last),
      .m_fwd_keep       (m_fwd_keep),
      .fwd_select       (fwd_select),
      .fwd_egress_ts    (fwd_egress_ts),
      .inc_fwd          (inc_fwd),
      .inc_corrected    (inc_corrected),
      .inc_drop_space   (inc_drop_space),
      .inc_drop_ts      (inc_drop_ts),
      .inc_drop_age     (inc_drop_age),
      .inc_drop_flush   (inc_drop_flush),
      .residence_valid  (residence_valid),
      .residence        (residence),
      .frame_count      (frame_count),
      .commit_ptr       (commit_ptr),
      .release_ptr      (release_ptr),
      .reader_held      (reader_held),
      .reader_sending   (reader_sending)
  );

  logic checking;

  assign checking = started && !rst;

  // words held between the pointers
  logic [PTR_W-1:0] in_use;

  assign in_use = commit_ptr - release_ptr;

  if (SIDE == 0) begin : g_writer
    // Writer proof. The reader is cut out, and its pointer only moves forward
    // and never past the committed words. After a reset it may lag behind
    // commit_ptr by up to the whole buffer, as if older frames were still
    // held, so that the first frame can already find the buffer full. The
    // reader takes frames freely and holds one only after taking it.
    logic [PTR_W-1:0] commit_last;
    logic [PTR_W-1:0] release_last;
    logic             held_last;
    logic             pop_last;

    assign fwd_select  = 1'b0;
    assign m_fwd_ready = 1'b0;

    always @(posedge clk) begin
      commit_last  <= commit_ptr;
      release_last <= release_ptr;
      held_last    <= reader_held;
      pop_last     <= dut.pop;
    end

    always @(*) begin
      if (started && !rst) begin
        if (rst_last) begin
          assume (commit_ptr - release_ptr <= PTR_W'(DEPTH));
          assume (!reader_held);
        end else begin
          assume (release_ptr - release_last <= commit_last - release_last);
          assume (!reader_held || held_last || pop_last);
        end
      end
    end

    if (EVENTS == 0) begin : g_no_events
      always @(*) begin
        if (rx_take && rx_index == WORD_PTP) assume (rx_data[3:1] != 3'd0);
      end
    end

    // Independent classifier of the frame on the RX bus. Frames of at most
    // MAX_WORDS words can only match Layer 2, because the UDP transports
    // need 76 bytes for the common header.
    logic                 word_ok;
    logic                 f_match;
    logic                 f_mode;
    logic                 f_link_down;
    logic                 f_flushed;
    logic                 f_event_type;
    logic                 f_mark;
    logic                 f_full;
    logic                 f_blocked;
    logic                 f_maybe_blocked;
    logic                 f_ts_valid;
    logic [ `SQ_TS_W-1:0] f_ts;
    logic [ARRIVAL_W-1:0] f_arrival;
    logic [    PTR_W-1:0] f_base;
    logic                 match_now;
    logic                 mode_now;
    logic                 link_down_now;
    logic                 flushed_now;
    logic                 event_type_now;
    logic                 mark_now;
    logic                 full_now;
    logic                 blocked_now;
    logic                 maybe_blocked_now;
    logic [  WORDS_W-1:0] words_now;
    logic [    WORDS_W:0] bytes_now;
    logic [    PTR_W-1:0] base_now;
    logic [    PTR_W-1:0] next_base;

    // the frame that ended last cycle
    logic                 decide;
    logic                 d_candidate;
    logic                 d_event;
    logic                 d_flushed;
    logic                 d_full;
    logic                 d_blocked;
    logic                 d_maybe_blocked;
    logic                 d_mark;
    logic [ `SQ_TS_W-1:0] d_ts;
    logic                 d_ts_valid;
    logic [ARRIVAL_W-1:0] d_arrival;
    logic [  WORDS_W-1:0] d_words;
    logic [    WORDS_W:0] d_bytes;
    logic [    PTR_W-1:0] d_base;
    logic                 d_flush_now;
    logic                 d_full_now;
    logic                 d_forward;
    logic                 d_commit;

    // a frame decided for commit whose header and push are still to come
    logic                 p_active;
    logic [          2:0] p_since;
    logic                 p_flushed;
    logic                 p_mark;
    logic                 p_h0;
    logic                 p_h1;
    logic [         15:0] p_h0_word;
    logic [         15:0] p_h1_word;
    logic [  WORDS_W-1:0] p_words;
    logic [    PTR_W-1:0] p_base;
    logic                 p_end;
    logic                 p_flush_drop;
    logic [    PTR_W-1:0] commit_expected;

    // cycles since the last decision to commit, and a flush since then
    logic [          1:0] since_commit;
    logic                 flush_since_commit;

    always @(*) begin
      case (rx_index)
        7'd0: word_ok = rx_data == 16'h1B01;
        7'd1: word_ok = rx_data == 16'h0019;
        7'd2: word_ok = rx_data == 16'h0000;
        7'd6: word_ok = rx_data == 16'hF788;
        WORD_PTP: word_ok = rx_data[11:8] == 4'd2;
        default: word_ok = 1'b1;
      endcase
    end

    // A frame starts after the committed words and after a frame decided
    // for commit and not yet pushed, whose header is still being written.
    assign next_base = d_commit ? d_base + HEADER_WORDS + PTR_W'(d_words) :
        (p_active && !p_flushed) ? p_base + HEADER_WORDS + PTR_W'(p_words) : commit_ptr;
    assign base_now = rx_first ? next_base : f_base;
    assign match_now = (rx_first || f_match) && word_ok;
    assign mode_now = rx_first ? cfg_transparent : f_mode;
    assign link_down_now = rx_first ? cfg_transparent && !egress_link_up : f_link_down;
    assign flushed_now = (!rx_first && f_flushed) || flush;
    assign event_type_now = (rx_index == WORD_PTP) ? rx_data[3:1] == 3'd0 : f_event_type;
    assign mark_now = (!rx_first && f_mark) || step;
    assign words_now = rx_index + 1'b1;
    assign bytes_now = {words_now, 1'b0} - (WORDS_W + 1)'(rx_keep == 2'b01);

    // The first word in the two cycles after a decision to commit finds the
    // write port taken by the header. In the decision cycle itself, or after
    // a flush in between, the writer may store the frame or not.
    assign blocked_now = rx_first ? since_commit != 2'd0 && since_commit != 2'd3 &&
        !flush_since_commit : f_blocked;
    assign maybe_blocked_now = rx_first ? d_commit || (since_commit != 2'd0 &&
        since_commit != 2'd3 && flush_since_commit) : f_maybe_blocked;

    // The word may find the buffer full when it would land on the first
    // word still in use. The header words lie before word 0.
    assign full_now = (!rx_first && f_full) ||
        (base_now + HEADER_WORDS + PTR_W'(rx_index) - release_ptr) >= PTR_W'(DEPTH);

    always @(posedge clk) begin
      if (rx_first) begin
        f_ts_valid <= rx_ts_valid;
        f_ts       <= rx_ts;
        f_arrival  <= cycle;
      end
      if (rx_take) begin
        f_base          <= base_now;
        f_match         <= match_now;
        f_mode          <= mode_now;
        f_link_down     <= link_down_now;
        f_event_type    <= event_type_now;
        f_full          <= full_now;
        f_blocked       <= blocked_now;
        f_maybe_blocked <= maybe_blocked_now;
      end
      f_flushed <= rx_take ? flushed_now : f_flushed || flush;
      f_mark    <= rx_take ? mark_now : f_mark || step;
    end

    // the frame that ended last cycle, decided in this one
    always @(posedge clk) begin
      if (rst) begin
        decide <= 1'b0;
      end else begin
        decide <= rx_end;
      end
      if (rx_end) begin
        d_candidate     <= mode_now && match_now && bytes_now >= HEADER_BYTES && rx_status == '0;
        d_event         <= event_type_now && bytes_now >= EVENT_BYTES;
        d_flushed       <= link_down_now || flushed_now;
        d_full          <= full_now;
        d_blocked       <= blocked_now;
        d_maybe_blocked <= maybe_blocked_now;
        d_mark          <= mark_now;
        d_ts            <= rx_first ? rx_ts : f_ts;
        d_ts_valid      <= rx_first ? rx_ts_valid : f_ts_valid;
        d_arrival       <= rx_first ? cycle : f_arrival;
        d_words         <= words_now;
        d_bytes         <= bytes_now;
        d_base          <= base_now;
      end
    end

    assign d_flush_now = d_flushed || flush;
    assign d_full_now = d_full || d_blocked ||
        HELD_W'(frame_count) + HELD_W'(reader_held) >= HELD_W'(SLOTS);
    assign d_forward = decide && d_candidate && !d_flush_now;
    // the writer's own choice, which the assertions below judge
    assign d_commit = d_forward && !inc_drop_space;

    // the pending frame ends in this cycle with its push or a flush drop
    assign p_flush_drop = p_active && dut.ingress_drop_flush;
    assign p_end = p_active && (dut.push_valid || dut.ingress_drop_flush);

    always @(posedge clk) begin
      if (rst) begin
        p_active           <= 1'b0;
        since_commit       <= 2'd0;
        flush_since_commit <= 1'b0;
        commit_expected    <= '0;
      end else begin
        if (d_commit) begin
          since_commit       <= 2'd1;
          flush_since_commit <= 1'b0;
        end else begin
          if (since_commit != 2'd0 && since_commit != 2'd3) since_commit <= since_commit + 1'b1;
          flush_since_commit <= flush_since_commit || flush;
        end
        if (d_commit) begin
          p_active  <= 1'b1;
          p_since   <= 3'd1;
          p_flushed <= 1'b0;
          p_mark    <= d_mark || step;
          p_h0      <= 1'b0;
          p_h1      <= 1'b0;
          p_h0_word <= {1'b0, d_ts_valid, d_event, SQ_TRANSPORT_L2, LENGTH_W'(d_bytes)};
          p_h1_word <= {6'd0, d_arrival[ARRIVAL_W-1:16]};
          p_words   <= d_words;
          p_base    <= d_base;
        end else if (p_active) begin
          if (p_end) p_active <= 1'b0;
          p_since   <= p_since + 1'b1;
          p_flushed <= p_flushed || flush;
          p_mark    <= p_mark || step;
          if (dut.wr_en && dut.wr_addr == p_base[ADDR_W-1:0]) p_h0 <= 1'b1;
          if (dut.wr_en && dut.wr_addr == ADDR_W'(p_base + 1'b1)) p_h1 <= 1'b1;
        end
        if (dut.push_valid) commit_expected <= p_base + HEADER_WORDS + PTR_W'(p_words);
      end
    end

    // One frame, chosen by the solver as it arrives, is followed into the
    // buffer with one of its words. A frame that may be turned away for the
    // header writes is not followed.
    logic               w_rx;
    logic               w_pending;
    logic               w_have_word;
    logic [WORDS_W-1:0] w_index;
    logic [       15:0] w_data;
    logic [  PTR_W-1:0] w_addr;
    logic               w_written;
    logic               w_write_due;
    logic               w_write_now;
    logic [       15:0] word_expected;

    // what the writer stores in place of the fixed words
    always @(*) begin
      case (rx_index)
        7'd0: word_expected = rx_first ? rx_ts[15:0] : f_ts[15:0];
        7'd1: word_expected = f_ts[SQ_TS_NS_LSB+:16];
        7'd2: word_expected = {f_ts[SQ_TS_SEC_LSB+:2], f_ts[SQ_TS_NS_LSB+16+:14]};
        WORD_ARRIVAL: word_expected = f_arrival[15:0];
        default: word_expected = rx_data;
      endcase
    end

    // a write of the followed word in the cycle after it arrived
    assign w_write_now = w_write_due && dut.wr_en;

    always @(posedge clk) begin
      w_write_due <= 1'b0;
      if (rst) begin
        w_rx      <= 1'b0;
        w_pending <= 1'b0;
      end else if (!w_rx && !w_pending && rx_first && watch_pick && !blocked_now && !maybe_blocked_now) begin
        w_rx        <= 1'b1;
        w_have_word <= watch_word_pick;
        w_index     <= '0;
        w_data      <= word_expected;
        w_write_due <= watch_word_pick;
        w_addr      <= base_now + HEADER_WORDS;
        w_written   <= 1'b0;
      end else begin
        if (w_rx && rx_take && !rx_first && watch_word_pick && !w_have_word) begin
          w_have_word <= 1'b1;
          w_index     <= rx_index;
          w_data      <= word_expected;
          w_write_due <= 1'b1;
          w_addr      <= base_now + HEADER_WORDS + PTR_W'(rx_index);
        end
        if (w_write_now) w_written <= 1'b1;
        if (w_rx && decide) begin
          w_rx      <= 1'b0;
          w_pending <= d_commit;
        end
        if (w_pending && p_end) w_pending <= 1'b0;
      end
    end

    always @(posedge clk) begin
      if (checking) begin
        // each forwardable frame committed or counted once, flush before
        // space, space only when the buffer or the slots are full or the
        // header of the frame before holds the write port
        assert (!inc_drop_space || d_forward);
        assert (!inc_drop_space || d_full_now || d_maybe_blocked);
        assert (!(d_forward && d_full_now) || inc_drop_space);
        assert (!dut.push_valid || (p_active && !p_flushed && !flush));
        assert (!(dut.push_valid && dut.ingress_drop_flush));
        assert (!dut.ingress_drop_flush || (decide && d_candidate && d_flush_now) ||
            (p_active && (p_flushed || flush)));
        assert (!(decide && d_candidate && d_flush_now) || dut.ingress_drop_flush);
        assert (!p_active || p_since <= 3'd4);
        assert (!dut.push_valid || !dut.slots_full);

        // the header names the frame's fields, the push follows it
        assert (!(p_active && dut.wr_en && dut.wr_addr == p_base[ADDR_W-1:0]) ||
            dut.wr_data == p_h0_word);
        assert (!(p_active && dut.wr_en && dut.wr_addr == ADDR_W'(p_base + 1'b1)) ||
            dut.wr_data == p_h1_word);
        assert (!dut.push_valid || p_h0 || (dut.wr_en && dut.wr_addr == p_base[ADDR_W-1:0]));
        assert (!dut.push_valid || p_h1 || (dut.wr_en && dut.wr_addr == ADDR_W'(p_base + 1'b1)));
        assert (!dut.push_valid || p_base == commit_ptr);
        assert (!dut.push_valid || (dut.push_mark || step) == (p_mark || step));

        // commit_ptr moves only past a pushed frame, by its header and words
        assert (rst_last || commit_ptr == commit_expected);

        // The followed word lands at its place with the stored value, and a
        // committed frame has had it written. While a frame waits for its
        // push only its header is written, and a blocked frame writes
        // nothing. The committed words and the slots never overflow, and no
        // write lands on a word in use.
        assert (!w_write_now || (dut.wr_addr == w_addr[ADDR_W-1:0] && dut.wr_data == w_data));
        assert (!(w_pending && dut.push_valid && w_have_word) || w_written);
        assert (!(p_active && dut.wr_en) ||
            dut.wr_addr == p_base[ADDR_W-1:0] || dut.wr_addr == ADDR_W'(p_base + 1'b1));
        assert (!(f_blocked && rx_in_frame && !p_active && dut.wr_en));
        assert (in_use <= PTR_W'(DEPTH));
        assert (frame_count <= (SLOTS_LOG2 + 1)'(SLOTS));
        assert (!dut.wr_en || {1'b0, dut.wr_addr - release_ptr[ADDR_W-1:0]} >= in_use);
      end
    end

    // Reachability within one forwardable frame. A second one, and with it
    // a second push, a space drop for full slots or for the header writes,
    // needs more than 50 steps, beyond what a cover task can afford.
    always @(posedge clk) begin
      if (checking) begin
        cover (dut.push_valid && p_h0_word[13]);
        cover (dut.push_valid && rx_first);
        cover (inc_drop_space && d_full);
        cover (dut.ingress_drop_flush && decide && !d_flushed);
        cover (p_flush_drop);
        cover (dut.push_valid && w_pending && w_have_word && w_index > 7'd3);
      end
    end
  end else begin : g_reader
    // Reader proof. The writer is cut out. In its place we store frames of
    // MIN_WORDS to MAX_WORDS words, event frames of EVENT_MIN to EVENT_MAX,
    // with the room checked at the start. The model writes the header, the
    // arrival words and the followed word in any order, leaves the other
    // words as the buffer holds them, and pushes the frame at a cycle the
    // solver picks unless a flush met it or the solver drops it. Without
    // ARRIVAL it writes only the first header word and the followed word,
    // so the arrival that the reader reads is whatever the buffer holds,
    // and frames may be shorter than the arrival word.
    localparam [1:0] TX_IDLE = 2'd0;
    localparam [1:0] TX_PREAMBLE = 2'd1;
    localparam [1:0] TX_DATA = 2'd2;
    localparam [1:0] TX_DISCARD = 2'd3;
    localparam [1:0] PREAMBLE_LAST_STEP = 2'd3;
    localparam [WORDS_W-1:0] EVENT_MIN_WORDS = WORDS_W'(EVENT_MIN);
    localparam [WORDS_W-1:0] EVENT_MAX_WORDS = WORDS_W'(EVENT_MAX);

    logic                 wm_active;
    logic [  WORDS_W-1:0] wm_words;
    logic                 wm_event;
    logic [          1:0] wm_transport;
    logic                 wm_half;
    logic                 wm_ts_valid;
    logic                 wm_mark;
    logic                 wm_flushed;
    logic                 wm_dropped;
    logic [ARRIVAL_W-1:0] wm_arrival;
    logic                 wm_have_word;
    logic [  WORDS_W-1:0] wm_index;
    logic [         15:0] wm_data;
    logic [    PTR_W-1:0] wm_commit;
    logic                 wm_h0;
    logic                 wm_h1;
    logic                 wm_h6;
    logic                 wm_hw;
    logic                 wm_write;
    logic [  WORDS_W-1:0] wm_offset;
    logic [         15:0] wm_word;
    logic                 wm_ready;
    logic                 wm_decide;
    logic                 wm_push;
    logic                 wm_drop_flush;
    logic                 wm_room;
    logic                 wm_start;

    // fields of the frame being written, taken at its start
    logic [  WORDS_W-1:0] s_words;
    logic                 s_event;
    logic [          1:0] s_transport;
    logic                 s_half;
    logic                 s_ts_valid;
    logic                 s_have_word;
    logic [  WORDS_W-1:0] s_index;
    logic [         15:0] s_data;
    logic [ARRIVAL_W-1:0] s_arrival;

    assign wm_room = (PTR_W + 2)'(in_use) + (PTR_W + 2)'(HEADER_WORDS) + (PTR_W + 2)'(write_words)
        <= (PTR_W + 2)'(DEPTH);
    assign wm_start = !rst && !wm_active && write_start && wm_room;

    always @(*) begin
      if (write_event && EVENTS != 0) begin
        assume (write_words >= EVENT_MIN_WORDS && write_words <= EVENT_MAX_WORDS);
      end else begin
        assume (write_words >= WORDS_W'(MIN_WORDS) && write_words <= WORDS_W'(MAX_WORDS));
        assume (write_transport != 2'd3);
      end
      assume (watch_index < write_words && !is_fixed(watch_index));
    end

    // the start cycle already writes
    assign s_words     = wm_start ? write_words : wm_words;
    assign s_event     = wm_start ? write_event && EVENTS != 0 : wm_event;
    assign s_transport = wm_start ? (s_event ? SQ_TRANSPORT_L2 : write_transport) : wm_transport;
    assign s_half      = wm_start ? rx_half : wm_half;
    assign s_ts_valid  = wm_start ? rx_ts_valid : wm_ts_valid;
    assign s_have_word = wm_start ? watch_word_pick : wm_have_word;
    assign s_index     = wm_start ? watch_index : wm_index;
    assign s_data      = wm_start ? watch_data : wm_data;
    assign s_arrival   = wm_start ? cycle : wm_arrival;

    // One write per cycle, of a header word, the arrival word or the
    // followed word, in an order the solver picks. The other frame words
    // keep what the buffer holds there.
    assign wm_write    = (wm_active || wm_start) && rx_valid;

    always @(*) begin
      case (write_offset[1:0])
        2'd0: wm_offset = 7'd0;
        2'd1: wm_offset = 7'd1;
        2'd2: wm_offset = (s_words > WORD_ARRIVAL) ? 7'd2 + WORD_ARRIVAL : 7'd0;
        default: wm_offset = s_have_word ? s_index + 7'd2 : 7'd0;
      endcase
    end

    always @(*) begin
      case (wm_offset)
        7'd0:
        wm_word = {
          1'b0,
          s_ts_valid,
          s_event,
          s_transport,
          LENGTH_W'({s_words, 1'b0} - (WORDS_W + 1)'(s_half))
        };
        7'd1: wm_word = {6'd0, s_arrival[ARRIVAL_W-1:16]};
        7'd8: wm_word = s_arrival[15:0];
        default: wm_word = (s_have_word && wm_offset == s_index + 7'd2) ? s_data : rx_data;
      endcase
    end

    // The push may come with the last header write, and the frame must have
    // its header, its arrival word and the followed word by then.
    assign wm_ready = (wm_h0 || (wm_write && wm_offset == 7'd0))
        && (ARRIVAL == 0 || wm_h1 || (wm_write && wm_offset == 7'd1))
        && (ARRIVAL == 0 || wm_h6 || (wm_write && wm_offset == 7'd8))
        && (wm_hw || !s_have_word || (wm_write && wm_offset == s_index + 7'd2));
    assign wm_decide = !rst && wm_active && write_end && wm_ready;
    assign wm_push = wm_decide && !wm_dropped && !wm_flushed && !flush
        && HELD_W'(frame_count) + HELD_W'(reader_held) < HELD_W'(SLOTS);
    assign wm_drop_flush = wm_decide && !wm_dropped && (wm_flushed || flush);

    always @(posedge clk) begin
      if (rst) begin
        wm_active <= 1'b0;
        wm_commit <= '0;
      end else begin
        if (wm_start) begin
          wm_active    <= 1'b1;
          wm_words     <= s_words;
          wm_event     <= s_event;
          wm_transport <= s_transport;
          wm_half      <= s_half;
          wm_ts_valid  <= s_ts_valid;
          wm_have_word <= s_have_word;
          wm_index     <= s_index;
          wm_data      <= s_data;
          wm_arrival   <= s_arrival;
          wm_mark      <= step;
          wm_flushed   <= flush;
          wm_dropped   <= write_drop;
          wm_h0        <= wm_write && wm_offset == 7'd0;
          wm_h1        <= wm_write && wm_offset == 7'd1;
          wm_h6        <= wm_write && wm_offset == 7'd8;
          wm_hw        <= wm_write && wm_offset == watch_index + 7'd2;
        end else begin
          wm_mark    <= wm_mark || step;
          wm_flushed <= wm_flushed || flush;
          if (wm_write) begin
            if (wm_offset == 7'd0) wm_h0 <= 1'b1;
            if (wm_offset == 7'd1) wm_h1 <= 1'b1;
            if (wm_offset == 7'd8) wm_h6 <= 1'b1;
            if (wm_offset == wm_index + 7'd2) wm_hw <= 1'b1;
          end
          if (wm_decide) wm_active <= 1'b0;
        end
        if (wm_push) wm_commit <= wm_commit + HEADER_WORDS + PTR_W'(wm_words);
      end
    end

    // what the cut writer gives the path
    always @(*) begin
      assume (dut.wr_en == wm_write);
      assume (dut.wr_addr == ADDR_W'(wm_commit + PTR_W'(wm_offset)));
      assume (dut.wr_data == wm_word);
      assume (dut.commit_ptr == wm_commit);
      assume (dut.push_valid == wm_push);
      assume (dut.push_mark == (wm_mark || step));
      assume (dut.ingress_drop_space == (wm_decide && !wm_dropped && !wm_flushed && !flush
          && !wm_push));
      assume (dut.ingress_drop_flush == wm_drop_flush);
    end

    // MAC TX: chooses the forwarded source at a frame boundary and takes a
    // word in every cycle from one to four cycles later. The real MAC TX
    // takes the first word four cycles after selection, after three preamble
    // words and the SFD, and the shorter waits let two frames leave in fewer
    // steps. A link drop turns the rest of the frame into a drain.
    logic [1:0] tx_state;
    logic [1:0] tx_step;
    logic       take;

    assign fwd_select  = !rst && tx_state == TX_IDLE && m_fwd_valid && select_pick;
    assign m_fwd_ready = !rst && (tx_state == TX_DATA || tx_state == TX_DISCARD);
    assign take        = m_fwd_valid && m_fwd_ready;

    always @(posedge clk) begin
      if (rst) begin
        tx_state <= TX_IDLE;
        tx_step  <= 2'd0;
      end else begin
        case (tx_state)
          TX_IDLE: begin
            if (fwd_select) begin
              tx_state <= !egress_link_up ? TX_DISCARD : tx_early ? TX_DATA : TX_PREAMBLE;
              tx_step  <= 2'd1;
            end
          end
          TX_PREAMBLE: begin
            if (!egress_link_up) tx_state <= TX_DISCARD;
            else if (tx_step == PREAMBLE_LAST_STEP || tx_early) tx_state <= TX_DATA;
            tx_step <= tx_step + 1'b1;
          end
          TX_DATA: begin
            if (take && m_fwd_last) tx_state <= TX_IDLE;
            else if (!egress_link_up || !m_fwd_valid) tx_state <= TX_DISCARD;
          end
          default: begin
            if (take && m_fwd_last) tx_state <= TX_IDLE;
          end
        endcase
      end
    end

    // a word of the selected frame taken
    logic tx_started;

    always @(posedge clk) begin
      if (rst || fwd_select) tx_started <= 1'b0;
      else if (take) tx_started <= 1'b1;
    end

    // Frames committed and not yet selected or dropped, oldest first, with
    // what the checks need of each.
    logic [   HELD_W-1:0] held;
    logic [    PTR_W-1:0] q_start   [SLOTS];
    logic                 q_event   [SLOTS];
    logic                 q_ts_bad  [SLOTS];
    logic [ARRIVAL_W-1:0] q_arrival [SLOTS];
    logic                 drop_head;
    logic                 pop;
    logic [   HELD_W-1:0] tail;

    assign drop_head = inc_drop_ts || inc_drop_age;
    assign pop       = fwd_select || drop_head;
    assign tail      = held - HELD_W'(pop);

    always @(posedge clk) begin
      if (rst || flush) begin
        held <= '0;
      end else begin
        for (int i = 0; i < SLOTS; i++) begin
          if (pop && i < SLOTS - 1) begin
            q_start[i]   <= q_start[i+1];
            q_event[i]   <= q_event[i+1];
            q_ts_bad[i]  <= q_ts_bad[i+1] || step;
            q_arrival[i] <= q_arrival[i+1];
          end else begin
            q_ts_bad[i] <= q_ts_bad[i] || step;
          end
          if (wm_push && HELD_W'(i) == tail) begin
            q_start[i]   <= wm_commit;
            q_event[i]   <= wm_event;
            q_ts_bad[i]  <= wm_event && (!wm_ts_valid || wm_mark || step);
            q_arrival[i] <= wm_arrival;
          end
        end
        held <= held + HELD_W'(wm_push) - HELD_W'(pop);
      end
    end

    // checks of the head frame
    logic [  ARRIVAL_W-1:0] head_age;
    logic [RESIDENCE_W-1:0] head_wait_ns;
    logic [RESIDENCE_W-1:0] residence_limit;
    logic                   head_old;
    logic                   head_ts_bad;
    logic                   age_ts_bad;

    assign head_age = cycle - q_arrival[0];
    assign head_wait_ns = {head_age, 4'd0};
    assign residence_limit = (cfg_max_residence > RESIDENCE_CAP) ? RESIDENCE_CAP : cfg_max_residence;
    assign head_old = head_wait_ns > residence_limit;
    assign head_ts_bad = q_event[0] && (q_ts_bad[0] || step);
    assign age_ts_bad = q_event[0] && (q_ts_bad[0] || (STRICT_ORDER != 0 && step));

    // the frame being sent, and the first word still in use
    logic             sending;
    logic [PTR_W-1:0] send_start;
    logic [PTR_W-1:0] first_in_use;

    always @(posedge clk) begin
      if (rst) begin
        sending <= 1'b0;
      end else if (fwd_select) begin
        sending    <= 1'b1;
        send_start <= q_start[0];
      end else if (take && m_fwd_last) begin
        sending <= 1'b0;
      end
    end

    assign first_in_use = sending ? send_start : (held != '0) ? q_start[0] : wm_commit;

    // residence reported six cycles after each corrected selection
    logic [5:0] corrected_history;

    always @(posedge clk) begin
      if (rst) corrected_history <= '0;
      else corrected_history <= {corrected_history[4:0], inc_corrected};
    end

    // One frame, chosen by the solver as it is written, is followed to MAC
    // TX with one of its words. Its position counts the frames ahead of it.
    localparam [1:0] W_IDLE = 2'd0;
    localparam [1:0] W_WRITE = 2'd1;
    localparam [1:0] W_HELD = 2'd2;
    localparam [1:0] W_OUT = 2'd3;

    logic [        1:0] w_state;
    logic [ HELD_W-1:0] w_ahead;
    logic               w_behind;
    logic               w_have_word;
    logic [WORDS_W-1:0] w_index;
    logic [       15:0] w_data;
    logic [WORDS_W-1:0] w_words;
    logic               w_half;
    logic               w_event;
    logic [        1:0] w_transport;
    logic [WORDS_W-1:0] w_sent;
    logic               w_check;
    logic               w_corrected_word;

    assign w_corrected_word = w_event && w_sent >= WORD_CORRECTION_FIRST
        && w_sent <= WORD_CORRECTION_LAST;
    assign w_check = w_state == W_OUT && take;

    always @(posedge clk) begin
      if (rst) begin
        w_state <= W_IDLE;
      end else begin
        case (w_state)
          W_IDLE: begin
            if (wm_start && watch_pick) begin
              w_state     <= W_WRITE;
              w_have_word <= s_have_word;
              w_index     <= s_index;
              w_data      <= s_data;
              w_words     <= s_words;
              w_half      <= s_half;
              w_event     <= s_event;
              w_transport <= s_transport;
            end
          end
          W_WRITE: begin
            if (wm_push) begin
              w_state  <= W_HELD;
              w_ahead  <= tail;
              w_behind <= tail != '0;
            end else if (wm_decide) begin
              w_state <= W_IDLE;
            end
          end
          W_HELD: begin
            if (pop && w_ahead == '0) begin
              w_state <= fwd_select ? W_OUT : W_IDLE;
              w_sent  <= '0;
            end else if (flush) begin
              w_state <= W_IDLE;
            end else if (pop) begin
              w_ahead <= w_ahead - 1'b1;
            end
          end
          default: begin
            if (take) begin
              w_sent <= w_sent + 1'b1;
              if (m_fwd_last) w_state <= W_IDLE;
            end
          end
        endcase
      end
    end

    always @(posedge clk) begin
      if (checking && GROUP == 1) begin
        // frames held, and the pointers
        assert (held <= HELD_W'(SLOTS));
        assert (HELD_W'(frame_count) + HELD_W'(reader_held) == held);
        assert (in_use <= PTR_W'(DEPTH));
        assert (first_in_use - release_ptr <= in_use);
        assert (!pop || held != '0);
        assert (!(fwd_select && drop_head));
        assert (!(inc_drop_ts && inc_drop_age));
        assert (reader_sending == sending);

        // flush counts every frame held and the one the writer loses
        assert (inc_drop_flush == FLUSH_W'(wm_drop_flush) + (flush ? FLUSH_W'(held) : '0));
        assert (!(flush && drop_head));
      end
      if (checking && GROUP == 2) begin
        // selection and drops of the head frame, in the order timestamp, age
        assert (inc_fwd == fwd_select);
        assert (!fwd_select || (!head_old && !head_ts_bad));
        assert (!inc_drop_ts || head_ts_bad);
        assert (!inc_drop_age || (head_old && !age_ts_bad));
        assert (inc_corrected == (fwd_select && q_event[0]));
        assert (residence_valid == corrected_history[5]);
      end
      if (checking && GROUP == 1) begin
        // the stream: nothing offered in a flush or with the link down, the
        // first word held until taken, no gap inside a selected frame
        assert (!(tx_state == TX_IDLE && (flush || !egress_link_up)) || !m_fwd_valid);
        assert (!(tx_state == TX_IDLE && m_fwd_valid) || m_fwd_first);
        assert (!(tx_state == TX_PREAMBLE && egress_link_up) || (m_fwd_valid && m_fwd_first));
        assert (!(tx_state == TX_DATA && egress_link_up) || m_fwd_valid);
        assert (!take || m_fwd_first == !tx_started);

        // The followed frame leaves whole and in its place, with the group
        // address and Ethertype of its transport and its stored words.
        assert (!(w_state == W_HELD) || w_ahead < held);
        assert (!w_check || m_fwd_first == (w_sent == '0));
        assert (!w_check || m_fwd_last == (w_sent == w_words - 1'b1));
        assert (!(w_check && m_fwd_last) || m_fwd_keep == (w_half ? 2'b01 : 2'b11));
        assert (!(w_check && !m_fwd_last) || m_fwd_keep == 2'b11);
        assert (!(w_check && is_fixed(w_sent)) || m_fwd_data == fixed_word(w_transport, w_sent));
        assert (!(w_check && w_have_word && w_sent == w_index && !w_corrected_word)
            || m_fwd_data == w_data);
      end
    end

    // reachability
    logic sent_whole;
    logic sent_two;

    always @(posedge clk) begin
      if (rst) begin
        sent_whole <= 1'b0;
        sent_two   <= 1'b0;
      end else if (take && m_fwd_last && tx_state == TX_DATA) begin
        sent_whole <= 1'b1;
        sent_two   <= sent_whole;
      end
    end

    always @(posedge clk) begin
      if (checking) begin
        cover (w_check && m_fwd_last && w_have_word && w_index > 7'd3);
        cover (w_check && m_fwd_last && w_have_word && w_behind);
        cover (w_check && m_fwd_last && w_transport == SQ_TRANSPORT_IPV6);
        cover (sent_two);
        cover (fwd_select && wm_active);
        cover (inc_drop_ts);
        cover (inc_drop_age);
        cover (inc_drop_flush > FLUSH_W'(1));
        cover (held == HELD_W'(SLOTS));
        cover (sending && release_ptr[ADDR_W]);
      end
    end
  end

endmodule
