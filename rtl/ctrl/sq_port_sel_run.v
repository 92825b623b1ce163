// Comparison run of port selection on one time-shared comparator. A run
// starts when anything the decision depends on has changed, and once per
// announce interval. It takes the default dataset as D0 and steps the
// comparator through a fixed schedule: entry pairs, Erbest of each port, D0
// against each Erbest, and in a BC the two Erbests against each other. The
// tables must hold still while busy is high. In transparent mode D0 enters
// its comparisons as an empty dataset, so it loses to every foreign master.
`include "sq_widths.vh"

module sq_port_sel_run #(
    parameter integer NUM_PORTS = 1,
    parameter integer ANN_W = 248
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [                111:0] d0_live,
    input  wire                         transparent,
    input  wire [                 31:0] cfg_announce_interval,
    input  wire                         change,
    input  wire                         start_blocked,
    input  wire [      NUM_PORTS*4-1:0] entry_usable,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [NUM_PORTS*4*ANN_W-1:0] entry_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         busy,
    output wire                         apply,
    output wire [                  7:0] d0_clock_class,
    output wire                         transparent_run,
    output wire [      NUM_PORTS*2-1:0] erbest_index,
    output wire [        NUM_PORTS-1:0] d0_wins_erbest,
    output wire                         ebest_port,
    output wire                         ebest_topology
);

  localparam integer PRIORITY_LSB = 136;
  localparam integer STEPS_LSB = 120;
  localparam integer SENDER_LSB = 40;
  localparam [2:0] RESULT_A_TOPOLOGY = 3'd1;
  localparam [2:0] RESULT_B_BETTER = 3'd2;
  localparam [2:0] RESULT_B_TOPOLOGY = 3'd3;

  // Operand slots are port * 4 + entry, padded to two ports.
  localparam integer SLOTS = 8;
  localparam integer USED_SLOTS = NUM_PORTS * 4;
  localparam integer CANDIDATE_W = 1 + 112 + 16 + 80;

  // schedule, in issue steps
  localparam [3:0] LATENCY = 4'd2;
  localparam [3:0] STEP_LOW_0 = 4'd1;
  localparam [3:0] STEP_HIGH_0 = 4'd2;
  localparam [3:0] STEP_LOW_1 = 4'd3;
  localparam [3:0] STEP_HIGH_1 = 4'd4;
  localparam [3:0] STEP_BEST_0 = 4'd5;
  localparam [3:0] STEP_BEST_1 = 4'd7;
  localparam [3:0] STEP_D0_0 = 4'd8;
  localparam [3:0] STEP_PORTS = 4'd10;
  localparam [3:0] STEP_D0_1 = 4'd11;

  // A run must not grow past 14 steps. Each table buffers one Announce while
  // the run holds it, and Announces may come 16 cycles apart.
  localparam [3:0] RUN_STEPS =
      (NUM_PORTS > 1) ? STEP_D0_1 + LATENCY + 4'd1 : STEP_D0_0 + LATENCY + 4'd1;

  // An error result (equal identities) keeps A.
  function a_wins;
    input [2:0] result;
    begin
      a_wins = (result != RESULT_B_BETTER) && (result != RESULT_B_TOPOLOGY);
    end
  endfunction

  // run control
  reg  [  3:0] run_step_reg;
  reg          dirty_reg;
  reg  [ 31:0] tick_cycles_reg;
  reg  [111:0] d0_priority_reg;
  reg          transparent_reg;
  wire         interval_tick = tick_cycles_reg + 32'd1 >= cfg_announce_interval;
  wire         d0_changed = d0_live != d0_priority_reg;
  wire         mode_changed = transparent != transparent_reg;
  wire         trigger = change || d0_changed || mode_changed || interval_tick;
  wire         start = !busy && dirty_reg && !start_blocked;

  assign busy  = run_step_reg != 4'd0;
  assign apply = run_step_reg == RUN_STEPS;

  always @(posedge clk) begin
    if (rst) begin
      run_step_reg    <= 4'd0;
      dirty_reg       <= 1'b1;
      tick_cycles_reg <= 32'd0;
      d0_priority_reg <= 112'd0;
      transparent_reg <= 1'b0;
    end else begin
      tick_cycles_reg <= interval_tick ? 32'd0 : tick_cycles_reg + 32'd1;
      dirty_reg       <= trigger || (dirty_reg && !start);

      if (start) begin
        run_step_reg    <= 4'd1;
        d0_priority_reg <= d0_live;
        transparent_reg <= transparent;
      end else if (apply) begin
        run_step_reg <= 4'd0;
      end else if (busy) begin
        run_step_reg <= run_step_reg + 4'd1;
      end
    end
  end

  // comparison fields of every entry
  wire [SLOTS*CANDIDATE_W-1:0] candidates;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot < USED_SLOTS) begin : g_used
        assign candidates[slot*CANDIDATE_W+:CANDIDATE_W] = {
          entry_usable[slot],
          entry_record[slot*ANN_W+PRIORITY_LSB+:112],
          entry_record[slot*ANN_W+STEPS_LSB+:16],
          entry_record[slot*ANN_W+SENDER_LSB+:`SQ_PORT_ID_W]
        };
      end else begin : g_unused
        assign candidates[slot*CANDIDATE_W+:CANDIDATE_W] = {CANDIDATE_W{1'b0}};
      end
    end
  endgenerate

  // result registers, the port 1 ones unused in an OC
  reg [1:0] low_reg;
  reg [1:0] high_reg;
  reg [1:0] erbest_0_reg;
  reg [1:0] erbest_1_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] d0_wins_reg;
  reg       ebest_port_reg;
  reg       ebest_topology_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // operands of the step
  reg       a_default;
  reg [2:0] a_slot;
  reg [2:0] b_slot;

  always @(*) begin
    a_default = 1'b0;
    a_slot    = 3'd0;
    b_slot    = 3'd1;
    case (run_step_reg)
      STEP_LOW_0: begin
        a_slot = 3'd0;
        b_slot = 3'd1;
      end
      STEP_HIGH_0: begin
        a_slot = 3'd2;
        b_slot = 3'd3;
      end
      STEP_LOW_1: begin
        a_slot = 3'd4;
        b_slot = 3'd5;
      end
      STEP_HIGH_1: begin
        a_slot = 3'd6;
        b_slot = 3'd7;
      end
      STEP_BEST_0: begin
        a_slot = {2'b00, low_reg[0]};
        b_slot = {2'b01, high_reg[0]};
      end
      STEP_BEST_1: begin
        a_slot = {2'b10, low_reg[1]};
        b_slot = {2'b11, high_reg[1]};
      end
      STEP_D0_0: begin
        a_default = 1'b1;
        b_slot    = {1'b0, erbest_0_reg};
      end
      STEP_PORTS: begin
        a_slot = {1'b0, erbest_0_reg};
        b_slot = {1'b1, erbest_1_reg};
      end
      STEP_D0_1: begin
        a_default = 1'b1;
        b_slot    = {1'b1, erbest_1_reg};
      end
      default: ;
    endcase
  end

  wire [   CANDIDATE_W-1:0] a_candidate = candidates[a_slot*CANDIDATE_W+:CANDIDATE_W];
  wire [   CANDIDATE_W-1:0] b_candidate = candidates[b_slot*CANDIDATE_W+:CANDIDATE_W];
  wire [`SQ_CLOCK_ID_W-1:0] d0_identity = d0_priority_reg[63:0];
  wire [ `SQ_PORT_ID_W-1:0] d0_port_identity = {d0_identity, 16'd0};
  wire [              15:0] a_port_number = {15'd0, a_slot[2]} + 16'd1;
  wire [              15:0] b_port_number = {15'd0, b_slot[2]} + 16'd1;
  wire [               2:0] result;
  wire                      a_won = a_wins(result);

  sq_port_sel_compare u_compare (
      .clk       (clk),
      .rst       (rst),
      .a_valid   (a_default ? !transparent_reg : a_candidate[CANDIDATE_W-1]),
      .a_priority(a_default ? d0_priority_reg : a_candidate[96+:112]),
      .a_steps   (a_default ? 16'd0 : a_candidate[80+:16]),
      .a_sender  (a_default ? d0_port_identity : a_candidate[0+:`SQ_PORT_ID_W]),
      .a_receiver(a_default ? d0_port_identity : {d0_identity, a_port_number}),
      .b_valid   (b_candidate[CANDIDATE_W-1]),
      .b_priority(b_candidate[96+:112]),
      .b_steps   (b_candidate[80+:16]),
      .b_sender  (b_candidate[0+:`SQ_PORT_ID_W]),
      .b_receiver({d0_identity, b_port_number}),
      .result    (result)
  );

  // Every result is taken LATENCY steps after its issue. Ebest against the
  // Erbest of the other port is the port comparison read from the loser's
  // side, so a topology result there makes the losing port P2.
  always @(posedge clk) begin
    if (rst) begin
      low_reg            <= 2'd0;
      high_reg           <= 2'd0;
      erbest_0_reg       <= 2'd0;
      erbest_1_reg       <= 2'd0;
      d0_wins_reg        <= 2'd0;
      ebest_port_reg     <= 1'b0;
      ebest_topology_reg <= 1'b0;
    end else begin
      case (run_step_reg)
        STEP_LOW_0 + LATENCY:  low_reg[0] <= !a_won;
        STEP_HIGH_0 + LATENCY: high_reg[0] <= !a_won;
        STEP_LOW_1 + LATENCY:  low_reg[1] <= !a_won;
        STEP_HIGH_1 + LATENCY: high_reg[1] <= !a_won;
        STEP_BEST_0 + LATENCY: erbest_0_reg <= a_won ? {1'b0, low_reg[0]} : {1'b1, high_reg[0]};
        STEP_BEST_1 + LATENCY: erbest_1_reg <= a_won ? {1'b0, low_reg[1]} : {1'b1, high_reg[1]};
        STEP_D0_0 + LATENCY:   d0_wins_reg[0] <= a_won;
        STEP_PORTS + LATENCY: begin
          ebest_port_reg     <= !a_won;
          ebest_topology_reg <= (result == RESULT_A_TOPOLOGY) || (result == RESULT_B_TOPOLOGY);
        end
        STEP_D0_1 + LATENCY:   d0_wins_reg[1] <= a_won;
        default:               ;
      endcase
    end
  end

  assign d0_clock_class  = d0_priority_reg[103:96];
  assign transparent_run = transparent_reg;

  generate
    if (NUM_PORTS > 1) begin : g_results_two
      assign erbest_index   = {erbest_1_reg, erbest_0_reg};
      assign d0_wins_erbest = d0_wins_reg;
      assign ebest_port     = ebest_port_reg;
      assign ebest_topology = ebest_topology_reg;
    end else begin : g_results_one
      assign erbest_index   = erbest_0_reg;
      assign d0_wins_erbest = d0_wins_reg[0];
      assign ebest_port     = 1'b0;
      assign ebest_topology = 1'b0;
    end
  endgenerate

endmodule
