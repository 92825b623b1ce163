// SPI frame rules of the DAC masters
module sq_servo_spi_checker (
    input wire clk,
    input wire por,
    input wire sclk,
    input wire mosi,
    input wire cs_n
);

  reg  [7:0] low_cycles_reg;
  reg  [7:0] rises_reg;
  reg        mosi_last_reg;
  reg        sclk_last_reg;
  reg        cs_n_last_reg;
  reg  [2:0] por_cycles_reg = 3'd0;
  reg        powered_reg = 1'b0;

  // Only por turns the rules off, because rst must never cut a frame. Before
  // the first por the flops still hold their power-up values. The por
  // synchronizer itself starts from random contents and can give a short
  // pulse first, so we wait for a por of two cycles or more.
  wire       off = por || !powered_reg;

  // history kept here rather than with $past, whose sampling point differs
  // between simulators
  always @(posedge clk) begin
    mosi_last_reg <= mosi;
    sclk_last_reg <= sclk;
    cs_n_last_reg <= cs_n;
    if (!por) begin
      por_cycles_reg <= 3'd0;
    end else if (por_cycles_reg != 3'd7) begin
      por_cycles_reg <= por_cycles_reg + 1'b1;
    end
    if (por && por_cycles_reg != 3'd0) begin
      powered_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (por || cs_n) begin
      low_cycles_reg <= 8'd0;
    end else if (low_cycles_reg != 8'hff) begin
      low_cycles_reg <= low_cycles_reg + 1'b1;
    end
  end

  // rising sclk edges of the frame
  always @(posedge clk) begin
    if (por || cs_n) begin
      rises_reg <= 8'd0;
    end else if (sclk && !sclk_last_reg && rises_reg != 8'hff) begin
      rises_reg <= rises_reg + 1'b1;
    end
  end

  sclk_idle_low :
  assert property (@(posedge clk) disable iff (off) cs_n |-> !sclk);
  frame_length :
  assert property (@(posedge clk) disable iff (off) low_cycles_reg <= 8'd104);
  frame_bits :
  assert property (@(posedge clk) disable iff (off) cs_n && !cs_n_last_reg |-> rises_reg == 8'd24);
  setup_before_first_rise :
  assert property (@(posedge clk) disable iff (off) !cs_n && cs_n_last_reg |-> !sclk ##1 !sclk);
  hold_after_last_fall :
  assert property (@(posedge clk) disable iff (off) cs_n && !cs_n_last_reg |-> !sclk_last_reg);
  mosi_moves_while_low :
  assert property (@(posedge clk) disable iff (off)
      !cs_n && mosi != mosi_last_reg |-> !sclk && !sclk_last_reg);

endmodule

bind sq_spi_dac sq_servo_spi_checker sq_servo_spi_checker_inst (
    .clk (clk),
    .por (por),
    .sclk(sclk),
    .mosi(mosi),
    .cs_n(cs_n)
);
