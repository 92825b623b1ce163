// Clause 36 receive state machine for one code group, chained twice per word
// in sq_pcs_rx. The state held between groups is always a waiting state,
// because RECEIVE and EPD2_CHECK_END are resolved inside the step with the
// two look-ahead groups. RX_DV, RX_ER and RXD keep their value unless a state
// assigns them, as in the standard.
module sq_pcs_rx_fsm (
    input  wire [ 4:0] state,
    input  wire        dv,
    input  wire        er,
    input  wire [ 7:0] rxd,
    input  wire        receiving,
    input  wire [ 7:0] config_lo,
    input  wire        sync_ok,
    input  wire        even,
    input  wire        xmit_data,
    input  wire        xmit_config,
    input  wire        carrier,
    input  wire [ 7:0] octet,
    input  wire        is_k,
    input  wire        valid,
    input  wire        known,
    input  wire [ 7:0] next1_octet,
    input  wire        next1_is_k,
    input  wire        next1_known,
    input  wire [ 7:0] next2_octet,
    input  wire        next2_is_k,
    input  wire        next2_known,
    output reg  [ 4:0] state_next,
    output reg         dv_next,
    output reg         er_next,
    output reg  [ 7:0] rxd_next,
    output reg         receiving_next,
    output reg  [ 7:0] config_lo_next,
    output reg         config_done,
    output wire [15:0] config_word,
    output reg         rudi_idle,
    output reg         rudi_invalid
);

  localparam [4:0] ST_LINK_FAILED = 5'd0;
  localparam [4:0] ST_WAIT_FOR_K = 5'd1;
  localparam [4:0] ST_RX_K = 5'd2;
  localparam [4:0] ST_RX_CB = 5'd3;
  localparam [4:0] ST_RX_CC = 5'd4;
  localparam [4:0] ST_RX_CD = 5'd5;
  localparam [4:0] ST_RX_INVALID = 5'd6;
  localparam [4:0] ST_IDLE_D = 5'd7;
  localparam [4:0] ST_FALSE_CARRIER = 5'd8;
  localparam [4:0] ST_FRAME = 5'd9;
  localparam [4:0] ST_EARLY_END = 5'd10;
  localparam [4:0] ST_TRI_RRI = 5'd11;
  localparam [4:0] ST_TRR_EXTEND = 5'd12;
  localparam [4:0] ST_EARLY_END_EXT = 5'd13;
  localparam [4:0] ST_PACKET_BURST_RRS = 5'd14;
  localparam [4:0] ST_EXTEND_ERR = 5'd15;

  localparam [7:0] K28_5 = 8'hBC;
  localparam [7:0] K_S = 8'hFB;
  localparam [7:0] K_T = 8'hFD;
  localparam [7:0] K_R = 8'hF7;
  localparam [7:0] D21_5 = 8'hB5;
  localparam [7:0] D2_2 = 8'h42;
  localparam [7:0] D0_0 = 8'h00;
  localparam [7:0] RXD_PREAMBLE = 8'h55;
  localparam [7:0] RXD_FALSE_CARRIER = 8'h0E;
  localparam [7:0] RXD_EXTEND = 8'h0F;
  localparam [7:0] RXD_EXTEND_ERROR = 8'h1F;

  // valid groups in the right column
  wire pudi_k28_5 = valid && is_k && (octet == K28_5);
  wire pudi_s = valid && is_k && (octet == K_S);
  wire pudi_d = valid && !is_k;
  wire pudi_config = pudi_d && ((octet == D21_5) || (octet == D2_2));

  // identities for the end-of-packet checks
  wire cur_k28_5 = known && is_k && (octet == K28_5);
  wire cur_t = known && is_k && (octet == K_T);
  wire cur_r = known && is_k && (octet == K_R);
  wire n1_d = next1_known && !next1_is_k;
  wire n1_config = n1_d && ((next1_octet == D21_5) || (next1_octet == D2_2));
  wire n1_r = next1_known && next1_is_k && (next1_octet == K_R);
  wire n2_k28_5 = next2_known && next2_is_k && (next2_octet == K28_5);
  wire n2_r = next2_known && next2_is_k && (next2_octet == K_R);
  wire n2_s = next2_known && next2_is_k && (next2_octet == K_S);
  wire n2_d0_0 = next2_known && !next2_is_k && (next2_octet == D0_0);

  wire early_end = even && cur_k28_5 && ((n1_d && n2_k28_5) || (n1_config && n2_d0_0));
  wire end_t_r_k = cur_t && n1_r && n2_k28_5;
  wire end_t_r_r = cur_t && n1_r && n2_r;
  wire end_r_r_r = cur_r && n1_r && n2_r;
  wire end_r_r_k = cur_r && n1_r && n2_k28_5;
  wire end_r_r_s = cur_r && n1_r && n2_s;

  // TRR_EXTEND takes /R/ by identity, so a disparity error cannot hold it
  wire epd2_check = (state == ST_EARLY_END_EXT) || (state == ST_TRR_EXTEND && cur_r) ||
                    (state == ST_EXTEND_ERR && even && !pudi_s && !pudi_k28_5);

  assign config_word = {octet, config_lo};

  always @(*) begin
    state_next     = state;
    dv_next        = dv;
    er_next        = er;
    rxd_next       = rxd;
    receiving_next = receiving;
    config_lo_next = config_lo;
    config_done    = 1'b0;
    rudi_idle      = 1'b0;
    rudi_invalid   = 1'b0;

    if (!sync_ok) begin
      // LINK_FAILED
      state_next   = ST_LINK_FAILED;
      rudi_invalid = !xmit_data;
      if (receiving) begin
        receiving_next = 1'b0;
        er_next        = 1'b1;
      end else begin
        dv_next = 1'b0;
        er_next = 1'b0;
      end
    end else begin
      case (state)
        ST_LINK_FAILED: begin
          state_next = ST_WAIT_FOR_K;
        end

        ST_WAIT_FOR_K: begin
          if (pudi_k28_5 && even) begin
            state_next = ST_RX_K;
          end
        end

        ST_RX_K: begin
          if (pudi_config) begin
            state_next = ST_RX_CB;
          end else if (xmit_data || pudi_d) begin
            state_next = ST_IDLE_D;
          end else begin
            state_next = ST_RX_INVALID;
          end
        end

        ST_RX_CB: begin
          if (pudi_d) begin
            state_next     = ST_RX_CC;
            config_lo_next = octet;
          end else begin
            state_next = ST_RX_INVALID;
          end
        end

        ST_RX_CC: begin
          if (pudi_d) begin
            state_next  = ST_RX_CD;
            config_done = 1'b1;
          end else begin
            state_next = ST_RX_INVALID;
          end
        end

        ST_RX_CD: begin
          state_next = (pudi_k28_5 && even) ? ST_RX_K : ST_RX_INVALID;
        end

        ST_RX_INVALID: begin
          if (pudi_k28_5 && even) begin
            state_next = ST_RX_K;
          end else if (even) begin
            state_next = ST_WAIT_FOR_K;
          end
        end

        ST_IDLE_D: begin
          if (pudi_k28_5) begin
            state_next = ST_RX_K;
          end else if (!xmit_data) begin
            state_next = ST_RX_INVALID;
          end else if (!carrier) begin
            state_next = ST_RX_K;
          end else if (pudi_s) begin
            state_next = ST_FRAME;
          end else begin
            state_next = ST_FALSE_CARRIER;
          end
        end

        ST_FALSE_CARRIER: begin
          if (pudi_k28_5 && even) begin
            state_next = ST_RX_K;
          end
        end

        ST_FRAME: begin
          // RECEIVE
          if (early_end) begin
            state_next = ST_EARLY_END;
          end else if (end_t_r_k) begin
            state_next = ST_TRI_RRI;
          end else if (end_t_r_r) begin
            state_next = ST_TRR_EXTEND;
          end else if (end_r_r_r) begin
            state_next = ST_EARLY_END_EXT;
          end
        end

        ST_EARLY_END: begin
          state_next = pudi_config ? ST_RX_CB : ST_IDLE_D;
        end

        ST_TRI_RRI: begin
          if (pudi_k28_5) begin
            state_next = ST_RX_K;
          end
        end

        ST_PACKET_BURST_RRS: begin
          if (pudi_s) begin
            state_next = ST_FRAME;
          end
        end

        ST_EXTEND_ERR: begin
          if (pudi_s) begin
            state_next = ST_FRAME;
          end else if (pudi_k28_5 && even) begin
            state_next = ST_RX_K;
          end
        end

        default: begin
        end
      endcase

      // EPD2_CHECK_END on this group
      if (epd2_check) begin
        if (end_r_r_r) begin
          state_next = ST_TRR_EXTEND;
        end else if (end_r_r_k) begin
          state_next = ST_TRI_RRI;
        end else if (end_r_r_s) begin
          state_next = ST_PACKET_BURST_RRS;
        end else begin
          state_next = ST_EXTEND_ERR;
        end
      end

      // actions of the state entered
      case (state_next)
        ST_WAIT_FOR_K, ST_RX_K, ST_RX_CB, ST_TRI_RRI: begin
          receiving_next = 1'b0;
          dv_next        = 1'b0;
          er_next        = 1'b0;
        end

        ST_IDLE_D: begin
          receiving_next = 1'b0;
          dv_next        = 1'b0;
          er_next        = 1'b0;
          rudi_idle      = 1'b1;
        end

        ST_RX_INVALID: begin
          if (state != ST_RX_INVALID) begin
            rudi_invalid = xmit_config;
            if (xmit_data) begin
              receiving_next = 1'b1;
            end
          end
        end

        ST_FALSE_CARRIER: begin
          receiving_next = 1'b1;
          er_next        = 1'b1;
          rxd_next       = RXD_FALSE_CARRIER;
        end

        ST_FRAME: begin
          if (state == ST_FRAME) begin
            // RX_DATA or RX_DATA_ERROR
            er_next = !pudi_d;
            if (pudi_d) begin
              rxd_next = octet;
            end
          end else begin
            // START_OF_PACKET
            receiving_next = 1'b1;
            dv_next        = 1'b1;
            er_next        = 1'b0;
            rxd_next       = RXD_PREAMBLE;
          end
        end

        ST_EARLY_END: begin
          er_next = 1'b1;
        end

        ST_TRR_EXTEND: begin
          dv_next  = 1'b0;
          er_next  = 1'b1;
          rxd_next = RXD_EXTEND;
        end

        ST_EARLY_END_EXT: begin
          er_next = 1'b1;
        end

        ST_PACKET_BURST_RRS: begin
          dv_next  = 1'b0;
          rxd_next = RXD_EXTEND;
        end

        ST_EXTEND_ERR: begin
          dv_next  = 1'b0;
          rxd_next = RXD_EXTEND_ERROR;
        end

        default: begin
        end
      endcase

    end
  end

endmodule
