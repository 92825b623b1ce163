// Solver steps for the RX binding proof. With SQ_MAC_HALF_STEPS, clk
// toggles in every step and the ref-side inputs change only with a rising
// edge. The SFD toggle is free in every step, but flips at most once in
// every two cycles.
module sq_mac_rx_ts_clock (
    input wire        clk,
    input wire [63:0] ref_inputs,
    input wire        toggle
);

  // This file is read with read_verilog -formal, which knows $global_clock.
`ifdef SQ_MAC_HALF_STEPS
  localparam [2:0] QUIET_STEPS = 3'd3;
`else
  localparam [2:0] QUIET_STEPS = 3'd1;
`endif

  reg        clk_last = 1'b0;
  reg [63:0] ref_inputs_last = 64'd0;
  reg        toggle_last = 1'b0;
  reg [ 2:0] quiet = 3'd7;

  always @($global_clock) begin
    clk_last <= clk;
    ref_inputs_last <= ref_inputs;
    toggle_last <= toggle;
    if (toggle != toggle_last) quiet <= 3'd0;
    else if (quiet != 3'd7) quiet <= quiet + 3'd1;
  end

  always @(*) begin
`ifdef SQ_MAC_HALF_STEPS
    assume (clk != clk_last);
    if (!clk) assume (ref_inputs == ref_inputs_last);
`endif
    if (toggle != toggle_last) assume (quiet >= QUIET_STEPS);
  end

endmodule
