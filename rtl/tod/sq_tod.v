// Time of day counter. Every cycle adds 16 ns plus the rate trim, and in the
// cycle a step or set is applied also the offset prepared by sq_tod_jump. The
// nanosecond wrap is found by computing the sum with zero, one and two seconds
// removed side by side, so each path is one multi-operand add. A second
// counter keeps the time modulo the PPS period and fires pps_tick when the
// time crosses a period boundary.
`include "sq_widths.vh"

module sq_tod #(
    parameter integer PPS_PERIOD_NS = 1000000000
) (
    input wire clk,
    input wire rst,

    input wire [31:0] cfg_trim,
    input wire        cfg_pps_enable,
    input wire [31:0] cfg_pps_width,

    input wire main_engaged,
    input wire align_req,

    input wire                 servo_step_valid,
    input wire [         63:0] servo_step_ns,
    input wire                 coarse_set_valid,
    input wire [`SQ_SEC_W-1:0] coarse_set_sec,
    input wire [ `SQ_NS_W-1:0] coarse_set_ns,

    input wire                 host_step_valid,
    input wire [         63:0] host_step_ns,
    input wire                 host_set_valid,
    input wire [`SQ_SEC_W-1:0] host_set_sec,
    input wire [ `SQ_NS_W-1:0] host_set_ns,
    input wire                 host_invalidate,

    input wire ext_event_in,
    input wire ext_pop,
    input wire ext_overflow_clear,

    output wire [   `SQ_TS_W-1:0] tod,
    output wire [`SQ_EPOCH_W-1:0] tod_epoch,
    output wire                   time_valid,
    output wire                   pps_tick,
    output wire                   pps_out,
    output wire                   on_grid,
    output wire                   sts_busy,

    output wire servo_step_refused,
    output wire servo_step_dropped,
    output wire host_refused,

    output wire                ext_valid,
    output wire [`SQ_TS_W-1:0] ext_ts,
    output wire                ext_overflow,
    output wire                evt_ext_event,
    output wire                evt_ext_overflow
);

  `include "sq_defs.vh"

  localparam integer LOW_W = SQ_NS_W + SQ_FRAC_W;
  localparam integer SUM_W = LOW_W + 2;
  localparam [SUM_W-1:0] ONE_SEC_LOW = 48'd65536000000000;
  localparam [SUM_W-1:0] TWO_SEC_LOW = 48'd131072000000000;
  localparam [SUM_W-1:0] PPS_LOW = PPS_PERIOD_NS * 48'd65536;
  localparam [SUM_W-1:0] TWO_PPS_LOW = PPS_PERIOD_NS * 48'd131072;
  localparam integer INCREMENT_W = SQ_CYCLE_SUBNS_LOG2 + 1;
  localparam [INCREMENT_W-1:0] CYCLE_LOW = 21'd1048576;
  localparam signed [31:0] TRIM_MAX = 32'sd524287;
  localparam signed [31:0] TRIM_MIN = -32'sd524288;
  localparam integer ALIGN_LOG2 = 12;
  localparam [INCREMENT_W-1:0] ALIGN_TRIM = 21'd4096;
  localparam integer EXT_ADDR_W = 2;

  reg         [   SQ_SEC_W-1:0] sec_reg;
  reg         [      LOW_W-1:0] low_reg;
  reg         [      LOW_W-1:0] res_reg;
  reg         [ SQ_EPOCH_W-1:0] epoch_reg;
  reg                           valid_reg;
  reg                           pps_tick_reg;
  reg                           pps_out_reg;
  reg         [           31:0] pps_count_reg;
  reg         [    SQ_TS_W-1:0] tod_prev_reg;
  reg                           ext_level_reg;
  reg                           ext_overflow_reg;

  wire                          jump_apply;
  wire                          jump_set;
  wire        [   SQ_SEC_W-1:0] adj_sec;
  wire        [      LOW_W-1:0] adj_low;
  wire        [      LOW_W-1:0] adj_res;

  wire                          grid;
  wire                          near_grid;
  wire signed [           31:0] trim_signed;
  wire        [INCREMENT_W-1:0] trim_clamped;
  wire        [INCREMENT_W-1:0] align_step;
  wire        [INCREMENT_W-1:0] increment;
  wire        [      SUM_W-1:0] increment_wide;

  wire        [      LOW_W-1:0] add_low;
  wire        [   SQ_SEC_W-1:0] add_sec;
  wire        [      LOW_W-1:0] add_res;
  // the top bits of the no-wrap sums are known to be zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      SUM_W-1:0] low_keep;
  wire        [      SUM_W-1:0] low_less_one;
  wire        [      SUM_W-1:0] low_less_two;
  wire        [      SUM_W-1:0] res_keep;
  wire        [      SUM_W-1:0] res_less_one;
  wire        [      SUM_W-1:0] res_less_two;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [      LOW_W-1:0] low_next;
  wire        [   SQ_SEC_W-1:0] sec_next;
  wire        [      LOW_W-1:0] res_next;
  wire                          res_wrapped;
  wire                          jump_forward;
  wire                          jump_large;
  wire                          jump_short_back;
  wire                          res_wrapped_twice;
  wire                          fire;
  wire        [           31:0] pps_count_next;

  wire                          ext_level;
  wire                          ext_rise;
  wire                          ext_wr_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [   EXT_ADDR_W:0] ext_fifo_level;  // fullness comes from wr_ready
  /* verilator lint_on UNUSEDSIGNAL */

  sq_tod_jump #(
      .PPS_PERIOD_NS(PPS_PERIOD_NS)
  ) jump (
      .clk               (clk),
      .rst               (rst),
      .time_valid        (valid_reg),
      .tod               (tod),
      .servo_step_valid  (servo_step_valid),
      .servo_step_ns     (servo_step_ns),
      .coarse_set_valid  (coarse_set_valid),
      .coarse_set_sec    (coarse_set_sec),
      .coarse_set_ns     (coarse_set_ns),
      .host_step_valid   (host_step_valid),
      .host_step_ns      (host_step_ns),
      .host_set_valid    (host_set_valid),
      .host_set_sec      (host_set_sec),
      .host_set_ns       (host_set_ns),
      .busy              (sts_busy),
      .jump_apply        (jump_apply),
      .jump_set          (jump_set),
      .adj_sec           (adj_sec),
      .adj_low           (adj_low),
      .adj_res           (adj_res),
      .servo_step_refused(servo_step_refused),
      .servo_step_dropped(servo_step_dropped),
      .host_refused      (host_refused)
  );

  // increment of this cycle
  assign grid = (low_reg[SQ_CYCLE_SUBNS_LOG2-1:0] == {SQ_CYCLE_SUBNS_LOG2{1'b0}});
  assign trim_signed = cfg_trim;
  assign trim_clamped = (trim_signed > TRIM_MAX) ? TRIM_MAX[INCREMENT_W-1:0] :
      (trim_signed < TRIM_MIN) ? TRIM_MIN[INCREMENT_W-1:0] : cfg_trim[INCREMENT_W-1:0];
  assign near_grid = &low_reg[SQ_CYCLE_SUBNS_LOG2-1:ALIGN_LOG2];
  assign align_step = grid ? {INCREMENT_W{1'b0}} :
      near_grid ? (ALIGN_TRIM - {{(INCREMENT_W - ALIGN_LOG2) {1'b0}}, low_reg[ALIGN_LOG2-1:0]}) :
      ALIGN_TRIM;
  assign increment = main_engaged ? CYCLE_LOW :
      align_req ? (CYCLE_LOW + align_step) : (CYCLE_LOW + trim_clamped);
  assign increment_wide = {{(SUM_W - INCREMENT_W) {1'b0}}, increment};

  // counter with the pending jump folded in
  assign add_low = jump_apply ? adj_low : {LOW_W{1'b0}};
  assign add_sec = jump_apply ? adj_sec : {SQ_SEC_W{1'b0}};
  assign add_res = jump_apply ? adj_res : {LOW_W{1'b0}};

  assign low_keep = {2'b00, low_reg} + increment_wide + {2'b00, add_low};
  assign low_less_one = {2'b00, low_reg} + increment_wide + {2'b00, add_low} - ONE_SEC_LOW;
  assign low_less_two = {2'b00, low_reg} + increment_wide + {2'b00, add_low} - TWO_SEC_LOW;

  assign res_keep = {2'b00, res_reg} + increment_wide + {2'b00, add_res};
  assign res_less_one = {2'b00, res_reg} + increment_wide + {2'b00, add_res} - PPS_LOW;
  assign res_less_two = {2'b00, res_reg} + increment_wide + {2'b00, add_res} - TWO_PPS_LOW;

  assign low_next = !low_less_two[SUM_W-1] ? low_less_two[LOW_W-1:0] :
      !low_less_one[SUM_W-1] ? low_less_one[LOW_W-1:0] : low_keep[LOW_W-1:0];
  assign sec_next = !low_less_two[SUM_W-1] ? (sec_reg + add_sec + 48'd2) :
      !low_less_one[SUM_W-1] ? (sec_reg + add_sec + 48'd1) : (sec_reg + add_sec);

  assign res_wrapped = !res_less_one[SUM_W-1];
  assign res_next = res_wrapped_twice ? res_less_two[LOW_W-1:0] :
      res_wrapped ? res_less_one[LOW_W-1:0] : res_keep[LOW_W-1:0];

  // PPS boundary crossed
  // A jump of a period or more forward always crosses a boundary. A backward
  // jump of less than a period crosses one only when the residue wraps twice,
  // which happens when the jump is shorter than the increment of the cycle.
  assign jump_forward = !adj_sec[SQ_SEC_W-1];
  assign jump_large = (adj_sec != {SQ_SEC_W{1'b0}}) || ({2'b00, adj_low} >= PPS_LOW);
  // with a 1 s period the bound is zero and every such jump qualifies
  /* verilator lint_off UNSIGNED */
  assign jump_short_back = (adj_sec == {SQ_SEC_W{1'b1}}) &&
      ({2'b00, adj_low} >= ONE_SEC_LOW - PPS_LOW);
  /* verilator lint_on UNSIGNED */
  assign res_wrapped_twice = !res_less_two[SUM_W-1];
  assign fire = !jump_apply ? res_wrapped :
      jump_forward ? (jump_large || res_wrapped) : (jump_short_back && res_wrapped_twice);

  // The enable is taken at the tick like the width. A commit lands just
  // after the tick it waits for, and a live enable would start that pulse
  // late or cut it short.
  assign pps_count_next = fire ? (cfg_pps_enable ? cfg_pps_width : 32'd0) :
      (pps_count_reg != 32'd0) ? (pps_count_reg - 32'd1) : 32'd0;

  always @(posedge clk) begin
    if (rst) begin
      sec_reg       <= {SQ_SEC_W{1'b0}};
      low_reg       <= {LOW_W{1'b0}};
      res_reg       <= {LOW_W{1'b0}};
      epoch_reg     <= {SQ_EPOCH_W{1'b0}};
      valid_reg     <= 1'b0;
      pps_tick_reg  <= 1'b0;
      pps_out_reg   <= 1'b0;
      pps_count_reg <= 32'd0;
    end else begin
      sec_reg       <= sec_next;
      low_reg       <= low_next;
      res_reg       <= res_next;
      pps_tick_reg  <= fire;
      pps_count_reg <= pps_count_next;
      pps_out_reg   <= pps_count_next != 32'd0;
      if (jump_apply) begin
        epoch_reg <= epoch_reg + 1'b1;
      end
      if (host_invalidate) begin
        valid_reg <= 1'b0;
      end else if (jump_apply && jump_set) begin
        valid_reg <= 1'b1;
      end
    end
  end

  // external event, stamped with the edge that first sampled it
  sq_sync_level #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) ext_sync (
      .clk(clk),
      .rst(rst),
      .d  (ext_event_in),
      .q  (ext_level)
  );

  assign ext_rise = ext_level && !ext_level_reg;

  always @(posedge clk) begin
    if (rst) begin
      tod_prev_reg     <= {SQ_TS_W{1'b0}};
      ext_level_reg    <= 1'b0;
      ext_overflow_reg <= 1'b0;
    end else begin
      tod_prev_reg  <= tod;
      ext_level_reg <= ext_level;
      if (ext_rise && !ext_wr_ready) begin
        ext_overflow_reg <= 1'b1;
      end else if (ext_overflow_clear) begin
        ext_overflow_reg <= 1'b0;
      end
    end
  end

  sq_sync_fifo #(
      .WIDTH (SQ_TS_W),
      .ADDR_W(EXT_ADDR_W)
  ) ext_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(ext_rise),
      .wr_ready(ext_wr_ready),
      .wr_data (tod_prev_reg),
      .rd_valid(ext_valid),
      .rd_ready(ext_pop),
      .rd_data (ext_ts),
      .level   (ext_fifo_level)
  );

  assign tod              = {sec_reg, low_reg};
  assign tod_epoch        = epoch_reg;
  assign time_valid       = valid_reg;
  assign pps_tick         = pps_tick_reg;
  assign pps_out          = pps_out_reg;
  assign on_grid          = grid;
  assign ext_overflow     = ext_overflow_reg;
  assign evt_ext_event    = ext_rise && ext_wr_ready;
  assign evt_ext_overflow = ext_rise && !ext_wr_ready;

endmodule
