// Received QL state of one port. An accepted PDU makes the QL valid and
// restarts the receive timer, which fails it after the timeout in PPS ticks;
// a disabled receiver, a link down or a loss of sync fails it at once. One
// cycle after the state, we judge eligibility against the minimum QL and the
// wait-to-restore time, and raise the change pulse and the fault events with
// the old and the new state in their data word.

`include "sq_widths.vh"

module sq_esmc_state (
    input wire clk,
    input wire rst,

    input wire                cfg_rx_enable,
    input wire                cfg_qualify,
    input wire [         7:0] cfg_timeout,
    input wire [        15:0] cfg_wait_to_restore,
    input wire [`SQ_QL_W-1:0] cfg_min_ql,

    input wire pps_tick,
    input wire link_up,
    input wire rx_sync,
    input wire is_recovery,

    input wire                      pdu_valid,
    input wire [      `SQ_QL_W-1:0] pdu_ql,
    input wire                      pdu_ext_valid,
    input wire [    `SQ_ESSM_W-1:0] pdu_essm,
    input wire [`SQ_CLOCK_ID_W-1:0] pdu_identity,
    input wire [               7:0] pdu_flags,
    input wire [               7:0] pdu_eeec,
    input wire [               7:0] pdu_eec,

    output wire [      `SQ_QL_W-1:0] sts_rx_ql,
    output wire                      sts_rx_valid,
    output wire                      sts_eligible,
    output wire                      sts_rx_ext_valid,
    output wire [    `SQ_ESSM_W-1:0] sts_rx_essm,
    output wire [`SQ_CLOCK_ID_W-1:0] sts_rx_identity,
    output wire [               7:0] sts_rx_flags,
    output wire [               7:0] sts_rx_eeec,
    output wire [               7:0] sts_rx_eec,

    output wire        ql_change,
    output wire        evt_timeout,
    output wire        evt_ql_fall,
    output wire        evt_ineligible,
    output wire [31:0] evt_data
);

  `include "sq_defs.vh"

  // rank of a code, lower is better, QL-DNU and unlisted codes share the last
  localparam integer RANK_W = 3;
  localparam [RANK_W-1:0] RANK_PRC = 3'd0;
  localparam [RANK_W-1:0] RANK_SSU_A = 3'd1;
  localparam [RANK_W-1:0] RANK_SSU_B = 3'd2;
  localparam [RANK_W-1:0] RANK_SEC = 3'd3;
  localparam [RANK_W-1:0] RANK_DNU = 3'd4;

  localparam [7:0] TIMER_MAX = 8'hFF;
  localparam [15:0] WAIT_MAX = 16'hFFFF;

  function [RANK_W-1:0] rank;
    input [SQ_QL_W-1:0] ql;
    begin
      case (ql)
        SQ_QL_PRC: rank = RANK_PRC;
        SQ_QL_SSU_A: rank = RANK_SSU_A;
        SQ_QL_SSU_B: rank = RANK_SSU_B;
        SQ_QL_SEC: rank = RANK_SEC;
        default: rank = RANK_DNU;
      endcase
    end
  endfunction

  // received QL and extended TLV
  reg  [      SQ_QL_W-1:0] rx_ql_reg;
  reg                      rx_valid_reg;
  reg                      rx_ext_reg;
  reg  [    SQ_ESSM_W-1:0] essm_reg;
  reg  [SQ_CLOCK_ID_W-1:0] identity_reg;
  reg  [              7:0] flags_reg;
  reg  [              7:0] eeec_reg;
  reg  [              7:0] eec_reg;
  reg  [              7:0] timer_reg;
  reg                      timeout_cause_reg;
  reg                      fall_cause_reg;

  // state of the cycle before, for the change and the data word
  reg  [      SQ_QL_W-1:0] last_ql_reg;
  reg                      last_valid_reg;

  // eligibility and events
  reg  [             15:0] wait_reg;
  reg                      eligible_reg;
  reg                      ql_change_reg;
  reg                      evt_timeout_reg;
  reg                      evt_ql_fall_reg;
  reg                      evt_ineligible_reg;
  reg  [             31:0] evt_data_reg;

  wire [       RANK_W-1:0] min_rank = rank(cfg_min_ql);
  wire [       RANK_W-1:0] rx_rank = rank(rx_ql_reg);
  wire [       RANK_W-1:0] pdu_rank = rank(pdu_ql);
  wire                     acceptable = rx_valid_reg && rx_rank != RANK_DNU && rx_rank <= min_rank;
  wire                     pdu_acceptable = pdu_rank != RANK_DNU && pdu_rank <= min_rank;

  // receive state
  wire                     fail_now = !cfg_rx_enable || !link_up || !rx_sync;
  wire                     take = pdu_valid && !fail_now;
  wire [              7:0] timeout = cfg_timeout == 8'd0 ? 8'd1 : cfg_timeout;
  wire [              7:0] timer_next = timer_reg == TIMER_MAX ? TIMER_MAX : timer_reg + 8'd1;
  wire                     timer_expired = rx_valid_reg && pps_tick && timer_next >= timeout;

  always @(posedge clk) begin
    if (rst) begin
      rx_ql_reg         <= {SQ_QL_W{1'b0}};
      rx_valid_reg      <= 1'b0;
      rx_ext_reg        <= 1'b0;
      timer_reg         <= 8'd0;
      timeout_cause_reg <= 1'b0;
      fall_cause_reg    <= 1'b0;
    end else begin
      timeout_cause_reg <= 1'b0;
      fall_cause_reg    <= 1'b0;
      if (fail_now) begin
        rx_valid_reg <= 1'b0;
        timer_reg    <= 8'd0;
      end else if (take) begin
        rx_ql_reg      <= pdu_ql;
        rx_valid_reg   <= 1'b1;
        rx_ext_reg     <= pdu_ext_valid;
        timer_reg      <= 8'd0;
        fall_cause_reg <= cfg_qualify && acceptable && !pdu_acceptable;
      end else if (timer_expired) begin
        rx_valid_reg      <= 1'b0;
        timer_reg         <= 8'd0;
        timeout_cause_reg <= 1'b1;
      end else if (rx_valid_reg && pps_tick) begin
        timer_reg <= timer_next;
      end
    end
  end

  // fields of the last extended TLV, kept until the next one
  always @(posedge clk) begin
    if (rst) begin
      essm_reg     <= {SQ_ESSM_W{1'b0}};
      identity_reg <= {SQ_CLOCK_ID_W{1'b0}};
      flags_reg    <= 8'd0;
      eeec_reg     <= 8'd0;
      eec_reg      <= 8'd0;
    end else if (take && pdu_ext_valid) begin
      essm_reg     <= pdu_essm;
      identity_reg <= pdu_identity;
      flags_reg    <= pdu_flags;
      eeec_reg     <= pdu_eeec;
      eec_reg      <= pdu_eec;
    end
  end

  // Wait-to-restore, counted whether or not qualification is on. A tick at
  // which the QL stops being acceptable is not counted, so the wait cannot
  // end in the cycle the QL fails.
  wire stays_acceptable = acceptable && !fail_now && (take ? pdu_acceptable : !timer_expired);
  wire [15:0] wait_next = !acceptable ? 16'd0 :
      (pps_tick && stays_acceptable && wait_reg != WAIT_MAX) ? wait_reg + 16'd1 : wait_reg;
  wire eligible_next = !cfg_qualify || (acceptable && wait_next >= cfg_wait_to_restore);
  wire state_changed = rx_ql_reg != last_ql_reg || rx_valid_reg != last_valid_reg;
  wire change_next = state_changed || eligible_next != eligible_reg;

  always @(posedge clk) begin
    if (rst) begin
      wait_reg           <= 16'd0;
      eligible_reg       <= 1'b1;
      last_ql_reg        <= {SQ_QL_W{1'b0}};
      last_valid_reg     <= 1'b0;
      ql_change_reg      <= 1'b0;
      evt_timeout_reg    <= 1'b0;
      evt_ql_fall_reg    <= 1'b0;
      evt_ineligible_reg <= 1'b0;
      evt_data_reg       <= 32'd0;
    end else begin
      wait_reg           <= wait_next;
      eligible_reg       <= eligible_next;
      last_ql_reg        <= rx_ql_reg;
      last_valid_reg     <= rx_valid_reg;
      ql_change_reg      <= change_next;
      evt_timeout_reg    <= timeout_cause_reg;
      evt_ql_fall_reg    <= fall_cause_reg;
      evt_ineligible_reg <= is_recovery && eligible_reg && !eligible_next;
      if (change_next) begin
        evt_data_reg <= {
          14'd0,
          eligible_reg,
          eligible_next,
          3'd0,
          last_valid_reg,
          last_ql_reg,
          3'd0,
          rx_valid_reg,
          rx_ql_reg
        };
      end
    end
  end

  assign sts_rx_ql = rx_ql_reg;
  assign sts_rx_valid = rx_valid_reg;
  assign sts_eligible = eligible_reg;
  assign sts_rx_ext_valid = rx_ext_reg && rx_valid_reg;
  assign sts_rx_essm = essm_reg;
  assign sts_rx_identity = identity_reg;
  assign sts_rx_flags = flags_reg;
  assign sts_rx_eeec = eeec_reg;
  assign sts_rx_eec = eec_reg;
  assign ql_change = ql_change_reg;
  assign evt_timeout = evt_timeout_reg;
  assign evt_ql_fall = evt_ql_fall_reg;
  assign evt_ineligible = evt_ineligible_reg;
  assign evt_data = evt_data_reg;

endmodule
