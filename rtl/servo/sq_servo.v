// Helper, main and time loops around one shared PI engine. The helper loop
// holds the tag of its reference channel at a setpoint taken when that
// reference is chosen. The main loop holds the DDMTD phase of the recovery port
// at a base measured at engagement plus the time loop's correction, which
// arrives through a per-beat ramp.
`include "sq_widths.vh"

module sq_servo #(
    parameter integer NUM_PORTS     = 1,
    parameter integer DMTD_LOG2N    = 14,
    parameter integer FREQ_MEM_LOG2 = 6,
    parameter integer SAT_COUNT     = 16
) (
    input wire clk,
    input wire rst,
    input wire por,

    // DDMTD
    input wire [                 NUM_PORTS:0] tag_valid,
    input wire [(NUM_PORTS+1)*DMTD_LOG2N-1:0] tag,
    input wire [               NUM_PORTS-1:0] phase_valid,
    input wire [    NUM_PORTS*DMTD_LOG2N-1:0] phase,

    // sequencer
    input wire [`SQ_STAGE_W-1:0] stage,
    input wire                   helper_ref_rx,
    input wire                   ref_port,
    input wire                   helper_run,
    input wire                   main_run,
    input wire                   time_run,
    input wire                   main_engage,
    input wire                   time_engage,
    input wire                   holdover,
    input wire                   step_allow,

    // delay engine
    input wire                   off_valid,
    input wire                   off_port,
    input wire [   `SQ_TI_W-1:0] off_value,
    input wire                   off_outlier,
    input wire [`SQ_EPOCH_W-1:0] off_epoch,

    // time of day
    input  wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input  wire                   time_valid,
    output wire                   servo_step_valid,
    output wire [           63:0] servo_step_ns,
    input  wire                   servo_step_refused,
    input  wire                   servo_step_dropped,

    // configuration
    input wire [31:0] cfg_helper_kp,
    input wire [31:0] cfg_helper_ki,
    input wire [31:0] cfg_main_kp,
    input wire [31:0] cfg_main_ki,
    input wire [31:0] cfg_time_kp,
    input wire [31:0] cfg_time_ki,
    input wire [15:0] cfg_helper_dac_min,
    input wire [15:0] cfg_helper_dac_max,
    input wire [15:0] cfg_main_dac_min,
    input wire [15:0] cfg_main_dac_max,
    input wire [31:0] cfg_slew_limit,
    input wire [31:0] cfg_step_threshold,

    // status and events
    output wire        helper_err_valid,
    output wire [31:0] helper_err,
    output wire        main_err_valid,
    output wire [31:0] main_err,
    output wire        helper_sat,
    output wire        main_sat,
    output wire        freq_mem_valid,
    output wire        main_engaged,
    output wire [15:0] sts_helper_dac,
    output wire [15:0] sts_main_dac,
    output wire [15:0] sts_freq_mem,
    output wire [31:0] sts_setpoint,
    output wire        evt_saturation,
    output wire [31:0] evt_saturation_data,
    output wire        evt_backward_slew,
    output wire        slew_progress,

    // DACs
    output wire main_dac_sclk,
    output wire main_dac_mosi,
    output wire main_dac_cs_n,
    output wire helper_dac_sclk,
    output wire helper_dac_mosi,
    output wire helper_dac_cs_n
);

  `include "sq_defs.vh"

  localparam integer TAG_W = DMTD_LOG2N;
  localparam integer PHASE_W = SQ_CYCLE_SUBNS_LOG2;
  localparam integer SCALE = PHASE_W - TAG_W;
  localparam integer LOOP_W = 2;
  localparam integer NUM_LOOPS = 3;
  localparam integer CHANNEL_W = 2;
  localparam integer CHANNEL_SLOTS = 1 << CHANNEL_W;
  localparam [CHANNEL_W-1:0] CHANNEL_REF = 2'd0;
  localparam [CHANNEL_W-1:0] CHANNEL_PORT_0 = 2'd1;
  localparam [LOOP_W-1:0] LOOP_HELPER = 2'd0;
  localparam [LOOP_W-1:0] LOOP_MAIN = 2'd1;
  localparam [LOOP_W-1:0] LOOP_TIME = 2'd2;
  localparam [15:0] DAC_CENTRE = 16'h8000;
  // The main loop sees its error modulo one cycle, so a setpoint change of
  // half a cycle or more per update would slip instead of slew.
  localparam [31:0] SLEW_MAX = 32'h0007_ffff;

  function automatic [31:0] widen_tag_difference;
    input [TAG_W-1:0] difference;
    begin
      widen_tag_difference = {{(32 - PHASE_W) {difference[TAG_W-1]}}, difference, {SCALE{1'b0}}};
    end
  endfunction

  // selected channels
  wire port_sel = (NUM_PORTS > 1) ? ref_port : 1'b0;
  wire [CHANNEL_SLOTS-1:0] tag_valid_all = {{(CHANNEL_SLOTS - 1 - NUM_PORTS) {1'b0}}, tag_valid};
  wire [CHANNEL_SLOTS*TAG_W-1:0] tag_all = {
    {((CHANNEL_SLOTS - 1 - NUM_PORTS) * TAG_W) {1'b0}}, tag
  };
  wire [CHANNEL_W-1:0] helper_channel =
      (holdover || !helper_ref_rx) ? CHANNEL_REF : {1'b0, port_sel} + CHANNEL_PORT_0;
  wire helper_tag_valid = tag_valid_all[helper_channel];
  wire [TAG_W-1:0] helper_tag = tag_all[helper_channel*TAG_W+:TAG_W];
  wire main_phase_valid = phase_valid[port_sel];
  wire [PHASE_W-1:0] main_phase = {phase[port_sel*TAG_W+:TAG_W], {SCALE{1'b0}}};

  // shared PI engine
  wire pi_req_valid;
  wire pi_req_ready;
  reg [LOOP_W-1:0] pi_req_loop;
  reg [31:0] pi_req_error;
  reg [31:0] pi_req_kp;
  reg [31:0] pi_req_ki;
  reg [31:0] pi_req_offset;
  reg [31:0] pi_req_low;
  reg [31:0] pi_req_high;
  reg pi_req_frac;
  wire pi_rsp_valid;
  wire [LOOP_W-1:0] pi_rsp_loop;
  wire [31:0] pi_rsp_value;
  wire pi_rsp_clamped;
  wire time_acc_clear;

  reg helper_req_reg;
  reg [31:0] helper_req_error_reg;
  reg helper_busy_reg;
  reg main_req_reg;
  reg [31:0] main_req_error_reg;
  reg main_busy_reg;
  wire time_req_valid;
  wire [31:0] time_req_error;

  wire [31:0] slew = cfg_slew_limit > SLEW_MAX ? SLEW_MAX : cfg_slew_limit;
  wire grant_main = main_req_reg;
  wire grant_helper = !main_req_reg && helper_req_reg;
  wire grant_time = !main_req_reg && !helper_req_reg && time_req_valid;

  assign pi_req_valid = main_req_reg || helper_req_reg || time_req_valid;

  always @* begin
    if (grant_main) begin
      pi_req_loop   = LOOP_MAIN;
      pi_req_error  = main_req_error_reg;
      pi_req_kp     = cfg_main_kp;
      pi_req_ki     = cfg_main_ki;
      pi_req_offset = {16'h0, DAC_CENTRE};
      pi_req_low    = {16'h0, cfg_main_dac_min};
      pi_req_high   = {16'h0, cfg_main_dac_max};
      pi_req_frac   = 1'b1;
    end else if (grant_helper) begin
      pi_req_loop   = LOOP_HELPER;
      pi_req_error  = helper_req_error_reg;
      pi_req_kp     = cfg_helper_kp;
      pi_req_ki     = cfg_helper_ki;
      pi_req_offset = {16'h0, DAC_CENTRE};
      pi_req_low    = {16'h0, cfg_helper_dac_min};
      pi_req_high   = {16'h0, cfg_helper_dac_max};
      pi_req_frac   = 1'b1;
    end else begin
      pi_req_loop   = LOOP_TIME;
      pi_req_error  = time_req_error;
      pi_req_kp     = cfg_time_kp;
      pi_req_ki     = cfg_time_ki;
      pi_req_offset = 32'h0;
      pi_req_low    = ~slew + 1'b1;
      pi_req_high   = slew;
      pi_req_frac   = 1'b0;
    end
  end

  sq_servo_pi #(
      .NUM_LOOPS(NUM_LOOPS),
      .LOOP_W   (LOOP_W)
  ) pi (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (pi_req_valid),
      .req_ready  (pi_req_ready),
      .req_loop   (pi_req_loop),
      .req_error  (pi_req_error),
      .req_kp     (pi_req_kp),
      .req_ki     (pi_req_ki),
      .req_offset (pi_req_offset),
      .req_low    (pi_req_low),
      .req_high   (pi_req_high),
      .req_frac   (pi_req_frac),
      .acc_clear  ({time_acc_clear, 2'b00}),
      .rsp_valid  (pi_rsp_valid),
      .rsp_loop   (pi_rsp_loop),
      .rsp_value  (pi_rsp_value),
      .rsp_clamped(pi_rsp_clamped)
  );

  wire               helper_rsp = pi_rsp_valid && pi_rsp_loop == LOOP_HELPER;
  wire               main_rsp = pi_rsp_valid && pi_rsp_loop == LOOP_MAIN;
  wire               time_rsp = pi_rsp_valid && pi_rsp_loop == LOOP_TIME;

  // engagement
  reg                main_engaged_reg;
  reg                base_pending_reg;
  reg  [PHASE_W-1:0] base_reg;
  wire [       31:0] correction;
  wire               correction_update;
  // only the bits below one cycle reach the setpoint, which wraps
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] correction_applied;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               engage_any = main_engage || time_engage;
  wire               main_engaged_next = main_run && !holdover && (main_engage || main_engaged_reg);

  // time loop
  sq_servo_time time_loop (
      .clk               (clk),
      .rst               (rst),
      .off_valid         (off_valid),
      .off_port          (off_port),
      .off_value         (off_value),
      .off_outlier       (off_outlier),
      .off_epoch         (off_epoch),
      .ref_port          (port_sel),
      .tod_epoch         (tod_epoch),
      .time_valid        (time_valid),
      .enable            (time_run && !holdover && main_engaged_reg && !base_pending_reg),
      .engage            (engage_any),
      .step_allow        (step_allow),
      .acquiring         (stage == SQ_STAGE_TIME_ACQUIRE),
      .cfg_step_threshold(cfg_step_threshold),
      .slew_half         ({1'b0, slew[31:1]}),
      .pi_req_valid      (time_req_valid),
      .pi_req_ready      (pi_req_ready && grant_time),
      .pi_req_error      (time_req_error),
      .pi_rsp_valid      (time_rsp),
      .pi_rsp_value      (pi_rsp_value),
      .pi_rsp_clamped    (pi_rsp_clamped),
      .acc_clear         (time_acc_clear),
      .servo_step_valid  (servo_step_valid),
      .servo_step_ns     (servo_step_ns),
      .servo_step_refused(servo_step_refused),
      .servo_step_dropped(servo_step_dropped),
      .correction        (correction),
      .correction_update (correction_update),
      .evt_backward_slew (evt_backward_slew),
      .slew_progress     (slew_progress)
  );

  // helper loop
  reg [CHANNEL_W-1:0] helper_channel_reg;
  reg helper_run_reg;
  reg helper_reload_reg;
  reg [TAG_W-1:0] helper_setpoint_reg;
  reg helper_err_valid_reg;
  reg [31:0] helper_err_reg;
  wire helper_ref_change = (helper_channel != helper_channel_reg) || (helper_run && !helper_run_reg);
  wire helper_update = helper_tag_valid && helper_run && !helper_busy_reg;
  wire helper_reload = helper_reload_reg || helper_ref_change;

  always @(posedge clk) begin
    if (rst) begin
      helper_channel_reg   <= {CHANNEL_W{1'b0}};
      helper_run_reg       <= 1'b0;
      helper_reload_reg    <= 1'b1;
      helper_setpoint_reg  <= {TAG_W{1'b0}};
      helper_err_valid_reg <= 1'b0;
      helper_err_reg       <= 32'h0;
      helper_req_reg       <= 1'b0;
      helper_req_error_reg <= 32'h0;
      helper_busy_reg      <= 1'b0;
    end else begin
      helper_channel_reg   <= helper_channel;
      helper_run_reg       <= helper_run;
      helper_err_valid_reg <= 1'b0;
      if (helper_ref_change) begin
        helper_reload_reg <= 1'b1;
      end

      if (helper_update) begin
        helper_err_valid_reg <= 1'b1;
        helper_req_reg       <= 1'b1;
        helper_busy_reg      <= 1'b1;
        if (helper_reload) begin
          helper_setpoint_reg  <= helper_tag;
          helper_reload_reg    <= 1'b0;
          helper_err_reg       <= 32'h0;
          helper_req_error_reg <= 32'h0;
        end else begin
          helper_err_reg       <= widen_tag_difference(helper_tag - helper_setpoint_reg);
          helper_req_error_reg <= widen_tag_difference(helper_setpoint_reg - helper_tag);
        end
      end

      if (pi_req_ready && grant_helper) begin
        helper_req_reg <= 1'b0;
      end
      if (helper_rsp) begin
        helper_busy_reg <= 1'b0;
      end
    end
  end

  // main loop
  wire main_update;
  wire ramp_done;

  sq_servo_ramp ramp (
      .clk    (clk),
      .rst    (rst),
      .clear  (engage_any),
      .target (correction),
      .restart(correction_update),
      .start  (main_update),
      .done   (ramp_done),
      .applied(correction_applied)
  );

  reg               main_step1_reg;
  reg               main_step2_reg;
  reg [PHASE_W-1:0] main_phase_reg;
  reg [PHASE_W-1:0] main_setpoint_reg;
  reg               main_err_valid_reg;
  reg [       31:0] main_err_reg;
  reg [       31:0] setpoint_status_reg;
  assign main_update = main_phase_valid && main_engaged_reg && !main_busy_reg;
  wire [PHASE_W-1:0] main_distance = main_setpoint_reg - main_phase_reg;
  wire [PHASE_W-1:0] main_error_raw = main_phase_reg - main_setpoint_reg;

  always @(posedge clk) begin
    if (rst) begin
      main_engaged_reg    <= 1'b0;
      base_pending_reg    <= 1'b0;
      base_reg            <= {PHASE_W{1'b0}};
      main_step1_reg      <= 1'b0;
      main_step2_reg      <= 1'b0;
      main_phase_reg      <= {PHASE_W{1'b0}};
      main_setpoint_reg   <= {PHASE_W{1'b0}};
      main_err_valid_reg  <= 1'b0;
      main_err_reg        <= 32'h0;
      main_req_reg        <= 1'b0;
      main_req_error_reg  <= 32'h0;
      main_busy_reg       <= 1'b0;
      setpoint_status_reg <= 32'h0;
    end else begin
      main_engaged_reg    <= main_engaged_next;
      main_step1_reg      <= 1'b0;
      main_step2_reg      <= main_step1_reg;
      main_err_valid_reg  <= 1'b0;
      setpoint_status_reg <= {{(32 - PHASE_W) {1'b0}}, base_reg} + correction;

      if (main_update) begin
        main_phase_reg <= main_phase;
        main_busy_reg  <= 1'b1;
        if (base_pending_reg) begin
          base_reg         <= main_phase;
          base_pending_reg <= 1'b0;
        end
      end
      if (engage_any) begin
        base_pending_reg <= 1'b1;
      end

      // An update whose loop was disengaged during the ramp step is dropped.
      if (ramp_done) begin
        if (main_engaged_reg) begin
          main_step1_reg <= 1'b1;
        end else begin
          main_busy_reg <= 1'b0;
        end
      end

      if (main_step1_reg) begin
        main_setpoint_reg <= base_reg + correction_applied[PHASE_W-1:0];
      end

      if (main_step2_reg) begin
        main_err_valid_reg <= 1'b1;
        main_err_reg       <= {{(32 - PHASE_W) {main_error_raw[PHASE_W-1]}}, main_error_raw};
        main_req_reg       <= 1'b1;
        main_req_error_reg <= {{(32 - PHASE_W) {main_distance[PHASE_W-1]}}, main_distance};
      end

      if (pi_req_ready && grant_main) begin
        main_req_reg <= 1'b0;
      end
      if (main_rsp) begin
        main_busy_reg <= 1'b0;
      end
    end
  end

  // DAC codes
  sq_servo_codes #(
      .FREQ_MEM_LOG2(FREQ_MEM_LOG2),
      .SAT_COUNT    (SAT_COUNT)
  ) codes (
      .clk                (clk),
      .rst                (rst),
      .por                (por),
      .helper_rsp         (helper_rsp),
      .main_rsp           (main_rsp),
      .rsp_code           (pi_rsp_value[15:0]),
      .rsp_clamped        (pi_rsp_clamped),
      .main_engaged       (main_engaged_reg),
      .locked             (stage == SQ_STAGE_LOCKED),
      .holdover           (holdover),
      .cfg_helper_dac_min (cfg_helper_dac_min),
      .cfg_helper_dac_max (cfg_helper_dac_max),
      .cfg_main_dac_min   (cfg_main_dac_min),
      .cfg_main_dac_max   (cfg_main_dac_max),
      .helper_sat         (helper_sat),
      .main_sat           (main_sat),
      .freq_mem_valid     (freq_mem_valid),
      .helper_code        (sts_helper_dac),
      .main_code          (sts_main_dac),
      .freq_mem_code      (sts_freq_mem),
      .evt_saturation     (evt_saturation),
      .evt_saturation_data(evt_saturation_data),
      .main_dac_sclk      (main_dac_sclk),
      .main_dac_mosi      (main_dac_mosi),
      .main_dac_cs_n      (main_dac_cs_n),
      .helper_dac_sclk    (helper_dac_sclk),
      .helper_dac_mosi    (helper_dac_mosi),
      .helper_dac_cs_n    (helper_dac_cs_n)
  );

  assign helper_err_valid = helper_err_valid_reg;
  assign helper_err       = helper_err_reg;
  assign main_err_valid   = main_err_valid_reg;
  assign main_err         = main_err_reg;
  assign main_engaged     = main_engaged_reg;
  assign sts_setpoint     = setpoint_status_reg;

endmodule
