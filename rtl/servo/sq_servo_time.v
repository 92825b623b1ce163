// Time loop of the servo, run once per accepted PTP offset. It owns the
// correction that is added to the main loop's setpoint base. An offset within
// the step limit goes through the shared PI engine, whose slew-limited output
// is subtracted from the correction, and a larger offset becomes a whole-cycle
// step of the time of day where its direction is allowed, leaving the
// sub-cycle rest to the PI path. Clamped updates that keep shrinking the
// offset are reported as slew progress.
`include "sq_widths.vh"

module sq_servo_time (
    input wire clk,
    input wire rst,

    input wire                   off_valid,
    input wire                   off_port,
    input wire [   `SQ_TI_W-1:0] off_value,
    input wire                   off_outlier,
    input wire [`SQ_EPOCH_W-1:0] off_epoch,
    input wire                   ref_port,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input wire                   time_valid,

    input wire enable,
    input wire engage,
    input wire step_allow,
    input wire acquiring,

    input wire [31:0] cfg_step_threshold,
    input wire [31:0] slew_half,

    output wire        pi_req_valid,
    input  wire        pi_req_ready,
    output wire [31:0] pi_req_error,
    input  wire        pi_rsp_valid,
    input  wire [31:0] pi_rsp_value,
    input  wire        pi_rsp_clamped,
    output wire        acc_clear,

    output wire        servo_step_valid,
    output wire [63:0] servo_step_ns,
    input  wire        servo_step_refused,
    input  wire        servo_step_dropped,

    output wire [31:0] correction,
    output wire        correction_update,
    output wire        evt_backward_slew,
    output wire        slew_progress
);

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_MAGNITUDE = 3'd1;
  localparam [STATE_W-1:0] STATE_CLASSIFY = 3'd2;
  localparam [STATE_W-1:0] STATE_DECIDE = 3'd3;
  localparam [STATE_W-1:0] STATE_REQUEST = 3'd4;
  localparam [STATE_W-1:0] STATE_RESPONSE = 3'd5;
  localparam [STATE_W-1:0] STATE_DISCARD = 3'd6;
  localparam [STATE_W-1:0] STATE_WAIT_STEP = 3'd7;

  // one cycle is 2^20 in units of 2^-16 ns
  localparam integer CYCLE_LOG2 = 20;
  localparam [63:0] HALF_CYCLE = 64'd1 << (CYCLE_LOG2 - 1);
  // 9 ns, 1 ns above half a cycle so that noise cannot step back and forth
  localparam [63:0] ACQUIRE_STEP_LIMIT = 64'd9 << 16;
  localparam [31:0] MARK_TOP = 32'hffff_ffff;

  reg [STATE_W-1:0] state_reg;
  reg [`SQ_TI_W-1:0] offset_reg;
  reg [63:0] magnitude_reg;
  // the low bits are the remainder of a step, which is left to the slew path
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] rounded_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg backward_reg;
  reg big_reg;
  reg step_big_reg;
  reg [31:0] magnitude_short_reg;
  reg [32:0] progress_target_reg;
  reg [31:0] mark_reg;
  reg progress_reg;
  reg [63:0] cycles_reg;
  reg [31:0] error_reg;
  reg [31:0] correction_reg;
  reg episode_reg;
  reg backward_event_reg;
  reg acc_clear_reg;
  reg update_reg;
  reg step_valid_reg;
  reg [63:0] step_ns_reg;
  reg [`SQ_EPOCH_W-1:0] step_epoch_reg;

  wire accept = off_valid && enable && !off_outlier && (off_port == ref_port) &&
      (off_epoch == tod_epoch);

  // offset saturated to 32 bits for the PI engine
  wire offset_fits = (offset_reg[63:31] == {33{1'b0}}) || (offset_reg[63:31] == {33{1'b1}});
  wire [31:0] offset_sat = offset_fits ? offset_reg[31:0] :
      (offset_reg[63] ? 32'h8000_0000 : 32'h7fff_ffff);

  wire [63:0] threshold_units = {16'h0, cfg_step_threshold, 16'h0};
  wire above_threshold = magnitude_reg > threshold_units;
  wire above_acquire_limit = acquiring && (magnitude_reg > ACQUIRE_STEP_LIMIT);
  wire magnitude_fits = magnitude_reg[63:32] == 32'h0;
  wire progress = pi_rsp_clamped && (progress_target_reg < {1'b0, mark_reg});
  wire [59:0] cycles_negated = ~cycles_reg[59:0] + 1'b1;
  wire step_permitted = step_allow && (!backward_reg || !time_valid);
  wire backward_slew = big_reg && backward_reg && time_valid;
  wire step_done = (tod_epoch != step_epoch_reg) || servo_step_refused || servo_step_dropped;

  always @(posedge clk) begin
    if (rst) begin
      state_reg           <= STATE_IDLE;
      offset_reg          <= 64'h0;
      magnitude_reg       <= 64'h0;
      rounded_reg         <= 64'h0;
      backward_reg        <= 1'b0;
      big_reg             <= 1'b0;
      step_big_reg        <= 1'b0;
      magnitude_short_reg <= 32'h0;
      progress_target_reg <= 33'h0;
      mark_reg            <= MARK_TOP;
      progress_reg        <= 1'b0;
      cycles_reg          <= 64'h0;
      error_reg           <= 32'h0;
      correction_reg      <= 32'h0;
      episode_reg         <= 1'b0;
      backward_event_reg  <= 1'b0;
      acc_clear_reg       <= 1'b0;
      update_reg          <= 1'b0;
      step_valid_reg      <= 1'b0;
      step_ns_reg         <= 64'h0;
      step_epoch_reg      <= 4'h0;
    end else begin
      backward_event_reg <= 1'b0;
      acc_clear_reg      <= 1'b0;
      update_reg         <= 1'b0;
      step_valid_reg     <= 1'b0;
      progress_reg       <= 1'b0;

      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            offset_reg <= off_value;
            state_reg  <= STATE_MAGNITUDE;
          end
        end

        STATE_MAGNITUDE: begin
          magnitude_reg <= offset_reg[63] ? (~offset_reg + 1'b1) : offset_reg;
          backward_reg  <= !offset_reg[63] && (|offset_reg);
          rounded_reg   <= offset_reg + HALF_CYCLE;
          error_reg     <= offset_sat;
          state_reg     <= STATE_CLASSIFY;
        end

        STATE_CLASSIFY: begin
          big_reg             <= above_threshold;
          step_big_reg        <= above_threshold || above_acquire_limit;
          magnitude_short_reg <= magnitude_fits ? magnitude_reg[31:0] : MARK_TOP;
          cycles_reg          <= {{CYCLE_LOG2{rounded_reg[63]}}, rounded_reg[63:CYCLE_LOG2]};
          state_reg           <= STATE_DECIDE;
        end

        // The remainder of a step stays in the offset and is slewed by the
        // next updates. Put on the setpoint at once it would be up to half a
        // cycle, far more than the main loop can follow inside its DAC range.
        STATE_DECIDE: begin
          progress_target_reg <= {1'b0, magnitude_short_reg} + {1'b0, slew_half};
          if (step_big_reg && step_permitted && (|cycles_reg)) begin
            acc_clear_reg  <= 1'b1;
            episode_reg    <= 1'b0;
            step_valid_reg <= 1'b1;
            step_ns_reg    <= {cycles_negated, 4'h0};
            step_epoch_reg <= tod_epoch;
            state_reg      <= STATE_WAIT_STEP;
          end else begin
            backward_event_reg <= backward_slew && !episode_reg;
            episode_reg        <= backward_slew;
            state_reg          <= STATE_REQUEST;
          end
        end

        STATE_REQUEST: begin
          if (pi_req_ready) begin
            state_reg <= STATE_RESPONSE;
          end
        end

        STATE_RESPONSE: begin
          if (pi_rsp_valid) begin
            correction_reg <= correction_reg - pi_rsp_value;
            update_reg     <= 1'b1;
            state_reg      <= STATE_IDLE;
            if (progress) begin
              mark_reg     <= magnitude_short_reg;
              progress_reg <= 1'b1;
            end
          end
        end

        STATE_DISCARD: begin
          if (pi_rsp_valid) begin
            state_reg <= STATE_IDLE;
          end
        end

        STATE_WAIT_STEP: begin
          if (step_done) begin
            state_reg <= STATE_IDLE;
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase

      // Engagement restarts the loop from a zero correction. A step already
      // sent still waits for its epoch, so a stale offset cannot step twice.
      if (engage) begin
        correction_reg     <= 32'h0;
        acc_clear_reg      <= 1'b1;
        episode_reg        <= 1'b0;
        backward_event_reg <= 1'b0;
        mark_reg           <= MARK_TOP;
        progress_reg       <= 1'b0;
        case (state_reg)
          STATE_REQUEST:   state_reg <= pi_req_ready ? STATE_DISCARD : STATE_IDLE;
          STATE_RESPONSE:  state_reg <= pi_rsp_valid ? STATE_IDLE : STATE_DISCARD;
          STATE_DISCARD:   state_reg <= pi_rsp_valid ? STATE_IDLE : STATE_DISCARD;
          STATE_WAIT_STEP: state_reg <= step_done ? STATE_IDLE : STATE_WAIT_STEP;
          default: begin
            state_reg      <= STATE_IDLE;
            step_valid_reg <= 1'b0;
          end
        endcase
      end
    end
  end

  assign pi_req_valid      = state_reg == STATE_REQUEST;
  assign pi_req_error      = error_reg;
  assign acc_clear         = acc_clear_reg;
  assign servo_step_valid  = step_valid_reg;
  assign servo_step_ns     = step_ns_reg;
  assign correction        = correction_reg;
  assign correction_update = update_reg;
  assign evt_backward_slew = backward_event_reg;
  assign slew_progress     = progress_reg;

endmodule
