// ESMC transmit scheduler of one port. It registers the transmit QL (QL-DNU
// while the port is the recovery port, the block QL otherwise) and asks the
// builder for an information PDU at link up and every interval, and for an
// event PDU whenever the transmit QL differs from the QL of the last PDU.
// A PDU counts as sent when the MAC takes its first word: that restarts the
// information timer, records its QL and charges the rate limit, which holds
// a request back until the next PPS tick after nine PDUs, keeping the tenth
// slot of a period for an event PDU that carries QL-DNU.

`include "sq_widths.vh"

module sq_esmc_tx (
    input wire clk,
    input wire rst,

    input wire       cfg_tx_enable,
    input wire [7:0] cfg_interval,

    input wire                pps_tick,
    input wire                link_up,
    input wire                is_recovery,
    input wire [`SQ_QL_W-1:0] block_ql,

    // builder request, and the first word of each PDU at the MAC with the
    // QL of its snapshot
    output wire                req_valid,
    input  wire                req_ready,
    output wire                req_event,
    output wire [`SQ_QL_W-1:0] req_ql,
    input  wire                pdu_start,
    input  wire [`SQ_QL_W-1:0] pdu_ql,

    output wire [`SQ_QL_W-1:0] sts_tx_ql
);

  `include "sq_defs.vh"

  localparam integer RATE_W = 4;
  localparam [RATE_W-1:0] RATE_OPEN = 4'd9;
  localparam [RATE_W-1:0] RATE_MAX = 4'd15;
  localparam [7:0] INTERVAL_MAX = 8'hFF;

  reg [SQ_QL_W-1:0] tx_ql_reg;
  reg [SQ_QL_W-1:0] sent_ql_reg;
  reg               sent_known_reg;
  reg               flight_reg;
  reg               active_reg;
  reg               info_due_reg;
  reg [        7:0] info_count_reg;
  reg [ RATE_W-1:0] rate_count_reg;

  // The transmit QL follows its inputs during reset too, so a PDU requested
  // in the first cycle after reset already carries the block QL. Both inputs
  // come from registers of the same reset domain (QL-SEC, not recovery).
  always @(posedge clk) begin
    if (is_recovery) begin
      tx_ql_reg <= SQ_QL_DNU;
    end else begin
      tx_ql_reg <= block_ql;
    end
  end

  // what is due
  wire active = cfg_tx_enable && link_up;
  wire link_start = active && !active_reg;
  wire event_due = active && sent_known_reg && tx_ql_reg != sent_ql_reg;
  wire info_due = active && (info_due_reg || link_start);
  wire due = event_due || info_due;

  // The last slot of a period only takes an event PDU with QL-DNU, so a port
  // that becomes the recovery port announces it at once.
  wire       slot_open = rate_count_reg < RATE_OPEN ||
      (rate_count_reg == RATE_OPEN && event_due && tx_ql_reg == SQ_QL_DNU);
  wire request = due && slot_open;
  wire taken = request && req_ready;

  // A PDU accepted before a link drop may still start after it, and it
  // must not serve the requests of the next link up.
  wire served = pdu_start && flight_reg;

  always @(posedge clk) begin
    if (rst) begin
      flight_reg <= 1'b0;
    end else if (!active || pdu_start) begin
      flight_reg <= 1'b0;
    end else if (taken) begin
      flight_reg <= 1'b1;
    end
  end

  // information timer
  wire [7:0] interval = cfg_interval == 8'd0 ? 8'd1 : cfg_interval;
  wire [7:0] info_count_next = info_count_reg == INTERVAL_MAX ? INTERVAL_MAX : info_count_reg + 8'd1;

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      info_due_reg   <= 1'b0;
      info_count_reg <= 8'd0;
    end else begin
      active_reg <= active;
      if (!active || served) begin
        info_due_reg   <= 1'b0;
        info_count_reg <= 8'd0;
      end else if (link_start) begin
        info_due_reg <= 1'b1;
      end else if (pps_tick && !info_due_reg) begin
        info_count_reg <= info_count_next;
        if (info_count_next >= interval) begin
          info_due_reg <= 1'b1;
        end
      end
    end
  end

  // The first PDU after link up is an information PDU with the QL current
  // when it leaves, so no event is due before it.
  always @(posedge clk) begin
    if (rst) begin
      sent_known_reg <= 1'b0;
      sent_ql_reg    <= SQ_QL_SEC;
    end else if (!active) begin
      sent_known_reg <= 1'b0;
    end else if (served) begin
      sent_known_reg <= 1'b1;
      sent_ql_reg    <= pdu_ql;
    end
  end

  // rate limit, charged at the first word, the tick cycle opens a period
  always @(posedge clk) begin
    if (rst) begin
      rate_count_reg <= {RATE_W{1'b0}};
    end else if (pps_tick) begin
      rate_count_reg <= {{(RATE_W - 1) {1'b0}}, pdu_start};
    end else if (pdu_start && rate_count_reg != RATE_MAX) begin
      rate_count_reg <= rate_count_reg + 4'd1;
    end
  end

  assign req_valid = request;
  assign req_event = event_due;
  assign req_ql = tx_ql_reg;
  assign sts_tx_ql = tx_ql_reg;

endmodule
