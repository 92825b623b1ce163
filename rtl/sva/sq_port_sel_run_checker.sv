// Run length, frozen tables and rerun after a change
module sq_port_sel_run_checker #(
    parameter integer NUM_PORTS = 1,
    parameter integer ANN_W = 248
) (
    input wire                         clk,
    input wire                         rst,
    input wire [                  3:0] run_step_reg,
    input wire                         start,
    input wire                         trigger,
    input wire                         apply,
    input wire [      NUM_PORTS*4-1:0] entry_usable,
    input wire [NUM_PORTS*4*ANN_W-1:0] entry_record
);

  localparam [3:0] RUN_STEPS = (NUM_PORTS > 1) ? 4'd14 : 4'd11;
  localparam integer BLOCKED_CYCLES = 8;
  localparam integer RERUN_LIMIT = RUN_STEPS + BLOCKED_CYCLES;

  run_length :
  assert property (@(posedge clk) disable iff (rst) run_step_reg <= RUN_STEPS);

  apply_ends_run :
  assert property (@(posedge clk) disable iff (rst) apply |-> run_step_reg == RUN_STEPS);

  tables_frozen :
  assert property (@(posedge clk) disable iff (rst) run_step_reg > 4'd1 |-> $stable(
      entry_usable
  ) && $stable(
      entry_record
  ));

  // A change owes a run that starts after it, so one landing during a run
  // needs the next.
  reg       owed;
  reg [5:0] owed_cycles;

  always @(posedge clk) begin
    if (rst) begin
      owed        <= 1'b0;
      owed_cycles <= 6'd0;
    end else begin
      owed        <= trigger || (owed && !start);
      owed_cycles <= (start || !owed) ? 6'd0 : owed_cycles + 6'd1;
    end
  end

  rerun_after_change :
  assert property (@(posedge clk) disable iff (rst) owed_cycles <= RERUN_LIMIT);

endmodule

bind sq_port_sel_run sq_port_sel_run_checker #(
    .NUM_PORTS(NUM_PORTS),
    .ANN_W    (ANN_W)
) checker_inst (
    .clk         (clk),
    .rst         (rst),
    .run_step_reg(run_step_reg),
    .start       (start),
    .trigger     (trigger),
    .apply       (apply),
    .entry_usable(entry_usable),
    .entry_record(entry_record)
);
