// Delay engine: round trip, master-to-slave delay and offset of every port.
// Exchange records wait in a small queue and one sequencer steps them through
// one shared 66-bit adder, a 16 x 8 multiplier and a restoring divider,
// since records arrive a few times per Sync interval at most. Each port keeps
// its last Sync pair, its delay and two median windows, and an out-of-range
// Sync requests a coarse set of the time of day while time is not valid.
`include "sq_widths.vh"

module sq_delay_engine #(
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

    input wire [NUM_PORTS*32-1:0] cfg_tx_delay_local,
    input wire [NUM_PORTS*32-1:0] cfg_rx_delay_local,
    input wire [NUM_PORTS*32-1:0] cfg_tx_delay_peer,
    input wire [NUM_PORTS*32-1:0] cfg_rx_delay_peer,
    input wire [NUM_PORTS*32-1:0] cfg_asymmetry,
    input wire [            31:0] cfg_rt_limit,
    input wire [            31:0] cfg_rt_outlier_thr,
    input wire [            31:0] cfg_off_outlier_thr,
    input wire                    cfg_commit,
    input wire [   NUM_PORTS-1:0] clear_port,
    input wire                    cnt_clear,

    input wire [   `SQ_TS_W-1:0] tod,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input wire                   time_valid,

    output wire                   off_valid,
    output wire                   off_port,
    output wire [   `SQ_TI_W-1:0] off_value,
    output wire                   off_outlier,
    output wire [`SQ_EPOCH_W-1:0] off_epoch,

    output wire [         NUM_PORTS-1:0] delay_valid,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] delay_ms,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] round_trip,
    output wire [NUM_PORTS*`SQ_TI_W-1:0] sts_offset,
    output wire [      NUM_PORTS*32-1:0] sts_factor,
    output wire                          sts_busy,

    output wire                 set_valid,
    output wire [`SQ_SEC_W-1:0] set_sec,
    output wire [ `SQ_NS_W-1:0] set_ns,

    output wire        evt_order_error,
    output wire [31:0] evt_order_error_data,
    output wire        evt_rt_outlier,
    output wire [31:0] evt_rt_outlier_data,
    output wire        evt_off_outlier,
    output wire [31:0] evt_off_outlier_data,
    output wire        evt_range_fault,
    output wire [31:0] evt_range_fault_data,
    output wire        evt_forward_set,
    output wire [31:0] evt_forward_set_data,

    output wire [31:0] cnt_epoch_discard,
    output wire [31:0] cnt_outlier,
    output wire [31:0] cnt_order_error,
    output wire [31:0] cnt_queue_drop
);

  // record in work
  wire                         rec_ready;
  wire                         rec_waiting;
  wire                         rec_port;
  wire                         rec_kind;
  wire [        `SQ_SEC_W-1:0] rec_master_sec;
  wire [         `SQ_NS_W-1:0] rec_master_ns;
  wire [        `SQ_SEC_W-1:0] rec_slave_sec;
  wire [         `SQ_NS_W-1:0] rec_slave_ns;
  wire [                 15:0] rec_slave_frac;
  wire [      `SQ_EPOCH_W-1:0] rec_epoch;
  wire [         `SQ_TI_W-1:0] rec_correction;
  wire                         rec_current;
  wire                         port;

  // state of that port
  wire                         sync_valid;
  wire [        `SQ_SEC_W-1:0] sync_t1_sec;
  wire [         `SQ_NS_W-1:0] sync_t1_ns;
  wire [        `SQ_SEC_W-1:0] sync_t2_sec;
  wire [         `SQ_NS_W-1:0] sync_t2_ns;
  wire [                 15:0] sync_t2_frac;
  wire [      `SQ_EPOCH_W-1:0] sync_epoch;
  wire [         `SQ_TI_W-1:0] sync_correction;
  wire [                 63:0] sync_interval;
  wire                         sync_in_range;
  wire [                  1:0] forward_count;
  wire                         port_delay_valid;
  wire [         `SQ_TI_W-1:0] port_delay;
  wire [                 31:0] port_factor;

  // sequencer
  wire [`SQ_DELAY_STATE_W-1:0] state;
  wire                         factor_port;
  wire                         factor_start;
  wire [                 31:0] factor_numerator;
  wire [                 31:0] factor_divisor;
  wire                         factor_write;
  wire [                 31:0] factor_next;
  wire                         sync_write;
  wire                         sync_in_range_next;
  wire                         forward_write;
  wire [                  1:0] forward_count_next;
  wire                         delay_write;
  wire                         round_trip_write;
  wire                         offset_write;
  wire [                  7:0] evt_code;

  // datapath
  wire [        `SQ_SEC_W-1:0] diff_sec;
  wire [                 65:0] acc;
  wire [                 63:0] sample;
  wire [                 63:0] interval;
  wire [         `SQ_TI_W-1:0] delay_next;
  wire                         diff_in_range;
  wire                         master_ordered;
  wire                         slave_ordered;
  wire                         within_one_ms;
  wire                         rt_positive;
  wire                         rt_limit_ok;
  wire                         mul_done;
  wire                         div_done;
  wire [                 31:0] div_quotient;
  wire                         window_ready;
  wire                         median_done;
  wire                         outlier;

  sq_delay_queue #(
      .NUM_PORTS(NUM_PORTS)
  ) queue (
      .clk           (clk),
      .rst           (rst),
      .xr_valid      (xr_valid),
      .xr_port       (xr_port),
      .xr_kind       (xr_kind),
      .xr_master_ts  (xr_master_ts),
      .xr_slave_ts   (xr_slave_ts),
      .xr_slave_epoch(xr_slave_epoch),
      .xr_correction (xr_correction),
      .clear_port    (clear_port),
      .cnt_clear     (cnt_clear),
      .rec_ready     (rec_ready),
      .rec_waiting   (rec_waiting),
      .rec_port      (rec_port),
      .rec_kind      (rec_kind),
      .rec_master_sec(rec_master_sec),
      .rec_master_ns (rec_master_ns),
      .rec_slave_sec (rec_slave_sec),
      .rec_slave_ns  (rec_slave_ns),
      .rec_slave_frac(rec_slave_frac),
      .rec_epoch     (rec_epoch),
      .rec_correction(rec_correction),
      .rec_current   (rec_current),
      .cnt_queue_drop(cnt_queue_drop)
  );

  assign port = (NUM_PORTS > 1) ? rec_port : 1'b0;

  sq_delay_port_state #(
      .NUM_PORTS(NUM_PORTS)
  ) port_state (
      .clk               (clk),
      .rst               (rst),
      .clear_port        (clear_port),
      .port              (port),
      .factor_port       (factor_port),
      .sync_write        (sync_write),
      .sync_in_range_next(sync_in_range_next),
      .t1_sec            (rec_master_sec),
      .t1_ns             (rec_master_ns),
      .t2_sec            (rec_slave_sec),
      .t2_ns             (rec_slave_ns),
      .t2_frac           (rec_slave_frac),
      .t2_epoch          (rec_epoch),
      .correction        (rec_correction),
      .sync_interval_next(interval),
      .forward_write     (forward_write),
      .forward_count_next(forward_count_next),
      .delay_write       (delay_write),
      .delay_next        (delay_next),
      .round_trip_write  (round_trip_write),
      .offset_write      (offset_write),
      .sample            (sample),
      .factor_write      (factor_write),
      .factor_next       (factor_next),
      .sync_valid        (sync_valid),
      .sync_t1_sec       (sync_t1_sec),
      .sync_t1_ns        (sync_t1_ns),
      .sync_t2_sec       (sync_t2_sec),
      .sync_t2_ns        (sync_t2_ns),
      .sync_t2_frac      (sync_t2_frac),
      .sync_epoch        (sync_epoch),
      .sync_correction   (sync_correction),
      .sync_interval     (sync_interval),
      .sync_in_range     (sync_in_range),
      .forward_count     (forward_count),
      .port_delay_valid  (port_delay_valid),
      .port_delay        (port_delay),
      .port_factor       (port_factor),
      .delay_valid       (delay_valid),
      .delay_ms          (delay_ms),
      .round_trip        (round_trip),
      .sts_offset        (sts_offset),
      .sts_factor        (sts_factor)
  );

  sq_delay_sequencer #(
      .NUM_PORTS(NUM_PORTS)
  ) sequencer (
      .clk               (clk),
      .rst               (rst),
      .cfg_asymmetry     (cfg_asymmetry),
      .cfg_commit        (cfg_commit),
      .cnt_clear         (cnt_clear),
      .time_valid        (time_valid),
      .rec_waiting       (rec_waiting),
      .rec_ready         (rec_ready),
      .rec_kind          (rec_kind),
      .rec_current       (rec_current),
      .rec_epoch         (rec_epoch),
      .sync_valid        (sync_valid),
      .sync_epoch        (sync_epoch),
      .sync_in_range     (sync_in_range),
      .forward_count     (forward_count),
      .port_delay_valid  (port_delay_valid),
      .diff_negative     (diff_sec[47]),
      .diff_in_range     (diff_in_range),
      .master_ordered    (master_ordered),
      .slave_ordered     (slave_ordered),
      .within_one_ms     (within_one_ms),
      .rt_positive       (rt_positive),
      .rt_limit_ok       (rt_limit_ok),
      .mul_done          (mul_done),
      .div_done          (div_done),
      .div_quotient      (div_quotient),
      .window_ready      (window_ready),
      .median_done       (median_done),
      .outlier           (outlier),
      .state             (state),
      .busy              (sts_busy),
      .factor_port       (factor_port),
      .factor_start      (factor_start),
      .factor_numerator  (factor_numerator),
      .factor_divisor    (factor_divisor),
      .factor_write      (factor_write),
      .factor_next       (factor_next),
      .sync_write        (sync_write),
      .sync_in_range_next(sync_in_range_next),
      .forward_write     (forward_write),
      .forward_count_next(forward_count_next),
      .delay_write       (delay_write),
      .round_trip_write  (round_trip_write),
      .offset_write      (offset_write),
      .off_valid         (off_valid),
      .off_outlier       (off_outlier),
      .evt_order_error   (evt_order_error),
      .evt_rt_outlier    (evt_rt_outlier),
      .evt_off_outlier   (evt_off_outlier),
      .evt_range_fault   (evt_range_fault),
      .evt_forward_set   (evt_forward_set),
      .evt_code          (evt_code),
      .cnt_epoch_discard (cnt_epoch_discard),
      .cnt_outlier       (cnt_outlier),
      .cnt_order_error   (cnt_order_error)
  );

  sq_delay_arith arith (
      .clk             (clk),
      .rst             (rst),
      .state           (state),
      .rec_master_sec  (rec_master_sec),
      .rec_master_ns   (rec_master_ns),
      .rec_slave_sec   (rec_slave_sec),
      .rec_slave_ns    (rec_slave_ns),
      .rec_slave_frac  (rec_slave_frac),
      .rec_correction  (rec_correction),
      .sync_t1_sec     (sync_t1_sec),
      .sync_t1_ns      (sync_t1_ns),
      .sync_t2_sec     (sync_t2_sec),
      .sync_t2_ns      (sync_t2_ns),
      .sync_t2_frac    (sync_t2_frac),
      .sync_correction (sync_correction),
      .sync_interval   (sync_interval),
      .port_delay_valid(port_delay_valid),
      .port_delay      (port_delay),
      .port_factor     (port_factor),
      .tx_local        (cfg_tx_delay_local[port*32+:32]),
      .rx_local        (cfg_rx_delay_local[port*32+:32]),
      .tx_peer         (cfg_tx_delay_peer[port*32+:32]),
      .rx_peer         (cfg_rx_delay_peer[port*32+:32]),
      .cfg_rt_limit    (cfg_rt_limit),
      .diff_sec        (diff_sec),
      .acc             (acc),
      .sample          (sample),
      .interval        (interval),
      .delay_next      (delay_next),
      .diff_in_range   (diff_in_range),
      .master_ordered  (master_ordered),
      .slave_ordered   (slave_ordered),
      .within_one_ms   (within_one_ms),
      .rt_positive     (rt_positive),
      .rt_limit_ok     (rt_limit_ok),
      .mul_done        (mul_done)
  );

  sq_delay_outlier #(
      .NUM_PORTS(NUM_PORTS)
  ) outlier_check (
      .clk                (clk),
      .rst                (rst),
      .state              (state),
      .rec_kind           (rec_kind),
      .port               (port),
      .rec_current        (rec_current),
      .sample             (sample),
      .clear_port         (clear_port),
      .tod_epoch          (tod_epoch),
      .cfg_rt_outlier_thr (cfg_rt_outlier_thr),
      .cfg_off_outlier_thr(cfg_off_outlier_thr),
      .window_ready       (window_ready),
      .median_done        (median_done),
      .outlier            (outlier)
  );

  sq_delay_coarse_set coarse_set (
      .clk             (clk),
      .rst             (rst),
      .state           (state),
      .acc             (acc),
      .diff_sec        (diff_sec),
      .tod             (tod),
      .rec_current     (rec_current),
      .factor_start    (factor_start),
      .factor_numerator(factor_numerator),
      .factor_divisor  (factor_divisor),
      .div_done        (div_done),
      .div_quotient    (div_quotient),
      .set_valid       (set_valid),
      .set_sec         (set_sec),
      .set_ns          (set_ns)
  );

  // offset and event data
  assign off_port             = rec_port;
  assign off_value            = sample;
  assign off_epoch            = rec_epoch;
  assign evt_order_error_data = {20'd0, 3'd0, rec_port, evt_code};
  assign evt_rt_outlier_data  = {20'd0, 3'd0, rec_port, 8'd0};
  assign evt_off_outlier_data = {20'd0, 3'd0, rec_port, 8'd0};
  assign evt_range_fault_data = {20'd0, 3'd0, rec_port, evt_code};
  assign evt_forward_set_data = {20'd0, 3'd0, rec_port, 8'd0};

endmodule
