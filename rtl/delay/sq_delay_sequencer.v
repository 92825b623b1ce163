// Sequencer of the delay engine.
// It computes the asymmetry factor of every port after reset and each commit,
// then takes one record at a time from the queue and steps it through the
// arithmetic, the checks and the median window. The datapath modules decode
// the state themselves, and per-port results are written through strobes.
`include "sq_widths.vh"

module sq_delay_sequencer #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input wire [NUM_PORTS*32-1:0] cfg_asymmetry,
    input wire                    cfg_commit,
    input wire                    cnt_clear,
    input wire                    time_valid,

    // record in work and its port
    input  wire                   rec_waiting,
    output wire                   rec_ready,
    input  wire                   rec_kind,
    input  wire                   rec_current,
    input  wire [`SQ_EPOCH_W-1:0] rec_epoch,
    input  wire                   sync_valid,
    input  wire [`SQ_EPOCH_W-1:0] sync_epoch,
    input  wire                   sync_in_range,
    input  wire [            1:0] forward_count,
    input  wire                   port_delay_valid,

    // datapath status
    input wire        diff_negative,
    input wire        diff_in_range,
    input wire        master_ordered,
    input wire        slave_ordered,
    input wire        within_one_ms,
    input wire        rt_positive,
    input wire        rt_limit_ok,
    input wire        mul_done,
    input wire        div_done,
    input wire [31:0] div_quotient,
    input wire        window_ready,
    input wire        median_done,
    input wire        outlier,

    output wire [`SQ_DELAY_STATE_W-1:0] state,
    output wire                         busy,

    // asymmetry factor
    output wire        factor_port,
    output wire        factor_start,
    output wire [31:0] factor_numerator,
    output wire [31:0] factor_divisor,
    output reg         factor_write,
    output reg  [31:0] factor_next,

    // per-port writes
    output wire       sync_write,
    output wire       sync_in_range_next,
    output reg        forward_write,
    output reg  [1:0] forward_count_next,
    output wire       delay_write,
    output wire       round_trip_write,
    output wire       offset_write,

    output wire                      off_valid,
    output wire                      off_outlier,
    output wire                      evt_order_error,
    output wire                      evt_rt_outlier,
    output wire                      evt_off_outlier,
    output wire                      evt_range_fault,
    output wire                      evt_forward_set,
    output wire [`SQ_EVT_CODE_W-1:0] evt_code,
    output wire [              31:0] cnt_epoch_discard,
    output wire [              31:0] cnt_outlier,
    output wire [              31:0] cnt_order_error
);

  `include "sq_delay_states.vh"

  localparam [0:0] LAST_PORT = (NUM_PORTS > 1) ? 1'b1 : 1'b0;
  localparam signed [31:0] ASYM_FLOOR = -32'sd1073741824;

  // event codes in data[7:0], port in data[11:8]
  localparam [7:0] ORDER_MASTER = 8'd1;
  localparam [7:0] ORDER_SLAVE = 8'd2;
  localparam [7:0] ORDER_ROUND_TRIP = 8'd3;
  localparam [7:0] RANGE_SYNC_BACKWARD = 8'd1;
  localparam [7:0] RANGE_SYNC_FORWARD = 8'd2;
  localparam [7:0] RANGE_DELAY = 8'd3;
  localparam [7:0] RANGE_ROUND_TRIP = 8'd4;

  reg         [ST_W-1:0] state_reg;
  reg                    q_port_reg;
  reg                    q_pending_reg;
  reg                    disagree_reg;

  reg                    off_valid_reg;
  reg                    off_outlier_reg;
  reg                    evt_order_reg;
  reg                    evt_rt_outlier_reg;
  reg                    evt_off_outlier_reg;
  reg                    evt_range_reg;
  reg                    evt_forward_set_reg;
  reg         [     7:0] evt_code_reg;
  reg                    inc_epoch_discard_reg;
  reg                    inc_outlier_reg;
  reg                    inc_order_error_reg;

  wire signed [    31:0] asymmetry;
  wire                   asymmetry_above_floor;
  // the top bits are the sign, known to be clear whenever the division runs
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    32:0] numerator_ext;
  wire        [    32:0] divisor_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   agree;

  // q = floor((2^30 + a) * 2^32 / (2^31 + a)), zero for a at or below -2^30
  assign asymmetry = cfg_asymmetry[q_port_reg*32+:32];
  assign asymmetry_above_floor = (asymmetry > ASYM_FLOOR);
  assign numerator_ext = 33'h040000000 + {asymmetry[31], asymmetry};
  assign divisor_ext = 33'h080000000 + {asymmetry[31], asymmetry};
  assign factor_port = q_port_reg;
  assign factor_start = (state_reg == ST_Q_START) && asymmetry_above_floor;
  assign factor_numerator = numerator_ext[31:0];
  assign factor_divisor = divisor_ext[31:0];

  always @(*) begin
    factor_write = 1'b0;
    factor_next  = 32'd0;
    if ((state_reg == ST_Q_START) && !asymmetry_above_floor) begin
      factor_write = 1'b1;
    end else if ((state_reg == ST_Q_WAIT) && div_done) begin
      factor_write = 1'b1;
      factor_next  = div_quotient;
    end
  end

  // A forward Sync agrees with the previous one within 1 ms. We set
  // disagree_reg when the two jumps differ by more than the interval range.
  assign agree = !disagree_reg && within_one_ms;

  // per-port writes
  assign sync_write = rec_current && ((state_reg == ST_S_INTERVAL) || (state_reg == ST_S_STORE));
  assign sync_in_range_next = (state_reg == ST_S_INTERVAL);
  assign delay_write = rec_current && (state_reg == ST_D_DELAY_LOCAL);
  assign round_trip_write = rec_current && (state_reg == ST_COMMIT) && rec_kind && !outlier;
  assign offset_write = rec_current && (state_reg == ST_COMMIT) && !rec_kind && !outlier;

  // forward run
  always @(*) begin
    forward_write      = 1'b0;
    forward_count_next = 2'd0;
    case (state_reg)
      ST_S_INTERVAL: begin
        forward_write = rec_current;
      end
      ST_S_OOR: begin
        if (!time_valid) begin
          forward_write = rec_current;
        end else if (!(diff_negative && (forward_count != 2'd0))) begin
          forward_write      = rec_current;
          forward_count_next = diff_negative ? 2'd1 : 2'd0;
        end
      end
      ST_A_CHECK: begin
        forward_write = rec_current;
        if (!(agree && (forward_count == 2'd2))) begin
          forward_count_next = agree ? 2'd2 : 2'd1;
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg             <= ST_IDLE;
      q_port_reg            <= 1'b0;
      q_pending_reg         <= 1'b1;
      disagree_reg          <= 1'b0;
      off_valid_reg         <= 1'b0;
      off_outlier_reg       <= 1'b0;
      evt_order_reg         <= 1'b0;
      evt_rt_outlier_reg    <= 1'b0;
      evt_off_outlier_reg   <= 1'b0;
      evt_range_reg         <= 1'b0;
      evt_forward_set_reg   <= 1'b0;
      evt_code_reg          <= 8'd0;
      inc_epoch_discard_reg <= 1'b0;
      inc_outlier_reg       <= 1'b0;
      inc_order_error_reg   <= 1'b0;
    end else begin
      off_valid_reg         <= 1'b0;
      evt_order_reg         <= 1'b0;
      evt_rt_outlier_reg    <= 1'b0;
      evt_off_outlier_reg   <= 1'b0;
      evt_range_reg         <= 1'b0;
      evt_forward_set_reg   <= 1'b0;
      inc_epoch_discard_reg <= 1'b0;
      inc_outlier_reg       <= 1'b0;
      inc_order_error_reg   <= 1'b0;

      if (cfg_commit) begin
        q_pending_reg <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (q_pending_reg) begin
            q_pending_reg <= cfg_commit;
            q_port_reg    <= 1'b0;
            state_reg     <= ST_Q_START;
          end else if (rec_waiting) begin
            state_reg <= ST_LOAD;
          end
        end

        // asymmetry factor of each port
        ST_Q_START: begin
          if (asymmetry_above_floor) begin
            state_reg <= ST_Q_WAIT;
          end else if (q_port_reg == LAST_PORT) begin
            state_reg <= ST_IDLE;
          end else begin
            q_port_reg <= 1'b1;
          end
        end

        ST_Q_WAIT: begin
          if (div_done) begin
            if (q_port_reg == LAST_PORT) begin
              state_reg <= ST_IDLE;
            end else begin
              q_port_reg <= 1'b1;
              state_reg  <= ST_Q_START;
            end
          end
        end

        ST_LOAD: begin
          if (!rec_current) begin
            state_reg <= ST_IDLE;
          end else if (rec_kind) begin
            state_reg <= ST_D_CHECK;
          end else begin
            state_reg <= ST_S_DIFF;
          end
        end

        // Sync pair
        ST_S_DIFF: begin
          state_reg <= ST_S_RANGE;
        end

        ST_S_RANGE: begin
          state_reg <= diff_in_range ? ST_S_MUL : ST_S_OOR;
        end

        ST_S_MUL: begin
          if (mul_done) begin
            state_reg <= ST_S_INTERVAL;
          end
        end

        ST_S_INTERVAL: begin
          state_reg <= port_delay_valid ? ST_S_OFF_CORR : ST_IDLE;
        end

        ST_S_OFF_CORR: begin
          state_reg <= ST_S_OFF_DELAY;
        end

        ST_S_OFF_DELAY: begin
          state_reg <= ST_MED_START;
        end

        // Sync pair out of range
        ST_S_OOR: begin
          if (!time_valid) begin
            state_reg <= ST_SET_DIFF;
          end else if (diff_negative && (forward_count != 2'd0)) begin
            state_reg <= ST_A_PREV;
          end else begin
            evt_range_reg <= rec_current;
            evt_code_reg  <= diff_negative ? RANGE_SYNC_FORWARD : RANGE_SYNC_BACKWARD;
            state_reg     <= ST_S_STORE;
          end
        end

        ST_S_STORE: begin
          state_reg <= ST_IDLE;
        end

        // agreement with the previous forward Sync
        ST_A_PREV: begin
          state_reg <= ST_A_DIFF;
        end

        ST_A_DIFF: begin
          state_reg <= ST_A_RANGE;
        end

        ST_A_RANGE: begin
          if (diff_in_range) begin
            state_reg <= ST_A_MUL;
          end else begin
            disagree_reg <= 1'b1;
            state_reg    <= ST_A_CHECK;
          end
        end

        ST_A_MUL: begin
          if (mul_done) begin
            state_reg <= ST_A_INTERVAL;
          end
        end

        ST_A_INTERVAL: begin
          disagree_reg <= 1'b0;
          state_reg    <= ST_A_CHECK;
        end

        ST_A_CHECK: begin
          if (agree && (forward_count == 2'd2)) begin
            evt_forward_set_reg <= rec_current;
            state_reg           <= ST_SET_DIFF;
          end else begin
            evt_range_reg <= rec_current;
            evt_code_reg  <= RANGE_SYNC_FORWARD;
            state_reg     <= ST_S_STORE;
          end
        end

        // coarse set
        ST_SET_DIFF: begin
          state_reg <= ST_SET_SPLIT;
        end

        ST_SET_SPLIT: begin
          state_reg <= ST_SET_SUM;
        end

        ST_SET_SUM: begin
          state_reg <= ST_SET_ABS;
        end

        ST_SET_ABS: begin
          state_reg <= ST_SET_DIV;
        end

        ST_SET_DIV: begin
          state_reg <= ST_SET_FLOOR;
        end

        ST_SET_FLOOR: begin
          if (div_done) begin
            state_reg <= ST_SET_SEC;
          end
        end

        ST_SET_SEC: begin
          state_reg <= ST_SET_OUT;
        end

        ST_SET_OUT: begin
          state_reg <= ST_S_STORE;
        end

        // delay pair checks
        ST_D_CHECK: begin
          if (!sync_valid) begin
            state_reg <= ST_IDLE;
          end else if (rec_epoch != sync_epoch) begin
            inc_epoch_discard_reg <= rec_current;
            state_reg             <= ST_IDLE;
          end else if (!master_ordered || !slave_ordered) begin
            evt_order_reg       <= rec_current;
            inc_order_error_reg <= rec_current;
            evt_code_reg        <= !master_ordered ? ORDER_MASTER : ORDER_SLAVE;
            state_reg           <= ST_IDLE;
          end else begin
            state_reg <= ST_D_DIFF;
          end
        end

        ST_D_DIFF: begin
          state_reg <= ST_D_RANGE;
        end

        ST_D_RANGE: begin
          if (!sync_in_range) begin
            state_reg <= ST_IDLE;
          end else if (!diff_in_range) begin
            evt_range_reg <= rec_current && time_valid;
            evt_code_reg  <= RANGE_DELAY;
            state_reg     <= ST_IDLE;
          end else begin
            state_reg <= ST_D_MUL;
          end
        end

        ST_D_MUL: begin
          if (mul_done) begin
            state_reg <= ST_D_INTERVAL;
          end
        end

        // round trip
        ST_D_INTERVAL: begin
          state_reg <= ST_D_RT_SYNC;
        end

        ST_D_RT_SYNC: begin
          state_reg <= ST_D_RT_CSYNC;
        end

        ST_D_RT_CSYNC: begin
          state_reg <= ST_D_RT_CDRESP;
        end

        ST_D_RT_CDRESP: begin
          state_reg <= ST_D_RT_CHECK;
        end

        ST_D_RT_CHECK: begin
          if (!rt_positive) begin
            evt_order_reg       <= rec_current;
            inc_order_error_reg <= rec_current;
            evt_code_reg        <= ORDER_ROUND_TRIP;
            state_reg           <= ST_IDLE;
          end else if (!rt_limit_ok) begin
            evt_range_reg <= rec_current;
            evt_code_reg  <= RANGE_ROUND_TRIP;
            state_reg     <= ST_IDLE;
          end else begin
            state_reg <= ST_MED_START;
          end
        end

        // median window, either kind
        ST_MED_START: begin
          state_reg <= window_ready ? ST_MED_WAIT : ST_COMMIT;
        end

        ST_MED_WAIT: begin
          if (median_done) begin
            state_reg <= ST_DEVIATION;
          end
        end

        ST_DEVIATION: begin
          state_reg <= ST_OUTLIER;
        end

        ST_OUTLIER: begin
          state_reg <= ST_COMMIT;
        end

        ST_COMMIT: begin
          if (!rec_kind) begin
            off_valid_reg       <= rec_current;
            off_outlier_reg     <= outlier;
            evt_off_outlier_reg <= rec_current && outlier;
            inc_outlier_reg     <= rec_current && outlier;
            state_reg           <= ST_IDLE;
          end else begin
            evt_rt_outlier_reg <= rec_current && outlier;
            inc_outlier_reg    <= rec_current && outlier;
            state_reg          <= outlier ? ST_IDLE : ST_D_FIXED;
          end
        end

        // delay from a used round trip
        ST_D_FIXED: begin
          state_reg <= ST_D_FIBER;
        end

        ST_D_FIBER: begin
          state_reg <= ST_D_FMUL;
        end

        ST_D_FMUL: begin
          state_reg <= ST_D_FWAIT;
        end

        ST_D_FWAIT: begin
          if (mul_done) begin
            state_reg <= ST_D_DELAY_PEER;
          end
        end

        ST_D_DELAY_PEER: begin
          state_reg <= ST_D_DELAY_LOCAL;
        end

        ST_D_DELAY_LOCAL: begin
          state_reg <= ST_IDLE;
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // counters
  sq_counter epoch_discard_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(inc_epoch_discard_reg),
      .count    (cnt_epoch_discard)
  );

  sq_counter outlier_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(inc_outlier_reg),
      .count    (cnt_outlier)
  );

  sq_counter order_error_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(inc_order_error_reg),
      .count    (cnt_order_error)
  );

  assign rec_ready       = (state_reg == ST_IDLE) && !q_pending_reg;
  assign state           = state_reg;
  assign busy            = (state_reg != ST_IDLE) || rec_waiting || q_pending_reg;
  assign off_valid       = off_valid_reg;
  assign off_outlier     = off_outlier_reg;
  assign evt_order_error = evt_order_reg;
  assign evt_rt_outlier  = evt_rt_outlier_reg;
  assign evt_off_outlier = evt_off_outlier_reg;
  assign evt_range_fault = evt_range_reg;
  assign evt_forward_set = evt_forward_set_reg;
  assign evt_code        = evt_code_reg;

endmodule
