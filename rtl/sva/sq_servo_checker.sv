// Invariants of the servo loops
module sq_servo_checker (
    input wire        clk,
    input wire        rst,
    input wire        servo_step_valid,
    input wire [63:0] servo_step_ns,
    input wire        time_valid,
    input wire        evt_backward_slew,
    input wire        helper_rsp,
    input wire        helper_busy,
    input wire        main_rsp,
    input wire        main_busy,
    input wire        main_err_valid,
    input wire        main_engaged
);

  // steps are whole cycles, and never backward while time is valid
  step_whole_cycles :
  assert property (@(posedge clk) disable iff (rst)
      servo_step_valid |-> servo_step_ns[3:0] == 4'h0 && servo_step_ns != 64'h0);
  no_backward_step_while_valid :
  assert property (@(posedge clk) disable iff (rst) servo_step_valid && $past(
      time_valid
  ) && $past(
      time_valid, 2
  ) |-> !servo_step_ns[63]);
  backward_slew_only_while_valid :
  assert property (@(posedge clk) disable iff (rst) evt_backward_slew |-> $past(time_valid));

  // one response per request
  helper_response_expected :
  assert property (@(posedge clk) disable iff (rst) helper_rsp |-> helper_busy);
  main_response_expected :
  assert property (@(posedge clk) disable iff (rst) main_rsp |-> main_busy);

  main_error_only_engaged :
  assert property (@(posedge clk) disable iff (rst) main_err_valid |-> $past(main_engaged, 3));

endmodule

bind sq_servo sq_servo_checker sq_servo_checker_inst (
    .clk              (clk),
    .rst              (rst),
    .servo_step_valid (servo_step_valid),
    .servo_step_ns    (servo_step_ns),
    .time_valid       (time_valid),
    .evt_backward_slew(evt_backward_slew),
    .helper_rsp       (helper_rsp),
    .helper_busy      (helper_busy_reg),
    .main_rsp         (main_rsp),
    .main_busy        (main_busy_reg),
    .main_err_valid   (main_err_valid),
    .main_engaged     (main_engaged_reg)
);
