// Merges the exchange records of the ports into the single input of the
// delay engine. Each port has a two-entry queue and the lowest port with a
// record wins, which is enough because a port produces at most one record per
// received frame.
`include "sq_widths.vh"

module sq_xr_arbiter #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input wire [                NUM_PORTS-1:0] s_xr_valid,
    input wire [                NUM_PORTS-1:0] s_xr_kind,
    input wire [NUM_PORTS*`SQ_MASTER_TS_W-1:0] s_xr_master_ts,
    input wire [       NUM_PORTS*`SQ_TS_W-1:0] s_xr_slave_ts,
    input wire [    NUM_PORTS*`SQ_EPOCH_W-1:0] s_xr_slave_epoch,
    input wire [       NUM_PORTS*`SQ_TI_W-1:0] s_xr_correction,

    output wire                       m_xr_valid,
    output wire                       m_xr_port,
    output wire                       m_xr_kind,
    output wire [`SQ_MASTER_TS_W-1:0] m_xr_master_ts,
    output wire [       `SQ_TS_W-1:0] m_xr_slave_ts,
    output wire [    `SQ_EPOCH_W-1:0] m_xr_slave_epoch,
    output wire [       `SQ_TI_W-1:0] m_xr_correction,

    output wire [NUM_PORTS-1:0] overflow
);

  localparam integer RECORD_W = 1 + `SQ_MASTER_TS_W + `SQ_TS_W + `SQ_EPOCH_W + `SQ_TI_W;

  reg  [          `SQ_TI_W-1:0] m_xr_correction_reg;
  reg                           m_xr_kind_reg;
  reg  [   `SQ_MASTER_TS_W-1:0] m_xr_master_ts_reg;
  reg                           m_xr_port_reg;
  reg  [       `SQ_EPOCH_W-1:0] m_xr_slave_epoch_reg;
  reg  [          `SQ_TS_W-1:0] m_xr_slave_ts_reg;
  reg                           m_xr_valid_reg;

  wire [         NUM_PORTS-1:0] queue_ready;
  wire [         NUM_PORTS-1:0] queue_valid;
  wire [NUM_PORTS*RECORD_W-1:0] queue_data;
  reg  [         NUM_PORTS-1:0] queue_pop;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_queue
      wire [RECORD_W-1:0] record = {
        s_xr_kind[port],
        s_xr_master_ts[port*`SQ_MASTER_TS_W+:`SQ_MASTER_TS_W],
        s_xr_slave_ts[port*`SQ_TS_W+:`SQ_TS_W],
        s_xr_slave_epoch[port*`SQ_EPOCH_W+:`SQ_EPOCH_W],
        s_xr_correction[port*`SQ_TI_W+:`SQ_TI_W]
      };

      sq_sync_fifo #(
          .WIDTH (RECORD_W),
          .ADDR_W(1)
      ) u_queue (
          .clk     (clk),
          .rst     (rst),
          .wr_valid(s_xr_valid[port]),
          .wr_ready(queue_ready[port]),
          .wr_data (record),
          .rd_valid(queue_valid[port]),
          .rd_ready(queue_pop[port]),
          .rd_data (queue_data[port*RECORD_W+:RECORD_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          // the pop needs only rd_valid
          .level   ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign overflow[port] = s_xr_valid[port] && !queue_ready[port];
    end
  endgenerate

  // lowest port first
  integer index;
  reg     found;
  always @(*) begin
    queue_pop = {NUM_PORTS{1'b0}};
    found     = 1'b0;
    for (index = 0; index < NUM_PORTS; index = index + 1) begin
      if (queue_valid[index] && !found) begin
        queue_pop[index] = 1'b1;
        found            = 1'b1;
      end
    end
  end

  // registered output
  integer select;
  always @(posedge clk) begin
    if (rst) begin
      m_xr_valid_reg       <= 1'b0;
      m_xr_port_reg        <= 1'b0;
      m_xr_kind_reg        <= 1'b0;
      m_xr_master_ts_reg   <= {`SQ_MASTER_TS_W{1'b0}};
      m_xr_slave_ts_reg    <= {`SQ_TS_W{1'b0}};
      m_xr_slave_epoch_reg <= {`SQ_EPOCH_W{1'b0}};
      m_xr_correction_reg  <= {`SQ_TI_W{1'b0}};
    end else begin
      m_xr_valid_reg <= |queue_pop;
      for (select = 0; select < NUM_PORTS; select = select + 1) begin
        if (queue_pop[select]) begin
          m_xr_port_reg <= select[0];
          {
            m_xr_kind_reg,
            m_xr_master_ts_reg,
            m_xr_slave_ts_reg,
            m_xr_slave_epoch_reg,
            m_xr_correction_reg
          } <= queue_data[select*RECORD_W+:RECORD_W];
        end
      end
    end
  end

  assign m_xr_correction  = m_xr_correction_reg;
  assign m_xr_kind        = m_xr_kind_reg;
  assign m_xr_master_ts   = m_xr_master_ts_reg;
  assign m_xr_port        = m_xr_port_reg;
  assign m_xr_slave_epoch = m_xr_slave_epoch_reg;
  assign m_xr_slave_ts    = m_xr_slave_ts_reg;
  assign m_xr_valid       = m_xr_valid_reg;

endmodule
