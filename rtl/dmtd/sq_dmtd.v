// Dual-mixer time difference phase detector.
// Every channel samples its clock with the helper clock, which runs N/(N+1)
// slower than clk_ref, so each channel gives a beat note one period per N
// helper cycles. The deglitched rising edge of each beat note is tagged with a
// free-running helper counter modulo N and handed to clk_ref, where the tag of
// each recovered clock minus the latest clk_ref tag is the phase of that port.
module sq_dmtd #(
    parameter integer NUM_CH     = 2,
    parameter integer DMTD_LOG2N = 14
) (
    input wire ref_clk,
    input wire ref_rst,
    input wire ref_por,
    input wire dmtd_clk,
    input wire dmtd_rst,
    input wire dmtd_por,

    input wire [NUM_CH-2:0] rx_clk,

    input wire [15:0] cfg_deglitch_thr,

    output wire [           NUM_CH-1:0] tag_valid,
    output wire [NUM_CH*DMTD_LOG2N-1:0] tag,
    output wire [           NUM_CH-1:0] glitch,
    output wire [           NUM_CH-1:0] lost,

    output wire [               NUM_CH-2:0] phase_valid,
    output wire [(NUM_CH-1)*DMTD_LOG2N-1:0] phase,
    output wire [               NUM_CH-2:0] phase_ok,

    output wire [NUM_CH-1:0] evt_glitch,
    output wire [NUM_CH-1:0] evt_channel_lost
);

  localparam integer NUM_PORTS = NUM_CH - 1;
  localparam integer L = DMTD_LOG2N;
  localparam integer THR_W = 16;
  localparam integer WORD_W = L + 1;

  // two beat periods of N + 1 reference cycles
  localparam integer SILENCE_W = L + 3;
  localparam [SILENCE_W-1:0] SILENCE_LIMIT = (2 << L) + 2;

  // Tags that were in flight when the dmtd domain went into reset can still
  // arrive a few cycles after it leaves reset, with the old counter origin.
  // We drop arrivals for this many cycles after the reset is seen to end.
  localparam integer GUARD_W = 4;
  localparam [GUARD_W-1:0] GUARD_CYCLES = 4'd8;

  // A dmtd reset of one cycle is sampled by a single clk_ref edge, and the
  // first synchronizer flop can resolve to 0 there. We therefore also send
  // a copy that stays high this many helper cycles after the reset ends, so
  // that several clk_ref edges see it.
  localparam integer HOLD_W = 3;
  localparam [HOLD_W-1:0] RESET_HOLD_CYCLES = 3'd4;

  genvar ch;

  // dmtd domain
  reg  [            L-1:0] counter_reg;
  reg  [        THR_W-1:0] thr_reg;
  reg                      thr_loaded_reg;
  wire                     thr_arrive;
  wire [        THR_W-1:0] thr_word;

  wire [       NUM_CH-1:0] sampled_clk;
  wire [       NUM_CH-1:0] sample;
  wire [       NUM_CH-1:0] edge_valid;
  wire [     NUM_CH*L-1:0] edge_tag;
  wire [       NUM_CH-1:0] edge_glitch;
  reg  [       NUM_CH-1:0] pending_reg;
  reg  [NUM_CH*WORD_W-1:0] word_reg;
  wire [       NUM_CH-1:0] word_ready;

  reg  [       HOLD_W-1:0] reset_hold_count_reg;
  reg                      reset_hold_reg;

  assign sampled_clk = {rx_clk, ref_clk};

  always @(posedge dmtd_clk) begin
    if (dmtd_rst) begin
      counter_reg    <= {L{1'b0}};
      thr_reg        <= {THR_W{1'b0}};
      thr_loaded_reg <= 1'b0;
    end else begin
      counter_reg <= counter_reg + 1'b1;
      if (thr_arrive) begin
        thr_reg        <= thr_word;
        thr_loaded_reg <= 1'b1;
      end
    end
  end

  // held reset indication
  always @(posedge dmtd_clk) begin
    if (dmtd_rst) begin
      reset_hold_count_reg <= RESET_HOLD_CYCLES;
      reset_hold_reg       <= 1'b1;
    end else begin
      if (reset_hold_count_reg != {HOLD_W{1'b0}}) begin
        reset_hold_count_reg <= reset_hold_count_reg - 1'b1;
      end
      reset_hold_reg <= (reset_hold_count_reg != {HOLD_W{1'b0}});
    end
  end

  // threshold from the ref domain
  // The ref side offers the threshold continuously, so the dmtd side gets it
  // back by itself after a reset of either domain.
  reg  thr_offer_reg;
  // The offer never stops, so its ready has no use here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire thr_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge ref_clk) begin
    if (ref_rst) begin
      thr_offer_reg <= 1'b0;
    end else begin
      thr_offer_reg <= 1'b1;
    end
  end

  sq_sync_handshake #(
      .WIDTH(THR_W)
  ) thr_crossing (
      .src_clk  (ref_clk),
      .src_rst  (ref_rst),
      .src_por  (ref_por),
      .src_valid(thr_offer_reg),
      .src_ready(thr_taken),
      .src_data (cfg_deglitch_thr),
      .dst_clk  (dmtd_clk),
      .dst_rst  (dmtd_rst),
      .dst_por  (dmtd_por),
      .dst_valid(thr_arrive),
      .dst_data (thr_word)
  );

  // per channel sampling and tagging
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_dmtd_channel
      sq_clk_sampler sampler (
          .clk   (dmtd_clk),
          .rst   (dmtd_rst),
          .clk_in(sampled_clk[ch]),
          .q     (sample[ch])
      );

      sq_dmtd_deglitcher #(
          .DMTD_LOG2N(L),
          .THR_W     (THR_W)
      ) deglitcher (
          .clk      (dmtd_clk),
          .rst      (dmtd_rst),
          .enable   (thr_loaded_reg),
          .sample   (sample[ch]),
          .counter  (counter_reg),
          .thr      (thr_reg),
          .tag_valid(edge_valid[ch]),
          .tag      (edge_tag[ch*L+:L]),
          .glitch   (edge_glitch[ch])
      );

      // A new edge overwrites a word not yet taken. It cannot happen at
      // the beat rate, because a crossing takes a few cycles.
      always @(posedge dmtd_clk) begin
        if (dmtd_rst) begin
          pending_reg[ch]             <= 1'b0;
          word_reg[ch*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (edge_valid[ch]) begin
          pending_reg[ch]             <= 1'b1;
          word_reg[ch*WORD_W+:WORD_W] <= {edge_glitch[ch], edge_tag[ch*L+:L]};
        end else if (word_ready[ch]) begin
          pending_reg[ch] <= 1'b0;
        end
      end
    end
  endgenerate

  // ref domain
  wire [              1:0] dmtd_rst_sync_q;
  wire                     dmtd_rst_seen;
  reg  [      GUARD_W-1:0] guard_reg;
  wire [       NUM_CH-1:0] arrive;
  wire [NUM_CH*WORD_W-1:0] arrive_word;
  wire                     accept_open = !dmtd_rst_seen && (guard_reg == {GUARD_W{1'b0}});

  // The raw reset keeps the loss within four cycles of it, and the held copy
  // makes sure that a reset of one cycle is seen at all.
  sq_sync_level #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) dmtd_rst_sync (
      .clk(ref_clk),
      .rst(ref_rst),
      .d  ({reset_hold_reg, dmtd_rst}),
      .q  (dmtd_rst_sync_q)
  );

  assign dmtd_rst_seen = |dmtd_rst_sync_q;

  always @(posedge ref_clk) begin
    if (ref_rst) begin
      guard_reg <= GUARD_CYCLES;
    end else begin
      if (dmtd_rst_seen) begin
        guard_reg <= GUARD_CYCLES;
      end else if (guard_reg != {GUARD_W{1'b0}}) begin
        guard_reg <= guard_reg - 1'b1;
      end
    end
  end

  reg [          NUM_CH-1:0] tag_valid_reg;
  reg [        NUM_CH*L-1:0] tag_reg;
  reg [          NUM_CH-1:0] glitch_reg;
  reg [          NUM_CH-1:0] lost_reg;
  reg [          NUM_CH-1:0] lost_event_reg;
  reg [NUM_CH*SILENCE_W-1:0] silence_reg;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ref_channel
      wire [SILENCE_W-1:0] silence = silence_reg[ch*SILENCE_W+:SILENCE_W];
      wire [SILENCE_W-1:0] silence_inc = silence + 1'b1;
      wire take = arrive[ch] && accept_open;

      sq_sync_handshake #(
          .WIDTH(WORD_W)
      ) tag_crossing (
          .src_clk  (dmtd_clk),
          .src_rst  (dmtd_rst),
          .src_por  (dmtd_por),
          .src_valid(pending_reg[ch]),
          .src_ready(word_ready[ch]),
          .src_data (word_reg[ch*WORD_W+:WORD_W]),
          .dst_clk  (ref_clk),
          .dst_rst  (ref_rst),
          .dst_por  (ref_por),
          .dst_valid(arrive[ch]),
          .dst_data (arrive_word[ch*WORD_W+:WORD_W])
      );

      always @(posedge ref_clk) begin
        if (ref_rst) begin
          tag_valid_reg[ch]                    <= 1'b0;
          tag_reg[ch*L+:L]                     <= {L{1'b0}};
          glitch_reg[ch]                       <= 1'b0;
          lost_reg[ch]                         <= 1'b1;
          lost_event_reg[ch]                   <= 1'b0;
          silence_reg[ch*SILENCE_W+:SILENCE_W] <= SILENCE_LIMIT;
        end else begin
          tag_valid_reg[ch]  <= take;
          lost_event_reg[ch] <= 1'b0;
          if (take) begin
            tag_reg[ch*L+:L]                     <= arrive_word[ch*WORD_W+:L];
            glitch_reg[ch]                       <= arrive_word[ch*WORD_W+L];
            lost_reg[ch]                         <= 1'b0;
            silence_reg[ch*SILENCE_W+:SILENCE_W] <= {SILENCE_W{1'b0}};
          end else if (dmtd_rst_seen) begin
            lost_reg[ch]                         <= 1'b1;
            lost_event_reg[ch]                   <= !lost_reg[ch];
            silence_reg[ch*SILENCE_W+:SILENCE_W] <= SILENCE_LIMIT;
          end else if (silence_inc >= SILENCE_LIMIT) begin
            lost_reg[ch]                         <= 1'b1;
            lost_event_reg[ch]                   <= !lost_reg[ch];
            silence_reg[ch*SILENCE_W+:SILENCE_W] <= SILENCE_LIMIT;
          end else begin
            silence_reg[ch*SILENCE_W+:SILENCE_W] <= silence_inc;
          end
        end
      end
    end
  endgenerate

  // phase per port
  reg [  NUM_PORTS-1:0] phase_valid_reg;
  reg [NUM_PORTS*L-1:0] phase_reg;
  reg [  NUM_PORTS-1:0] phase_ok_reg;

  generate
    for (ch = 1; ch < NUM_CH; ch = ch + 1) begin : g_port_phase
      wire both_live = !lost_reg[0] && !lost_reg[ch];

      always @(posedge ref_clk) begin
        if (ref_rst) begin
          phase_valid_reg[ch-1]  <= 1'b0;
          phase_reg[(ch-1)*L+:L] <= {L{1'b0}};
          phase_ok_reg[ch-1]     <= 1'b0;
        end else begin
          phase_valid_reg[ch-1] <= tag_valid_reg[ch] && both_live;
          if (tag_valid_reg[ch] && both_live) begin
            phase_reg[(ch-1)*L+:L] <= tag_reg[ch*L+:L] - tag_reg[0+:L];
          end
          if (!both_live) begin
            phase_ok_reg[ch-1] <= 1'b0;
          end else if (tag_valid_reg[ch]) begin
            phase_ok_reg[ch-1] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign tag_valid        = tag_valid_reg;
  assign tag              = tag_reg;
  assign glitch           = glitch_reg;
  assign lost             = lost_reg;
  assign phase_valid      = phase_valid_reg;
  assign phase            = phase_reg;
  assign phase_ok         = phase_ok_reg;
  assign evt_glitch       = tag_valid_reg & glitch_reg;
  assign evt_channel_lost = lost_event_reg;

endmodule
