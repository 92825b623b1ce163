// Toggle synchronizer for single-cycle pulses.
// Reset rule. The source toggle moves only for a pulse, never for a reset,
// and the destination keeps following the synchronized toggle in its own
// reset without pulsing. A pulse whose toggle change reaches the destination
// while it is in reset is therefore discarded, every other pulse is delivered
// exactly once, and no order or overlap of the two resets makes a phantom
// pulse. The toggle has no reset value: a destination reset of three
// destination cycles aligns the two sides at power-up.
module sq_sync_pulse (
    input  wire src_clk,
    input  wire src_rst,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst,
    output wire dst_pulse
);

  // source side
  reg toggle_reg;

  always @(posedge src_clk) begin
    if (!src_rst && src_pulse) begin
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
    toggle_last_reg <= toggle_sync;
    if (dst_rst) begin
      pulse_reg <= 1'b0;
    end else begin
      pulse_reg <= toggle_sync ^ toggle_last_reg;
    end
  end

  assign dst_pulse = pulse_reg;

endmodule
