// Operand and handshake rules of the restoring divider
module sq_delay_div_checker (
    input wire        clk,
    input wire        rst,
    input wire        start,
    input wire [46:0] rem_init,
    input wire [ 5:0] bit_count,
    input wire [46:0] divisor,
    input wire        busy,
    input wire        done
);

  // the quotient fits its bits only when the upper dividend is below the divisor
  rem_below_divisor :
  assert property (@(posedge clk) disable iff (rst) start |-> rem_init < divisor);
  count_in_range :
  assert property (@(posedge clk) disable iff (rst)
      start |-> bit_count != 6'd0 && bit_count <= 6'd32);

  // one done per division, after its last bit
  done_ends_division :
  assert property (@(posedge clk) disable iff (rst) done |-> !busy && $past(busy));

endmodule

bind sq_delay_div sq_delay_div_checker checker_inst (
    .clk      (clk),
    .rst      (rst),
    .start    (start),
    .rem_init (rem_init),
    .bit_count(bit_count),
    .divisor  (divisor),
    .busy     (busy),
    .done     (done)
);
