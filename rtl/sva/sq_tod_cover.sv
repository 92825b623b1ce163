// Cover points of the time of day: host and servo requests that meet
module sq_tod_cover (
    input wire        clk,
    input wire        rst,
    input wire        servo_step_valid,
    input wire        coarse_set_valid,
    input wire        host_step_valid,
    input wire [63:0] host_step_ns,
    input wire        host_set_valid,
    input wire [47:0] host_set_sec,
    input wire [29:0] host_set_ns,
    input wire [93:0] tod,
    input wire        time_valid,
    input wire        sts_busy
);

  wire host_request = host_set_valid || host_step_valid;
  wire set_backward = host_set_valid && {host_set_sec, host_set_ns} < tod[93:16];
  wire step_backward = host_step_valid && host_step_ns[63];

  covergroup cg_tod_collision @(posedge clk iff (!rst && host_request));
    host_with_servo: coverpoint servo_step_valid || coarse_set_valid {bins met = {1'b1};}
    set_and_step: coverpoint host_set_valid && host_step_valid {bins met = {1'b1};}
    backward_set_valid: coverpoint time_valid && set_backward {bins refused = {1'b1};}
    backward_step_valid: coverpoint time_valid && step_backward {bins refused = {1'b1};}
    while_busy: coverpoint sts_busy {bins refused = {1'b1};}
  endgroup

  cg_tod_collision tod_collision = new();

endmodule

bind sq_tod sq_tod_cover cover_inst (
    .clk             (clk),
    .rst             (rst),
    .servo_step_valid(servo_step_valid),
    .coarse_set_valid(coarse_set_valid),
    .host_step_valid (host_step_valid),
    .host_step_ns    (host_step_ns),
    .host_set_valid  (host_set_valid),
    .host_set_sec    (host_set_sec),
    .host_set_ns     (host_set_ns),
    .tod             (tod),
    .time_valid      (time_valid),
    .sts_busy        (sts_busy)
);
