// Exchange record queue and the record in work.
// Every record is tagged with the generation of its port when it is queued,
// and a clear_port pulse advances that generation, so records of a cleared
// port are dropped whether they still wait or are already in work.
`include "sq_widths.vh"

module sq_delay_queue #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input wire                            xr_valid,
    input wire                            xr_port,
    input wire                            xr_kind,
    input wire [`SQ_SEC_W + `SQ_NS_W-1:0] xr_master_ts,
    input wire [            `SQ_TS_W-1:0] xr_slave_ts,
    input wire [         `SQ_EPOCH_W-1:0] xr_slave_epoch,
    input wire [            `SQ_TI_W-1:0] xr_correction,

    input wire [NUM_PORTS-1:0] clear_port,
    input wire                 cnt_clear,

    input  wire rec_ready,
    output wire rec_waiting,

    output wire                   rec_port,
    output wire                   rec_kind,
    output wire [  `SQ_SEC_W-1:0] rec_master_sec,
    output wire [   `SQ_NS_W-1:0] rec_master_ns,
    output wire [  `SQ_SEC_W-1:0] rec_slave_sec,
    output wire [   `SQ_NS_W-1:0] rec_slave_ns,
    output wire [           15:0] rec_slave_frac,
    output wire [`SQ_EPOCH_W-1:0] rec_epoch,
    output wire [   `SQ_TI_W-1:0] rec_correction,
    output wire                   rec_current,

    output wire [31:0] cnt_queue_drop
);

  localparam integer GEN_W = 4;
  localparam integer REC_W = 1 + 1 + 78 + 94 + 4 + 64 + GEN_W;

  wire                      queue_wr_ready;
  wire                      queue_rd_valid;
  wire    [      REC_W-1:0] queue_wr_data;
  wire    [      REC_W-1:0] queue_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            2:0] queue_level;  // fullness comes from wr_ready
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      xr_port_ok;
  wire                      xr_index;
  wire                      port;

  reg     [      GEN_W-1:0] gen_reg                                      [0:NUM_PORTS-1];

  reg                       rec_port_reg;
  reg                       rec_kind_reg;
  reg     [  `SQ_SEC_W-1:0] rec_master_sec_reg;
  reg     [           29:0] rec_master_ns_reg;
  reg     [  `SQ_SEC_W-1:0] rec_slave_sec_reg;
  reg     [           29:0] rec_slave_ns_reg;
  reg     [           15:0] rec_slave_frac_reg;
  reg     [`SQ_EPOCH_W-1:0] rec_epoch_reg;
  reg     [   `SQ_TI_W-1:0] rec_correction_reg;
  reg     [      GEN_W-1:0] rec_gen_reg;

  integer                   p;

  // queue
  assign xr_port_ok = (NUM_PORTS > 1) || !xr_port;
  assign xr_index = (NUM_PORTS > 1) ? xr_port : 1'b0;
  assign queue_wr_data = {
    xr_port, xr_kind, xr_master_ts, xr_slave_ts, xr_slave_epoch, xr_correction, gen_reg[xr_index]
  };

  sq_sync_fifo #(
      .WIDTH (REC_W),
      .ADDR_W(2)
  ) queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(xr_valid && xr_port_ok),
      .wr_ready(queue_wr_ready),
      .wr_data (queue_wr_data),
      .rd_valid(queue_rd_valid),
      .rd_ready(rec_ready),
      .rd_data (queue_rd_data),
      .level   (queue_level)
  );

  sq_counter queue_drop_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(xr_valid && xr_port_ok && !queue_wr_ready),
      .count    (cnt_queue_drop)
  );

  // generations
  always @(posedge clk) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (rst) begin
        gen_reg[p] <= {GEN_W{1'b0}};
      end else if (clear_port[p]) begin
        gen_reg[p] <= gen_reg[p] + 1'b1;
      end
    end
  end

  // record in work
  always @(posedge clk) begin
    if (rst) begin
      rec_port_reg       <= 1'b0;
      rec_kind_reg       <= 1'b0;
      rec_master_sec_reg <= 48'd0;
      rec_master_ns_reg  <= 30'd0;
      rec_slave_sec_reg  <= 48'd0;
      rec_slave_ns_reg   <= 30'd0;
      rec_slave_frac_reg <= 16'd0;
      rec_epoch_reg      <= 4'd0;
      rec_correction_reg <= 64'd0;
      rec_gen_reg        <= {GEN_W{1'b0}};
    end else if (rec_ready && queue_rd_valid) begin
      {rec_port_reg, rec_kind_reg, rec_master_sec_reg, rec_master_ns_reg, rec_slave_sec_reg,
       rec_slave_ns_reg, rec_slave_frac_reg, rec_epoch_reg, rec_correction_reg,
       rec_gen_reg} <= queue_rd_data;
    end
  end

  assign port = (NUM_PORTS > 1) ? rec_port_reg : 1'b0;
  assign rec_current = (rec_gen_reg == gen_reg[port]) && !clear_port[port];

  assign rec_waiting = queue_rd_valid;
  assign rec_port = rec_port_reg;
  assign rec_kind = rec_kind_reg;
  assign rec_master_sec = rec_master_sec_reg;
  assign rec_master_ns = rec_master_ns_reg;
  assign rec_slave_sec = rec_slave_sec_reg;
  assign rec_slave_ns = rec_slave_ns_reg;
  assign rec_slave_frac = rec_slave_frac_reg;
  assign rec_epoch = rec_epoch_reg;
  assign rec_correction = rec_correction_reg;

endmodule
