// ESMC PDU parser. We follow the RX frame bus at line rate, compare every
// header word with its fixed value as it passes and keep only the QL and the
// extended QL TLV fields. The verdict of a frame is a handful of registered
// flags, so the accept pulse comes two cycles after the last word, in step
// with the frame engine's host decision.

`include "sq_widths.vh"

module sq_esmc_rx (
    input wire clk,
    input wire rst,

    input wire cfg_rx_enable,

    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    // keep[0] is high on every word
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                1:0] s_rx_keep,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,

    output wire                      rx_accept,
    output wire                      format_error,
    output wire [      `SQ_QL_W-1:0] pdu_ql,
    output wire                      pdu_ext_valid,
    output wire [    `SQ_ESSM_W-1:0] pdu_essm,
    output wire [`SQ_CLOCK_ID_W-1:0] pdu_identity,
    output wire [               7:0] pdu_flags,
    output wire [               7:0] pdu_eeec,
    output wire [               7:0] pdu_eec
);

  `include "sq_defs.vh"

  localparam integer WORD_COUNT_W = 5;
  localparam [WORD_COUNT_W-1:0] WORD_COUNT_MAX = 5'd31;

  // frame words, bytes 2n and 2n + 1
  localparam [WORD_COUNT_W-1:0] WORD_DEST_0 = 5'd0;
  localparam [WORD_COUNT_W-1:0] WORD_DEST_1 = 5'd1;
  localparam [WORD_COUNT_W-1:0] WORD_DEST_2 = 5'd2;
  localparam [WORD_COUNT_W-1:0] WORD_ETHERTYPE = 5'd6;
  localparam [WORD_COUNT_W-1:0] WORD_SUBTYPE = 5'd7;
  localparam [WORD_COUNT_W-1:0] WORD_OUI = 5'd8;
  localparam [WORD_COUNT_W-1:0] WORD_ITU_SUBTYPE = 5'd9;
  localparam [WORD_COUNT_W-1:0] WORD_VERSION = 5'd10;
  localparam [WORD_COUNT_W-1:0] WORD_QL_TYPE = 5'd12;
  localparam [WORD_COUNT_W-1:0] WORD_QL_CODE = 5'd13;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_TYPE = 5'd14;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_ESSM = 5'd15;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_ID_FIRST = 5'd16;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_ID_LAST = 5'd19;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_COUNTS = 5'd20;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_EEC = 5'd21;
  localparam [WORD_COUNT_W-1:0] WORD_EXT_END = 5'd23;

  // header words as they sit on the bus, the earlier byte in bits 7:0
  localparam [15:0] BUS_DEST_0 = 16'h8001;
  localparam [15:0] BUS_DEST_1 = 16'h00C2;
  localparam [15:0] BUS_DEST_2 = 16'h0200;
  localparam [15:0] BUS_ETHERTYPE = 16'h0988;
  localparam [7:0] SLOW_SUBTYPE_ESMC = 8'h0A;
  localparam [7:0] OUI_FIRST = 8'h00;
  localparam [15:0] BUS_OUI_REST = 16'hA719;
  localparam [15:0] BUS_ITU_SUBTYPE = 16'h0100;
  localparam [3:0] VERSION = 4'd1;
  localparam [15:0] BUS_QL_TYPE = 16'h0001;
  localparam [7:0] QL_LENGTH_LOW = 8'h04;
  localparam [15:0] BUS_EXT_TYPE = 16'h0002;
  localparam [7:0] EXT_LENGTH_LOW = 8'h14;

  // position
  reg                       in_frame_reg;
  reg  [  WORD_COUNT_W-1:0] word_count_reg;

  // running verdict
  reg                       header_ok_reg;
  reg                       ethertype_ok_reg;
  reg                       slow_esmc_reg;
  reg                       ql_type_ok_reg;
  reg                       pdu_ok_reg;
  reg                       ext_type_ok_reg;
  reg                       ext_head_ok_reg;
  reg                       ext_ok_reg;

  // captured fields
  reg  [       SQ_QL_W-1:0] ql_reg;
  reg  [     SQ_ESSM_W-1:0] essm_reg;
  reg  [ SQ_CLOCK_ID_W-1:0] identity_reg;
  reg  [               7:0] flags_reg;
  reg  [               7:0] eeec_reg;
  reg  [               7:0] eec_reg;

  // end of frame
  reg                       end_reg;
  reg  [SQ_RX_STATUS_W-1:0] status_reg;
  reg                       rx_accept_reg;
  reg                       format_error_reg;
  reg                       pdu_ext_reg;

  wire                      accept = s_rx_valid && (s_rx_first || in_frame_reg);
  wire [  WORD_COUNT_W-1:0] word_index = s_rx_first ? {WORD_COUNT_W{1'b0}} : word_count_reg;
  wire                      high_byte = s_rx_keep[1];

  // position tracking
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      word_count_reg <= {WORD_COUNT_W{1'b0}};
    end else if (accept) begin
      in_frame_reg <= !s_rx_last;
      if (word_index != WORD_COUNT_MAX) begin
        word_count_reg <= word_index + 5'd1;
      end else begin
        word_count_reg <= word_index;
      end
    end
  end

  // header words against their values
  reg header_word_ok;
  always @(*) begin
    case (word_index)
      WORD_DEST_0: header_word_ok = s_rx_data == BUS_DEST_0;
      WORD_DEST_1: header_word_ok = s_rx_data == BUS_DEST_1;
      WORD_DEST_2: header_word_ok = s_rx_data == BUS_DEST_2;
      WORD_SUBTYPE: header_word_ok = high_byte && s_rx_data[15:8] == OUI_FIRST;
      WORD_OUI: header_word_ok = s_rx_data == BUS_OUI_REST && high_byte;
      WORD_ITU_SUBTYPE: header_word_ok = s_rx_data == BUS_ITU_SUBTYPE && high_byte;
      WORD_VERSION: header_word_ok = s_rx_data[7:4] == VERSION;
      default: header_word_ok = 1'b1;
    endcase
  end

  // The flags start failed, so a frame cut short fails the rule of every
  // field it did not reach.
  always @(posedge clk) begin
    if (rst) begin
      header_ok_reg    <= 1'b0;
      ethertype_ok_reg <= 1'b0;
      slow_esmc_reg    <= 1'b0;
      ql_type_ok_reg   <= 1'b0;
      pdu_ok_reg       <= 1'b0;
      ext_type_ok_reg  <= 1'b0;
      ext_head_ok_reg  <= 1'b0;
      ext_ok_reg       <= 1'b0;
    end else if (accept) begin
      if (s_rx_first) begin
        header_ok_reg    <= header_word_ok;
        ethertype_ok_reg <= 1'b0;
        slow_esmc_reg    <= 1'b0;
        ql_type_ok_reg   <= 1'b0;
        pdu_ok_reg       <= 1'b0;
        ext_type_ok_reg  <= 1'b0;
        ext_head_ok_reg  <= 1'b0;
        ext_ok_reg       <= 1'b0;
      end else begin
        header_ok_reg <= header_ok_reg && header_word_ok;
        case (word_index)
          WORD_ETHERTYPE: ethertype_ok_reg <= s_rx_data == BUS_ETHERTYPE && high_byte;
          WORD_SUBTYPE: slow_esmc_reg <= ethertype_ok_reg && s_rx_data[7:0] == SLOW_SUBTYPE_ESMC;
          WORD_QL_TYPE: ql_type_ok_reg <= s_rx_data == BUS_QL_TYPE && high_byte;
          WORD_QL_CODE: begin
            pdu_ok_reg <= header_ok_reg && slow_esmc_reg && ql_type_ok_reg &&
                s_rx_data[7:0] == QL_LENGTH_LOW && high_byte;
          end
          WORD_EXT_TYPE: ext_type_ok_reg <= s_rx_data == BUS_EXT_TYPE && high_byte;
          WORD_EXT_ESSM: ext_head_ok_reg <= ext_type_ok_reg && s_rx_data[7:0] == EXT_LENGTH_LOW;
          WORD_EXT_END: ext_ok_reg <= ext_head_ok_reg && high_byte;
          default: ;
        endcase
      end
    end
  end

  // QL and extended TLV fields
  always @(posedge clk) begin
    if (accept && !s_rx_first) begin
      case (word_index)
        WORD_QL_CODE:  ql_reg <= s_rx_data[8+:SQ_QL_W];
        WORD_EXT_ESSM: essm_reg <= s_rx_data[15:8];
        WORD_EXT_COUNTS: begin
          flags_reg <= s_rx_data[7:0];
          eeec_reg  <= s_rx_data[15:8];
        end
        WORD_EXT_EEC:  eec_reg <= s_rx_data[7:0];
        default: begin
          if (word_index >= WORD_EXT_ID_FIRST && word_index <= WORD_EXT_ID_LAST) begin
            identity_reg <= {identity_reg[47:0], s_rx_data[7:0], s_rx_data[15:8]};
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      end_reg    <= 1'b0;
      status_reg <= {SQ_RX_STATUS_W{1'b0}};
    end else begin
      end_reg <= accept && s_rx_last;
      if (accept && s_rx_last) begin
        status_reg <= s_rx_status;
      end
    end
  end

  // verdict, in the cycle after the last word
  wire status_clean = status_reg == {SQ_RX_STATUS_W{1'b0}};
  wire accepted = cfg_rx_enable && pdu_ok_reg && status_clean;

  always @(posedge clk) begin
    if (rst) begin
      rx_accept_reg    <= 1'b0;
      format_error_reg <= 1'b0;
      pdu_ext_reg      <= 1'b0;
    end else begin
      rx_accept_reg    <= end_reg && accepted;
      format_error_reg <= end_reg && cfg_rx_enable && slow_esmc_reg && !accepted;

      // the next frame may clear the flag from the cycle after the last word
      if (end_reg) begin
        pdu_ext_reg <= ext_ok_reg;
      end
    end
  end

  // The fields hold for at least twelve cycles after rx_accept, because the
  // next frame reaches word 13 no earlier than that.
  assign rx_accept = rx_accept_reg;
  assign format_error = format_error_reg;
  assign pdu_ql = ql_reg;
  assign pdu_ext_valid = pdu_ext_reg;
  assign pdu_essm = essm_reg;
  assign pdu_identity = identity_reg;
  assign pdu_flags = flags_reg;
  assign pdu_eeec = eeec_reg;
  assign pdu_eec = eec_reg;

endmodule
