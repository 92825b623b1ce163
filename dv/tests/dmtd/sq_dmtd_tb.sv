// Testbench wrapper that gives each recovered clock its own input
module sq_dmtd_tb #(
    parameter integer DMTD_LOG2N = 8
) (
    input wire clk_ref,
    input wire rst_ref,
    input wire por_ref,
    input wire clk_dmtd,
    input wire rst_dmtd,
    input wire por_dmtd,
    input wire clk_rx0,
    input wire clk_rx1,

    input wire [15:0] cfg_deglitch_thr,

    output wire [             2:0] tag_valid,
    output wire [3*DMTD_LOG2N-1:0] tag,
    output wire [             2:0] glitch,
    output wire [             2:0] lost,
    output wire [             1:0] phase_valid,
    output wire [2*DMTD_LOG2N-1:0] phase,
    output wire [             1:0] phase_ok,
    output wire [             2:0] evt_glitch,
    output wire [             2:0] evt_channel_lost
);

  sq_dmtd #(
      .NUM_CH    (3),
      .DMTD_LOG2N(DMTD_LOG2N)
  ) dut (
      .ref_clk         (clk_ref),
      .ref_rst         (rst_ref),
      .ref_por         (por_ref),
      .dmtd_clk        (clk_dmtd),
      .dmtd_rst        (rst_dmtd),
      .dmtd_por        (por_dmtd),
      .rx_clk          ({clk_rx1, clk_rx0}),
      .cfg_deglitch_thr(cfg_deglitch_thr),
      .tag_valid       (tag_valid),
      .tag             (tag),
      .glitch          (glitch),
      .lost            (lost),
      .phase_valid     (phase_valid),
      .phase           (phase),
      .phase_ok        (phase_ok),
      .evt_glitch      (evt_glitch),
      .evt_channel_lost(evt_channel_lost)
  );

endmodule
