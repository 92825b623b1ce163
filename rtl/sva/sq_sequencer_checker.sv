// Invariants of the re-lock sequencer
module sq_sequencer_checker (
    input wire        clk,
    input wire        rst,
    input wire [ 2:0] stage_reg,
    input wire [31:0] cfg_helper_timeout,
    input wire [31:0] cfg_main_timeout,
    input wire [31:0] cfg_time_timeout,
    input wire        slew_progress,
    input wire        on_grid,
    input wire        main_engage,
    input wire        align_req,
    input wire        main_run,
    input wire        time_run,
    input wire        holdover,
    input wire        locked
);

  localparam [2:0] FREE_RUN = 3'd0;
  localparam [2:0] TIME_ACQUIRE = 3'd3;
  localparam [2:0] LOCKED = 3'd4;
  localparam [2:0] HOLDOVER = 3'd5;

  wire settled = (stage_reg == FREE_RUN) || (stage_reg == LOCKED) || (stage_reg == HOLDOVER);
  wire [33:0] bound = {2'b00, cfg_helper_timeout} + {2'b00, cfg_main_timeout} + {2'b00, cfg_time_timeout} + 34'd3;
  reg [47:0] acquire_cycles;
  reg [47:0] time_cycles;
  reg [47:0] slew_credit;
  reg [33:0] since_progress;
  wire in_time = stage_reg == TIME_ACQUIRE;

  // The time stage cycles up to its last progress pulse are credited to the
  // slew and come on top of the timeouts.
  always @(posedge clk) begin
    if (rst || settled) begin
      acquire_cycles <= 48'd0;
      time_cycles    <= 48'd0;
      slew_credit    <= 48'd0;
      since_progress <= 34'd0;
    end else begin
      acquire_cycles <= acquire_cycles + 48'd1;
      if (in_time) begin
        time_cycles <= time_cycles + 48'd1;
        if (slew_progress) begin
          slew_credit    <= time_cycles + 48'd1;
          since_progress <= 34'd0;
        end else begin
          since_progress <= since_progress + 34'd1;
        end
      end
    end
  end

  // LOCKED, HOLDOVER or FREE_RUN within the stage timeouts plus the slew
  relock_bound :
  assert property (@(posedge clk) disable iff (rst) acquire_cycles <= {14'd0, bound} + slew_credit);

  time_stage_bound :
  assert property (@(posedge clk) disable iff (rst)
      in_time |-> since_progress <= {2'b00, cfg_time_timeout} + 34'd1);

  stage_code_valid :
  assert property (@(posedge clk) disable iff (rst) stage_reg <= HOLDOVER);

  engage_on_grid :
  assert property (@(posedge clk) disable iff (rst) main_engage |-> $past(on_grid));

  // the servo's main_engaged rises one cycle after the pulse
  align_through_engage :
  assert property (@(posedge clk) disable iff (rst) main_engage |-> align_req);

  time_needs_main :
  assert property (@(posedge clk) disable iff (rst) time_run |-> main_run);

  holdover_not_with_main :
  assert property (@(posedge clk) disable iff (rst) !(holdover && main_run));

  locked_runs_all :
  assert property (@(posedge clk) disable iff (rst) locked |-> main_run && time_run);

endmodule

bind sq_sequencer sq_sequencer_checker checker_inst (
    .clk               (clk),
    .rst               (rst),
    .stage_reg         (stage_reg),
    .cfg_helper_timeout(cfg_helper_timeout),
    .cfg_main_timeout  (cfg_main_timeout),
    .cfg_time_timeout  (cfg_time_timeout),
    .slew_progress     (slew_progress),
    .on_grid           (on_grid),
    .main_engage       (main_engage),
    .align_req         (align_req),
    .main_run          (main_run),
    .time_run          (time_run),
    .holdover          (holdover),
    .locked            (locked)
);
