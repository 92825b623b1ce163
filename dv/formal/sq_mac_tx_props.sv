// Formal wrapper for sq_mac_tx
module sq_mac_tx_props #(
    parameter integer CPL_BOUND = 32
) (
    input logic        clk,
    input logic        rst,
    input logic        s_ptp_valid,
    input logic [15:0] s_ptp_data,
    input logic        s_ptp_first,
    input logic        s_ptp_last,
    input logic [ 1:0] s_ptp_keep,
    input logic        s_ptp_tag_valid,
    input logic [ 2:0] s_ptp_tag,
    input logic        s_esmc_valid,
    input logic [15:0] s_esmc_data,
    input logic        s_esmc_first,
    input logic        s_esmc_last,
    input logic [ 1:0] s_esmc_keep,
    input logic        s_fwd_valid,
    input logic [15:0] s_fwd_data,
    input logic        s_fwd_first,
    input logic        s_fwd_last,
    input logic [ 1:0] s_fwd_keep,
    input logic        s_host_valid,
    input logic [15:0] s_host_data,
    input logic        s_host_first,
    input logic        s_host_last,
    input logic [ 1:0] s_host_keep,
    input logic        link_up,
    input logic [93:0] tod,
    input logic [ 3:0] tod_epoch,
    input logic        cnt_clear
);

  localparam integer QUEUE_DEPTH = 2;
  localparam integer MIN_WIRE_WORDS = 36;
  localparam [15:0] WORD_SFD = 16'hD555;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREAMBLE = 3'd1;
  localparam [2:0] STATE_DATA = 3'd2;
  localparam [2:0] STATE_PAD = 3'd3;
  localparam [2:0] STATE_FCS = 3'd4;

  logic        s_ptp_ready;
  logic        s_esmc_ready;
  logic        s_fwd_ready;
  logic        s_host_ready;
  logic [ 1:0] tx_en;
  logic [ 1:0] tx_er;
  logic [15:0] txd;
  logic        tx_cpl_valid;
  logic [ 2:0] tx_cpl_tag;
  logic        tx_cpl_abort;
  logic [93:0] tx_cpl_ts;
  logic [ 3:0] tx_cpl_epoch;
  logic        fwd_select;
  logic [93:0] fwd_egress_ts;
  logic [31:0] cnt_tx_frames;
  logic [31:0] cnt_tx_host_drop_link;

  sq_mac_tx dut (
      .clk                  (clk),
      .rst                  (rst),
      .s_ptp_valid          (s_ptp_valid),
      .s_ptp_ready          (s_ptp_ready),
      .s_ptp_data           (s_ptp_data),
      .s_ptp_first          (s_ptp_first),
      .s_ptp_last           (s_ptp_last),
      .s_ptp_keep           (s_ptp_keep),
      .s_ptp_tag_valid      (s_ptp_tag_valid),
      .s_ptp_tag            (s_ptp_tag),
      .s_esmc_valid         (s_esmc_valid),
      .s_esmc_ready         (s_esmc_ready),
      .s_esmc_data          (s_esmc_data),
      .s_esmc_first         (s_esmc_first),
      .s_esmc_last          (s_esmc_last),
      .s_esmc_keep          (s_esmc_keep),
      .s_fwd_valid          (s_fwd_valid),
      .s_fwd_ready          (s_fwd_ready),
      .s_fwd_data           (s_fwd_data),
      .s_fwd_first          (s_fwd_first),
      .s_fwd_last           (s_fwd_last),
      .s_fwd_keep           (s_fwd_keep),
      .s_host_valid         (s_host_valid),
      .s_host_ready         (s_host_ready),
      .s_host_data          (s_host_data),
      .s_host_first         (s_host_first),
      .s_host_last          (s_host_last),
      .s_host_keep          (s_host_keep),
      .link_up              (link_up),
      .tod                  (tod),
      .tod_epoch            (tod_epoch),
      .tx_en                (tx_en),
      .tx_er                (tx_er),
      .txd                  (txd),
      .tx_cpl_valid         (tx_cpl_valid),
      .tx_cpl_tag           (tx_cpl_tag),
      .tx_cpl_abort         (tx_cpl_abort),
      .tx_cpl_ts            (tx_cpl_ts),
      .tx_cpl_epoch         (tx_cpl_epoch),
      .fwd_select           (fwd_select),
      .fwd_egress_ts        (fwd_egress_ts),
      .cnt_clear            (cnt_clear),
      .cnt_tx_frames        (cnt_tx_frames),
      .cnt_tx_host_drop_link(cnt_tx_host_drop_link)
  );

  // start in reset
  logic started = 1'b0;
  logic checking = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    checking <= started && !rst;
  end

  always @(*) begin
    if (!started) assume (rst);
  end

  logic ptp_take;
  logic esmc_take;
  logic fwd_take;
  logic host_take;

  assign ptp_take  = s_ptp_valid && s_ptp_ready;
  assign esmc_take = s_esmc_valid && s_esmc_ready;
  assign fwd_take  = s_fwd_valid && s_fwd_ready;
  assign host_take = s_host_valid && s_host_ready;

  // source rules
  // Every source shares the reset of MAC TX, so a word left waiting and a
  // frame left open are both forgotten by it. The forwarded source may
  // withdraw or change a frame until its first word is taken, as the
  // transparent clock does when a frame ages out.
  logic        ptp_waiting;
  logic        esmc_waiting;
  logic        host_waiting;
  logic        ptp_in_frame;
  logic        esmc_in_frame;
  logic        fwd_in_frame;
  logic        host_in_frame;
  logic [22:0] ptp_word_last;
  logic [20:0] esmc_word_last;
  logic [20:0] host_word_last;

  always @(posedge clk) begin
    ptp_waiting    <= !rst && s_ptp_valid && !s_ptp_ready;
    esmc_waiting   <= !rst && s_esmc_valid && !s_esmc_ready;
    host_waiting   <= !rst && s_host_valid && !s_host_ready;
    ptp_word_last  <= {s_ptp_data, s_ptp_first, s_ptp_last, s_ptp_keep, s_ptp_tag_valid, s_ptp_tag};
    esmc_word_last <= {s_esmc_data, s_esmc_first, s_esmc_last, s_esmc_keep};
    host_word_last <= {s_host_data, s_host_first, s_host_last, s_host_keep};
    if (rst) begin
      ptp_in_frame  <= 1'b0;
      esmc_in_frame <= 1'b0;
      fwd_in_frame  <= 1'b0;
      host_in_frame <= 1'b0;
    end else begin
      if (ptp_take) ptp_in_frame <= !s_ptp_last;
      if (esmc_take) esmc_in_frame <= !s_esmc_last;
      if (fwd_take) fwd_in_frame <= !s_fwd_last;
      if (host_take) host_in_frame <= !s_host_last;
    end
  end

  always @(*) begin
    if (!rst) begin
      if (ptp_waiting) begin
        assume (s_ptp_valid);
        assume ({s_ptp_data, s_ptp_first, s_ptp_last, s_ptp_keep, s_ptp_tag_valid, s_ptp_tag}
                == ptp_word_last);
      end
      if (esmc_waiting) begin
        assume (s_esmc_valid);
        assume ({s_esmc_data, s_esmc_first, s_esmc_last, s_esmc_keep} == esmc_word_last);
      end
      if (host_waiting) begin
        assume (s_host_valid);
        assume ({s_host_data, s_host_first, s_host_last, s_host_keep} == host_word_last);
      end
      if (s_ptp_valid) begin
        assume (s_ptp_first == !ptp_in_frame);
        assume (s_ptp_keep[0]);
        assume (s_ptp_last || s_ptp_keep[1]);
      end
      if (s_esmc_valid) begin
        assume (s_esmc_first == !esmc_in_frame);
        assume (s_esmc_keep[0]);
        assume (s_esmc_last || s_esmc_keep[1]);
      end
      if (s_fwd_valid) begin
        assume (s_fwd_first == !fwd_in_frame);
        assume (s_fwd_keep[0]);
        assume (s_fwd_last || s_fwd_keep[1]);
      end
      if (s_host_valid) begin
        assume (s_host_first == !host_in_frame);
        assume (s_host_keep[0]);
        assume (s_host_last || s_host_keep[1]);
      end
    end
  end

  // reference queue of outstanding tags
  logic                             push;
  logic [                      2:0] queue [QUEUE_DEPTH];
  logic [$clog2(QUEUE_DEPTH+1)-1:0] count;
  logic [                      2:0] head;

  assign push = !rst && ptp_take && s_ptp_first && s_ptp_tag_valid;
  assign head = queue[0];

  always @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else if (tx_cpl_valid && count != '0) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) queue[i] <= queue[i+1];
      if (push) queue[count-1] <= s_ptp_tag;
      if (!push) count <= count - 1'b1;
    end else if (push && count != QUEUE_DEPTH) begin
      queue[count] <= s_ptp_tag;
      count <= count + 1'b1;
    end
  end

  // Cycles since the last word of the oldest tagged frame was taken. A
  // frame whose first word has been taken but not its last has no bound,
  // because its source may stall while the frame is drained.
  logic       ptp_tagged_frame;
  logic       last_taken;
  logic [5:0] since_last;

  always @(posedge clk) begin
    if (rst) begin
      ptp_tagged_frame <= 1'b0;
      last_taken <= 1'b0;
      since_last <= '0;
    end else begin
      if (ptp_take && s_ptp_first) ptp_tagged_frame <= s_ptp_tag_valid;
      if (tx_cpl_valid) begin
        last_taken <= 1'b0;
        since_last <= '0;
      end else if (last_taken) begin
        if (since_last != '1) since_last <= since_last + 1'b1;
      end
      if (ptp_take && s_ptp_last && (s_ptp_first ? s_ptp_tag_valid : ptp_tagged_frame)) begin
        last_taken <= 1'b1;
        since_last <= 6'd1;
      end
    end
  end

  // Words of the frame on the PCS side, and whether every one of them was
  // driven with the link up and without an error.
  logic       link_last;
  logic       wire_start;
  logic [5:0] wire_words;
  logic       wire_clean;
  logic [5:0] wire_words_now;
  logic       wire_clean_now;
  logic       whole_last;

  always @(posedge clk) link_last <= link_up;

  assign wire_start = tx_en != 2'b00 && wire_words == '0;
  assign wire_words_now = (wire_words == '1) ? wire_words : wire_words + 1'b1;
  assign wire_clean_now = (wire_start || wire_clean) && link_last && tx_er == 2'b00;

  always @(posedge clk) begin
    if (rst || tx_en == 2'b00) begin
      wire_words <= '0;
      wire_clean <= 1'b0;
    end else begin
      wire_words <= wire_words_now;
      wire_clean <= wire_clean_now;
    end
    whole_last <= !rst && tx_cpl_valid && !tx_cpl_abort;
  end

  // Cycles since the forwarded source was selected, while the link has
  // stayed up. The SFD word is due on txd in the fourth.
  logic [3:0] fwd_since_select;

  always @(posedge clk) begin
    if (rst) fwd_since_select <= '0;
    else fwd_since_select <= {fwd_since_select[2:0], fwd_select && link_up} & {4{link_up}};
  end

  // properties
  always @(posedge clk) begin
    if (checking && !rst) begin
      assert ({2'd0, s_ptp_ready} + s_esmc_ready + s_fwd_ready + s_host_ready <= 3'd1);
      assert (fwd_select == (dut.state_reg == STATE_IDLE && s_fwd_valid && !s_ptp_valid
                             && !s_esmc_valid));
      assert (!fwd_since_select[3] || (tx_en == 2'b11 && tx_er == 2'b00 && txd == WORD_SFD));
      assert (!fwd_in_frame || (!s_ptp_ready && !s_esmc_ready && !s_host_ready));
      assert (!tx_cpl_valid || count != '0);
      assert (!tx_cpl_valid || tx_cpl_tag == head);
      assert (count <= 1);
      assert (!last_taken || count != '0);
      assert (since_last <= CPL_BOUND);
      assert (since_last != CPL_BOUND || tx_cpl_valid);
      assert (!tx_cpl_valid || !tx_cpl_abort || (tx_cpl_ts == '0 && tx_cpl_epoch == '0));
      assert (!tx_cpl_valid || tx_cpl_abort || (tx_en != 2'b00 && wire_clean_now));
      assert (!tx_cpl_valid || tx_cpl_abort || wire_words_now >= MIN_WIRE_WORDS);
      assert (!whole_last || tx_en == 2'b00);
    end
  end

  // reachability
  // The state in which the link was lost shows where a frame was cut. A
  // second frame is counted only without a reset after the first.
  logic [2:0] cut_state;
  logic       whole_seen;
  logic       abort_seen;
  logic       reset_seen;
  logic       fwd_sfd_seen;
  logic       fwd_passed;

  always @(posedge clk) begin
    if (!started) begin
      cut_state <= '0;
      whole_seen <= 1'b0;
      abort_seen <= 1'b0;
      reset_seen <= 1'b0;
      fwd_sfd_seen <= 1'b0;
      fwd_passed <= 1'b0;
    end else begin
      if (!rst && fwd_since_select[3]) fwd_sfd_seen <= 1'b1;
      if (!rst && dut.state_reg == STATE_IDLE && s_ptp_valid && s_fwd_valid) fwd_passed <= 1'b1;
      if (!rst && !link_up && dut.state_reg >= STATE_PREAMBLE && dut.state_reg <= STATE_FCS)
        cut_state <= dut.state_reg;
      if (rst) whole_seen <= 1'b0;
      else if (tx_cpl_valid && !tx_cpl_abort) whole_seen <= 1'b1;
      if (!rst && tx_cpl_valid && tx_cpl_abort) abort_seen <= 1'b1;
      if (checking && rst) reset_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (checking && !rst) begin
      cover (tx_cpl_valid && !tx_cpl_abort);
      cover (tx_cpl_valid && tx_cpl_abort && cut_state == STATE_PREAMBLE);
      cover (tx_cpl_valid && tx_cpl_abort && cut_state == STATE_DATA);
      cover (tx_cpl_valid && tx_cpl_abort && cut_state == STATE_PAD);
      cover (tx_cpl_valid && tx_cpl_abort && cut_state == STATE_FCS);
      cover (tx_cpl_valid && since_last == CPL_BOUND);
      cover (tx_cpl_valid && whole_seen);
      cover (tx_cpl_valid && !tx_cpl_abort && abort_seen);
      cover (tx_cpl_valid && reset_seen && count == 1);
      cover (fwd_take && s_fwd_last && fwd_sfd_seen);
      cover (fwd_select && s_host_valid);
      cover (tx_cpl_valid && !tx_cpl_abort && fwd_passed);
    end
  end

endmodule
