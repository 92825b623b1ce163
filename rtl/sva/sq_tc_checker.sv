// Assertions for one transparent clock direction: whole frames, in order, each counted once
module sq_tc_checker #(
    parameter integer ADDR_W     = 10,
    parameter integer SLOTS_LOG2 = 5
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  cfg_transparent,
    input wire [          29:0] cfg_max_residence,
    input wire                  egress_link_up,
    input wire                  step,
    input wire [          25:0] cycle,
    input wire                  flush,
    input wire                  s_rx_valid,
    input wire                  s_rx_first,
    input wire                  s_rx_last,
    input wire [          15:0] s_rx_data,
    input wire [           1:0] s_rx_keep,
    input wire [           3:0] s_rx_status,
    input wire [          93:0] s_rx_ts,
    input wire                  s_rx_ts_valid,
    input wire                  m_fwd_valid,
    input wire                  m_fwd_ready,
    input wire [          15:0] m_fwd_data,
    input wire                  m_fwd_first,
    input wire                  m_fwd_last,
    input wire [           1:0] m_fwd_keep,
    input wire                  fwd_select,
    input wire                  inc_fwd,
    input wire                  inc_corrected,
    input wire                  inc_drop_space,
    input wire                  inc_drop_ts,
    input wire                  inc_drop_age,
    input wire [SLOTS_LOG2+1:0] inc_drop_flush,
    input wire                  residence_valid,
    input wire [  SLOTS_LOG2:0] frame_count,
    input wire [      ADDR_W:0] commit_ptr,
    input wire [      ADDR_W:0] release_ptr,
    input wire                  reader_held,
    input wire                  reader_sending,
    input wire                  push_valid,
    input wire                  ingress_drop_flush,
    input wire                  wr_en,
    input wire [    ADDR_W-1:0] wr_addr,
    input wire [          15:0] wr_data
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int SLOTS = 1 << SLOTS_LOG2;
  localparam int HEADER_WORDS = 2;
  localparam int PUSH_LIMIT = 4;
  localparam int L2 = 0;
  localparam int IPV4 = 1;
  localparam int IPV6 = 2;
  localparam int OTHER = 3;
  localparam logic [29:0] RESIDENCE_CAP = 30'd999_999_999;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // transport of a frame from its first word
  function automatic int transport_of(logic [15:0] word);
    case (word)
      16'h1B01: return L2;
      16'h0001: return IPV4;
      16'h3333: return IPV6;
      default:  return OTHER;
    endcase
  endfunction

  // The destination, type and header words each transport must carry, from
  // the forwarding table of the unit description.
  function automatic bit word_ok(int transport, int index, logic [15:0] word);
    case (transport)
      L2:
      case (index)
        1: return word == 16'h0019;
        2: return word == 16'h0000;
        6: return word == 16'hF788;
        7: return word[11:8] == 4'd2;
        default: return 1'b1;
      endcase
      IPV4:
      case (index)
        1: return word == 16'h005E;
        2: return word == 16'h8101;
        6: return word == 16'h0008;
        7: return word[7:0] == 8'h45;
        10: return (word & 16'hFF3F) == 16'h0000;
        11: return word[15:8] == 8'h11;
        15: return word == 16'h00E0;
        16: return word == 16'h8101;
        18: return word == 16'h3F01 || word == 16'h4001;
        21: return word[11:8] == 4'd2;
        default: return 1'b1;
      endcase
      IPV6:
      case (index)
        1: return word == 16'h0000;
        2: return word == 16'h8101;
        6: return word == 16'hDD86;
        7: return word[7:4] == 4'h6;
        10: return word[7:0] == 8'h11;
        19: return word[7:0] == 8'hFF && word[15:12] == 4'h0;
        20, 21, 22, 23, 24, 25: return word == 16'h0000;
        26: return word == 16'h8101;
        28: return word == 16'h3F01 || word == 16'h4001;
        31: return word[11:8] == 4'd2;
        default: return 1'b1;
      endcase
      default: return 1'b0;
    endcase
  endfunction

  function automatic int ptp_word(int transport);
    return transport == L2 ? 7 : transport == IPV4 ? 21 : 31;
  endfunction

  function automatic int header_bytes(int transport);
    return transport == L2 ? 48 : transport == IPV4 ? 76 : 96;
  endfunction

  function automatic int event_bytes(int transport);
    return transport == L2 ? 58 : transport == IPV4 ? 86 : 106;
  endfunction

  // correctionField and checksum words, which change in an event frame
  function automatic bit corrected_word(int transport, int index);
    case (transport)
      L2: return index >= 11 && index <= 14;
      IPV4: return index == 20 || (index >= 25 && index <= 28);
      default: return index == 30 || (index >= 35 && index <= 38);
    endcase
  endfunction

  function automatic bit too_old(logic [25:0] arrival);
    logic [25:0] age;
    logic [29:0] limit;
    age   = cycle - arrival;
    limit = (cfg_max_residence > RESIDENCE_CAP) ? RESIDENCE_CAP : cfg_max_residence;
    return {age, 4'd0} > limit;
  endfunction

  // frame on the RX bus
  logic [    15:0] rx_words                                        [    $];
  int              rx_transport;
  bit              rx_match;
  bit              rx_event_type;
  bit              rx_mode;
  bit              rx_link_down;
  bit              rx_flushed;
  bit              rx_ts_bad;
  bit              rx_full;
  bit              rx_blocked;
  bit              rx_maybe_blocked;
  logic [    93:0] rx_ts;
  bit              rx_ts_valid;
  logic [    25:0] rx_arrival;
  logic [ADDR_W:0] rx_base;
  bit              in_frame;

  // the frame that ended last cycle, decided in this one
  logic [    15:0] end_words                                       [    $];
  bit              decide;
  bit              end_candidate;
  bit              end_event;
  int              end_transport;
  int              end_bytes;
  bit              end_flushed;
  bit              end_full;
  bit              end_blocked;
  bit              end_maybe_blocked;
  bit              end_ts_bad;
  logic [    93:0] end_ts;
  bit              end_ts_valid;
  logic [    25:0] end_arrival;

  // a frame decided for commit, waiting for its header writes and push
  logic [    15:0] pend_words                                      [    $];
  bit              pending;
  int              pend_age;
  bit              pend_flushed;
  bit              pend_event;
  int              pend_transport;
  int              pend_bytes;
  bit              pend_ts_bad;
  logic [    93:0] pend_ts;
  bit              pend_ts_valid;
  logic [    25:0] pend_arrival;
  int              since_commit;
  bit              commit_decided;

  // frames committed and not yet selected or dropped, oldest first
  logic [    15:0] held_words                                      [    $];
  int              held_length                                     [    $];
  bit              held_event                                      [    $];
  int              held_transport                                  [    $];
  bit              held_ts_bad                                     [    $];
  logic [    25:0] held_arrival                                    [    $];

  // the frame being sent
  logic [    15:0] send_words                                      [    $];
  bit              send_event;
  int              send_transport;
  int              send_index;

  // buffer contents as written, and where commit_ptr must be
  logic [    15:0] shadow                                          [DEPTH];
  logic [ADDR_W:0] commit_expected;

  wire             accept = s_rx_valid && (s_rx_first || in_frame);
  wire             take = m_fwd_valid && m_fwd_ready;
  wire             drop_head = inc_drop_ts || inc_drop_age;
  wire  [ADDR_W:0] in_use = commit_ptr - release_ptr;

  int              expected_flush;
  bit              head_bad;
  bit              head_old;
  bit              forwardable;
  bit              blocked_now;

  // what the writer stores for frame word n: the RX timestamp in words 0 to
  // 2, the low arrival bits in word 6, the received word elsewhere
  function automatic logic [15:0] stored_word(int index, logic [15:0] word, logic [93:0] ts,
                                              logic [25:0] arrival);
    case (index)
      0: return ts[15:0];
      1: return ts[31:16];
      2: return {ts[47:46], ts[45:32]};
      6: return arrival[15:0];
      default: return word;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      in_frame        = 1'b0;
      decide          = 1'b0;
      pending         = 1'b0;
      since_commit    = 0;
      commit_expected = '0;
      rx_words.delete();
      pend_words.delete();
      held_words.delete();
      held_length.delete();
      held_event.delete();
      held_transport.delete();
      held_ts_bad.delete();
      held_arrival.delete();
      send_words.delete();
    end else begin
      assert (commit_ptr == commit_expected)
      else $error("sq_tc: commit_ptr %0h, %0h expected", commit_ptr, commit_expected);
      if (wr_en) shadow[wr_addr] = wr_data;

      expected_flush = (decide && end_candidate && (end_flushed || flush)) ? 1 : 0;
      if (flush) expected_flush += held_length.size();
      head_bad = held_length.size() > 0 && held_event[0] && (held_ts_bad[0] || step);
      head_old = held_length.size() > 0 && too_old(held_arrival[0]);

      // the frame decided for commit: pushed with its header and words in
      // place, or counted as a flush drop when a flush came first
      if (pending) begin
        pend_age++;
        pend_ts_bad = pend_ts_bad || step;
        if (push_valid) begin
          logic [ADDR_W-1:0] start;
          logic [15:0] header;
          start  = commit_ptr[ADDR_W-1:0];
          header = {1'b0, pend_ts_valid, pend_event, 2'(pend_transport), 11'(pend_bytes)};
          assert (!pend_flushed && !flush)
          else $error("sq_tc: frame committed after a flush");
          assert (shadow[start] == header)
          else $error("sq_tc: header word 0 holds %h, %h expected", shadow[start], header);
          assert (shadow[ADDR_W'(start+1)] == {6'd0, pend_arrival[25:16]})
          else $error("sq_tc: header word 1 holds %h", shadow[ADDR_W'(start+1)]);
          foreach (pend_words[i]) begin
            logic [15:0] expected;
            expected = stored_word(i, pend_words[i], pend_ts, pend_arrival);
            assert (shadow[ADDR_W'(start+HEADER_WORDS+i)] == expected)
            else
              $error(
                  "sq_tc: frame word %0d stored as %h, %h expected",
                  i,
                  shadow[ADDR_W'(start+HEADER_WORDS+i)],
                  expected
              );
          end
          commit_expected = commit_ptr + (ADDR_W + 1)'(HEADER_WORDS + pend_words.size());
          held_length.push_back(pend_words.size());
          held_event.push_back(pend_event);
          held_transport.push_back(pend_transport);
          held_ts_bad.push_back(pend_ts_bad);
          held_arrival.push_back(pend_arrival);
          foreach (pend_words[i]) held_words.push_back(pend_words[i]);
          pending = 1'b0;
        end else if (ingress_drop_flush && !(decide && end_candidate && (end_flushed || flush))) begin
          assert (pend_flushed || flush)
          else $error("sq_tc: frame decided for commit counted as a flush drop without a flush");
          expected_flush += 1;
          pending = 1'b0;
        end else begin
          assert (pend_age < PUSH_LIMIT)
          else $error("sq_tc: frame decided for commit neither pushed nor counted");
        end
        pend_flushed = pend_flushed || flush;
      end else begin
        assert (!push_valid)
        else $error("sq_tc: push without a frame decided for commit");
      end

      // decision on the frame that ended last cycle
      commit_decided = 1'b0;
      forwardable = decide && end_candidate && !end_flushed && !flush;
      if (inc_drop_space) begin
        assert (forwardable)
        else $error("sq_tc: space drop of a frame that is not forwardable or met a flush");
        assert (end_full || end_blocked || end_maybe_blocked ||
            32'(frame_count) + 32'(reader_held) >= SLOTS)
        else $error("sq_tc: space drop with room in the buffer and the slots");
      end
      if (forwardable && !inc_drop_space) begin
        assert (!end_full && !end_blocked && 32'(frame_count) + 32'(reader_held) < SLOTS)
        else $error("sq_tc: frame taken for commit without room");
        assert (!pending)
        else $error("sq_tc: frame decided for commit while another waits");
        pending        = 1'b1;
        commit_decided = 1'b1;
        pend_age       = 0;
        pend_flushed   = 1'b0;
        pend_words     = end_words;
        pend_event     = end_event;
        pend_transport = end_transport;
        pend_bytes     = end_bytes;
        pend_ts_bad    = end_ts_bad || step;
        pend_ts        = end_ts;
        pend_ts_valid  = end_ts_valid;
        pend_arrival   = end_arrival;
      end

      assert (32'(inc_drop_flush) == expected_flush)
      else $error("sq_tc: flush counted %0d frames, %0d expected", inc_drop_flush, expected_flush);

      // head frame: selected, or dropped for its timestamp, then its age
      if (fwd_select) begin
        assert (m_fwd_valid && m_fwd_first && !reader_sending && held_length.size() > 0)
        else $error("sq_tc: selection without a frame offered");
        assert (!head_bad && !head_old)
        else $error("sq_tc: frame selected that fails its timestamp or age check");
        assert (inc_corrected == (held_length.size() > 0 && held_event[0]))
        else $error("sq_tc: corrected count does not follow the selected frame");
      end
      if (inc_drop_ts) begin
        assert (head_bad)
        else $error("sq_tc: timestamp drop of a frame that can be corrected");
      end
      if (inc_drop_age) begin
        assert (head_old && !head_bad)
        else
          $error(
              "sq_tc: age drop of a frame within the maximum residence or counted first for its timestamp"
          );
      end
      if ((fwd_select || drop_head) && held_length.size() > 0) begin
        if (fwd_select) begin
          send_words.delete();
          for (int i = 0; i < held_length[0]; i++) send_words.push_back(held_words[i]);
          send_event     = held_event[0];
          send_transport = held_transport[0];
          send_index     = 0;
        end
        for (int i = 0; i < held_length[0]; i++) void'(held_words.pop_front());
        void'(held_length.pop_front());
        void'(held_event.pop_front());
        void'(held_transport.pop_front());
        void'(held_ts_bad.pop_front());
        void'(held_arrival.pop_front());
      end
      if (flush) begin
        held_words.delete();
        held_length.delete();
        held_event.delete();
        held_transport.delete();
        held_ts_bad.delete();
        held_arrival.delete();
      end
      if (step) begin
        foreach (held_ts_bad[i]) held_ts_bad[i] = 1'b1;
      end

      // words of the selected frame, the corrected ones of an event frame
      // left out
      if (take) begin
        assert (send_index < send_words.size())
        else $error("sq_tc: word sent beyond the selected frame");
        if (send_index < send_words.size()) begin
          assert ((send_event && corrected_word(
              send_transport, send_index
          )) || m_fwd_data == send_words[send_index])
          else
            $error(
                "sq_tc: word %0d sent as %h, %h stored",
                send_index,
                m_fwd_data,
                send_words[send_index]
            );
          assert (m_fwd_first == (send_index == 0))
          else $error("sq_tc: first flag on word %0d", send_index);
          assert (m_fwd_last == (send_index == send_words.size() - 1))
          else $error("sq_tc: last flag on word %0d of %0d", send_index, send_words.size());
        end
        send_index = send_index + 1;
      end

      // The header writes hold the write port in the two cycles after a
      // decision to commit, so a frame that starts then is not stored.
      blocked_now = since_commit == 1 || since_commit == 2;
      if (commit_decided) since_commit = 1;
      else if (since_commit > 0 && since_commit < 3) since_commit++;
      else since_commit = 0;

      // frame on the RX bus
      decide = 1'b0;
      if (accept) begin
        if (s_rx_first) begin
          rx_words.delete();
          rx_transport     = transport_of(s_rx_data);
          rx_match         = rx_transport != OTHER;
          rx_event_type    = 1'b0;
          rx_mode          = cfg_transparent;
          rx_link_down     = cfg_transparent && !egress_link_up;
          rx_flushed       = flush;
          rx_ts_bad        = !s_rx_ts_valid || step;
          rx_ts            = s_rx_ts;
          rx_ts_valid      = s_rx_ts_valid;
          rx_arrival       = cycle;
          rx_base          = push_valid ? commit_expected : commit_ptr;
          rx_full          = 1'b0;
          rx_blocked       = blocked_now;
          rx_maybe_blocked = commit_decided;
        end else begin
          rx_match   = rx_match && word_ok(rx_transport, rx_words.size(), s_rx_data);
          rx_flushed = rx_flushed || flush;
          rx_ts_bad  = rx_ts_bad || step;
          if (rx_match && rx_words.size() == ptp_word(rx_transport)) begin
            rx_event_type = s_rx_data[3:1] == 3'd0;
          end
        end
        if (rx_base + (ADDR_W + 1)'(HEADER_WORDS + rx_words.size()) - release_ptr >=
            (ADDR_W + 1)'(DEPTH)) begin
          rx_full = 1'b1;
        end
        rx_words.push_back(s_rx_data);
        in_frame = !s_rx_last;
        if (s_rx_last) begin
          int bytes;
          bytes = 2 * rx_words.size() - (s_rx_keep[1] ? 0 : 1);
          decide = 1'b1;
          end_words = rx_words;
          end_transport = rx_transport;
          end_bytes = bytes;
          end_candidate = rx_mode && rx_match && bytes >= header_bytes(rx_transport) &&
              s_rx_status == 4'd0;
          end_event = rx_event_type && bytes >= event_bytes(rx_transport);
          end_flushed = rx_link_down || rx_flushed;
          end_full = rx_full;
          end_blocked = rx_blocked;
          end_maybe_blocked = rx_maybe_blocked;
          end_ts_bad = rx_ts_bad;
          end_ts = rx_ts;
          end_ts_valid = rx_ts_valid;
          end_arrival = rx_arrival;
        end
      end else if (in_frame) begin
        rx_flushed = rx_flushed || flush;
        rx_ts_bad  = rx_ts_bad || step;
      end
    end
  end

  // a selected frame that MAC TX has started to take
  reg send_started;

  always @(posedge clk) begin
    if (rst || fwd_select) send_started <= 1'b0;
    else if (take) send_started <= !m_fwd_last;
  end

  // frames held, against the frame count and the reader
  always @(posedge clk) begin
    if (!rst) begin
      assert (held_length.size() == 32'(frame_count) + 32'(reader_held))
      else
        $error(
            "sq_tc: %0d frames held, %0d counted in and in the reader",
            held_length.size(),
            32'(frame_count) + 32'(reader_held)
        );
    end
  end

  // handshakes and invariants
  a_queue_bound :
  assert property (32'(frame_count) + 32'(reader_held) <= SLOTS);
  a_pointers_in_range :
  assert property (in_use <= (ADDR_W + 1)'(DEPTH));
  a_no_commit_in_flush :
  assert property (push_valid |-> !flush);
  a_one_head_outcome :
  assert property ($onehot0({fwd_select, inc_drop_ts, inc_drop_age}));
  a_fwd_count :
  assert property (inc_fwd == fwd_select);
  a_residence_after_select :
  assert property (inc_corrected |-> ##6 residence_valid);
  a_residence_owed :
  assert property (residence_valid |-> $past(inc_corrected, 6));
  a_no_head_drop_in_flush :
  assert property (flush |-> !inc_drop_ts && !inc_drop_age);

  // The offer is the first word of the head frame, and nothing is offered
  // in a flush, with the link down or in boundary mode.
  a_offer_first :
  assert property (m_fwd_valid && !reader_sending |-> m_fwd_first && !m_fwd_last);
  a_no_offer :
  assert property (!reader_sending && (flush || !egress_link_up || !cfg_transparent)
      |-> !m_fwd_valid);
  a_select_offered :
  assert property (fwd_select |-> m_fwd_valid && !reader_sending);
  a_sending_after_select :
  assert property (fwd_select |=> reader_sending);

  // A selected frame holds its word until it is taken and has no gap once
  // MAC TX has started to take it.
  a_word_held :
  assert property (reader_sending && m_fwd_valid && !m_fwd_ready |=> m_fwd_valid && $stable(
      {m_fwd_data, m_fwd_first, m_fwd_last, m_fwd_keep}
  ));
  a_first_ready :
  assert property (fwd_select |=> m_fwd_valid);
  a_no_gap :
  assert property (reader_sending && send_started |-> m_fwd_valid);
  a_keep :
  assert property (m_fwd_valid && !m_fwd_last |-> m_fwd_keep == 2'b11);

endmodule

bind sq_tc_path sq_tc_checker #(
    .ADDR_W    (ADDR_W),
    .SLOTS_LOG2(SLOTS_LOG2)
) checker_inst (
    .clk               (clk),
    .rst               (rst),
    .cfg_transparent   (cfg_transparent),
    .cfg_max_residence (cfg_max_residence),
    .egress_link_up    (egress_link_up),
    .step              (step),
    .cycle             (cycle),
    .flush             (flush),
    .s_rx_valid        (s_rx_valid),
    .s_rx_first        (s_rx_first),
    .s_rx_last         (s_rx_last),
    .s_rx_data         (s_rx_data),
    .s_rx_keep         (s_rx_keep),
    .s_rx_status       (s_rx_status),
    .s_rx_ts           (s_rx_ts),
    .s_rx_ts_valid     (s_rx_ts_valid),
    .m_fwd_valid       (m_fwd_valid),
    .m_fwd_ready       (m_fwd_ready),
    .m_fwd_data        (m_fwd_data),
    .m_fwd_first       (m_fwd_first),
    .m_fwd_last        (m_fwd_last),
    .m_fwd_keep        (m_fwd_keep),
    .fwd_select        (fwd_select),
    .inc_fwd           (inc_fwd),
    .inc_corrected     (inc_corrected),
    .inc_drop_space    (inc_drop_space),
    .inc_drop_ts       (inc_drop_ts),
    .inc_drop_age      (inc_drop_age),
    .inc_drop_flush    (inc_drop_flush),
    .residence_valid   (residence_valid),
    .frame_count       (frame_count),
    .commit_ptr        (commit_ptr),
    .release_ptr       (release_ptr),
    .reader_held       (reader_held),
    .reader_sending    (reader_sending),
    .push_valid        (push_valid),
    .ingress_drop_flush(ingress_drop_flush),
    .wr_en             (wr_en),
    .wr_addr           (wr_addr),
    .wr_data           (wr_data)
);
