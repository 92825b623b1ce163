// Bound checker for sq_delay_engine
`include "sq_widths.vh"

module sq_delay_engine_checker #(
    parameter integer NUM_PORTS = 1
) (
    input logic                         clk,
    input logic                         rst,
    input logic [`SQ_DELAY_STATE_W-1:0] state,
    input logic                         off_valid,
    input logic                         off_port,
    input logic [        NUM_PORTS-1:0] delay_valid,
    input logic [        NUM_PORTS-1:0] clear_port,
    input logic                         set_valid,
    input logic [         `SQ_NS_W-1:0] set_ns,
    input logic [     NUM_PORTS*32-1:0] sts_factor,
    input logic                         evt_order_error,
    input logic                         evt_rt_outlier,
    input logic                         evt_off_outlier,
    input logic                         evt_range_fault,
    input logic                         evt_forward_set
);

  // the longest record: a forward set after the agreement check
  localparam int MAX_RECORD_CYCLES = 120;
  localparam int MAX_FACTOR_CYCLES = 40 * NUM_PORTS;
  localparam logic [`SQ_DELAY_STATE_W-1:0] STATE_IDLE = '0;

  int work_cycles;

  always_ff @(posedge clk) begin
    if (rst) begin
      work_cycles <= 0;
    end else begin
      work_cycles <= (state == STATE_IDLE) ? 0 : work_cycles + 1;
    end
  end

  record_time_bounded :
  assert property (@(posedge clk) disable iff (rst)
      work_cycles <= MAX_RECORD_CYCLES + MAX_FACTOR_CYCLES)
  else $error("sq_delay_engine: sequencer busy for %0d cycles", work_cycles);

  // an offset needs a delay of its own port
  offset_needs_delay :
  assert property (@(posedge clk) disable iff (rst)
      off_valid |-> delay_valid[NUM_PORTS > 1 ? off_port : 0])
  else $error("sq_delay_engine: offset without a valid delay");

  set_on_grid :
  assert property (@(posedge clk) disable iff (rst)
      set_valid |-> (set_ns[3:0] == 4'd0) && (set_ns < 30'd1000000000))
  else $error("sq_delay_engine: set request off the 16 ns grid or out of range");

  set_single_pulse :
  assert property (@(posedge clk) disable iff (rst) set_valid |=> !set_valid)
  else $error("sq_delay_engine: set_valid longer than one cycle");

  // a clear leaves the port without a delay in the next cycle
  generate
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      clear_drops_delay :
      assert property (@(posedge clk) disable iff (rst) clear_port[p] |=> !delay_valid[p])
      else $error("sq_delay_engine: delay of port %0d survived a clear", p);

      factor_below_three_quarters :
      assert property (@(posedge clk) disable iff (rst) sts_factor[p*32+:32] < 32'hC0000000)
      else $error("sq_delay_engine: asymmetry factor of port %0d at or above 0.75", p);
    end
  endgenerate

  // events are single pulses, and one record raises one fault at most
  one_fault_per_record :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {evt_order_error, evt_rt_outlier, evt_off_outlier, evt_range_fault}
  ))
  else $error("sq_delay_engine: two fault events in one cycle");

  forward_set_without_fault :
  assert property (@(posedge clk) disable iff (rst)
      evt_forward_set |-> !evt_range_fault && !evt_order_error)
  else $error("sq_delay_engine: forward set together with a fault");

endmodule

bind sq_delay_engine sq_delay_engine_checker #(
    .NUM_PORTS(NUM_PORTS)
) checker_inst (
    .clk            (clk),
    .rst            (rst),
    .state          (state),
    .off_valid      (off_valid),
    .off_port       (off_port),
    .delay_valid    (delay_valid),
    .clear_port     (clear_port),
    .set_valid      (set_valid),
    .set_ns         (set_ns),
    .sts_factor     (sts_factor),
    .evt_order_error(evt_order_error),
    .evt_rt_outlier (evt_rt_outlier),
    .evt_off_outlier(evt_off_outlier),
    .evt_range_fault(evt_range_fault),
    .evt_forward_set(evt_forward_set)
);
