// Assertions for MAC TX: input handshakes, arbitration, completions, PCS side
module sq_mac_tx_checker (
    input wire        clk,
    input wire        rst,
    input wire        s_ptp_valid,
    input wire        s_ptp_ready,
    input wire [15:0] s_ptp_data,
    input wire        s_ptp_first,
    input wire        s_ptp_last,
    input wire [ 1:0] s_ptp_keep,
    input wire        s_ptp_tag_valid,
    input wire [ 2:0] s_ptp_tag,
    input wire        s_esmc_valid,
    input wire        s_esmc_ready,
    input wire [15:0] s_esmc_data,
    input wire        s_esmc_first,
    input wire        s_esmc_last,
    input wire [ 1:0] s_esmc_keep,
    input wire        s_fwd_valid,
    input wire        s_fwd_ready,
    input wire [15:0] s_fwd_data,
    input wire        s_fwd_first,
    input wire        s_fwd_last,
    input wire [ 1:0] s_fwd_keep,
    input wire        s_host_valid,
    input wire        s_host_ready,
    input wire [15:0] s_host_data,
    input wire        s_host_first,
    input wire        s_host_last,
    input wire [ 1:0] s_host_keep,
    input wire        link_up,
    input wire [ 1:0] tx_en,
    input wire [ 1:0] tx_er,
    input wire [15:0] txd,
    input wire        tx_cpl_valid,
    input wire [ 2:0] tx_cpl_tag,
    input wire        tx_cpl_abort,
    input wire [93:0] tx_cpl_ts,
    input wire [ 3:0] tx_cpl_epoch,
    input wire        fwd_select,
    input wire [ 2:0] state,
    input wire [ 1:0] source
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [1:0] SOURCE_PTP = 2'd0;
  localparam [1:0] SOURCE_ESMC = 2'd1;
  localparam [1:0] SOURCE_HOST = 2'd2;
  localparam [1:0] SOURCE_FWD = 2'd3;
  localparam [15:0] WORD_SFD = 16'hD555;
  localparam [5:0] CPL_BOUND = 6'd32;
  localparam [5:0] MIN_WIRE_WORDS = 6'd36;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // tags handed in and not yet answered
  reg [7:0] outstanding_reg;

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= 8'd0;
    end else begin
      if (tx_cpl_valid) begin
        outstanding_reg[tx_cpl_tag] <= 1'b0;
      end
      if (s_ptp_valid && s_ptp_ready && s_ptp_first && s_ptp_tag_valid) begin
        outstanding_reg[s_ptp_tag] <= 1'b1;
      end
    end
  end

  // Cycles since the last word of a tagged frame was taken. The longest
  // wait is a one-octet frame, padded and followed by its FCS.
  reg        tagged_frame_reg;
  reg        last_taken_reg;
  reg  [5:0] since_last_reg;
  wire       ptp_take;

  assign ptp_take = s_ptp_valid && s_ptp_ready;

  always @(posedge clk) begin
    if (rst) begin
      tagged_frame_reg <= 1'b0;
      last_taken_reg   <= 1'b0;
      since_last_reg   <= 6'd0;
    end else begin
      if (ptp_take && s_ptp_first) tagged_frame_reg <= s_ptp_tag_valid;
      if (tx_cpl_valid) begin
        last_taken_reg <= 1'b0;
        since_last_reg <= 6'd0;
      end else if (last_taken_reg && since_last_reg != 6'h3F) begin
        since_last_reg <= since_last_reg + 6'd1;
      end
      if (ptp_take && s_ptp_last && (s_ptp_first ? s_ptp_tag_valid : tagged_frame_reg)) begin
        last_taken_reg <= 1'b1;
        since_last_reg <= 6'd1;
      end
    end
  end

  // inputs with a frame taken in part
  reg  ptp_open_reg;
  reg  esmc_open_reg;
  reg  fwd_open_reg;
  reg  host_open_reg;
  wire esmc_take;
  wire fwd_take;
  wire host_take;

  assign esmc_take = s_esmc_valid && s_esmc_ready;
  assign fwd_take  = s_fwd_valid && s_fwd_ready;
  assign host_take = s_host_valid && s_host_ready;

  always @(posedge clk) begin
    if (rst) begin
      ptp_open_reg  <= 1'b0;
      esmc_open_reg <= 1'b0;
      fwd_open_reg  <= 1'b0;
      host_open_reg <= 1'b0;
    end else begin
      if (ptp_take) ptp_open_reg <= !s_ptp_last;
      if (esmc_take) esmc_open_reg <= !s_esmc_last;
      if (fwd_take) fwd_open_reg <= !s_fwd_last;
      if (host_take) host_open_reg <= !s_host_last;
    end
  end

  // words of the frame on the PCS side, all sent with the link up and no error
  reg        link_last_reg;
  reg  [5:0] wire_words_reg;
  reg        wire_clean_reg;
  wire [5:0] wire_words_now;
  wire       wire_clean_now;

  assign wire_words_now = (wire_words_reg == 6'h3F) ? wire_words_reg : wire_words_reg + 6'd1;
  assign wire_clean_now = (wire_words_reg == 6'd0 || wire_clean_reg) && link_last_reg
      && tx_er == 2'b00;

  always @(posedge clk) begin
    link_last_reg <= link_up;
    if (rst || tx_en == 2'b00) begin
      wire_words_reg <= 6'd0;
      wire_clean_reg <= 1'b0;
    end else begin
      wire_words_reg <= wire_words_now;
      wire_clean_reg <= wire_clean_now;
    end
  end

  // no transfer while in reset
  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !s_ptp_ready && !s_esmc_ready
      && !s_fwd_ready && !s_host_ready && !fwd_select);
  a_one_ready :
  assert property ($onehot0({s_ptp_ready, s_esmc_ready, s_fwd_ready, s_host_ready}));

  // sources hold their word until it is taken
  a_ptp_hold :
  assert property (s_ptp_valid && !s_ptp_ready |=> s_ptp_valid && $stable(
      {s_ptp_data, s_ptp_first, s_ptp_last, s_ptp_keep, s_ptp_tag_valid, s_ptp_tag}
  ));
  a_esmc_hold :
  assert property (s_esmc_valid && !s_esmc_ready |=> s_esmc_valid && $stable(
      {s_esmc_data, s_esmc_first, s_esmc_last, s_esmc_keep}
  ));
  // The forwarded source may withdraw a frame before it is selected, when
  // the frame ages out or the time is stepped, but never leaves a gap in one.
  a_fwd_no_gap :
  assert property (fwd_open_reg |-> s_fwd_valid);
  a_host_hold :
  assert property (s_host_valid && !s_host_ready |=> s_host_valid && $stable(
      {s_host_data, s_host_first, s_host_last, s_host_keep}
  ));

  // PTP, then ESMC, then forwarded, then host, at frame boundaries only
  a_ptp_first :
  assert property (state == STATE_IDLE && s_ptp_valid |=> source == SOURCE_PTP);
  a_esmc_second :
  assert property (state == STATE_IDLE && !s_ptp_valid && s_esmc_valid |=> source == SOURCE_ESMC);
  a_fwd_third :
  assert property (state == STATE_IDLE && !s_ptp_valid && !s_esmc_valid && s_fwd_valid
      |=> source == SOURCE_FWD);
  a_host_only :
  assert property (state == STATE_IDLE && !s_ptp_valid && !s_esmc_valid && !s_fwd_valid
      && s_host_valid |=> source == SOURCE_HOST);
  a_source_held :
  assert property (state != STATE_IDLE |=> $stable(source));

  // no interleaving, an input with a frame in part is the only one served
  a_ptp_alone :
  assert property (ptp_open_reg |-> !s_esmc_ready && !s_fwd_ready && !s_host_ready);
  a_esmc_alone :
  assert property (esmc_open_reg |-> !s_ptp_ready && !s_fwd_ready && !s_host_ready);
  a_fwd_alone :
  assert property (fwd_open_reg |-> !s_ptp_ready && !s_esmc_ready && !s_host_ready);
  a_host_alone :
  assert property (host_open_reg |-> !s_ptp_ready && !s_esmc_ready && !s_fwd_ready);

  // the forwarded source is selected exactly in the cycle of fwd_select, and
  // with the link up its SFD word follows four cycles later
  a_fwd_select :
  assert property (fwd_select == (state == STATE_IDLE && s_fwd_valid && !s_ptp_valid
      && !s_esmc_valid));
  a_fwd_select_source :
  assert property (fwd_select |=> source == SOURCE_FWD && state != STATE_IDLE);
  a_fwd_sfd_distance :
  assert property (fwd_select && link_up ##1 link_up [* 3] |=> tx_en == 2'b11
      && tx_er == 2'b00 && txd == WORD_SFD);

  // every tag answered once
  a_tag_unique :
  assert property (s_ptp_valid && s_ptp_ready && s_ptp_first && s_ptp_tag_valid
      |-> !outstanding_reg[s_ptp_tag]);
  a_completion_owed :
  assert property (tx_cpl_valid |-> outstanding_reg[tx_cpl_tag]);
  a_one_outstanding :
  assert property ($countones(outstanding_reg) <= 1);
  a_completion_bound :
  assert property (since_last_reg <= CPL_BOUND && (since_last_reg != CPL_BOUND || tx_cpl_valid));
  a_last_owed :
  assert property (last_taken_reg |-> outstanding_reg != 8'd0);

  // a timestamp only for a frame sent whole, with its last word
  a_whole_frame :
  assert property (tx_cpl_valid && !tx_cpl_abort
      |-> tx_en != 2'b00 && wire_clean_now && wire_words_now >= MIN_WIRE_WORDS);
  a_whole_frame_end :
  assert property (tx_cpl_valid && !tx_cpl_abort |=> tx_en == 2'b00);
  a_abort_zero :
  assert property (tx_cpl_valid && tx_cpl_abort |-> tx_cpl_ts == 94'd0 && tx_cpl_epoch == 4'd0);

  // PCS side
  a_error_in_frame :
  assert property ((tx_er & ~tx_en) == 2'b00);
  a_start_lane0 :
  assert property ($past(tx_en) == 2'b00 && tx_en != 2'b00 |-> tx_en == 2'b11);
  a_end_lane0 :
  assert property (tx_en == 2'b01 |=> tx_en == 2'b00);

endmodule

bind sq_mac_tx sq_mac_tx_checker checker_inst (
    .clk            (clk),
    .rst            (rst),
    .s_ptp_valid    (s_ptp_valid),
    .s_ptp_ready    (s_ptp_ready),
    .s_ptp_data     (s_ptp_data),
    .s_ptp_first    (s_ptp_first),
    .s_ptp_last     (s_ptp_last),
    .s_ptp_keep     (s_ptp_keep),
    .s_ptp_tag_valid(s_ptp_tag_valid),
    .s_ptp_tag      (s_ptp_tag),
    .s_esmc_valid   (s_esmc_valid),
    .s_esmc_ready   (s_esmc_ready),
    .s_esmc_data    (s_esmc_data),
    .s_esmc_first   (s_esmc_first),
    .s_esmc_last    (s_esmc_last),
    .s_esmc_keep    (s_esmc_keep),
    .s_fwd_valid    (s_fwd_valid),
    .s_fwd_ready    (s_fwd_ready),
    .s_fwd_data     (s_fwd_data),
    .s_fwd_first    (s_fwd_first),
    .s_fwd_last     (s_fwd_last),
    .s_fwd_keep     (s_fwd_keep),
    .s_host_valid   (s_host_valid),
    .s_host_ready   (s_host_ready),
    .s_host_data    (s_host_data),
    .s_host_first   (s_host_first),
    .s_host_last    (s_host_last),
    .s_host_keep    (s_host_keep),
    .link_up        (link_up),
    .tx_en          (tx_en),
    .tx_er          (tx_er),
    .txd            (txd),
    .tx_cpl_valid   (tx_cpl_valid),
    .tx_cpl_tag     (tx_cpl_tag),
    .tx_cpl_abort   (tx_cpl_abort),
    .tx_cpl_ts      (tx_cpl_ts),
    .tx_cpl_epoch   (tx_cpl_epoch),
    .fwd_select     (fwd_select),
    .state          (state_reg),
    .source         (source_reg)
);
