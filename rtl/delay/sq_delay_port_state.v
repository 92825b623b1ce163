// Per-port Sync pair, forward run and results of the delay engine.
// The sequencer writes one port at a time through the strobes below and reads
// back the port of the record in work. A clear_port pulse wins over a write
// in the same cycle.
`include "sq_widths.vh"

module sq_delay_port_state #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input wire [NUM_PORTS-1:0] clear_port,
    input wire                 port,
    input wire                 factor_port,

    // writes
    input wire                   sync_write,
    input wire                   sync_in_range_next,
    input wire [  `SQ_SEC_W-1:0] t1_sec,
    input wire [   `SQ_NS_W-1:0] t1_ns,
    input wire [  `SQ_SEC_W-1:0] t2_sec,
    input wire [   `SQ_NS_W-1:0] t2_ns,
    input wire [           15:0] t2_frac,
    input wire [`SQ_EPOCH_W-1:0] t2_epoch,
    input wire [   `SQ_TI_W-1:0] correction,
    input wire [           63:0] sync_interval_next,
    input wire                   forward_write,
    input wire [            1:0] forward_count_next,
    input wire                   delay_write,
    input wire [   `SQ_TI_W-1:0] delay_next,
    input wire                   round_trip_write,
    input wire                   offset_write,
    input wire [           63:0] sample,
    input wire                   factor_write,
    input wire [           31:0] factor_next,

    // port in work
    output wire                   sync_valid,
    output wire [  `SQ_SEC_W-1:0] sync_t1_sec,
    output wire [   `SQ_NS_W-1:0] sync_t1_ns,
    output wire [  `SQ_SEC_W-1:0] sync_t2_sec,
    output wire [   `SQ_NS_W-1:0] sync_t2_ns,
    output wire [           15:0] sync_t2_frac,
    output wire [`SQ_EPOCH_W-1:0] sync_epoch,
    output wire [   `SQ_TI_W-1:0] sync_correction,
    output wire [           63:0] sync_interval,
    output wire                   sync_in_range,
    output wire [            1:0] forward_count,
    output wire                   port_delay_valid,
    output wire [   `SQ_TI_W-1:0] port_delay,
    output wire [           31:0] port_factor,

    // every port
    output wire [   NUM_PORTS-1:0] delay_valid,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] delay_ms,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] round_trip,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] sts_offset,
    output wire [NUM_PORTS*32-1:0] sts_factor
);

  reg                       sync_valid_reg     [0:NUM_PORTS-1];
  reg     [  `SQ_SEC_W-1:0] sync_t1_sec_reg    [0:NUM_PORTS-1];
  reg     [   `SQ_NS_W-1:0] sync_t1_ns_reg     [0:NUM_PORTS-1];
  reg     [  `SQ_SEC_W-1:0] sync_t2_sec_reg    [0:NUM_PORTS-1];
  reg     [   `SQ_NS_W-1:0] sync_t2_ns_reg     [0:NUM_PORTS-1];
  reg     [ `SQ_FRAC_W-1:0] sync_t2_frac_reg   [0:NUM_PORTS-1];
  reg     [`SQ_EPOCH_W-1:0] sync_epoch_reg     [0:NUM_PORTS-1];
  reg     [   `SQ_TI_W-1:0] sync_correction_reg[0:NUM_PORTS-1];
  reg     [           63:0] sync_interval_reg  [0:NUM_PORTS-1];
  reg                       sync_in_range_reg  [0:NUM_PORTS-1];
  reg     [            1:0] forward_count_reg  [0:NUM_PORTS-1];
  reg                       delay_valid_reg    [0:NUM_PORTS-1];
  reg     [   `SQ_TI_W-1:0] delay_reg          [0:NUM_PORTS-1];
  reg     [   `SQ_TI_W-1:0] round_trip_reg     [0:NUM_PORTS-1];
  reg     [   `SQ_TI_W-1:0] offset_reg         [0:NUM_PORTS-1];
  reg     [           31:0] factor_reg         [0:NUM_PORTS-1];

  integer                   p;

  always @(posedge clk) begin
    if (rst) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        sync_valid_reg[p]      <= 1'b0;
        sync_t1_sec_reg[p]     <= 48'd0;
        sync_t1_ns_reg[p]      <= 30'd0;
        sync_t2_sec_reg[p]     <= 48'd0;
        sync_t2_ns_reg[p]      <= 30'd0;
        sync_t2_frac_reg[p]    <= 16'd0;
        sync_epoch_reg[p]      <= 4'd0;
        sync_correction_reg[p] <= 64'd0;
        sync_interval_reg[p]   <= 64'd0;
        sync_in_range_reg[p]   <= 1'b0;
        forward_count_reg[p]   <= 2'd0;
        delay_valid_reg[p]     <= 1'b0;
        delay_reg[p]           <= 64'd0;
        round_trip_reg[p]      <= 64'd0;
        offset_reg[p]          <= 64'd0;
        factor_reg[p]          <= 32'd0;
      end
    end else begin
      // Sync pair, with its interval only when t2 - t1 was in range
      if (sync_write) begin
        sync_valid_reg[port]      <= 1'b1;
        sync_t1_sec_reg[port]     <= t1_sec;
        sync_t1_ns_reg[port]      <= t1_ns;
        sync_t2_sec_reg[port]     <= t2_sec;
        sync_t2_ns_reg[port]      <= t2_ns;
        sync_t2_frac_reg[port]    <= t2_frac;
        sync_epoch_reg[port]      <= t2_epoch;
        sync_correction_reg[port] <= correction;
        sync_in_range_reg[port]   <= sync_in_range_next;
        if (sync_in_range_next) begin
          sync_interval_reg[port] <= sync_interval_next;
        end
      end

      if (forward_write) begin
        forward_count_reg[port] <= forward_count_next;
      end

      // results
      if (delay_write) begin
        delay_reg[port]       <= delay_next;
        delay_valid_reg[port] <= 1'b1;
      end

      if (round_trip_write) begin
        round_trip_reg[port] <= sample;
      end

      if (offset_write) begin
        offset_reg[port] <= sample;
      end

      if (factor_write) begin
        factor_reg[factor_port] <= factor_next;
      end

      // clears
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (clear_port[p]) begin
          sync_valid_reg[p]    <= 1'b0;
          sync_in_range_reg[p] <= 1'b0;
          forward_count_reg[p] <= 2'd0;
          delay_valid_reg[p]   <= 1'b0;
        end
      end
    end
  end

  // port in work
  assign sync_valid = sync_valid_reg[port];
  assign sync_t1_sec = sync_t1_sec_reg[port];
  assign sync_t1_ns = sync_t1_ns_reg[port];
  assign sync_t2_sec = sync_t2_sec_reg[port];
  assign sync_t2_ns = sync_t2_ns_reg[port];
  assign sync_t2_frac = sync_t2_frac_reg[port];
  assign sync_epoch = sync_epoch_reg[port];
  assign sync_correction = sync_correction_reg[port];
  assign sync_interval = sync_interval_reg[port];
  assign sync_in_range = sync_in_range_reg[port];
  assign forward_count = forward_count_reg[port];
  assign port_delay_valid = delay_valid_reg[port];
  assign port_delay = delay_reg[port];
  assign port_factor = factor_reg[port];

  // every port
  genvar o;
  generate
    for (o = 0; o < NUM_PORTS; o = o + 1) begin : g_port_out
      assign delay_valid[o]                   = delay_valid_reg[o];
      assign delay_ms[o*`SQ_TI_W+:`SQ_TI_W]   = delay_reg[o];
      assign round_trip[o*`SQ_TI_W+:`SQ_TI_W] = round_trip_reg[o];
      assign sts_offset[o*`SQ_TI_W+:`SQ_TI_W] = offset_reg[o];
      assign sts_factor[o*32+:32]             = factor_reg[o];
    end
  endgenerate

endmodule
