// Clause 37 auto-negotiation arbitration, base page only, on clk_ref.
// The receive side counts matching /C/ and /I/ ordered sets in its own clock
// and we only see the result, refreshed every few cycles, which is far below
// the link timer. Next pages are not supported, so we always send NP = 0.
module sq_pcs_an #(
    parameter integer LINK_TIMER_CYCLES = 625000
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        cfg_an_enable,
    input  wire        cfg_an_restart,
    input  wire [15:0] cfg_an_ability,
    input  wire        sync_ok,
    input  wire [15:0] rx_config_word,
    input  wire        rx_ability_match,
    input  wire        rx_ack_match,
    input  wire        rx_idle_match,
    input  wire        rx_invalid,
    output wire        xmit_data,
    output wire        xmit_config,
    output wire [15:0] tx_config,
    output wire        an_complete,
    output wire        link_ok,
    output wire [15:0] partner_ability,
    output wire        evt_remote_fault
);

  localparam integer TIMER_W = $clog2(LINK_TIMER_CYCLES + 1);
  localparam [TIMER_W-1:0] TIMER_END = LINK_TIMER_CYCLES[TIMER_W-1:0];

  localparam [2:0] AN_ENABLE = 3'd0;
  localparam [2:0] AN_RESTART = 3'd1;
  localparam [2:0] AN_DISABLE_LINK_OK = 3'd2;
  localparam [2:0] ABILITY_DETECT = 3'd3;
  localparam [2:0] ACKNOWLEDGE_DETECT = 3'd4;
  localparam [2:0] COMPLETE_ACKNOWLEDGE = 3'd5;
  localparam [2:0] IDLE_DETECT = 3'd6;
  localparam [2:0] LINK_OK = 3'd7;

  localparam integer BIT_ACK = 14;
  localparam [15:0] MASK_NO_ACK = 16'hBFFF;
  localparam [15:0] MASK_BASE_PAGE = 16'h3FFF;

  reg evt_remote_fault_reg;
  reg [15:0] tx_config_reg;
  reg [15:0] partner_ability_reg;
  reg xmit_config_reg;
  reg xmit_data_reg;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [TIMER_W-1:0] timer_reg;
  reg [15:0] matched_reg;
  reg enable_reg;

  wire timer_done = (timer_reg == TIMER_END);
  wire rx_zero = (rx_config_word == 16'd0);
  wire consistent = ((rx_config_word ^ matched_reg) & MASK_NO_ACK) == 16'd0;
  // RUDI(INVALID) reaches us late, so with negotiation off a sticky one from the
  // loss of sync would land in AN_DISABLE_LINK_OK. It only restarts negotiation
  // that is enabled.
  wire restart = cfg_an_restart || !sync_ok || (rx_invalid && cfg_an_enable) ||
                 (cfg_an_enable != enable_reg);
  wire               timer_start = (state_next != state_reg) &&
                                   ((state_next == AN_RESTART) ||
                                    (state_next == COMPLETE_ACKNOWLEDGE) ||
                                    (state_next == IDLE_DETECT));

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      AN_ENABLE: begin
        state_next = cfg_an_enable ? AN_RESTART : AN_DISABLE_LINK_OK;
      end

      AN_RESTART: begin
        if (timer_done) state_next = ABILITY_DETECT;
      end

      ABILITY_DETECT: begin
        if (rx_ability_match && !rx_zero) state_next = ACKNOWLEDGE_DETECT;
      end

      ACKNOWLEDGE_DETECT: begin
        if (rx_ack_match && consistent) state_next = COMPLETE_ACKNOWLEDGE;
        else if (rx_ack_match || (rx_ability_match && rx_zero)) state_next = AN_ENABLE;
      end

      COMPLETE_ACKNOWLEDGE: begin
        if (rx_ability_match && rx_zero) state_next = AN_ENABLE;
        else if (timer_done && (!rx_ability_match || !rx_zero)) state_next = IDLE_DETECT;
      end

      IDLE_DETECT: begin
        if (rx_ability_match && rx_zero) state_next = AN_ENABLE;
        else if (rx_idle_match && timer_done) state_next = LINK_OK;
      end

      LINK_OK: begin
        if (rx_ability_match) state_next = AN_ENABLE;
      end

      default: begin
      end
    endcase

    if (restart) begin
      state_next = AN_ENABLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg            <= AN_ENABLE;
      timer_reg            <= {TIMER_W{1'b0}};
      matched_reg          <= 16'd0;
      enable_reg           <= cfg_an_enable;
      partner_ability_reg  <= 16'd0;
      tx_config_reg        <= 16'd0;
      xmit_data_reg        <= 1'b0;
      xmit_config_reg      <= 1'b1;
      evt_remote_fault_reg <= 1'b0;
    end else begin
      state_reg            <= state_next;
      enable_reg           <= cfg_an_enable;
      evt_remote_fault_reg <= 1'b0;

      if (timer_start) begin
        timer_reg <= {TIMER_W{1'b0}};
      end else if (!timer_done) begin
        timer_reg <= timer_reg + 1'b1;
      end

      if (state_reg == ABILITY_DETECT && state_next == ACKNOWLEDGE_DETECT) begin
        matched_reg <= rx_config_word;
      end

      if (state_next == AN_ENABLE) begin
        partner_ability_reg <= 16'd0;
      end else if (state_reg == ACKNOWLEDGE_DETECT && state_next == COMPLETE_ACKNOWLEDGE) begin
        partner_ability_reg  <= rx_config_word;
        evt_remote_fault_reg <= (rx_config_word[13:12] != 2'b00);
      end

      case (state_next)
        AN_ENABLE: begin
          tx_config_reg   <= 16'd0;
          xmit_config_reg <= cfg_an_enable;
          xmit_data_reg   <= 1'b0;
        end
        AN_RESTART: begin
          tx_config_reg   <= 16'd0;
          xmit_config_reg <= 1'b1;
          xmit_data_reg   <= 1'b0;
        end
        ABILITY_DETECT: begin
          tx_config_reg   <= cfg_an_ability & MASK_BASE_PAGE;
          xmit_config_reg <= 1'b1;
          xmit_data_reg   <= 1'b0;
        end
        ACKNOWLEDGE_DETECT, COMPLETE_ACKNOWLEDGE: begin
          tx_config_reg[BIT_ACK] <= 1'b1;
          xmit_config_reg        <= 1'b1;
          xmit_data_reg          <= 1'b0;
        end
        IDLE_DETECT: begin
          xmit_config_reg <= 1'b0;
          xmit_data_reg   <= 1'b0;
        end
        default: begin
          // LINK_OK and AN_DISABLE_LINK_OK
          xmit_config_reg <= 1'b0;
          xmit_data_reg   <= 1'b1;
        end
      endcase
    end
  end

  assign an_complete      = (state_reg == LINK_OK);
  assign link_ok          = (state_reg == LINK_OK) || (state_reg == AN_DISABLE_LINK_OK);

  assign evt_remote_fault = evt_remote_fault_reg;
  assign partner_ability  = partner_ability_reg;
  assign xmit_config      = xmit_config_reg;
  assign xmit_data        = xmit_data_reg;
  assign tx_config        = tx_config_reg;

endmodule
