// Toggle synchronizer for single-cycle pulses.
// The source toggle moves only for a pulse, and the destination keeps
// following the synchronized toggle in its own reset without pulsing. A pulse
// whose toggle change reaches the destination while it is in reset is
// therefore discarded, and every other one is delivered exactly once. Only
// the power-on reset clears the toggle and its last-seen copy, because a
// domain reset that moved them would make a phantom pulse.
module sq_sync_pulse (
    input  wire src_clk,
    input  wire src_rst,
    input  wire src_por,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst,
    input  wire dst_por,
    output wire dst_pulse
);

  // source side
  reg toggle_reg;

  always @(posedge src_clk) begin
    if (src_por) begin
      toggle_reg <= 1'b0;
    end else if (!src_rst && src_pulse) begin
      toggle_reg <= ~toggle_reg;
    end
  end

  // destination side
  wire toggle_sync;
  reg  toggle_last_reg;
  reg  pulse_reg;

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) toggle_sync_inst (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (toggle_reg),
      .q  (toggle_sync)
  );

  always @(posedge dst_clk) begin
    if (dst_por) begin
      toggle_last_reg <= 1'b0;
    end else begin
      toggle_last_reg <= toggle_sync;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst) begin
      pulse_reg <= 1'b0;
    end else begin
      pulse_reg <= toggle_sync ^ toggle_last_reg;
    end
  end

  assign dst_pulse = pulse_reg;

endmodule
