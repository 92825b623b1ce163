// Transparent clock of the two-port build. Direction d forwards the PTP
// frames that arrive on port d to the MAC TX of port 1 - d and corrects the
// event messages on the way out. This level derives the cycle count, the
// steps and the flushes that both paths share, and keeps the counters.
`include "sq_widths.vh"

module sq_tc (
    input wire clk,
    input wire rst,

    input wire                          cfg_transparent,
    input wire [`SQ_TC_RESIDENCE_W-1:0] cfg_max_residence,
    input wire [                  63:0] cfg_tx_delay,
    input wire [                  63:0] cfg_rx_delay,
    input wire [       `SQ_EPOCH_W-1:0] tod_epoch,

    input wire [                  1:0] s_rx_valid,
    input wire [                  1:0] s_rx_first,
    input wire [                  1:0] s_rx_last,
    input wire [                 31:0] s_rx_data,
    input wire [                  3:0] s_rx_keep,
    input wire [2*`SQ_RX_STATUS_W-1:0] s_rx_status,
    input wire [       2*`SQ_TS_W-1:0] s_rx_ts,
    input wire [    2*`SQ_EPOCH_W-1:0] s_rx_ts_epoch,
    input wire [                  1:0] s_rx_ts_valid,

    input wire [1:0] link_up,

    output wire [ 1:0] m_fwd_valid,
    input  wire [ 1:0] m_fwd_ready,
    output wire [31:0] m_fwd_data,
    output wire [ 1:0] m_fwd_first,
    output wire [ 1:0] m_fwd_last,
    output wire [ 3:0] m_fwd_keep,

    input wire [           1:0] fwd_select,
    input wire [2*`SQ_TS_W-1:0] fwd_egress_ts,

    input  wire        cnt_clear,
    output wire [63:0] cnt_fwd,
    output wire [63:0] cnt_corrected,
    output wire [63:0] cnt_drop_space,
    output wire [63:0] cnt_drop_ts,
    output wire [63:0] cnt_drop_age,
    output wire [63:0] cnt_drop_flush,

    output wire [2*`SQ_TI_W-1:0] sts_residence,
    output wire                  evt_drop
);

  `include "sq_defs.vh"

  localparam integer ADDR_W = 10;
  localparam integer SLOTS_LOG2 = 5;
  localparam integer DIRECTIONS = 2;
  localparam integer COUNT_W = 32;
  localparam integer FLUSH_W = SLOTS_LOG2 + 2;

  // counter kinds, in the order of the outputs
  localparam integer KIND_FWD = 0;
  localparam integer KIND_CORRECTED = 1;
  localparam integer KIND_DROP_SPACE = 2;
  localparam integer KIND_DROP_TS = 3;
  localparam integer KIND_DROP_AGE = 4;
  localparam integer KIND_DROP_FLUSH = 5;
  localparam integer KINDS = 6;

  reg  [SQ_TC_ARRIVAL_W-1:0] cycle_reg;
  reg  [     SQ_EPOCH_W-1:0] epoch_reg;
  reg                        epoch_seen_reg;
  reg  [                1:0] link_up_reg;
  reg                        transparent_reg;
  wire                       step;
  wire                       mode_off;

  wire [     DIRECTIONS-1:0] flush;
  wire [     DIRECTIONS-1:0] inc_fwd;
  wire [     DIRECTIONS-1:0] inc_corrected;
  wire [     DIRECTIONS-1:0] inc_drop_space;
  wire [     DIRECTIONS-1:0] inc_drop_ts;
  wire [     DIRECTIONS-1:0] inc_drop_age;
  wire [        FLUSH_W-1:0] inc_drop_flush  [      0:DIRECTIONS-1];
  wire [     DIRECTIONS-1:0] residence_valid;
  wire [        SQ_TI_W-1:0] residence       [      0:DIRECTIONS-1];
  reg  [        SQ_TI_W-1:0] residence_reg   [      0:DIRECTIONS-1];
  wire [     DIRECTIONS-1:0] drop_any;

  wire [        FLUSH_W-1:0] increment       [0:DIRECTIONS*KINDS-1];
  reg  [        COUNT_W-1:0] count_reg       [0:DIRECTIONS*KINDS-1];

  // cycle count, steps and mode
  always @(posedge clk) begin
    if (rst) begin
      cycle_reg       <= {SQ_TC_ARRIVAL_W{1'b0}};
      epoch_reg       <= {SQ_EPOCH_W{1'b0}};
      epoch_seen_reg  <= 1'b0;
      link_up_reg     <= 2'b00;
      transparent_reg <= 1'b0;
    end else begin
      cycle_reg       <= cycle_reg + 1'b1;
      epoch_reg       <= tod_epoch;
      epoch_seen_reg  <= 1'b1;
      link_up_reg     <= link_up;
      transparent_reg <= cfg_transparent;
    end
  end

  assign step = epoch_seen_reg && (tod_epoch != epoch_reg);

  // A step between the capture of an RX timestamp and the frame's first word
  // on the bus comes before any mark could see it. The timestamp then carries
  // an older epoch, so it enters the path as invalid and its event frame is
  // dropped like one stepped while it waits. The two are a few tens of cycles
  // apart, less than two steps can be, so the compare cannot wrap.
  wire [1:0] ts_usable;

  assign ts_usable[0] = s_rx_ts_valid[0] && (s_rx_ts_epoch[0+:SQ_EPOCH_W] == tod_epoch);
  assign ts_usable[1] = s_rx_ts_valid[1] && (s_rx_ts_epoch[SQ_EPOCH_W+:SQ_EPOCH_W] == tod_epoch);
  assign mode_off = transparent_reg && !cfg_transparent;

  genvar direction;
  genvar kind;
  generate
    for (direction = 0; direction < DIRECTIONS; direction = direction + 1) begin : g_direction
      localparam integer EGRESS = 1 - direction;

      assign flush[direction] = (link_up_reg[EGRESS] && !link_up[EGRESS]) || mode_off;

      // Direction d feeds the MAC TX of port 1 - d, so the stream and the
      // selection of port e belong to direction 1 - e.
      sq_tc_path #(
          .ADDR_W    (ADDR_W),
          .SLOTS_LOG2(SLOTS_LOG2)
      ) path (
          .clk              (clk),
          .rst              (rst),
          .cfg_transparent  (cfg_transparent),
          .cfg_max_residence(cfg_max_residence),
          .cfg_tx_delay     (cfg_tx_delay[32*EGRESS+:32]),
          .cfg_rx_delay     (cfg_rx_delay[32*direction+:32]),
          .egress_link_up   (link_up[EGRESS]),
          .step             (step),
          .cycle            (cycle_reg),
          .flush            (flush[direction]),
          .s_rx_valid       (s_rx_valid[direction]),
          .s_rx_first       (s_rx_first[direction]),
          .s_rx_last        (s_rx_last[direction]),
          .s_rx_data        (s_rx_data[16*direction+:16]),
          .s_rx_keep        (s_rx_keep[2*direction+:2]),
          .s_rx_status      (s_rx_status[SQ_RX_STATUS_W*direction+:SQ_RX_STATUS_W]),
          .s_rx_ts          (s_rx_ts[SQ_TS_W*direction+:SQ_TS_W]),
          .s_rx_ts_valid    (ts_usable[direction]),
          .m_fwd_valid      (m_fwd_valid[EGRESS]),
          .m_fwd_ready      (m_fwd_ready[EGRESS]),
          .m_fwd_data       (m_fwd_data[16*EGRESS+:16]),
          .m_fwd_first      (m_fwd_first[EGRESS]),
          .m_fwd_last       (m_fwd_last[EGRESS]),
          .m_fwd_keep       (m_fwd_keep[2*EGRESS+:2]),
          .fwd_select       (fwd_select[EGRESS]),
          .fwd_egress_ts    (fwd_egress_ts[SQ_TS_W*EGRESS+:SQ_TS_W]),
          .inc_fwd          (inc_fwd[direction]),
          .inc_corrected    (inc_corrected[direction]),
          .inc_drop_space   (inc_drop_space[direction]),
          .inc_drop_ts      (inc_drop_ts[direction]),
          .inc_drop_age     (inc_drop_age[direction]),
          .inc_drop_flush   (inc_drop_flush[direction]),
          .residence_valid  (residence_valid[direction]),
          .residence        (residence[direction]),
          // the observation outputs serve the checkers only
          /* verilator lint_off PINCONNECTEMPTY */
          .frame_count      (),
          .commit_ptr       (),
          .release_ptr      (),
          .reader_held      (),
          .reader_sending   ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign increment[KINDS*direction+KIND_FWD] = {{(FLUSH_W - 1) {1'b0}}, inc_fwd[direction]};
      assign increment[KINDS*direction+KIND_CORRECTED] = {
        {(FLUSH_W - 1) {1'b0}}, inc_corrected[direction]
      };
      assign increment[KINDS*direction+KIND_DROP_SPACE] = {
        {(FLUSH_W - 1) {1'b0}}, inc_drop_space[direction]
      };
      assign increment[KINDS*direction+KIND_DROP_TS] = {
        {(FLUSH_W - 1) {1'b0}}, inc_drop_ts[direction]
      };
      assign increment[KINDS*direction+KIND_DROP_AGE] = {
        {(FLUSH_W - 1) {1'b0}}, inc_drop_age[direction]
      };
      assign increment[KINDS*direction+KIND_DROP_FLUSH] = inc_drop_flush[direction];

      assign drop_any[direction] = inc_drop_space[direction] || inc_drop_ts[direction] ||
          inc_drop_age[direction] || (inc_drop_flush[direction] != {FLUSH_W{1'b0}});

      // last residence added
      always @(posedge clk) begin
        if (rst) begin
          residence_reg[direction] <= {SQ_TI_W{1'b0}};
        end else if (residence_valid[direction]) begin
          residence_reg[direction] <= residence[direction];
        end
      end

      assign sts_residence[SQ_TI_W*direction+:SQ_TI_W] = residence_reg[direction];

      // Saturating counters. A flush can drop many frames in one cycle, so a
      // counter adds its increment rather than 1.
      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        wire [COUNT_W:0] sum;

        assign sum = {1'b0, count_reg[KINDS*direction+kind]} +
            {{(COUNT_W + 1 - FLUSH_W) {1'b0}}, increment[KINDS*direction+kind]};

        always @(posedge clk) begin
          if (rst) begin
            count_reg[KINDS*direction+kind] <= {COUNT_W{1'b0}};
          end else if (cnt_clear) begin
            count_reg[KINDS*direction+kind] <= {
              {(COUNT_W - FLUSH_W) {1'b0}}, increment[KINDS*direction+kind]
            };
          end else if (sum[COUNT_W]) begin
            count_reg[KINDS*direction+kind] <= {COUNT_W{1'b1}};
          end else begin
            count_reg[KINDS*direction+kind] <= sum[COUNT_W-1:0];
          end
        end
      end

      assign cnt_fwd[COUNT_W*direction+:COUNT_W] = count_reg[KINDS*direction+KIND_FWD];
      assign cnt_corrected[COUNT_W*direction+:COUNT_W] = count_reg[KINDS*direction+KIND_CORRECTED];
      assign cnt_drop_space[COUNT_W*direction+:COUNT_W] =
          count_reg[KINDS*direction+KIND_DROP_SPACE];
      assign cnt_drop_ts[COUNT_W*direction+:COUNT_W] = count_reg[KINDS*direction+KIND_DROP_TS];
      assign cnt_drop_age[COUNT_W*direction+:COUNT_W] = count_reg[KINDS*direction+KIND_DROP_AGE];
      assign cnt_drop_flush[COUNT_W*direction+:COUNT_W] =
          count_reg[KINDS*direction+KIND_DROP_FLUSH];
    end
  endgenerate

  // registered, so the pulse comes with the counter that shows the drop
  reg evt_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      evt_drop_reg <= 1'b0;
    end else begin
      evt_drop_reg <= |drop_any;
    end
  end

  assign evt_drop = evt_drop_reg;

endmodule
