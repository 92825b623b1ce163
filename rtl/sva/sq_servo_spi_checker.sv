// SPI frame rules of the DAC masters
module sq_servo_spi_checker (
    input wire clk,
    input wire rst,
    input wire sclk,
    input wire mosi,
    input wire cs_n
);

  reg [7:0] low_cycles_reg;
  reg       mosi_last_reg;
  reg       sclk_last_reg;
  reg       cs_n_last_reg;
  reg       rst_last_reg;

  initial rst_last_reg = 1'b1;

  // history kept here rather than with $past, whose sampling point differs
  // between simulators
  always @(posedge clk) begin
    mosi_last_reg <= mosi;
    sclk_last_reg <= sclk;
    cs_n_last_reg <= cs_n;
    rst_last_reg  <= rst;
  end

  always @(posedge clk) begin
    if (rst || cs_n) begin
      low_cycles_reg <= 8'd0;
    end else if (low_cycles_reg != 8'hff) begin
      low_cycles_reg <= low_cycles_reg + 1'b1;
    end
  end

  sclk_idle_low :
  assert property (@(posedge clk) disable iff (rst) cs_n |-> !sclk);
  frame_length :
  assert property (@(posedge clk) disable iff (rst) low_cycles_reg <= 8'd104);
  // The history registers hold the cycle before a reset, which a reset in
  // the middle of a frame cuts short, so the first cycle after one is skipped.
  setup_before_first_rise :
  assert property (@(posedge clk) disable iff (rst)
      !rst_last_reg && !cs_n && cs_n_last_reg |-> !sclk ##1 !sclk);
  hold_after_last_fall :
  assert property (@(posedge clk) disable iff (rst)
      !rst_last_reg && cs_n && !cs_n_last_reg |-> !sclk_last_reg);
  mosi_moves_while_low :
  assert property (@(posedge clk) disable iff (rst)
      !rst_last_reg && !cs_n && mosi != mosi_last_reg |-> !sclk && !sclk_last_reg);

endmodule

bind sq_spi_dac sq_servo_spi_checker sq_servo_spi_checker_inst (
    .clk (clk),
    .rst (rst),
    .sclk(sclk),
    .mosi(mosi),
    .cs_n(cs_n)
);
