// Step and set sequencer of the time of day. Every accepted step or set
// becomes an offset {adj_sec, adj_low}, with adj_low below one second, that
// the counter adds in the cycle jump_apply is high. A step is split into
// seconds and nanoseconds by a restoring division of its 16 ns units by
// 62,500,000, and a set becomes the requested time minus the time of the cycle
// after the request. The offset is then reduced modulo the PPS period so the
// PPS phase stays exact.
`include "sq_widths.vh"

module sq_tod_jump #(
    parameter integer PPS_PERIOD_NS = 1000000000
) (
    input wire clk,
    input wire rst,

    input wire                time_valid,
    input wire [`SQ_TS_W-1:0] tod,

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

    output wire                             busy,
    output wire                             jump_apply,
    output wire                             jump_set,
    output wire [            `SQ_SEC_W-1:0] adj_sec,
    output wire [`SQ_NS_W + `SQ_FRAC_W-1:0] adj_low,
    output wire [`SQ_NS_W + `SQ_FRAC_W-1:0] adj_res,

    output wire servo_step_refused,
    output wire servo_step_dropped,
    output wire host_refused
);

  `include "sq_defs.vh"

  localparam integer LOW_W = SQ_NS_W + SQ_FRAC_W;
  localparam [LOW_W-1:0] ONE_SEC_LOW = 46'd65536000000000;
  localparam [LOW_W-1:0] PPS_LOW = PPS_PERIOD_NS * 46'd65536;
  localparam [25:0] STEP_DIVISOR = 26'd62500000;
  localparam [4:0] DIVIDE_COUNT = 5'd29;

  // reduction steps: one per power of two with PPS_PERIOD_NS * 2^j below 1 s
  function integer reduce_steps;
    input integer period;
    integer steps;
    begin
      steps = 0;
      while ((64'd1 * period << steps) < {34'd0, SQ_NS_PER_SEC}) steps = steps + 1;
      reduce_steps = steps;
    end
  endfunction

  localparam integer REDUCE_STEPS = reduce_steps(PPS_PERIOD_NS);
  localparam [LOW_W-1:0] REDUCE_TOP =
      (REDUCE_STEPS > 0) ? (PPS_LOW << (REDUCE_STEPS - 1)) : PPS_LOW;
  localparam [4:0] REDUCE_COUNT = (REDUCE_STEPS > 0) ? REDUCE_STEPS[4:0] - 5'd1 : 5'd0;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_DIVIDE = 3'd1;
  localparam [2:0] STATE_NORMALIZE = 3'd2;
  localparam [2:0] STATE_DIFF = 3'd3;
  localparam [2:0] STATE_REDUCE = 3'd4;
  localparam [2:0] STATE_APPLY = 3'd5;

  reg  [         2:0] state_reg;
  reg  [         4:0] count_reg;
  reg                 from_host_reg;
  reg                 is_set_reg;
  reg                 negative_reg;
  reg  [        59:0] div_bits_reg;
  reg  [        25:0] div_rem_reg;
  reg  [SQ_SEC_W-1:0] set_sec_reg;
  reg  [ SQ_NS_W-1:0] set_ns_reg;
  reg  [SQ_SEC_W-1:0] adj_sec_reg;
  reg  [   LOW_W-1:0] adj_low_reg;
  reg  [   LOW_W-1:0] adj_res_reg;
  reg  [   LOW_W-1:0] reduce_div_reg;
  reg                 servo_refused_reg;
  reg                 servo_dropped_reg;
  reg                 host_refused_reg;

  wire                idle;
  wire                host_any;
  wire                take_host_set;
  wire                take_host_step;
  wire                take_coarse_set;
  wire                take_servo_step;
  wire                take_step;
  wire                take_set;
  wire                take_host;
  // steps are whole cycles, so the low four bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        63:0] step_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        59:0] step_units;
  wire [        59:0] step_magnitude;
  wire                step_backward;
  wire [SQ_SEC_W-1:0] set_sec_value;
  wire [ SQ_NS_W-1:0] set_ns_value;
  wire                set_ns_bad;
  wire                reject_step;
  wire                reject_set;

  wire [        26:0] div_trial_1;
  wire                div_ge_1;
  wire [        25:0] div_rem_1;
  wire [        26:0] div_trial_2;
  wire                div_ge_2;
  wire [        25:0] div_rem_2;

  wire [ SQ_NS_W-1:0] step_ns_part;
  wire [SQ_SEC_W-1:0] quotient;

  wire [   LOW_W-1:0] set_low;
  wire [     LOW_W:0] diff_low_direct;
  // never carries out, because it is only used after a borrow
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     LOW_W:0] diff_low_wrapped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                diff_borrow;
  wire [SQ_SEC_W-1:0] diff_sec_direct;
  wire [SQ_SEC_W-1:0] diff_sec_borrow;
  wire [SQ_SEC_W-1:0] diff_sec;
  wire                diff_backward;

  assign idle = (state_reg == STATE_IDLE);

  // request choice, host first, set before step
  assign host_any = host_set_valid || host_step_valid;
  assign take_host_set = idle && host_set_valid;
  assign take_host_step = idle && host_step_valid && !host_set_valid;
  assign take_coarse_set = idle && !host_any && coarse_set_valid;
  assign take_servo_step = idle && !host_any && !coarse_set_valid && servo_step_valid;
  assign take_step = take_host_step || take_servo_step;
  assign take_set = take_host_set || take_coarse_set;
  assign take_host = take_host_set || take_host_step;

  assign step_value = take_host_step ? host_step_ns : servo_step_ns;
  assign step_units = step_value[63:4];
  assign step_backward = step_value[63];
  assign step_magnitude = step_backward ? (~step_units + 60'd1) : step_units;

  assign set_sec_value = take_host_set ? host_set_sec : coarse_set_sec;
  assign set_ns_value = take_host_set ? host_set_ns : coarse_set_ns;
  assign set_ns_bad = (set_ns_value >= SQ_NS_PER_SEC);

  assign reject_step = take_step && step_backward && time_valid;
  assign reject_set = take_set && set_ns_bad;

  // two restoring division steps per cycle
  assign div_trial_1 = {div_rem_reg, div_bits_reg[59]};
  assign div_ge_1 = (div_trial_1 >= {1'b0, STEP_DIVISOR});
  assign div_rem_1 = div_ge_1 ? (div_trial_1[25:0] - STEP_DIVISOR) : div_trial_1[25:0];
  assign div_trial_2 = {div_rem_1, div_bits_reg[58]};
  assign div_ge_2 = (div_trial_2 >= {1'b0, STEP_DIVISOR});
  assign div_rem_2 = div_ge_2 ? (div_trial_2[25:0] - STEP_DIVISOR) : div_trial_2[25:0];

  assign step_ns_part = {div_rem_reg, 4'd0};
  assign quotient = div_bits_reg[47:0];

  // set minus the time of this cycle, borrowing a second when negative
  assign set_low = {set_ns_reg, {SQ_FRAC_W{1'b0}}};
  assign diff_low_direct = {1'b0, set_low} - {1'b0, tod[LOW_W-1:0]};
  assign diff_low_wrapped = diff_low_direct + {1'b0, ONE_SEC_LOW};
  assign diff_borrow = diff_low_direct[LOW_W];
  assign diff_sec_direct = set_sec_reg - tod[93:LOW_W];
  assign diff_sec_borrow = set_sec_reg + ~tod[93:LOW_W];
  assign diff_sec = diff_borrow ? diff_sec_borrow : diff_sec_direct;
  assign diff_backward = diff_sec[47];

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= STATE_IDLE;
      count_reg         <= 5'd0;
      from_host_reg     <= 1'b0;
      is_set_reg        <= 1'b0;
      negative_reg      <= 1'b0;
      div_bits_reg      <= 60'd0;
      div_rem_reg       <= 26'd0;
      set_sec_reg       <= 48'd0;
      set_ns_reg        <= 30'd0;
      adj_sec_reg       <= 48'd0;
      adj_low_reg       <= {LOW_W{1'b0}};
      adj_res_reg       <= {LOW_W{1'b0}};
      reduce_div_reg    <= {LOW_W{1'b0}};
      servo_refused_reg <= 1'b0;
      servo_dropped_reg <= 1'b0;
      host_refused_reg  <= 1'b0;
    end else begin
      servo_refused_reg <= 1'b0;
      servo_dropped_reg <= 1'b0;
      host_refused_reg  <= 1'b0;

      // requests that lose arbitration or arrive while busy
      if (!idle) begin
        servo_dropped_reg <= servo_step_valid || coarse_set_valid;
        host_refused_reg  <= host_any;
      end else begin
        servo_dropped_reg <= (host_any && (servo_step_valid || coarse_set_valid)) ||
            (coarse_set_valid && servo_step_valid);
        if (host_set_valid && host_step_valid) begin
          host_refused_reg <= 1'b1;
        end
      end

      if (reject_step || reject_set) begin
        if (take_host) begin
          host_refused_reg <= 1'b1;
        end else begin
          servo_refused_reg <= 1'b1;
        end
      end

      case (state_reg)
        STATE_IDLE: begin
          from_host_reg <= take_host;
          if (take_step && !reject_step) begin
            state_reg    <= STATE_DIVIDE;
            count_reg    <= DIVIDE_COUNT;
            is_set_reg   <= 1'b0;
            negative_reg <= step_backward;
            div_bits_reg <= step_magnitude;
            div_rem_reg  <= 26'd0;
          end else if (take_set && !reject_set) begin
            state_reg   <= STATE_DIFF;
            is_set_reg  <= 1'b1;
            set_sec_reg <= set_sec_value;
            set_ns_reg  <= {set_ns_value[29:4], 4'd0};
          end
        end

        STATE_DIVIDE: begin
          div_bits_reg <= {div_bits_reg[57:0], div_ge_1, div_ge_2};
          div_rem_reg  <= div_rem_2;
          count_reg    <= count_reg - 5'd1;
          if (count_reg == 5'd0) begin
            state_reg <= STATE_NORMALIZE;
          end
        end

        STATE_NORMALIZE: begin
          if (!negative_reg) begin
            adj_sec_reg <= quotient;
            adj_low_reg <= {step_ns_part, {SQ_FRAC_W{1'b0}}};
            adj_res_reg <= {step_ns_part, {SQ_FRAC_W{1'b0}}};
          end else if (div_rem_reg == 26'd0) begin
            adj_sec_reg <= ~quotient + 48'd1;
            adj_low_reg <= {LOW_W{1'b0}};
            adj_res_reg <= {LOW_W{1'b0}};
          end else begin
            adj_sec_reg <= ~quotient;
            adj_low_reg <= {SQ_NS_PER_SEC - step_ns_part, {SQ_FRAC_W{1'b0}}};
            adj_res_reg <= {SQ_NS_PER_SEC - step_ns_part, {SQ_FRAC_W{1'b0}}};
          end
          reduce_div_reg <= REDUCE_TOP;
          count_reg <= REDUCE_COUNT;
          state_reg <= (REDUCE_STEPS > 0) ? STATE_REDUCE : STATE_APPLY;
        end

        STATE_DIFF: begin
          adj_sec_reg    <= diff_sec;
          adj_low_reg    <= diff_borrow ? diff_low_wrapped[LOW_W-1:0] : diff_low_direct[LOW_W-1:0];
          adj_res_reg    <= diff_borrow ? diff_low_wrapped[LOW_W-1:0] : diff_low_direct[LOW_W-1:0];
          reduce_div_reg <= REDUCE_TOP;
          count_reg      <= REDUCE_COUNT;
          if (time_valid && diff_backward) begin
            state_reg <= STATE_IDLE;
            if (from_host_reg) begin
              host_refused_reg <= 1'b1;
            end else begin
              servo_refused_reg <= 1'b1;
            end
          end else begin
            state_reg <= (REDUCE_STEPS > 0) ? STATE_REDUCE : STATE_APPLY;
          end
        end

        STATE_REDUCE: begin
          if (adj_res_reg >= reduce_div_reg) begin
            adj_res_reg <= adj_res_reg - reduce_div_reg;
          end
          reduce_div_reg <= reduce_div_reg >> 1;
          count_reg <= count_reg - 5'd1;
          if (count_reg == 5'd0) begin
            state_reg <= STATE_APPLY;
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  assign busy               = !idle;
  assign jump_apply         = (state_reg == STATE_APPLY);
  assign jump_set           = is_set_reg;
  assign adj_sec            = adj_sec_reg;
  assign adj_low            = adj_low_reg;
  assign adj_res            = adj_res_reg;
  assign servo_step_refused = servo_refused_reg;
  assign servo_step_dropped = servo_dropped_reg;
  assign host_refused       = host_refused_reg;

endmodule
