// Master side of one port. Two interval timers raise Sync and Announce, a
// Sync's TX completion turns into its Follow_Up, and every timestamped
// Delay_Req is answered through a four-entry Delay_Resp queue. The pending
// messages go to the builder one at a time, Follow_Up first, then Delay_Resp,
// Sync and Announce, and the next Sync waits until the Follow_Up of the
// previous one has gone or that Sync was aborted.

`include "sq_widths.vh"

module sq_ptp_master (
    input wire clk,
    input wire rst,

    input wire [`SQ_PS_W-1:0] port_state,
    input wire [31:0] cfg_sync_interval,
    input wire [31:0] cfg_announce_interval,

    input wire                     msg_valid,
    input wire [              3:0] msg_type,
    input wire [             15:0] msg_seq,
    input wire [`SQ_PORT_ID_W-1:0] msg_source,
    input wire [     `SQ_TI_W-1:0] msg_correction,
    input wire [     `SQ_TS_W-1:0] msg_rx_ts,
    input wire                     msg_rx_ts_valid,

    input wire                 tx_cpl_valid,
    input wire [`SQ_TAG_W-1:0] tx_cpl_tag,
    input wire                 tx_cpl_abort,
    input wire [ `SQ_TS_W-1:0] tx_cpl_ts,

    output reg                      req_valid,
    input  wire                     req_ready,
    output reg  [              3:0] req_type,
    output reg  [             15:0] req_seq,
    output reg                      req_tag_valid,
    output wire [    `SQ_TAG_W-1:0] req_tag,
    output reg  [    `SQ_SEC_W-1:0] req_ts_sec,
    output reg  [     `SQ_NS_W-1:0] req_ts_ns,
    output reg  [     `SQ_TI_W-1:0] req_correction,
    output reg  [`SQ_PORT_ID_W-1:0] req_requesting,

    output wire dresp_drop,
    output wire [2:0] dresp_level
);

  `include "sq_defs.vh"

  localparam integer QUEUE_ADDR_W = 2;
  localparam integer QUEUE_W = SQ_PORT_ID_W + 16 + SQ_SEC_W + SQ_NS_W + SQ_TI_W;

  // Sync tags are 0 to 3, Delay_Req tags of the slave side 4 to 7
  localparam SYNC_TAG_MSB = 1'b0;

  reg                     dresp_drop_reg;
  reg  [             2:0] dresp_level_reg;

  wire                    master_mode = port_state == SQ_PS_MASTER;

  // timers
  reg  [            31:0] sync_timer_reg;
  reg                     sync_due_reg;
  reg  [            31:0] announce_timer_reg;
  reg                     announce_due_reg;

  // Sync and Follow_Up
  reg                     sync_wait_cpl_reg;
  reg  [             1:0] sync_tag_reg;
  reg  [            15:0] sync_next_seq_reg;
  reg  [            15:0] sync_sent_seq_reg;
  reg                     follow_up_pending_reg;
  reg  [     SQ_TS_W-1:0] t1_reg;
  reg  [            15:0] announce_seq_reg;

  // Delay_Resp queue
  wire                    queue_wr_valid;
  wire                    queue_wr_ready;
  wire [     QUEUE_W-1:0] queue_wr_data;
  wire                    queue_rd_valid;
  wire                    queue_rd_ready;
  wire [     QUEUE_W-1:0] queue_rd_data;
  wire [  QUEUE_ADDR_W:0] queue_level;

  wire [SQ_PORT_ID_W-1:0] queue_requesting;
  wire [            15:0] queue_seq;
  wire [    SQ_SEC_W-1:0] queue_sec;
  wire [     SQ_NS_W-1:0] queue_ns;
  wire [     SQ_TI_W-1:0] queue_correction;

  assign req_tag = {SYNC_TAG_MSB, sync_tag_reg};

  wire sync_cpl = tx_cpl_valid && sync_wait_cpl_reg && tx_cpl_tag == {SYNC_TAG_MSB, sync_tag_reg};
  wire sync_ready = sync_due_reg && !sync_wait_cpl_reg;
  wire accept = req_valid && req_ready;

  // request selection
  localparam [1:0] PICK_FOLLOW_UP = 2'd0;
  localparam [1:0] PICK_DELAY_RESP = 2'd1;
  localparam [1:0] PICK_SYNC = 2'd2;
  localparam [1:0] PICK_ANNOUNCE = 2'd3;

  reg [1:0] pick;
  always @(*) begin
    req_valid      = 1'b1;
    pick           = PICK_ANNOUNCE;
    req_type       = SQ_MSG_ANNOUNCE;
    req_seq        = announce_seq_reg;
    req_tag_valid  = 1'b0;
    req_ts_sec     = t1_reg[SQ_TS_W-1:SQ_TS_SEC_LSB];
    req_ts_ns      = t1_reg[SQ_TS_SEC_LSB-1:SQ_TS_NS_LSB];
    req_correction = {SQ_TI_W{1'b0}};
    req_requesting = queue_requesting;
    if (follow_up_pending_reg) begin
      pick           = PICK_FOLLOW_UP;
      req_type       = SQ_MSG_FOLLOW_UP;
      req_seq        = sync_sent_seq_reg;
      req_correction = {{(SQ_TI_W - SQ_FRAC_W) {1'b0}}, t1_reg[SQ_FRAC_W-1:0]};
    end else if (queue_rd_valid && master_mode) begin
      pick           = PICK_DELAY_RESP;
      req_type       = SQ_MSG_DELAY_RESP;
      req_seq        = queue_seq;
      req_ts_sec     = queue_sec;
      req_ts_ns      = queue_ns;
      req_correction = queue_correction;
    end else if (sync_ready) begin
      pick          = PICK_SYNC;
      req_type      = SQ_MSG_SYNC;
      req_seq       = sync_next_seq_reg;
      req_tag_valid = 1'b1;
    end else begin
      req_valid = announce_due_reg;
    end
  end

  // interval timers, restarted on entry so that the first Sync and Announce go at once
  always @(posedge clk) begin
    if (rst || !master_mode) begin
      sync_timer_reg     <= 32'd0;
      sync_due_reg       <= 1'b0;
      announce_timer_reg <= 32'd0;
      announce_due_reg   <= 1'b0;
    end else begin
      if (sync_timer_reg == 32'd0) begin
        sync_timer_reg <= cfg_sync_interval - 32'd1;
        sync_due_reg   <= 1'b1;
      end else begin
        sync_timer_reg <= sync_timer_reg - 32'd1;
      end
      if (accept && pick == PICK_SYNC) begin
        sync_due_reg <= 1'b0;
      end

      if (announce_timer_reg == 32'd0) begin
        announce_timer_reg <= cfg_announce_interval - 32'd1;
        announce_due_reg   <= 1'b1;
      end else begin
        announce_timer_reg <= announce_timer_reg - 32'd1;
      end
      if (accept && pick == PICK_ANNOUNCE) begin
        announce_due_reg <= 1'b0;
      end
    end
  end

  // Sync in flight, Follow_Up and sequence numbers
  always @(posedge clk) begin
    if (rst) begin
      sync_wait_cpl_reg     <= 1'b0;
      sync_tag_reg          <= 2'd0;
      sync_next_seq_reg     <= 16'd0;
      sync_sent_seq_reg     <= 16'd0;
      follow_up_pending_reg <= 1'b0;
      announce_seq_reg      <= 16'd0;
    end else begin
      if (accept && pick == PICK_SYNC) begin
        sync_wait_cpl_reg <= 1'b1;
        sync_sent_seq_reg <= sync_next_seq_reg;
        sync_next_seq_reg <= sync_next_seq_reg + 16'd1;
      end
      if (accept && pick == PICK_ANNOUNCE) begin
        announce_seq_reg <= announce_seq_reg + 16'd1;
      end

      // the tag moves on only after its completion, so it is never reused early
      if (sync_cpl) begin
        sync_wait_cpl_reg <= 1'b0;
        sync_tag_reg      <= sync_tag_reg + 2'd1;
      end

      if (sync_cpl && !tx_cpl_abort && master_mode) begin
        follow_up_pending_reg <= 1'b1;
      end else if ((accept && pick == PICK_FOLLOW_UP) || !master_mode) begin
        follow_up_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sync_cpl) begin
      t1_reg <= tx_cpl_ts;
    end
  end

  // Delay_Resp queue, the sub-ns part of t4 leaves the correction as 1588 asks
  wire is_delay_req = msg_valid && msg_type == SQ_MSG_DELAY_REQ && master_mode && msg_rx_ts_valid;
  wire [SQ_TI_W-1:0] t4_fraction = {{(SQ_TI_W - SQ_FRAC_W) {1'b0}}, msg_rx_ts[SQ_FRAC_W-1:0]};

  assign queue_wr_valid = is_delay_req;
  assign queue_wr_data = {
    msg_source,
    msg_seq,
    msg_rx_ts[SQ_TS_W-1:SQ_TS_SEC_LSB],
    msg_rx_ts[SQ_TS_SEC_LSB-1:SQ_TS_NS_LSB],
    msg_correction - t4_fraction
  };
  assign {queue_requesting, queue_seq, queue_sec, queue_ns, queue_correction} = queue_rd_data;

  // leftover answers are drained once the port is no longer master
  assign queue_rd_ready = queue_rd_valid && ((accept && pick == PICK_DELAY_RESP) || !master_mode);

  sq_sync_fifo #(
      .WIDTH (QUEUE_W),
      .ADDR_W(QUEUE_ADDR_W)
  ) dresp_queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(queue_wr_valid),
      .wr_ready(queue_wr_ready),
      .wr_data (queue_wr_data),
      .rd_valid(queue_rd_valid),
      .rd_ready(queue_rd_ready),
      .rd_data (queue_rd_data),
      .level   (queue_level)
  );

  always @(posedge clk) begin
    if (rst) begin
      dresp_drop_reg  <= 1'b0;
      dresp_level_reg <= 3'd0;
    end else begin
      dresp_drop_reg  <= is_delay_req && !queue_wr_ready;
      dresp_level_reg <= queue_level;
    end
  end

  assign dresp_drop  = dresp_drop_reg;
  assign dresp_level = dresp_level_reg;

endmodule
