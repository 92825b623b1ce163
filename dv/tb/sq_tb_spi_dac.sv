// SPI DAC receiver with frame and timing checks
`timescale 1ns / 1fs

module sq_tb_spi_dac #(
    parameter logic [15:0] POWER_UP_CODE = 16'd32768
) (
    input  logic        sclk,
    input  logic        mosi,
    input  logic        cs_n,
    output logic [15:0] code,
    output logic [31:0] frames,
    output logic [31:0] violations
);

  localparam real MIN_GAP_NS = 15.0;
  localparam real MAX_FRAME_NS = 104.0 * 16.2;

  logic [23:0] shift;
  integer bits;
  real cs_fall_ns;
  real sclk_rise_ns;
  real sclk_fall_ns;
  real mosi_change_ns;

  initial begin
    code = POWER_UP_CODE;
    frames = 0;
    violations = 0;
    shift = 0;
    bits = 0;
    cs_fall_ns = 0.0;
    sclk_rise_ns = -1.0e9;
    sclk_fall_ns = -1.0e9;
    mosi_change_ns = 0.0;
  end

  always @(mosi) mosi_change_ns = $realtime;

  always @(negedge cs_n) begin
    bits = 0;
    cs_fall_ns = $realtime;
    if (sclk) violations = violations + 1;
  end

  always @(posedge sclk) begin
    if (!cs_n) begin
      if (bits == 0 && $realtime - cs_fall_ns < MIN_GAP_NS) violations = violations + 1;
      if (bits > 0 && ($realtime - sclk_rise_ns < 60.0 || $realtime - sclk_rise_ns > 68.0))
        violations = violations + 1;
      if ($realtime - mosi_change_ns < 1.0) violations = violations + 1;
      shift = {shift[22:0], mosi};
      bits  = bits + 1;
    end
    sclk_rise_ns = $realtime;
  end

  // mosi must hold while sclk is high
  always @(negedge sclk) begin
    if (!cs_n && mosi_change_ns > sclk_rise_ns) violations = violations + 1;
    sclk_fall_ns = $realtime;
  end

  always @(posedge cs_n) begin
    if (bits == 24 && shift[23:16] == 8'd0) begin
      code   = shift[15:0];
      frames = frames + 1;
    end else if (bits != 0) begin
      violations = violations + 1;
    end
    if (sclk) violations = violations + 1;
    if (bits != 0 && $realtime - sclk_fall_ns < MIN_GAP_NS) violations = violations + 1;
    if ($realtime - cs_fall_ns > MAX_FRAME_NS) violations = violations + 1;
  end

endmodule
