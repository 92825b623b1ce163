// ESMC PDU builder. In the cycle it accepts a request it takes a snapshot of
// the QL, the event flag, the source address and the extended QL TLV, which
// it forwards from the recovery port or originates itself, and then reads
// the 60-byte PDU out of a 30-word table over that snapshot, one word per
// cycle, into an output register that advances whenever the MAC is ready.

`include "sq_widths.vh"

module sq_esmc_build (
    input wire clk,
    input wire rst,

    input wire pps_tick,

    input wire                      cfg_ext_enable,
    input wire [              47:0] cfg_mac_addr,
    input wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,

    input wire                      fwd_valid,
    input wire [    `SQ_ESSM_W-1:0] fwd_essm,
    input wire [`SQ_CLOCK_ID_W-1:0] fwd_identity,
    input wire [               7:0] fwd_flags,
    input wire [               7:0] fwd_eeec,
    input wire [               7:0] fwd_eec,

    input  wire                req_valid,
    output wire                req_ready,
    input  wire                req_event,
    input  wire [`SQ_QL_W-1:0] req_ql,

    output wire        m_tx_valid,
    input  wire        m_tx_ready,
    output wire [15:0] m_tx_data,
    output wire        m_tx_first,
    output wire        m_tx_last,
    output wire [ 1:0] m_tx_keep,

    // snapshot of the PDU on the bus
    output wire                pdu_event,
    output wire [`SQ_QL_W-1:0] pdu_ql
);

  `include "sq_defs.vh"

  localparam integer WORD_W = 5;
  localparam [WORD_W-1:0] LAST_WORD = 5'd29;

  // fixed words, big-endian
  localparam [47:0] MAC_SLOW_PROTOCOLS = 48'h0180C2000002;
  localparam [15:0] ETHERTYPE_SLOW = 16'h8809;
  localparam [7:0] SLOW_SUBTYPE_ESMC = 8'h0A;
  localparam [23:0] ITU_OUI = 24'h0019A7;
  localparam [15:0] ITU_SUBTYPE_ESMC = 16'h0001;
  localparam [3:0] VERSION = 4'd1;
  localparam [7:0] QL_TLV_TYPE = 8'h01;
  localparam [15:0] QL_TLV_LENGTH = 16'h0004;
  localparam [7:0] EXT_TLV_TYPE = 8'h02;
  localparam [15:0] EXT_TLV_LENGTH = 16'h0014;

  // extended TLV of an originating eEEC
  localparam [7:0] ORIGIN_FLAGS = 8'h00;
  localparam [7:0] ORIGIN_EEEC = 8'd1;
  localparam [7:0] ORIGIN_EEC = 8'd0;
  localparam [7:0] COUNT_MAX = 8'hFF;

  reg [             15:0] m_tx_data_reg;
  reg                     m_tx_first_reg;
  reg                     m_tx_last_reg;
  reg                     m_tx_valid_reg;
  reg                     busy_reg;
  reg [       WORD_W-1:0] word_reg;
  reg [              1:0] tick_hold_reg;

  // snapshot
  reg [      SQ_QL_W-1:0] ql_reg;
  reg                     event_reg;
  reg [             47:0] mac_addr_reg;
  reg                     ext_reg;
  reg [    SQ_ESSM_W-1:0] essm_reg;
  reg [SQ_CLOCK_ID_W-1:0] identity_reg;
  reg [              7:0] flags_reg;
  reg [              7:0] eeec_reg;
  reg [              7:0] eec_reg;

  // A commit lands at a PPS tick. The MAC address, the clock identity and
  // EXT_TLV change in the next cycle, but the QL only two cycles later (block
  // QL register, then transmit QL register), so no request is taken from the
  // tick to the second cycle after it and every PDU comes from one commit.
  always @(posedge clk) begin
    if (rst) begin
      tick_hold_reg <= 2'b00;
    end else begin
      tick_hold_reg <= {tick_hold_reg[0], pps_tick};
    end
  end

  wire tick_hold = pps_tick || tick_hold_reg != 2'b00;
  wire accept = req_valid && !busy_reg && !tick_hold;
  wire advance = !m_tx_valid_reg || m_tx_ready;

  assign req_ready = !busy_reg && !tick_hold;
  assign m_tx_keep = 2'b11;

  // A port that sends QL-DNU always originates the TLV.
  wire                 forward = fwd_valid && req_ql != SQ_QL_DNU;
  wire [          7:0] forward_eeec = fwd_eeec == COUNT_MAX ? COUNT_MAX : fwd_eeec + 8'd1;
  wire [SQ_ESSM_W-1:0] origin_essm = req_ql == SQ_QL_SEC ? SQ_ESSM_EEEC : SQ_ESSM_NONE;

  always @(posedge clk) begin
    if (accept) begin
      ql_reg       <= req_ql;
      event_reg    <= req_event;
      mac_addr_reg <= cfg_mac_addr;
      ext_reg      <= cfg_ext_enable;
      if (forward) begin
        essm_reg     <= fwd_essm;
        identity_reg <= fwd_identity;
        flags_reg    <= fwd_flags;
        eeec_reg     <= forward_eeec;
        eec_reg      <= fwd_eec;
      end else begin
        essm_reg     <= origin_essm;
        identity_reg <= cfg_clock_identity;
        flags_reg    <= ORIGIN_FLAGS;
        eeec_reg     <= ORIGIN_EEEC;
        eec_reg      <= ORIGIN_EEC;
      end
    end
  end

  // word table, zero past the TLVs
  reg [15:0] word_be;
  always @(*) begin
    case (word_reg)
      5'd0: word_be = MAC_SLOW_PROTOCOLS[47:32];
      5'd1: word_be = MAC_SLOW_PROTOCOLS[31:16];
      5'd2: word_be = MAC_SLOW_PROTOCOLS[15:0];
      5'd3: word_be = mac_addr_reg[47:32];
      5'd4: word_be = mac_addr_reg[31:16];
      5'd5: word_be = mac_addr_reg[15:0];
      5'd6: word_be = ETHERTYPE_SLOW;
      5'd7: word_be = {SLOW_SUBTYPE_ESMC, ITU_OUI[23:16]};
      5'd8: word_be = ITU_OUI[15:0];
      5'd9: word_be = ITU_SUBTYPE_ESMC;
      5'd10: word_be = {VERSION, event_reg, 3'd0, 8'd0};
      5'd12: word_be = {QL_TLV_TYPE, QL_TLV_LENGTH[15:8]};
      5'd13: word_be = {QL_TLV_LENGTH[7:0], 4'd0, ql_reg};
      5'd14: word_be = ext_reg ? {EXT_TLV_TYPE, EXT_TLV_LENGTH[15:8]} : 16'h0000;
      5'd15: word_be = ext_reg ? {EXT_TLV_LENGTH[7:0], essm_reg} : 16'h0000;
      5'd16: word_be = ext_reg ? identity_reg[63:48] : 16'h0000;
      5'd17: word_be = ext_reg ? identity_reg[47:32] : 16'h0000;
      5'd18: word_be = ext_reg ? identity_reg[31:16] : 16'h0000;
      5'd19: word_be = ext_reg ? identity_reg[15:0] : 16'h0000;
      5'd20: word_be = ext_reg ? {flags_reg, eeec_reg} : 16'h0000;
      5'd21: word_be = ext_reg ? {eec_reg, 8'd0} : 16'h0000;
      default: word_be = 16'h0000;
    endcase
  end

  // word sequencing
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      word_reg <= {WORD_W{1'b0}};
    end else if (accept) begin
      busy_reg <= 1'b1;
      word_reg <= {WORD_W{1'b0}};
    end else if (busy_reg && advance) begin
      word_reg <= word_reg + 5'd1;
      if (word_reg == LAST_WORD) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // output register
  always @(posedge clk) begin
    if (rst) begin
      m_tx_valid_reg <= 1'b0;
      m_tx_first_reg <= 1'b0;
      m_tx_last_reg  <= 1'b0;
      m_tx_data_reg  <= 16'h0000;
    end else if (advance) begin
      m_tx_valid_reg <= busy_reg;
      m_tx_first_reg <= busy_reg && word_reg == {WORD_W{1'b0}};
      m_tx_last_reg  <= busy_reg && word_reg == LAST_WORD;
      m_tx_data_reg  <= {word_be[7:0], word_be[15:8]};
    end
  end

  assign m_tx_valid = m_tx_valid_reg;
  assign m_tx_data = m_tx_data_reg;
  assign m_tx_first = m_tx_first_reg;
  assign m_tx_last = m_tx_last_reg;
  assign pdu_event = event_reg;
  assign pdu_ql = ql_reg;

endmodule
