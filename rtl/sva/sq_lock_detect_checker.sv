// Lock is gained and lost only on a window sample
module sq_lock_detect_checker (
    input wire clk,
    input wire rst,
    input wire restart,
    input wire sample_valid,
    input wire sample_inside,
    input wire locked
);

  lock_gained_inside :
  assert property (@(posedge clk) disable iff (rst) $rose(
      locked
  ) |-> $past(
      sample_valid && sample_inside
  ));
  lock_lost_outside :
  assert property (@(posedge clk) disable iff (rst) $fell(
      locked
  ) |-> $past(
      rst || restart || (sample_valid && !sample_inside)
  ));

endmodule

bind sq_lock_detect sq_lock_detect_checker checker_inst (
    .clk          (clk),
    .rst          (rst),
    .restart      (restart),
    .sample_valid (sample_valid_reg),
    .sample_inside(sample_inside_reg),
    .locked       (locked)
);
