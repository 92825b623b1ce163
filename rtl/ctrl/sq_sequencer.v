// Re-lock sequencer. It walks the loops through helper, main and time
// acquisition to LOCKED, each acquiring stage under its own timeout, and on a
// loss of reference or a timeout falls back to HOLDOVER when the frequency
// memory is valid and to FREE_RUN otherwise. Acquisition restarts as soon as
// the reference is usable again. The time timeout restarts on every slew
// progress pulse of the servo, so a long slew at the limit ends in one pass.
`include "sq_widths.vh"

module sq_sequencer #(
    parameter integer NUM_PORTS = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           31:0] cfg_helper_timeout,
    input  wire [           31:0] cfg_main_timeout,
    input  wire [           31:0] cfg_time_timeout,
    input  wire [           31:0] cfg_phase_jump_thr,
    input  wire                   recovery_valid,
    input  wire                   recovery_port,
    input  wire [  NUM_PORTS-1:0] link_up,
    input  wire [  NUM_PORTS-1:0] master_loss,
    input  wire [  NUM_PORTS-1:0] master_change,
    input  wire [  NUM_PORTS-1:0] ineligible,
    input  wire [    NUM_PORTS:0] dmtd_lost,
    input  wire                   helper_sat,
    input  wire                   main_sat,
    input  wire                   main_err_valid,
    input  wire [           31:0] main_err,
    input  wire                   freq_mem_valid,
    input  wire                   slew_progress,
    input  wire                   helper_locked,
    input  wire                   main_locked,
    input  wire                   time_locked,
    input  wire                   on_grid,
    input  wire                   time_valid,
    output wire [`SQ_STAGE_W-1:0] stage,
    output wire                   helper_ref_rx,
    output wire                   ref_port,
    output wire                   helper_run,
    output wire                   main_run,
    output wire                   time_run,
    output wire                   main_engage,
    output wire                   time_engage,
    output wire                   holdover,
    output wire                   step_allow,
    output wire                   align_req,
    output wire                   locked,
    output wire                   helper_restart,
    output wire                   main_restart,
    output wire                   time_restart,
    output wire                   evt_stage_timeout,
    output wire [           31:0] evt_stage_timeout_data,
    output wire                   evt_lock_lost,
    output wire [           31:0] evt_lock_lost_data,
    output wire                   evt_holdover_entry,
    output wire [           31:0] evt_holdover_entry_data,
    output wire                   evt_locked,
    output wire [           31:0] evt_locked_data
);

  `include "sq_defs.vh"

  localparam integer CAUSE_LINK_DOWN = 0;
  localparam integer CAUSE_MASTER_LOSS = 1;
  localparam integer CAUSE_MASTER_CHANGE = 2;
  localparam integer CAUSE_PHASE_JUMP = 3;
  localparam integer CAUSE_SATURATION = 4;
  localparam integer CAUSE_REF_CHANNEL = 5;
  localparam integer CAUSE_CLK_REF_CHANNEL = 6;
  localparam integer CAUSE_TIMEOUT = 7;

  reg [SQ_STAGE_W-1:0] stage_reg;
  reg [SQ_STAGE_W-1:0] stage_next;
  reg ref_port_reg;
  reg [31:0] stage_cycles_reg;
  reg main_engaged_reg;
  reg holdover_reg;
  reg step_allow_reg;
  reg last_port_valid_reg;
  reg last_port_reg;
  reg started_reg;
  reg ineligible_hold_reg;
  reg ineligible_port_reg;

  wire                  acquiring = (stage_reg == SQ_STAGE_HELPER_ACQUIRE) ||
      (stage_reg == SQ_STAGE_MAIN_ACQUIRE) || (stage_reg == SQ_STAGE_TIME_ACQUIRE);
  wire tracking = acquiring || (stage_reg == SQ_STAGE_LOCKED);
  wire idle = (stage_reg == SQ_STAGE_FREE_RUN) || (stage_reg == SQ_STAGE_HOLDOVER);

  // phase jump compare, one cycle behind main_err
  reg signed [32:0] jump_upper_reg;
  reg signed [32:0] jump_lower_reg;
  reg phase_jump_reg;
  wire signed [32:0] main_err_wide = $signed({main_err[31], main_err});

  always @(posedge clk) begin
    if (rst) begin
      jump_upper_reg <= 33'sd0;
      jump_lower_reg <= 33'sd0;
      phase_jump_reg <= 1'b0;
    end else begin
      jump_upper_reg <= $signed({1'b0, cfg_phase_jump_thr});
      jump_lower_reg <= -$signed({1'b0, cfg_phase_jump_thr});
      phase_jump_reg <= main_err_valid && ((main_err_wide > jump_upper_reg) ||
                                           (main_err_wide < jump_lower_reg));
    end
  end

  // reference checks on the port in use
  wire [NUM_PORTS-1:0] port_mask = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << ref_port_reg;
  wire link_ok = recovery_valid && ((link_up & port_mask) != 0);
  wire [NUM_PORTS-1:0] start_mask = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << recovery_port;

  // A recovery port that lost its eligibility stays unusable until port
  // selection moves off it, which takes up to a comparison run. Without the
  // hold we would start acquiring on it again in the cycle after the loss.
  wire ineligible_now = recovery_valid && ((ineligible & start_mask) != 0);
  wire ineligible_held = ineligible_now ||
      (ineligible_hold_reg && recovery_valid && (recovery_port == ineligible_port_reg));
  wire                 reference_ok = recovery_valid && ((link_up & start_mask) != 0) &&
      !dmtd_lost[0] && ((dmtd_lost[NUM_PORTS:1] & start_mask) == 0) && !ineligible_held;

  // Port selection reports the new parent of a port one cycle after the port
  // becomes a recovery port, so that master change belongs to the start of the
  // acquisition and is ignored in its first cycle.
  reg [7:0] cause;
  always @(*) begin
    cause = 8'd0;
    cause[CAUSE_LINK_DOWN] = recovery_valid && !link_ok;
    cause[CAUSE_MASTER_LOSS] = !recovery_valid || (((master_loss | ineligible) & port_mask) != 0);
    cause[CAUSE_MASTER_CHANGE]   = (recovery_valid && (recovery_port != ref_port_reg)) ||
        (((master_change & port_mask) != 0) && !started_reg);
    cause[CAUSE_PHASE_JUMP] = (stage_reg == SQ_STAGE_LOCKED) && phase_jump_reg;
    cause[CAUSE_SATURATION] = (stage_reg == SQ_STAGE_LOCKED) && (helper_sat || main_sat);
    cause[CAUSE_REF_CHANNEL] = (dmtd_lost[NUM_PORTS:1] & port_mask) != 0;
    cause[CAUSE_CLK_REF_CHANNEL] = dmtd_lost[0];
  end

  wire        lost = tracking && (cause != 8'd0);
  reg  [31:0] timeout_limit;
  always @(*) begin
    case (stage_reg)
      SQ_STAGE_HELPER_ACQUIRE: timeout_limit = cfg_helper_timeout;
      SQ_STAGE_MAIN_ACQUIRE:   timeout_limit = cfg_main_timeout;
      default:                 timeout_limit = cfg_time_timeout;
    endcase
  end
  wire timeout = acquiring && !lost && (stage_cycles_reg >= timeout_limit);
  wire time_progress = slew_progress && (stage_reg == SQ_STAGE_TIME_ACQUIRE);
  wire fall_back = lost || timeout;
  wire engage_main =
      (stage_reg == SQ_STAGE_MAIN_ACQUIRE) && !main_engaged_reg && on_grid && !fall_back;

  // stage walk
  always @(*) begin
    stage_next = stage_reg;
    if (fall_back) begin
      stage_next = freq_mem_valid ? SQ_STAGE_HOLDOVER : SQ_STAGE_FREE_RUN;
    end else begin
      case (stage_reg)
        SQ_STAGE_FREE_RUN, SQ_STAGE_HOLDOVER: begin
          if (reference_ok) begin
            stage_next = SQ_STAGE_HELPER_ACQUIRE;
          end
        end
        SQ_STAGE_HELPER_ACQUIRE: begin
          if (helper_locked) begin
            stage_next = SQ_STAGE_MAIN_ACQUIRE;
          end
        end
        SQ_STAGE_MAIN_ACQUIRE: begin
          if (main_engaged_reg && main_locked) begin
            stage_next = SQ_STAGE_TIME_ACQUIRE;
          end
        end
        SQ_STAGE_TIME_ACQUIRE: begin
          if (time_locked) begin
            stage_next = SQ_STAGE_LOCKED;
          end
        end
        SQ_STAGE_LOCKED: begin
          stage_next = SQ_STAGE_LOCKED;
        end
        default: begin
          stage_next = SQ_STAGE_FREE_RUN;
        end
      endcase
    end
  end

  wire start_acquire = idle && (stage_next == SQ_STAGE_HELPER_ACQUIRE);
  wire enter_time = (stage_reg == SQ_STAGE_MAIN_ACQUIRE) && (stage_next == SQ_STAGE_TIME_ACQUIRE);
  wire enter_locked = (stage_reg == SQ_STAGE_TIME_ACQUIRE) && (stage_next == SQ_STAGE_LOCKED);

  always @(posedge clk) begin
    if (rst) begin
      stage_reg           <= SQ_STAGE_FREE_RUN;
      ref_port_reg        <= 1'b0;
      stage_cycles_reg    <= 32'd0;
      main_engaged_reg    <= 1'b0;
      holdover_reg        <= 1'b0;
      step_allow_reg      <= 1'b1;
      last_port_valid_reg <= 1'b0;
      last_port_reg       <= 1'b0;
      started_reg         <= 1'b0;
      ineligible_hold_reg <= 1'b0;
      ineligible_port_reg <= 1'b0;
    end else begin
      stage_reg           <= stage_next;
      started_reg         <= start_acquire;
      ineligible_hold_reg <= ineligible_held;
      if (ineligible_now) begin
        ineligible_port_reg <= recovery_port;
      end

      if (stage_next != stage_reg || time_progress) begin
        stage_cycles_reg <= 32'd0;
      end else if (stage_cycles_reg != 32'hFFFF_FFFF) begin
        stage_cycles_reg <= stage_cycles_reg + 32'd1;
      end

      if (start_acquire) begin
        ref_port_reg <= recovery_port;
      end

      if (engage_main) begin
        main_engaged_reg <= 1'b1;
      end else if (stage_next != SQ_STAGE_MAIN_ACQUIRE && stage_next != SQ_STAGE_TIME_ACQUIRE &&
                   stage_next != SQ_STAGE_LOCKED) begin
        main_engaged_reg <= 1'b0;
      end

      // the DAC keeps the frequency memory until the main loop engages again
      if (stage_next == SQ_STAGE_HOLDOVER) begin
        holdover_reg <= 1'b1;
      end else if (engage_main || stage_next == SQ_STAGE_FREE_RUN) begin
        holdover_reg <= 1'b0;
      end

      // no time step on a new port while time is valid, until locked there
      if (start_acquire && time_valid && last_port_valid_reg &&
          (recovery_port != last_port_reg)) begin
        step_allow_reg <= 1'b0;
      end else if (enter_locked) begin
        step_allow_reg <= 1'b1;
      end
      if (enter_locked) begin
        last_port_valid_reg <= 1'b1;
        last_port_reg       <= ref_port_reg;
      end
    end
  end

  // The detector restarts act at the same edge as the stage change, so a
  // stale lock cannot carry the next stage.

  // pulses and events
  reg         main_engage_reg;
  reg         time_engage_reg;
  reg         timeout_evt_reg;
  reg         lost_evt_reg;
  reg         holdover_evt_reg;
  reg         locked_evt_reg;
  reg  [31:0] timeout_data_reg;
  reg  [31:0] lost_data_reg;
  reg  [31:0] holdover_data_reg;

  wire [ 7:0] exit_cause = timeout ? (8'd1 << CAUSE_TIMEOUT) : cause;

  always @(posedge clk) begin
    if (rst) begin
      main_engage_reg   <= 1'b0;
      time_engage_reg   <= 1'b0;
      timeout_evt_reg   <= 1'b0;
      lost_evt_reg      <= 1'b0;
      holdover_evt_reg  <= 1'b0;
      locked_evt_reg    <= 1'b0;
      timeout_data_reg  <= 32'd0;
      lost_data_reg     <= 32'd0;
      holdover_data_reg <= 32'd0;
    end else begin
      main_engage_reg  <= engage_main;
      time_engage_reg  <= enter_time;
      timeout_evt_reg  <= timeout;
      lost_evt_reg     <= lost;
      holdover_evt_reg <= fall_back && freq_mem_valid;
      locked_evt_reg   <= enter_locked;
      if (fall_back) begin
        timeout_data_reg  <= {29'd0, stage_reg};
        lost_data_reg     <= {15'd0, ref_port_reg, 5'd0, stage_reg, exit_cause};
        holdover_data_reg <= {15'd0, ref_port_reg, 5'd0, stage_reg, exit_cause};
      end
    end
  end

  assign stage = stage_reg;
  assign helper_ref_rx = tracking;
  assign ref_port = ref_port_reg;
  assign helper_run = 1'b1;
  assign main_run = main_engaged_reg;
  assign time_run = (stage_reg == SQ_STAGE_TIME_ACQUIRE) || (stage_reg == SQ_STAGE_LOCKED);
  assign main_engage = main_engage_reg;
  assign time_engage = time_engage_reg;
  assign holdover = holdover_reg;
  assign step_allow = step_allow_reg;
  // The servo raises main_engaged one cycle after the main_engage pulse, so
  // align_req stays up through the pulse. Otherwise the time of day would add
  // the rate trim in that cycle and engage off the grid.
  assign align_req = (stage_reg == SQ_STAGE_MAIN_ACQUIRE) && (!main_engaged_reg || main_engage_reg);
  assign locked = stage_reg == SQ_STAGE_LOCKED;
  assign helper_restart = start_acquire;
  assign main_restart = engage_main;
  assign time_restart = enter_time;
  assign evt_stage_timeout = timeout_evt_reg;
  assign evt_stage_timeout_data = timeout_data_reg;
  assign evt_lock_lost = lost_evt_reg;
  assign evt_lock_lost_data = lost_data_reg;
  assign evt_holdover_entry = holdover_evt_reg;
  assign evt_holdover_entry_data = holdover_data_reg;
  assign evt_locked = locked_evt_reg;
  assign evt_locked_data = {31'd0, ref_port_reg};

endmodule
