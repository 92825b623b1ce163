// Commit rules of the shadowed configuration
module sq_regs_file_checker #(
    parameter integer NUM_SLOTS = 52
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    pps_tick,
    input wire                    commit_request,
    input wire                    commit_pending,
    input wire                    commit,
    input wire [NUM_SLOTS*32-1:0] active
);

  // a commit lands on a PPS tick, and nothing else moves the active set
  commit_at_tick :
  assert property (@(posedge clk) disable iff (rst) commit |-> $past(commit_pending && pps_tick));
  active_only_at_commit :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && active != $past(
      active
  ) |-> commit);
  pending_until_tick :
  assert property (@(posedge clk) disable iff (rst) commit_pending && !pps_tick |=> commit_pending);
  request_pending :
  assert property (@(posedge clk) disable iff (rst) commit_request |=> commit_pending);

  // the copy clears the flag unless a new request meets the tick
  pending_clears_at_tick :
  assert property (@(posedge clk) disable iff (rst)
      commit_pending && pps_tick && !commit_request |=> !commit_pending);

endmodule

bind sq_regs_file sq_regs_file_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) checker_inst (
    .clk           (clk),
    .rst           (rst),
    .pps_tick      (pps_tick),
    .commit_request(commit_request),
    .commit_pending(commit_pending),
    .commit        (commit),
    .active        (active)
);
