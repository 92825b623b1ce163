// Bound checker for sq_pcs_an
module sq_pcs_an_checker (
    input logic clk,
    input logic rst,
    input logic xmit_data,
    input logic xmit_config,
    input logic an_complete,
    input logic next_page,
    input logic timer_done,
    input logic timer_start,
    input logic cfg_an_enable,
    input logic enable_reg,
    input logic cfg_an_restart,
    input logic sync_ok,
    input logic link_ok
);

  assert property (@(posedge clk) disable iff (rst) !(xmit_data && xmit_config))
  else $error("sq_pcs_an: xmit both DATA and CONFIGURATION");

  assert property (@(posedge clk) disable iff (rst) an_complete |-> xmit_data)
  else $error("sq_pcs_an: complete without xmit = DATA");

  assert property (@(posedge clk) disable iff (rst) !next_page)
  else $error("sq_pcs_an: next page bit sent");

  // the timer stops at its end value and only a start moves it back
  assert property (@(posedge clk) disable iff (rst) timer_done && !timer_start |=> timer_done)
  else $error("sq_pcs_an: link timer left its end value");

  // negotiation off: only loss of sync, a restart or an enable change drop the link
  assert property (@(posedge clk) disable iff (rst)
      link_ok && !cfg_an_enable && !enable_reg && sync_ok && !cfg_an_restart |=> link_ok)
  else $error("sq_pcs_an: link dropped with negotiation off");

endmodule

bind sq_pcs_an sq_pcs_an_checker checker_inst (
    .clk           (clk),
    .rst           (rst),
    .xmit_data     (xmit_data),
    .xmit_config   (xmit_config),
    .an_complete   (an_complete),
    .next_page     (tx_config_reg[15]),
    .timer_done    (timer_done),
    .timer_start   (timer_start),
    .cfg_an_enable (cfg_an_enable),
    .enable_reg    (enable_reg),
    .cfg_an_restart(cfg_an_restart),
    .sync_ok       (sync_ok),
    .link_ok       (link_ok)
);
