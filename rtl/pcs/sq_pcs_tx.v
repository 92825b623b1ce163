// 1000BASE-X transmit path, two code groups a cycle on clk_ref.
// The first stage registers the GMII lanes, the second runs the Clause 36
// ordered-set state machine over lane 0 then lane 1, and the third encodes
// into serdes_tx_data with the running disparity carried from lane to lane.
// Ordered sets of two or four groups always start on lane 0, so an idle that
// follows /T/ in lane 1 gets an extra /R/ first.
module sq_pcs_tx (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 1:0] tx_en,
    input  wire [ 1:0] tx_er,
    input  wire [15:0] txd,
    input  wire        xmit_data,
    input  wire        xmit_config,
    input  wire [15:0] tx_config,
    output wire [19:0] serdes_tx_data
);

  localparam [2:0] TX_IDLE = 3'd0;
  localparam [2:0] TX_CONFIG_B = 3'd1;
  localparam [2:0] TX_XMIT = 3'd2;
  localparam [2:0] TX_PACKET = 3'd3;
  localparam [2:0] TX_EXTEND = 3'd4;
  localparam [2:0] TX_NEED_R = 3'd5;
  localparam [2:0] TX_NEED_R2 = 3'd6;

  localparam [7:0] K28_5 = 8'hBC;
  localparam [7:0] K_S = 8'hFB;
  localparam [7:0] K_T = 8'hFD;
  localparam [7:0] K_R = 8'hF7;
  localparam [7:0] K_V = 8'hFE;
  localparam [7:0] D21_5 = 8'hB5;
  localparam [7:0] D2_2 = 8'h42;
  localparam [7:0] D5_6 = 8'hC5;
  localparam [7:0] D16_2 = 8'h50;
  localparam [7:0] TXD_EXTEND = 8'h0F;

  // idle code groups as sent in reset, bit a in bit 0
  localparam [9:0] CODE_K28_5_NEG = 10'b0101111100;
  localparam [9:0] CODE_K28_5_POS = 10'b1010000011;
  localparam [9:0] CODE_D16_2_POS = 10'b1010001001;
  localparam [9:0] CODE_D5_6 = 10'b0110100101;

  reg [19:0] serdes_tx_data_reg;

  // one group inside a packet or its end: {state, is_k, octet}
  function [11:0] lane_step;
    input [2:0] state;
    input en;
    input er;
    input [7:0] d;
    input odd;
    begin
      case (state)
        TX_PACKET: begin
          if (en) lane_step = er ? {TX_PACKET, 1'b1, K_V} : {TX_PACKET, 1'b0, d};
          else if (!er) lane_step = {TX_NEED_R, 1'b1, K_T};
          else lane_step = {TX_EXTEND, 1'b1, (d == TXD_EXTEND) ? K_T : K_V};
        end
        TX_EXTEND: begin
          if (en) lane_step = {TX_EXTEND, 1'b1, K_V};
          else if (er) lane_step = {TX_EXTEND, 1'b1, (d == TXD_EXTEND) ? K_R : K_V};
          else lane_step = {odd ? TX_XMIT : TX_NEED_R2, 1'b1, K_R};
        end
        TX_NEED_R: lane_step = {odd ? TX_XMIT : TX_NEED_R2, 1'b1, K_R};
        default:   lane_step = {TX_XMIT, 1'b1, K_R};
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // stage 1: input register

  reg [ 1:0] en_reg;
  reg [ 1:0] er_reg;
  reg [15:0] txd_reg;
  reg        xmit_data_reg;
  reg        xmit_config_reg;

  always @(posedge clk) begin
    if (rst) begin
      en_reg          <= 2'b00;
      er_reg          <= 2'b00;
      txd_reg         <= 16'd0;
      xmit_data_reg   <= 1'b0;
      xmit_config_reg <= 1'b1;
    end else begin
      en_reg          <= tx_en;
      er_reg          <= tx_er;
      txd_reg         <= txd;
      xmit_data_reg   <= xmit_data;
      xmit_config_reg <= xmit_config;
    end
  end

  // ---------------------------------------------------------------------------
  // stage 2: ordered sets

  reg  [ 2:0] tx_state_reg;
  reg         config_c2_reg;
  reg  [15:0] config_hold_reg;

  reg  [ 2:0] state_next;
  reg         c2_next;
  reg  [15:0] hold_next;
  reg  [ 8:0] group0;
  reg  [ 8:0] group1;
  reg         idle_word;

  wire [11:0] step0 = lane_step(tx_state_reg, en_reg[0], er_reg[0], txd_reg[7:0], 1'b0);
  wire [11:0] step1_mid = lane_step(step0[11:9], en_reg[1], er_reg[1], txd_reg[15:8], 1'b1);
  wire [11:0] step1_start = lane_step(TX_PACKET, en_reg[1], er_reg[1], txd_reg[15:8], 1'b1);

  always @(*) begin
    state_next = tx_state_reg;
    c2_next    = config_c2_reg;
    hold_next  = config_hold_reg;
    group0     = {1'b1, K28_5};
    group1     = {1'b0, D16_2};
    idle_word  = 1'b0;

    if (tx_state_reg == TX_CONFIG_B) begin
      // second half of /C1/ or /C2/
      group0     = {1'b0, config_hold_reg[7:0]};
      group1     = {1'b0, config_hold_reg[15:8]};
      state_next = TX_IDLE;
    end else if (xmit_config_reg) begin
      group1     = {1'b0, config_c2_reg ? D2_2 : D21_5};
      hold_next  = tx_config;
      c2_next    = !config_c2_reg;
      state_next = TX_CONFIG_B;
    end else if (!xmit_data_reg ||
                 (tx_state_reg == TX_IDLE && (en_reg != 2'b00 || er_reg != 2'b00))) begin
      // xmit = IDLE, or DATA arriving while a frame is already under way
      idle_word  = 1'b1;
      state_next = TX_IDLE;
    end else if (tx_state_reg == TX_IDLE || tx_state_reg == TX_XMIT) begin
      if (en_reg[0]) begin
        // START_OF_PACKET, or START_ERROR with /V/ after /S/
        group0     = {1'b1, K_S};
        group1     = er_reg[0] ? {1'b1, K_V} : step1_start[8:0];
        state_next = er_reg[0] ? TX_PACKET : step1_start[11:9];
      end else if (en_reg[1]) begin
        // a frame may not start in lane 1, so the partner gets an error
        group0     = {1'b1, K_V};
        group1     = {1'b1, K_V};
        state_next = TX_PACKET;
      end else begin
        idle_word  = 1'b1;
        state_next = TX_XMIT;
      end
    end else begin
      group0     = step0[8:0];
      group1     = step1_mid[8:0];
      state_next = step1_mid[11:9];
    end
  end

  reg [8:0] s2_group0_reg;
  reg [8:0] s2_group1_reg;
  reg       s2_idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      tx_state_reg    <= TX_IDLE;
      config_c2_reg   <= 1'b0;
      config_hold_reg <= 16'd0;
      s2_group0_reg   <= {1'b1, K28_5};
      s2_group1_reg   <= {1'b0, D16_2};
      s2_idle_reg     <= 1'b1;
    end else begin
      tx_state_reg    <= state_next;
      config_c2_reg   <= c2_next;
      config_hold_reg <= hold_next;
      s2_group0_reg   <= group0;
      s2_group1_reg   <= group1;
      s2_idle_reg     <= idle_word;
    end
  end

  // ---------------------------------------------------------------------------
  // stage 3: encode

  reg        rd_reg;
  wire [9:0] code0;
  wire [9:0] code1;
  wire       rd_mid;
  wire       rd_next;
  // the state machine only asks for the five special groups it needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire       k_invalid0;
  wire       k_invalid1;
  /* verilator lint_on UNUSEDSIGNAL */

  // /I1/ turns a positive disparity negative, /I2/ keeps it negative
  wire [7:0] octet1 = s2_idle_reg ? (rd_reg ? D5_6 : D16_2) : s2_group1_reg[7:0];

  sq_pcs_enc enc0 (
      .octet    (s2_group0_reg[7:0]),
      .is_k     (s2_group0_reg[8]),
      .rd_in    (rd_reg),
      .code     (code0),
      .rd_out   (rd_mid),
      .k_invalid(k_invalid0)
  );

  sq_pcs_enc enc1 (
      .octet    (octet1),
      .is_k     (s2_group1_reg[8]),
      .rd_in    (rd_mid),
      .code     (code1),
      .rd_out   (rd_next),
      .k_invalid(k_invalid1)
  );

  // A reset can follow a group that left the disparity positive, so its first
  // word is then /I1/. Every other word in reset is /I2/ from negative disparity.
  wire [19:0] reset_idle = rd_reg ? {CODE_D5_6, CODE_K28_5_POS} : {CODE_D16_2_POS, CODE_K28_5_NEG};

  always @(posedge clk) begin
    if (rst) begin
      rd_reg             <= 1'b0;
      serdes_tx_data_reg <= reset_idle;
    end else begin
      rd_reg             <= rd_next;
      serdes_tx_data_reg <= {code1, code0};
    end
  end

  assign serdes_tx_data = serdes_tx_data_reg;

endmodule
