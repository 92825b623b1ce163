// 1000BASE-X PCS of one port: transmit and auto-negotiation on clk_ref,
// receive on the recovered clock. The receive side keeps a running summary
// (sync, bit-slide, negotiation matches and error deltas) that one handshake
// carries to clk_ref over and over. A level from the receive side tells the
// reference side when the receive logic is in reset, so the link drops at
// once and a stale summary cannot bring it back.
`include "sq_widths.vh"

module sq_pcs #(
    parameter integer LINK_TIMER_CYCLES = 625000
) (
    input  wire                   clk_ref,
    input  wire                   rst_ref,
    input  wire                   por_ref,
    input  wire                   clk_rx,
    input  wire                   rst_rx,
    input  wire                   por_rx,
    input  wire [            1:0] tx_en,
    input  wire [            1:0] tx_er,
    input  wire [           15:0] txd,
    output wire [           19:0] serdes_tx_data,
    input  wire [           19:0] serdes_rx_data,
    output wire                   serdes_rx_bitslip,
    output wire [            1:0] rx_dv,
    output wire [            1:0] rx_er,
    output wire [           15:0] rxd,
    output wire [`SQ_SLIDE_W-1:0] rx_bitslide,
    output wire                   rx_sync,
    input  wire                   cfg_an_enable,
    input  wire                   cfg_an_restart,
    input  wire [           15:0] cfg_an_ability,
    input  wire                   cnt_clear,
    output wire                   sts_link_up,
    output wire                   sts_sync,
    output wire [`SQ_SLIDE_W-1:0] sts_bitslide,
    output wire                   sts_an_complete,
    output wire [           15:0] sts_an_partner,
    output wire [           31:0] cnt_code_err,
    output wire [           31:0] cnt_disp_err,
    output wire [           31:0] cnt_loss_of_sync,
    output wire                   evt_link_down,
    output wire                   evt_link_up,
    output wire                   evt_loss_of_sync,
    output wire                   evt_remote_fault,
    output wire [           31:0] evt_remote_fault_data,
    output wire                   evt_slide_change,
    output wire [           31:0] evt_slide_change_data
);

  `include "sq_defs.vh"

  localparam integer DELTA_W = 8;
  localparam [DELTA_W-1:0] DELTA_MAX = {DELTA_W{1'b1}};
  // the receive side reports itself alive this many cycles after its reset,
  // which outlasts any summary still in flight from before the reset
  localparam integer ALIVE_DELAY = 8;
  localparam integer SUMMARY_W = 1 + SQ_SLIDE_W + 16 + 4 + 3 * DELTA_W;

  function [DELTA_W-1:0] delta_add;
    input [DELTA_W-1:0] base;
    input [1:0] inc;
    reg [DELTA_W:0] sum;
    begin
      sum       = {1'b0, base} + {{(DELTA_W - 1) {1'b0}}, inc};
      delta_add = sum[DELTA_W] ? DELTA_MAX : sum[DELTA_W-1:0];
    end
  endfunction

  function [31:0] count_add;
    input [31:0] base;
    input [DELTA_W:0] inc;
    reg [32:0] sum;
    begin
      sum       = {1'b0, base} + {{(32 - DELTA_W) {1'b0}}, inc};
      count_add = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // reference side: transmit and auto-negotiation

  wire        xmit_data;
  wire        xmit_config;
  wire [15:0] tx_config;
  wire        an_link_ok;
  wire        an_complete;
  wire [15:0] an_partner;
  wire        ref_sync;
  wire        ref_invalid;

  reg  [15:0] snap_word_reg;
  reg         snap_ability_reg;
  reg         snap_ack_reg;
  reg         snap_idle_reg;

  sq_pcs_tx tx (
      .clk           (clk_ref),
      .rst           (rst_ref),
      .tx_en         (tx_en),
      .tx_er         (tx_er),
      .txd           (txd),
      .xmit_data     (xmit_data),
      .xmit_config   (xmit_config),
      .tx_config     (tx_config),
      .serdes_tx_data(serdes_tx_data)
  );

  sq_pcs_an #(
      .LINK_TIMER_CYCLES(LINK_TIMER_CYCLES)
  ) an (
      .clk             (clk_ref),
      .rst             (rst_ref),
      .cfg_an_enable   (cfg_an_enable),
      .cfg_an_restart  (cfg_an_restart),
      .cfg_an_ability  (cfg_an_ability),
      .sync_ok         (ref_sync),
      .rx_config_word  (snap_word_reg),
      .rx_ability_match(snap_ability_reg),
      .rx_ack_match    (snap_ack_reg),
      .rx_idle_match   (snap_idle_reg),
      .rx_invalid      (ref_invalid),
      .xmit_data       (xmit_data),
      .xmit_config     (xmit_config),
      .tx_config       (tx_config),
      .an_complete     (an_complete),
      .link_ok         (an_link_ok),
      .partner_ability (an_partner),
      .evt_remote_fault(evt_remote_fault)
  );

  assign evt_remote_fault_data = {16'd0, an_partner};

  // ---------------------------------------------------------------------------
  // receive side

  wire [ 1:0] rx_xmit;
  wire [ 1:0] code_err_count;
  wire [ 1:0] disp_err_count;
  wire        sync_lost;
  wire [15:0] an_config_word;
  wire        an_ability_match;
  wire        an_ack_match;
  wire        an_idle_match;
  wire        an_invalid;

  // xmit moves CONFIG, IDLE, DATA and back to CONFIG, so a one-cycle mix of
  // the two bits can appear on the jump from DATA, and CONFIG wins it
  sq_sync_level #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) xmit_sync (
      .clk(clk_rx),
      .rst(rst_rx),
      .d  ({xmit_data, xmit_config}),
      .q  (rx_xmit)
  );

  sq_pcs_rx rx (
      .clk              (clk_rx),
      .rst              (rst_rx),
      .serdes_rx_data   (serdes_rx_data),
      .serdes_rx_bitslip(serdes_rx_bitslip),
      .xmit_data        (rx_xmit[1] && !rx_xmit[0]),
      .xmit_config      (rx_xmit[0]),
      .rx_dv            (rx_dv),
      .rx_er            (rx_er),
      .rxd              (rxd),
      .rx_sync          (rx_sync),
      .rx_bitslide      (rx_bitslide),
      .code_err_count   (code_err_count),
      .disp_err_count   (disp_err_count),
      .sync_lost        (sync_lost),
      .an_config_word   (an_config_word),
      .an_ability_match (an_ability_match),
      .an_ack_match     (an_ack_match),
      .an_idle_match    (an_idle_match),
      .an_invalid       (an_invalid)
  );

  // summary and error deltas

  reg [3:0] alive_count_reg;
  reg alive_reg;
  reg [DELTA_W-1:0] code_delta_reg;
  reg [DELTA_W-1:0] disp_delta_reg;
  reg [DELTA_W-1:0] loss_delta_reg;
  reg invalid_seen_reg;
  wire summary_ready;

  wire [SUMMARY_W-1:0] summary = {
    rx_sync,
    rx_bitslide,
    an_config_word,
    an_ability_match,
    an_ack_match,
    an_idle_match,
    invalid_seen_reg,
    code_delta_reg,
    disp_delta_reg,
    loss_delta_reg
  };

  always @(posedge clk_rx) begin
    if (rst_rx) begin
      alive_count_reg  <= 4'd0;
      alive_reg        <= 1'b0;
      code_delta_reg   <= {DELTA_W{1'b0}};
      disp_delta_reg   <= {DELTA_W{1'b0}};
      loss_delta_reg   <= {DELTA_W{1'b0}};
      invalid_seen_reg <= 1'b0;
    end else begin
      if (alive_count_reg != ALIVE_DELAY[3:0]) begin
        alive_count_reg <= alive_count_reg + 4'd1;
      end
      alive_reg <= (alive_count_reg == ALIVE_DELAY[3:0]);

      // the word taken this cycle holds the old deltas, so restart from this
      // cycle's events
      if (summary_ready) begin
        code_delta_reg   <= {{(DELTA_W - 2) {1'b0}}, code_err_count};
        disp_delta_reg   <= {{(DELTA_W - 2) {1'b0}}, disp_err_count};
        loss_delta_reg   <= {{(DELTA_W - 1) {1'b0}}, sync_lost};
        invalid_seen_reg <= an_invalid;
      end else begin
        code_delta_reg   <= delta_add(code_delta_reg, code_err_count);
        disp_delta_reg   <= delta_add(disp_delta_reg, disp_err_count);
        loss_delta_reg   <= delta_add(loss_delta_reg, {1'b0, sync_lost});
        invalid_seen_reg <= invalid_seen_reg || an_invalid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // crossing to the reference side

  wire                 summary_valid;
  wire [SUMMARY_W-1:0] summary_data;
  wire                 alive_ref;

  sq_sync_handshake #(
      .WIDTH(SUMMARY_W)
  ) summary_sync (
      .src_clk  (clk_rx),
      .src_rst  (rst_rx),
      .src_por  (por_rx),
      .src_valid(1'b1),
      .src_ready(summary_ready),
      .src_data (summary),
      .dst_clk  (clk_ref),
      .dst_rst  (rst_ref),
      .dst_por  (por_ref),
      .dst_valid(summary_valid),
      .dst_data (summary_data)
  );

  sq_sync_level #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) alive_sync (
      .clk(clk_ref),
      .rst(rst_ref),
      .d  (alive_reg),
      .q  (alive_ref)
  );

  wire dst_sync = summary_data[SUMMARY_W-1];
  wire [SQ_SLIDE_W-1:0] dst_slide = summary_data[SUMMARY_W-2-:SQ_SLIDE_W];
  wire [15:0] dst_word = summary_data[3*DELTA_W+4+:16];
  wire dst_ability = summary_data[3*DELTA_W+3];
  wire dst_ack = summary_data[3*DELTA_W+2];
  wire dst_idle = summary_data[3*DELTA_W+1];
  wire dst_invalid = summary_data[3*DELTA_W];
  wire [DELTA_W-1:0] dst_code = summary_data[2*DELTA_W+:DELTA_W];
  wire [DELTA_W-1:0] dst_disp = summary_data[DELTA_W+:DELTA_W];
  wire [DELTA_W-1:0] dst_loss = summary_data[0+:DELTA_W];

  // ---------------------------------------------------------------------------
  // reference-side status

  reg alive_ref_reg;
  reg sync_reg;
  reg [SQ_SLIDE_W-1:0] slide_reg;
  reg [SQ_SLIDE_W-1:0] last_slide_reg;
  reg link_up_reg;
  reg invalid_reg;
  reg evt_link_down_reg;
  reg evt_link_up_reg;
  reg evt_loss_of_sync_reg;
  reg evt_slide_change_reg;
  reg [31:0] evt_slide_change_data_reg;

  wire update = summary_valid && alive_ref;
  wire alive_fall = alive_ref_reg && !alive_ref;
  wire sync_next = alive_ref && (update ? (dst_sync && dst_loss == {DELTA_W{1'b0}}) : sync_reg);
  wire link_up_next = sync_reg && an_link_ok;

  always @(posedge clk_ref) begin
    if (rst_ref) begin
      alive_ref_reg             <= 1'b0;
      sync_reg                  <= 1'b0;
      slide_reg                 <= {SQ_SLIDE_W{1'b0}};
      last_slide_reg            <= {SQ_SLIDE_W{1'b0}};
      snap_word_reg             <= 16'd0;
      snap_ability_reg          <= 1'b0;
      snap_ack_reg              <= 1'b0;
      snap_idle_reg             <= 1'b0;
      invalid_reg               <= 1'b0;
      link_up_reg               <= 1'b0;
      evt_link_down_reg         <= 1'b0;
      evt_link_up_reg           <= 1'b0;
      evt_loss_of_sync_reg      <= 1'b0;
      evt_slide_change_reg      <= 1'b0;
      evt_slide_change_data_reg <= 32'd0;
    end else begin
      alive_ref_reg <= alive_ref;
      sync_reg      <= sync_next;
      invalid_reg   <= update && dst_invalid;

      if (!alive_ref) begin
        snap_ability_reg <= 1'b0;
        snap_ack_reg     <= 1'b0;
        snap_idle_reg    <= 1'b0;
      end else if (update) begin
        slide_reg        <= dst_slide;
        snap_word_reg    <= dst_word;
        snap_ability_reg <= dst_ability;
        snap_ack_reg     <= dst_ack;
        snap_idle_reg    <= dst_idle;
      end

      evt_slide_change_reg <= 1'b0;
      if (sync_next && !sync_reg) begin
        last_slide_reg <= update ? dst_slide : slide_reg;
        if ((update ? dst_slide : slide_reg) != last_slide_reg) begin
          evt_slide_change_reg <= 1'b1;
          evt_slide_change_data_reg <= {
            19'd0, last_slide_reg, 3'd0, update ? dst_slide : slide_reg
          };
        end
      end

      link_up_reg <= link_up_next;
      evt_link_up_reg <= link_up_next && !link_up_reg;
      evt_link_down_reg <= !link_up_next && link_up_reg;
      evt_loss_of_sync_reg <= (summary_valid && dst_loss != {DELTA_W{1'b0}}) || (alive_fall && sync_reg);
    end
  end

  assign ref_sync              = sync_reg;
  assign ref_invalid           = invalid_reg;
  assign sts_sync              = sync_reg;
  assign sts_bitslide          = slide_reg;
  assign sts_link_up           = link_up_reg;
  assign sts_an_complete       = an_complete && sync_reg;
  assign sts_an_partner        = an_partner;

  assign evt_link_down         = evt_link_down_reg;
  assign evt_link_up           = evt_link_up_reg;
  assign evt_loss_of_sync      = evt_loss_of_sync_reg;
  assign evt_slide_change      = evt_slide_change_reg;
  assign evt_slide_change_data = evt_slide_change_data_reg;

  // ---------------------------------------------------------------------------
  // counters

  reg [31:0] cnt_code_err_reg;
  reg [31:0] cnt_disp_err_reg;
  reg [31:0] cnt_loss_of_sync_reg;

  wire [DELTA_W:0] loss_inc = {1'b0, summary_valid ? dst_loss : {DELTA_W{1'b0}}} +
                              {{DELTA_W{1'b0}}, alive_fall && sync_reg};

  always @(posedge clk_ref) begin
    if (rst_ref) begin
      cnt_code_err_reg     <= 32'd0;
      cnt_disp_err_reg     <= 32'd0;
      cnt_loss_of_sync_reg <= 32'd0;
    end else begin
      cnt_code_err_reg <= count_add(
          cnt_clear ? 32'd0 : cnt_code_err_reg, {1'b0, summary_valid ? dst_code : {DELTA_W{1'b0}}}
      );
      cnt_disp_err_reg <= count_add(
          cnt_clear ? 32'd0 : cnt_disp_err_reg, {1'b0, summary_valid ? dst_disp : {DELTA_W{1'b0}}}
      );
      cnt_loss_of_sync_reg <= count_add(cnt_clear ? 32'd0 : cnt_loss_of_sync_reg, loss_inc);
    end
  end

  assign cnt_code_err     = cnt_code_err_reg;
  assign cnt_disp_err     = cnt_disp_err_reg;
  assign cnt_loss_of_sync = cnt_loss_of_sync_reg;

endmodule
