// Invariants of the DDMTD detector
module sq_dmtd_checker #(
    parameter integer NUM_CH = 2
) (
    input wire              ref_clk,
    input wire              ref_rst,
    input wire              dmtd_clk,
    input wire              dmtd_rst,
    input wire [NUM_CH-1:0] tag_valid,
    input wire [NUM_CH-1:0] lost,
    input wire [NUM_CH-1:0] evt_channel_lost,
    input wire [NUM_CH-1:0] evt_glitch,
    input wire [NUM_CH-1:0] glitch,
    input wire [NUM_CH-2:0] phase_valid,
    input wire [NUM_CH-2:0] phase_ok,
    input wire [NUM_CH-1:0] edge_valid,
    input wire [NUM_CH-1:0] pending,
    input wire [NUM_CH-1:0] word_ready,
    input wire              thr_loaded,
    input wire              reset_hold
);

  // held reset indication outlasts every dmtd reset by four cycles
  reset_held :
  assert property (@(posedge dmtd_clk) $fell(dmtd_rst) |-> reset_hold [* 4]);

  genvar ch;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_channel
      // a tag always clears lost, and nothing else does
      tag_clears_lost :
      assert property (@(posedge ref_clk) disable iff (ref_rst) tag_valid[ch] |-> !lost[ch]);
      lost_cleared_by_tag :
      assert property (@(posedge ref_clk) disable iff (ref_rst) $fell(lost[ch]) |-> tag_valid[ch]);
      lost_event_once :
      assert property (@(posedge ref_clk) disable iff (ref_rst)
          evt_channel_lost[ch] |-> lost[ch] && !$past(
          lost[ch]
      ));
      glitch_event_with_tag :
      assert property (@(posedge ref_clk) disable iff (ref_rst)
          evt_glitch[ch] |-> tag_valid[ch] && glitch[ch]);

      // no edge overwrites a word still waiting for its crossing
      no_tag_overwritten :
      assert property (@(posedge dmtd_clk) disable iff (dmtd_rst)
          edge_valid[ch] |-> !pending[ch] || word_ready[ch]);
      no_edge_before_threshold :
      assert property (@(posedge dmtd_clk) disable iff (dmtd_rst) edge_valid[ch] |-> thr_loaded);
    end

    for (ch = 1; ch < NUM_CH; ch = ch + 1) begin : g_port
      phase_needs_both :
      assert property (@(posedge ref_clk) disable iff (ref_rst) phase_valid[ch-1] |-> $past(
          !lost[0] && !lost[ch]
      ));
      phase_ok_needs_both :
      assert property (@(posedge ref_clk) disable iff (ref_rst) phase_ok[ch-1] |-> $past(
          !lost[0] && !lost[ch]
      ));
    end
  endgenerate

endmodule

bind sq_dmtd sq_dmtd_checker #(
    .NUM_CH(NUM_CH)
) sq_dmtd_checker_inst (
    .ref_clk         (ref_clk),
    .ref_rst         (ref_rst),
    .dmtd_clk        (dmtd_clk),
    .dmtd_rst        (dmtd_rst),
    .tag_valid       (tag_valid),
    .lost            (lost),
    .evt_channel_lost(evt_channel_lost),
    .evt_glitch      (evt_glitch),
    .glitch          (glitch),
    .phase_valid     (phase_valid),
    .phase_ok        (phase_ok),
    .edge_valid      (edge_valid),
    .pending         (pending_reg),
    .word_ready      (word_ready),
    .thr_loaded      (thr_loaded_reg),
    .reset_hold      (reset_hold_reg)
);
