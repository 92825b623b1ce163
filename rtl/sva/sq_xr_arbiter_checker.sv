// Bound checker for sq_xr_arbiter
`include "sq_widths.vh"

module sq_xr_arbiter_checker #(
    parameter integer NUM_PORTS = 1
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic [                NUM_PORTS-1:0] s_xr_valid,
    input logic [                NUM_PORTS-1:0] s_xr_kind,
    input logic [NUM_PORTS*`SQ_MASTER_TS_W-1:0] s_xr_master_ts,
    input logic [       NUM_PORTS*`SQ_TS_W-1:0] s_xr_slave_ts,
    input logic [    NUM_PORTS*`SQ_EPOCH_W-1:0] s_xr_slave_epoch,
    input logic [       NUM_PORTS*`SQ_TI_W-1:0] s_xr_correction,
    input logic                                 m_xr_valid,
    input logic                                 m_xr_port,
    input logic                                 m_xr_kind,
    input logic [          `SQ_MASTER_TS_W-1:0] m_xr_master_ts,
    input logic [                 `SQ_TS_W-1:0] m_xr_slave_ts,
    input logic [              `SQ_EPOCH_W-1:0] m_xr_slave_epoch,
    input logic [                 `SQ_TI_W-1:0] m_xr_correction,
    input logic [                NUM_PORTS-1:0] overflow
);

  localparam int RECORD_W = 1 + `SQ_MASTER_TS_W + `SQ_TS_W + `SQ_EPOCH_W + `SQ_TI_W;

  // queue write, head fetch and output register
  localparam int LATENCY = 3;

  // Neither side can stall, so a record must find room in its queue in the
  // cycle of its pulse. The top leaves overflow open on this.
  no_overflow :
  assert property (@(posedge clk) disable iff (rst) overflow == '0)
  else $error("sq_xr_arbiter: record dropped on a full queue, ports %b", overflow);

  // reference queue of every port, with the cycle each record came in
  logic        [RECORD_W-1:0] expected       [NUM_PORTS] [$];
  int unsigned                arrival        [NUM_PORTS] [$];
  int unsigned                cycle;
  logic        [RECORD_W-1:0] in_record      [NUM_PORTS];
  logic        [RECORD_W-1:0] out_record;
  logic                       out_port_known;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_record
    assign in_record[port] = {
      s_xr_kind[port],
      s_xr_master_ts[port*`SQ_MASTER_TS_W+:`SQ_MASTER_TS_W],
      s_xr_slave_ts[port*`SQ_TS_W+:`SQ_TS_W],
      s_xr_slave_epoch[port*`SQ_EPOCH_W+:`SQ_EPOCH_W],
      s_xr_correction[port*`SQ_TI_W+:`SQ_TI_W]
    };
  end

  assign out_record = {m_xr_kind, m_xr_master_ts, m_xr_slave_ts, m_xr_slave_epoch, m_xr_correction};
  assign out_port_known = int'(m_xr_port) < NUM_PORTS;

  function automatic logic record_waiting();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (arrival[port].size() > 0 && cycle - arrival[port][0] >= LATENCY) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        expected[port].delete();
        arrival[port].delete();
      end
      cycle <= 0;
    end else begin
      // The output must be busy while any record has waited LATENCY cycles,
      // because one record leaves in every cycle that a queue head is valid.
      record_not_held :
      assert (m_xr_valid || !record_waiting())
      else $error("sq_xr_arbiter: output idle while a record waits");

      // each record leaves once, unchanged and in its port's order
      if (m_xr_valid) begin
        record_in_order :
        assert (out_port_known && expected[m_xr_port].size() > 0 &&
                out_record == expected[m_xr_port][0])
        else $error("sq_xr_arbiter: record of port %0d lost, duplicated or changed", m_xr_port);
        if (out_port_known && expected[m_xr_port].size() > 0) begin
          void'(expected[m_xr_port].pop_front());
          void'(arrival[m_xr_port].pop_front());
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (s_xr_valid[port]) begin
          expected[port].push_back(in_record[port]);
          arrival[port].push_back(cycle);
        end
      end
      cycle <= cycle + 1;
    end
  end

endmodule

bind sq_xr_arbiter sq_xr_arbiter_checker #(
    .NUM_PORTS(NUM_PORTS)
) checker_inst (
    .clk             (clk),
    .rst             (rst),
    .s_xr_valid      (s_xr_valid),
    .s_xr_kind       (s_xr_kind),
    .s_xr_master_ts  (s_xr_master_ts),
    .s_xr_slave_ts   (s_xr_slave_ts),
    .s_xr_slave_epoch(s_xr_slave_epoch),
    .s_xr_correction (s_xr_correction),
    .m_xr_valid      (m_xr_valid),
    .m_xr_port       (m_xr_port),
    .m_xr_kind       (m_xr_kind),
    .m_xr_master_ts  (m_xr_master_ts),
    .m_xr_slave_ts   (m_xr_slave_ts),
    .m_xr_slave_epoch(m_xr_slave_epoch),
    .m_xr_correction (m_xr_correction),
    .overflow        (overflow)
);
