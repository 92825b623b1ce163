// Clocks and resets of two free-running domains for the crossing proofs
module sq_formal_domains (
    input  wire       a_clk,
    input  wire       a_rst_in,
    output wire       a_rst,
    input  wire       b_clk,
    input  wire       b_rst_in,
    output wire       b_rst,
    output wire       a_por,
    output wire       b_por,
    output wire       settled,
    output wire [4:0] quiet_rounds,
    input  wire       a_stall,
    output wire [3:0] a_stall_rounds,
    output wire       a_rise,
    output wire       b_rise,
    input  wire       a_mark,
    output wire [1:0] b_edges_since_mark,
    output wire [1:0] b_edges_since_mark_now,
    output wire [2:0] por_round_count,
    output wire       a_in_round,
    output wire       b_in_round
);

  // This file is read with read_verilog -formal, which knows $global_clock.
  // It is set up by defines because read_slang imports it without parameters.
`ifndef SQ_FORMAL_STARTUP_EDGES
  `define SQ_FORMAL_STARTUP_EDGES 1
`endif
`ifndef SQ_FORMAL_CLOCK_RATIO
  `define SQ_FORMAL_CLOCK_RATIO 0
`endif
`ifndef SQ_FORMAL_RESET_EDGES
  `define SQ_FORMAL_RESET_EDGES 1
`endif
`ifndef SQ_FORMAL_RESETS
  `define SQ_FORMAL_RESETS 1
`endif
`ifndef SQ_FORMAL_POR_ROUNDS
  `define SQ_FORMAL_POR_ROUNDS 3
`endif

  localparam integer STARTUP_EDGES = `SQ_FORMAL_STARTUP_EDGES;
  localparam integer RESET_EDGES = `SQ_FORMAL_RESET_EDGES;
  localparam integer RESETS = `SQ_FORMAL_RESETS;
  localparam integer CLOCK_RATIO = `SQ_FORMAL_CLOCK_RATIO;
  localparam integer POR_ROUNDS = `SQ_FORMAL_POR_ROUNDS;

  // clock edges
  reg a_clk_last = 1'b0;
  reg b_clk_last = 1'b0;

  // Rising edges, for properties checked in every step. A clock that is
  // high in the first step is not counted as rising there, because the
  // design's flops may not see that edge.
  reg first_step = 1'b1;

  assign a_rise = a_clk && !a_clk_last && !first_step;
  assign b_rise = b_clk && !b_clk_last && !first_step;

  always @($global_clock) begin
    first_step <= 1'b0;
    a_clk_last <= a_clk;
    b_clk_last <= b_clk;
  end

  // Every step moves at least one clock, so a trace has no idle steps.
  always @(*) begin
    assume (a_clk != a_clk_last || b_clk != b_clk_last);
  end

  // Neither clock rises more than CLOCK_RATIO times between two rising edges
  // of the other. Zero leaves the clocks unconstrained, which every task but
  // the power-up one uses.
  generate
    if (CLOCK_RATIO != 0) begin : g_ratio
      reg [1:0] a_run = 2'd0;
      reg [1:0] b_run = 2'd0;

      always @($global_clock) begin
        if (b_rise) a_run <= {1'b0, a_rise};
        else if (a_rise) a_run <= a_run + 2'd1;
        if (a_rise) b_run <= {1'b0, b_rise};
        else if (b_rise) b_run <= b_run + 2'd1;
      end

      always @(*) begin
        assume (a_run <= CLOCK_RATIO);
        assume (b_run <= CLOCK_RATIO);
      end
    end
  endgenerate

  // Each reset is a register of its own domain, as a reset synchronizer
  // gives it, and so is each copy of the power-on reset. All four start
  // asserted. The power-on copies stay high for POR_ROUNDS rounds (see below)
  // and STARTUP_EDGES edges of each clock, then each falls at an edge of its
  // own clock chosen freely (the input a_rst_in or b_rst_in low). The domain
  // resets stay high until both copies are low. After that each rises and
  // falls freely at edges of its own clock: either side alone, both
  // overlapping in either order, or both together. A reset lasts at least
  // RESET_EDGES edges of its own clock (one edge is no rule at all, because a
  // register is always seen for one edge).
  reg       a_rst_reg = 1'b1;
  reg       b_rst_reg = 1'b1;
  reg       a_por_reg = 1'b1;
  reg       b_por_reg = 1'b1;
  reg [2:0] a_startup = 3'd0;
  reg [2:0] b_startup = 3'd0;
  reg [2:0] a_hold = 3'd0;
  reg [2:0] b_hold = 3'd0;
  reg [2:0] por_rounds = 3'd0;
  reg       settled_reg = 1'b0;
  wire      por_done = por_rounds >= POR_ROUNDS;
  wire      started = (a_startup == STARTUP_EDGES) && (b_startup == STARTUP_EDGES) && por_done
      && !a_por_reg && !b_por_reg;
  wire      a_held = a_hold >= RESET_EDGES - 1;
  wire      b_held = b_hold >= RESET_EDGES - 1;

  always @(posedge a_clk) begin
    if (a_startup != STARTUP_EDGES) a_startup <= a_startup + 3'd1;
    if (a_por_reg && por_done && a_startup == STARTUP_EDGES && !a_rst_in) a_por_reg <= 1'b0;
    if (!a_rst_reg) a_hold <= 3'd0;
    else if (!a_held) a_hold <= a_hold + 3'd1;
    if (!started) a_rst_reg <= 1'b1;
    else if (!a_rst_reg) a_rst_reg <= RESETS != 0 && a_rst_in;
    else if (a_held) a_rst_reg <= a_rst_in;
  end

  always @(posedge b_clk) begin
    if (b_startup != STARTUP_EDGES) b_startup <= b_startup + 3'd1;
    if (b_por_reg && por_done && b_startup == STARTUP_EDGES && !b_rst_in) b_por_reg <= 1'b0;
    if (!b_rst_reg) b_hold <= 3'd0;
    else if (!b_held) b_hold <= b_hold + 3'd1;
    if (!started) b_rst_reg <= 1'b1;
    else if (!b_rst_reg) b_rst_reg <= RESETS != 0 && b_rst_in;
    else if (b_held) b_rst_reg <= b_rst_in;
  end

  // Checking starts once both sides have left the start-up reset.
  always @($global_clock) begin
    if (started && !a_rst_reg && !b_rst_reg) settled_reg <= 1'b1;
  end

  // Rounds in which both clocks have risen. Progress of the crossings is
  // bounded in rounds, so it does not depend on the clock ratio. quiet_rounds
  // counts them while neither side is in reset, a_stall_rounds while a_stall
  // is high.
  reg       a_seen = 1'b0;
  reg       b_seen = 1'b0;
  wire      round = (a_seen || a_rise) && (b_seen || b_rise);
  reg [4:0] rounds = 5'd0;
  reg [3:0] stall_rounds = 4'd0;

  always @($global_clock) begin
    if (round) begin
      a_seen <= 1'b0;
      b_seen <= 1'b0;
    end else begin
      a_seen <= a_seen || a_rise;
      b_seen <= b_seen || b_rise;
    end
    if (round && !por_done) por_rounds <= por_rounds + 3'd1;
    if (a_rst_reg || b_rst_reg) rounds <= 5'd0;
    else if (round && rounds != 5'd31) rounds <= rounds + 5'd1;
    if (!a_stall) stall_rounds <= 4'd0;
    else if (round && stall_rounds != 4'd15) stall_rounds <= stall_rounds + 4'd1;
  end

  // Rising edges of the b clock that sampled a_mark low since it was last
  // high, up to three. This sees a mark that lasts less than a b cycle. A
  // register clocked at a rising edge takes the value its input had in the
  // step before, so an edge samples a_mark as it was in the previous step.
  reg [1:0] since_mark = 2'd0;
  reg       a_mark_last = 1'b0;

  always @($global_clock) begin
    a_mark_last <= a_mark;
    if (a_mark) since_mark <= 2'd0;
    else if (b_rise && !a_mark_last && since_mark != 2'd3) since_mark <= since_mark + 2'd1;
  end

  assign b_edges_since_mark = since_mark;
  // the same, counting a b edge in this very step, as the b registers do
  assign b_edges_since_mark_now = (b_rise && !a_mark_last && since_mark != 2'd3) ?
      since_mark + 2'd1 : since_mark;

  // Invariants of this model. They hold by construction and help the
  // k-induction proofs, which start from arbitrary states.
  always @(*) begin
    assert (a_startup <= STARTUP_EDGES && b_startup <= STARTUP_EDGES);
    assert (started || (a_rst_reg && b_rst_reg));
    assert (por_rounds <= POR_ROUNDS || POR_ROUNDS == 0);
    assert (por_done || (a_por_reg && b_por_reg));
    assert (!started || (!a_por_reg && !b_por_reg));
    assert (!settled_reg || started);
    assert (a_hold <= RESET_EDGES && b_hold <= RESET_EDGES);
  end
  assign quiet_rounds   = rounds;
  assign por_round_count = por_rounds;
  assign a_in_round     = a_seen;
  assign b_in_round     = b_seen;
  assign a_stall_rounds = stall_rounds;
  assign a_rst          = a_rst_reg;
  assign b_rst          = b_rst_reg;
  assign a_por          = a_por_reg;
  assign b_por          = b_por_reg;
  assign settled        = settled_reg;

endmodule
