// Bound checker for sq_pcs
module sq_pcs_checker (
    input logic        clk_ref,
    input logic        rst_ref,
    input logic        cnt_clear,
    input logic        sts_link_up,
    input logic        sts_sync,
    input logic        evt_link_up,
    input logic        evt_link_down,
    input logic [31:0] cnt_code_err,
    input logic [31:0] cnt_disp_err,
    input logic [31:0] cnt_loss_of_sync,
    input logic        alive_ref
);

  assert property (@(posedge clk_ref) disable iff (rst_ref) sts_link_up |-> $past(sts_sync))
  else $error("sq_pcs: link up without sync");

  assert property (@(posedge clk_ref) disable iff (rst_ref) !(evt_link_up && evt_link_down))
  else $error("sq_pcs: link up and down together");

  // the receive side in reset takes the reference-side sync down
  assert property (@(posedge clk_ref) disable iff (rst_ref) !alive_ref |=> !sts_sync)
  else $error("sq_pcs: sync reported while the receive side is in reset");

  // counters only move up, unless cleared or reset
  assert property (@(posedge clk_ref) disable iff (rst_ref) !cnt_clear |=> cnt_code_err >= $past(
      cnt_code_err
  ))
  else $error("sq_pcs: cnt_code_err went down");

  assert property (@(posedge clk_ref) disable iff (rst_ref) !cnt_clear |=> cnt_disp_err >= $past(
      cnt_disp_err
  ))
  else $error("sq_pcs: cnt_disp_err went down");

  assert property (@(posedge clk_ref) disable iff (rst_ref)
                   !cnt_clear |=> cnt_loss_of_sync >= $past(
      cnt_loss_of_sync
  ))
  else $error("sq_pcs: cnt_loss_of_sync went down");

endmodule

bind sq_pcs sq_pcs_checker checker_inst (
    .clk_ref         (clk_ref),
    .rst_ref         (rst_ref),
    .cnt_clear       (cnt_clear),
    .sts_link_up     (sts_link_up),
    .sts_sync        (sts_sync),
    .evt_link_up     (evt_link_up),
    .evt_link_down   (evt_link_down),
    .cnt_code_err    (cnt_code_err),
    .cnt_disp_err    (cnt_disp_err),
    .cnt_loss_of_sync(cnt_loss_of_sync),
    .alive_ref       (alive_ref)
);
