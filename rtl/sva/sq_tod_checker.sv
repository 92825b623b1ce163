// Bound checker for sq_tod
module sq_tod_checker #(
    parameter integer PPS_PERIOD_NS = 1000000000
) (
    input logic        clk,
    input logic        rst,
    input logic [93:0] tod,
    input logic [ 3:0] tod_epoch,
    input logic        time_valid,
    input logic        main_engaged,
    input logic        on_grid,
    input logic        sts_busy,
    input logic        jump_apply,
    input logic        pps_tick,
    input logic        ext_pop,
    input logic        ext_valid
);

  // the longest step: request, 30 division cycles, normalize, reduction, apply
  localparam int MAX_BUSY = 32 + 26;

  logic [47:0] sec;
  logic [29:0] ns;
  logic        started;
  int          busy_cycles;

  assign sec = tod[93:46];
  assign ns  = tod[45:16];

  always_ff @(posedge clk) begin
    if (rst) begin
      started <= 1'b0;
      busy_cycles <= 0;
    end else begin
      started <= 1'b1;
      busy_cycles <= sts_busy ? busy_cycles + 1 : 0;
      assert (busy_cycles <= MAX_BUSY)
      else $error("sq_tod: busy for more than %0d cycles", MAX_BUSY);
    end
  end

  assert property (@(posedge clk) disable iff (rst) ns < 30'd1000000000)
  else $error("sq_tod: nanoseconds at or above 10^9");

  // never a decrease while valid
  assert property (@(posedge clk) disable iff (rst) started && time_valid && $past(
      time_valid
  ) |-> tod > $past(
      tod
  ))
  else $error("sq_tod: time did not advance while valid");

  // the edge grid holds while the main loop is engaged
  assert property (@(posedge clk) disable iff (rst) started && $past(
      main_engaged
  ) && $past(
      on_grid
  ) |-> on_grid)
  else $error("sq_tod: left the 16 ns grid while engaged");

  // the epoch moves by one, exactly when a jump lands
  assert property (@(posedge clk) disable iff (rst) started |-> (tod_epoch == $past(
      tod_epoch
  ) + 4'd1) == $past(
      jump_apply
  ))
  else $error("sq_tod: epoch changed without a jump, or a jump without an epoch change");

  assert property (@(posedge clk) disable iff (rst) started && $past(jump_apply) |-> !jump_apply)
  else $error("sq_tod: jump applied in two consecutive cycles");

  // A jump that lands next to a regular tick gives a second tick in the
  // cycle before or after it, never more than two in a row.
  assert property (@(posedge clk) disable iff (rst) started && pps_tick && $past(
      pps_tick
  ) |-> $past(
      jump_apply
  ) || $past(
      jump_apply, 2
  ))
  else $error("sq_tod: pps_tick in consecutive cycles without a jump landing between them");

  assert property (@(posedge clk) disable iff (rst) started && pps_tick && $past(
      pps_tick
  ) |=> !pps_tick)
  else $error("sq_tod: pps_tick in three consecutive cycles");

  assert property (@(posedge clk) rst |-> !ext_valid)
  else $error("sq_tod: external event visible in reset");

endmodule

bind sq_tod sq_tod_checker #(
    .PPS_PERIOD_NS(PPS_PERIOD_NS)
) checker_inst (
    .clk         (clk),
    .rst         (rst),
    .tod         (tod),
    .tod_epoch   (tod_epoch),
    .time_valid  (time_valid),
    .main_engaged(main_engaged),
    .on_grid     (on_grid),
    .sts_busy    (sts_busy),
    .jump_apply  (jump_apply),
    .pps_tick    (pps_tick),
    .ext_pop     (ext_pop),
    .ext_valid   (ext_valid)
);
