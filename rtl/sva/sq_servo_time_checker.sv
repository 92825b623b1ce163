// Invariants of the time loop's slew progress
module sq_servo_time_checker (
    input wire        clk,
    input wire        rst,
    input wire        engage,
    input wire        pi_rsp_valid,
    input wire        pi_rsp_clamped,
    input wire [31:0] slew_half,
    input wire [31:0] mark,
    input wire        slew_progress
);

  // a pulse follows a clamped response and lowers the mark by more than half the limit
  progress_on_clamp :
  assert property (@(posedge clk) disable iff (rst) slew_progress |-> $past(
      pi_rsp_valid && pi_rsp_clamped
  ));
  progress_lowers_mark :
  assert property (@(posedge clk) disable iff (rst) slew_progress |-> mark < $past(
      mark
  ) && ({1'b0, $past(
      mark
  )} - {1'b0, mark}) > {1'b0, $past(
      slew_half
  )});

  // the mark only falls between engagements, and only with a pulse
  mark_never_rises :
  assert property (@(posedge clk) disable iff (rst) !$past(
      engage
  ) && !$past(
      rst
  ) |-> mark <= $past(
      mark
  ));
  mark_moves_with_pulse :
  assert property (@(posedge clk) disable iff (rst) !$past(
      engage
  ) && !$past(
      rst
  ) && mark != $past(
      mark
  ) |-> slew_progress);
  engage_resets_mark :
  assert property (@(posedge clk) disable iff (rst) $past(
      engage
  ) && !$past(
      rst
  ) |-> mark == 32'hffff_ffff && !slew_progress);

endmodule

bind sq_servo_time sq_servo_time_checker sq_servo_time_checker_inst (
    .clk           (clk),
    .rst           (rst),
    .engage        (engage),
    .pi_rsp_valid  (pi_rsp_valid),
    .pi_rsp_clamped(pi_rsp_clamped),
    .slew_half     (slew_half),
    .mark          (mark_reg),
    .slew_progress (slew_progress)
);
