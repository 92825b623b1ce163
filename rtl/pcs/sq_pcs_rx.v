// 1000BASE-X receive path in the recovered clock domain, two code groups a cycle.
// While out of sync we search the last two words for a comma and pulse the
// SerDes bit-slip until commas land at bit 0 of lane 0, counting the pulses
// as the bit-slide. Words then pass a fixed three-stage pipeline: decode,
// running disparity with the Clause 36 synchronization state machine, and the
// receive state machine that drives the two GMII lanes.
`include "sq_widths.vh"

module sq_pcs_rx (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           19:0] serdes_rx_data,
    output wire                   serdes_rx_bitslip,
    input  wire                   xmit_data,
    input  wire                   xmit_config,
    output wire [            1:0] rx_dv,
    output wire [            1:0] rx_er,
    output wire [           15:0] rxd,
    output wire                   rx_sync,
    output wire [`SQ_SLIDE_W-1:0] rx_bitslide,
    output wire [            1:0] code_err_count,
    output wire [            1:0] disp_err_count,
    output wire                   sync_lost,
    output wire [           15:0] an_config_word,
    output wire                   an_ability_match,
    output wire                   an_ack_match,
    output wire                   an_idle_match,
    output wire                   an_invalid
);

  `include "sq_defs.vh"

  // The SerDes needs 32 cycles between slips. After that we want six commas
  // in a row at one position before the next slip, because random words on a
  // dead link give four in a row about once in 30,000 cycles.
  localparam integer SLIP_HOLD = 32;
  localparam integer HOLD_W = 6;
  localparam integer SLIDE_MAX = 19;
  localparam integer COMMA_REPEAT = 5;

  localparam [3:0] SY_LOSS_OF_SYNC = 4'd0;
  localparam [3:0] SY_COMMA_DETECT_1 = 4'd1;
  localparam [3:0] SY_ACQUIRE_SYNC_1 = 4'd2;
  localparam [3:0] SY_COMMA_DETECT_2 = 4'd3;
  localparam [3:0] SY_ACQUIRE_SYNC_2 = 4'd4;
  localparam [3:0] SY_COMMA_DETECT_3 = 4'd5;
  localparam [3:0] SY_SYNC_ACQUIRED_1 = 4'd6;
  localparam [3:0] SY_SYNC_ACQUIRED_2 = 4'd7;
  localparam [3:0] SY_SYNC_ACQUIRED_2A = 4'd8;
  localparam [3:0] SY_SYNC_ACQUIRED_3 = 4'd9;
  localparam [3:0] SY_SYNC_ACQUIRED_3A = 4'd10;
  localparam [3:0] SY_SYNC_ACQUIRED_4 = 4'd11;
  localparam [3:0] SY_SYNC_ACQUIRED_4A = 4'd12;

  localparam [4:0] RX_LINK_FAILED = 5'd0;

  reg [15:0] an_config_word_reg;
  reg        an_invalid_reg;
  reg [ 1:0] code_err_count_reg;
  reg [ 1:0] disp_err_count_reg;
  reg [ 1:0] rx_dv_reg;
  reg [ 1:0] rx_er_reg;
  reg        rx_sync_reg;
  reg [15:0] rxd_reg;
  reg        serdes_rx_bitslip_reg;
  reg        sync_lost_reg;

  // one synchronization step: {state, good_cgs}
  function [5:0] sync_step;
    input [3:0] state;
    input [1:0] good;
    input comma;
    input even;
    input valid;
    input is_k;
    reg cgbad;
    reg pudi_d;
    begin
      cgbad = !valid || (comma && !even);
      pudi_d = valid && !is_k;
      sync_step = {state, good};
      case (state)
        SY_LOSS_OF_SYNC: begin
          if (comma && even) sync_step = {SY_COMMA_DETECT_1, 2'd0};
        end
        SY_COMMA_DETECT_1: begin
          sync_step = {pudi_d ? SY_ACQUIRE_SYNC_1 : SY_LOSS_OF_SYNC, 2'd0};
        end
        SY_ACQUIRE_SYNC_1: begin
          if (cgbad) sync_step = {SY_LOSS_OF_SYNC, 2'd0};
          else if (comma) sync_step = {SY_COMMA_DETECT_2, 2'd0};
        end
        SY_COMMA_DETECT_2: begin
          sync_step = {pudi_d ? SY_ACQUIRE_SYNC_2 : SY_LOSS_OF_SYNC, 2'd0};
        end
        SY_ACQUIRE_SYNC_2: begin
          if (cgbad) sync_step = {SY_LOSS_OF_SYNC, 2'd0};
          else if (comma) sync_step = {SY_COMMA_DETECT_3, 2'd0};
        end
        SY_COMMA_DETECT_3: begin
          sync_step = {pudi_d ? SY_SYNC_ACQUIRED_1 : SY_LOSS_OF_SYNC, 2'd0};
        end
        SY_SYNC_ACQUIRED_1: begin
          if (cgbad) sync_step = {SY_SYNC_ACQUIRED_2, 2'd0};
        end
        SY_SYNC_ACQUIRED_2: begin
          sync_step = cgbad ? {SY_SYNC_ACQUIRED_3, 2'd0} : {SY_SYNC_ACQUIRED_2A, 2'd1};
        end
        SY_SYNC_ACQUIRED_2A: begin
          if (cgbad) sync_step = {SY_SYNC_ACQUIRED_3, 2'd0};
          else if (good == 2'd3) sync_step = {SY_SYNC_ACQUIRED_1, 2'd0};
          else sync_step = {SY_SYNC_ACQUIRED_2A, good + 2'd1};
        end
        SY_SYNC_ACQUIRED_3: begin
          sync_step = cgbad ? {SY_SYNC_ACQUIRED_4, 2'd0} : {SY_SYNC_ACQUIRED_3A, 2'd1};
        end
        SY_SYNC_ACQUIRED_3A: begin
          if (cgbad) sync_step = {SY_SYNC_ACQUIRED_4, 2'd0};
          else if (good == 2'd3) sync_step = {SY_SYNC_ACQUIRED_2, 2'd0};
          else sync_step = {SY_SYNC_ACQUIRED_3A, good + 2'd1};
        end
        SY_SYNC_ACQUIRED_4: begin
          sync_step = cgbad ? {SY_LOSS_OF_SYNC, 2'd0} : {SY_SYNC_ACQUIRED_4A, 2'd1};
        end
        SY_SYNC_ACQUIRED_4A: begin
          if (cgbad) sync_step = {SY_LOSS_OF_SYNC, 2'd0};
          else if (good == 2'd3) sync_step = {SY_SYNC_ACQUIRED_3, 2'd0};
          else sync_step = {SY_SYNC_ACQUIRED_4A, good + 2'd1};
        end
        default: sync_step = {SY_LOSS_OF_SYNC, 2'd0};
      endcase
    end
  endfunction

  function is_acquired;
    input [3:0] state;
    begin
      is_acquired = (state >= SY_SYNC_ACQUIRED_1) && (state <= SY_SYNC_ACQUIRED_4A);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // input register

  reg [19:0] word_reg;
  reg [19:0] prev_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      word_reg      <= 20'd0;
      prev_word_reg <= 20'd0;
    end else begin
      word_reg      <= serdes_rx_data;
      prev_word_reg <= word_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // stage 1: comma search and decode

  wire    [25:0] window = {word_reg[5:0], prev_word_reg};

  reg            comma_found;
  reg     [ 4:0] comma_pos;
  integer        p;

  always @(*) begin
    comma_found = 1'b0;
    comma_pos   = 5'd0;
    for (p = SLIDE_MAX; p >= 0; p = p - 1) begin
      if (window[p+:7] == 7'b1111100 || window[p+:7] == 7'b0000011) begin
        comma_found = 1'b1;
        comma_pos   = p[4:0];
      end
    end
  end

  wire [7:0] dec_octet          [0:1];
  wire       dec_is_k           [0:1];
  wire       dec_valid_neg      [0:1];
  wire       dec_valid_pos      [0:1];
  wire       dec_rd_forced      [0:1];
  wire       dec_rd_forced_value[0:1];
  wire       dec_comma          [0:1];
  wire       dec_near_neg       [0:1];
  wire       dec_near_pos       [0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_dec
      sq_pcs_dec dec (
          .code           (word_reg[lane*10+:10]),
          .octet          (dec_octet[lane]),
          .is_k           (dec_is_k[lane]),
          .valid_neg      (dec_valid_neg[lane]),
          .valid_pos      (dec_valid_pos[lane]),
          .rd_forced      (dec_rd_forced[lane]),
          .rd_forced_value(dec_rd_forced_value[lane]),
          .comma          (dec_comma[lane]),
          .near_k28_5_neg (dec_near_neg[lane]),
          .near_k28_5_pos (dec_near_pos[lane])
      );
    end
  endgenerate

  reg           s1_comma_found_reg;
  reg     [4:0] s1_comma_pos_reg;
  reg     [7:0] s1_octet_reg          [0:1];
  reg           s1_is_k_reg           [0:1];
  reg           s1_valid_neg_reg      [0:1];
  reg           s1_valid_pos_reg      [0:1];
  reg           s1_rd_forced_reg      [0:1];
  reg           s1_rd_forced_value_reg[0:1];
  reg           s1_comma_reg          [0:1];
  reg           s1_near_neg_reg;
  reg           s1_near_pos_reg;
  integer       i;

  always @(posedge clk) begin
    if (rst) begin
      s1_comma_found_reg <= 1'b0;
      s1_comma_pos_reg   <= 5'd0;
      s1_near_neg_reg    <= 1'b0;
      s1_near_pos_reg    <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        s1_octet_reg[i]           <= 8'd0;
        s1_is_k_reg[i]            <= 1'b0;
        s1_valid_neg_reg[i]       <= 1'b0;
        s1_valid_pos_reg[i]       <= 1'b0;
        s1_rd_forced_reg[i]       <= 1'b0;
        s1_rd_forced_value_reg[i] <= 1'b0;
        s1_comma_reg[i]           <= 1'b0;
      end
    end else begin
      s1_comma_found_reg <= comma_found;
      s1_comma_pos_reg   <= comma_pos;
      s1_near_neg_reg    <= dec_near_neg[0];
      s1_near_pos_reg    <= dec_near_pos[0];
      for (i = 0; i < 2; i = i + 1) begin
        s1_octet_reg[i]           <= dec_octet[i];
        s1_is_k_reg[i]            <= dec_is_k[i];
        s1_valid_neg_reg[i]       <= dec_valid_neg[i];
        s1_valid_pos_reg[i]       <= dec_valid_pos[i];
        s1_rd_forced_reg[i]       <= dec_rd_forced[i];
        s1_rd_forced_value_reg[i] <= dec_rd_forced_value[i];
        s1_comma_reg[i]           <= dec_comma[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // stage 2: running disparity and synchronization

  reg rd_reg;
  reg [3:0] sync_state_reg;
  reg [1:0] good_cgs_reg;

  wire rd_lane0 = rd_reg;
  wire rd_lane1 = s1_rd_forced_reg[0] ? s1_rd_forced_value_reg[0] : rd_reg;
  wire rd_next = s1_rd_forced_reg[1] ? s1_rd_forced_value_reg[1] : rd_lane1;

  wire valid_lane0 = rd_lane0 ? s1_valid_pos_reg[0] : s1_valid_neg_reg[0];
  wire valid_lane1 = rd_lane1 ? s1_valid_pos_reg[1] : s1_valid_neg_reg[1];
  wire known_lane0 = s1_valid_pos_reg[0] || s1_valid_neg_reg[0];
  wire known_lane1 = s1_valid_pos_reg[1] || s1_valid_neg_reg[1];
  wire carrier_lane0 = !(rd_lane0 ? s1_near_pos_reg : s1_near_neg_reg);

  wire [5:0] sync_after0 = sync_step(
      sync_state_reg, good_cgs_reg, s1_comma_reg[0], 1'b1, valid_lane0, s1_is_k_reg[0]
  );
  wire [5:0] sync_after1 = sync_step(
      sync_after0[5:2], sync_after0[1:0], s1_comma_reg[1], 1'b0, valid_lane1, s1_is_k_reg[1]
  );

  wire acquired_before = is_acquired(sync_state_reg);
  wire acquired_after0 = is_acquired(sync_after0[5:2]);
  wire acquired_after1 = is_acquired(sync_after1[5:2]);

  // errors count only while in sync, so a dead link does not flood the counters
  wire code_err0 = acquired_before && !known_lane0;
  wire code_err1 = acquired_after0 && !known_lane1;
  wire disp_err0 = acquired_before && known_lane0 && !valid_lane0;
  wire disp_err1 = acquired_after0 && known_lane1 && !valid_lane1;

  reg [7:0] s2_octet_reg[0:1];
  reg s2_is_k_reg[0:1];
  reg s2_valid_reg[0:1];
  reg s2_known_reg[0:1];
  reg s2_sync_reg[0:1];
  reg s2_carrier_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_reg             <= 1'b0;
      sync_state_reg     <= SY_LOSS_OF_SYNC;
      good_cgs_reg       <= 2'd0;
      s2_carrier_reg     <= 1'b0;
      code_err_count_reg <= 2'd0;
      disp_err_count_reg <= 2'd0;
      sync_lost_reg      <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        s2_octet_reg[i] <= 8'd0;
        s2_is_k_reg[i]  <= 1'b0;
        s2_valid_reg[i] <= 1'b0;
        s2_known_reg[i] <= 1'b0;
        s2_sync_reg[i]  <= 1'b0;
      end
    end else begin
      rd_reg             <= rd_next;
      sync_state_reg     <= sync_after1[5:2];
      good_cgs_reg       <= sync_after1[1:0];
      s2_carrier_reg     <= carrier_lane0;
      code_err_count_reg <= {1'b0, code_err0} + {1'b0, code_err1};
      disp_err_count_reg <= {1'b0, disp_err0} + {1'b0, disp_err1};
      sync_lost_reg      <= acquired_before && !acquired_after1;
      s2_octet_reg[0]    <= s1_octet_reg[0];
      s2_octet_reg[1]    <= s1_octet_reg[1];
      s2_is_k_reg[0]     <= s1_is_k_reg[0];
      s2_is_k_reg[1]     <= s1_is_k_reg[1];
      s2_valid_reg[0]    <= valid_lane0;
      s2_valid_reg[1]    <= valid_lane1;
      s2_known_reg[0]    <= known_lane0;
      s2_known_reg[1]    <= known_lane1;
      s2_sync_reg[0]     <= acquired_after0;
      s2_sync_reg[1]     <= acquired_after1;
    end
  end

  // ---------------------------------------------------------------------------
  // comma alignment by bit-slip

  reg [HOLD_W-1:0] slip_hold_reg;
  reg [4:0] last_pos_reg;
  reg [2:0] repeat_reg;
  reg [SQ_SLIDE_W-1:0] bitslide_reg;

  wire in_loss = (sync_state_reg == SY_LOSS_OF_SYNC);
  wire same_pos = s1_comma_found_reg && (s1_comma_pos_reg == last_pos_reg);
  wire             slip = in_loss && (slip_hold_reg == {HOLD_W{1'b0}}) && same_pos &&
                          (repeat_reg == COMMA_REPEAT[2:0]) && (s1_comma_pos_reg != 5'd0);

  always @(posedge clk) begin
    if (rst) begin
      serdes_rx_bitslip_reg <= 1'b0;
      slip_hold_reg         <= {HOLD_W{1'b0}};
      last_pos_reg          <= 5'd0;
      repeat_reg            <= 3'd0;
      bitslide_reg          <= 5'd0;
    end else begin
      serdes_rx_bitslip_reg <= slip;

      if (slip) begin
        slip_hold_reg <= SLIP_HOLD[HOLD_W-1:0];
      end else if (slip_hold_reg != {HOLD_W{1'b0}}) begin
        slip_hold_reg <= slip_hold_reg - 1'b1;
      end

      if (!in_loss || slip || slip_hold_reg != {HOLD_W{1'b0}}) begin
        repeat_reg <= 3'd0;
      end else if (s1_comma_found_reg) begin
        last_pos_reg <= s1_comma_pos_reg;
        if (!same_pos) begin
          repeat_reg <= 3'd1;
        end else if (repeat_reg != COMMA_REPEAT[2:0]) begin
          repeat_reg <= repeat_reg + 3'd1;
        end
      end

      // the SerDes keeps its slips across a loss of sync, so do we
      if (slip) begin
        bitslide_reg <= (bitslide_reg == SLIDE_MAX[4:0]) ? 5'd0 : bitslide_reg + 5'd1;
      end
    end
  end

  assign rx_bitslide = bitslide_reg;

  // ---------------------------------------------------------------------------
  // stage 3: receive state machine, lane 0 then lane 1

  reg  [ 4:0] rx_state_reg;
  reg         held_dv_reg;
  reg         held_er_reg;
  reg  [ 7:0] held_rxd_reg;
  reg         receiving_reg;
  reg  [ 7:0] config_lo_reg;

  wire [ 4:0] state0;
  wire        dv0;
  wire        er0;
  wire [ 7:0] rxd0;
  wire        receiving0;
  wire [ 7:0] config_lo0;
  wire        config_done0;
  wire [15:0] config_word0;
  wire        rudi_idle0;
  wire        rudi_invalid0;

  wire [ 4:0] state1;
  wire        dv1;
  wire        er1;
  wire [ 7:0] rxd1;
  wire        receiving1;
  wire [ 7:0] config_lo1;
  wire        config_done1;
  wire [15:0] config_word1;
  wire        rudi_idle1;
  wire        rudi_invalid1;

  sq_pcs_rx_fsm fsm0 (
      .state         (rx_state_reg),
      .dv            (held_dv_reg),
      .er            (held_er_reg),
      .rxd           (held_rxd_reg),
      .receiving     (receiving_reg),
      .config_lo     (config_lo_reg),
      .sync_ok       (s2_sync_reg[0]),
      .even          (1'b1),
      .xmit_data     (xmit_data),
      .xmit_config   (xmit_config),
      .carrier       (s2_carrier_reg),
      .octet         (s2_octet_reg[0]),
      .is_k          (s2_is_k_reg[0]),
      .valid         (s2_valid_reg[0]),
      .known         (s2_known_reg[0]),
      .next1_octet   (s2_octet_reg[1]),
      .next1_is_k    (s2_is_k_reg[1]),
      .next1_known   (s2_known_reg[1]),
      .next2_octet   (s1_octet_reg[0]),
      .next2_is_k    (s1_is_k_reg[0]),
      .next2_known   (s1_valid_neg_reg[0] || s1_valid_pos_reg[0]),
      .state_next    (state0),
      .dv_next       (dv0),
      .er_next       (er0),
      .rxd_next      (rxd0),
      .receiving_next(receiving0),
      .config_lo_next(config_lo0),
      .config_done   (config_done0),
      .config_word   (config_word0),
      .rudi_idle     (rudi_idle0),
      .rudi_invalid  (rudi_invalid0)
  );

  sq_pcs_rx_fsm fsm1 (
      .state         (state0),
      .dv            (dv0),
      .er            (er0),
      .rxd           (rxd0),
      .receiving     (receiving0),
      .config_lo     (config_lo0),
      .sync_ok       (s2_sync_reg[1]),
      .even          (1'b0),
      .xmit_data     (xmit_data),
      .xmit_config   (xmit_config),
      .carrier       (1'b0),
      .octet         (s2_octet_reg[1]),
      .is_k          (s2_is_k_reg[1]),
      .valid         (s2_valid_reg[1]),
      .known         (s2_known_reg[1]),
      .next1_octet   (s1_octet_reg[0]),
      .next1_is_k    (s1_is_k_reg[0]),
      .next1_known   (s1_valid_neg_reg[0] || s1_valid_pos_reg[0]),
      .next2_octet   (s1_octet_reg[1]),
      .next2_is_k    (s1_is_k_reg[1]),
      .next2_known   (s1_valid_neg_reg[1] || s1_valid_pos_reg[1]),
      .state_next    (state1),
      .dv_next       (dv1),
      .er_next       (er1),
      .rxd_next      (rxd1),
      .receiving_next(receiving1),
      .config_lo_next(config_lo1),
      .config_done   (config_done1),
      .config_word   (config_word1),
      .rudi_idle     (rudi_idle1),
      .rudi_invalid  (rudi_invalid1)
  );

  always @(posedge clk) begin
    if (rst) begin
      rx_state_reg  <= RX_LINK_FAILED;
      held_dv_reg   <= 1'b0;
      held_er_reg   <= 1'b0;
      held_rxd_reg  <= 8'd0;
      receiving_reg <= 1'b0;
      config_lo_reg <= 8'd0;
      rx_dv_reg     <= 2'b00;
      rx_er_reg     <= 2'b00;
      rxd_reg       <= 16'd0;
      rx_sync_reg   <= 1'b0;
    end else begin
      rx_state_reg  <= state1;
      held_dv_reg   <= dv1;
      held_er_reg   <= er1;
      held_rxd_reg  <= rxd1;
      receiving_reg <= receiving1;
      config_lo_reg <= config_lo1;
      rx_dv_reg     <= {dv1, dv0};
      rx_er_reg     <= {er1, er0};
      rxd_reg       <= {rxd1, rxd0};
      rx_sync_reg   <= s2_sync_reg[1];
    end
  end

  // ---------------------------------------------------------------------------
  // auto-negotiation matches, counted in received /C/ and /I/ ordered sets

  reg  [ 1:0] ability_count_reg;
  reg  [ 1:0] ack_count_reg;
  reg  [ 1:0] idle_count_reg;

  wire        config_done = config_done0 || config_done1;
  wire [15:0] config_word = config_done1 ? config_word1 : config_word0;
  wire        same_ability = ((config_word ^ an_config_word_reg) & 16'hBFFF) == 16'd0;
  wire        same_ack = (config_word == an_config_word_reg) && config_word[14];
  wire        rudi_idle = rudi_idle0 || rudi_idle1;
  wire        rudi_invalid = rudi_invalid0 || rudi_invalid1;

  always @(posedge clk) begin
    if (rst) begin
      an_config_word_reg <= 16'd0;
      ability_count_reg  <= 2'd0;
      ack_count_reg      <= 2'd0;
      idle_count_reg     <= 2'd0;
      an_invalid_reg     <= 1'b0;
    end else begin
      an_invalid_reg <= rudi_invalid;
      if (rudi_invalid) begin
        ability_count_reg <= 2'd0;
        ack_count_reg     <= 2'd0;
        idle_count_reg    <= 2'd0;
      end else if (config_done) begin
        an_config_word_reg <= config_word;
        idle_count_reg <= 2'd0;
        if (!same_ability) begin
          ability_count_reg <= 2'd1;
        end else if (ability_count_reg != 2'd3) begin
          ability_count_reg <= ability_count_reg + 2'd1;
        end
        if (!same_ack) begin
          ack_count_reg <= {1'b0, config_word[14]};
        end else if (ack_count_reg != 2'd3) begin
          ack_count_reg <= ack_count_reg + 2'd1;
        end
      end else if (rudi_idle) begin
        ability_count_reg <= 2'd0;
        ack_count_reg     <= 2'd0;
        if (idle_count_reg != 2'd3) begin
          idle_count_reg <= idle_count_reg + 2'd1;
        end
      end
    end
  end

  assign an_ability_match  = (ability_count_reg == 2'd3);
  assign an_ack_match      = (ack_count_reg == 2'd3);
  assign an_idle_match     = (idle_count_reg == 2'd3);

  assign an_config_word    = an_config_word_reg;
  assign an_invalid        = an_invalid_reg;
  assign code_err_count    = code_err_count_reg;
  assign disp_err_count    = disp_err_count_reg;
  assign rx_dv             = rx_dv_reg;
  assign rx_er             = rx_er_reg;
  assign rx_sync           = rx_sync_reg;
  assign rxd               = rxd_reg;
  assign serdes_rx_bitslip = serdes_rx_bitslip_reg;
  assign sync_lost         = sync_lost_reg;

endmodule
