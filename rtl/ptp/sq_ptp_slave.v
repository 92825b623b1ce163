// Slave side of one port. The parent's Sync is kept in a record of its own
// and paired with its Follow_Up whatever other masters send in between, while
// four more records, one per other source, pair the Syncs of other masters for
// port selection.
// While the port is UNCALIBRATED or SLAVE, a parent pair goes to the delay
// engine and arms the Delay_Req timer, and the Delay_Resp that names our port
// and sequenceId closes the exchange. Lost Follow_Ups and Sync sequence gaps
// of the parent are reported as events.

`include "sq_widths.vh"

module sq_ptp_slave #(
    parameter integer PORT = 0
) (
    input wire clk,
    input wire rst,

    input wire [`SQ_PS_W-1:0] port_state,
    input wire [`SQ_PORT_ID_W-1:0] parent_port_id,
    input wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input wire [31:0] cfg_sync_interval,
    input wire [31:0] cfg_delay_req_delay,

    input wire                     msg_valid,
    input wire [              3:0] msg_type,
    input wire [             15:0] msg_seq,
    input wire [`SQ_PORT_ID_W-1:0] msg_source,
    input wire [     `SQ_TI_W-1:0] msg_correction,
    input wire [    `SQ_SEC_W-1:0] msg_ts_sec,
    input wire [             31:0] msg_ts_ns,
    input wire [`SQ_PORT_ID_W-1:0] msg_requesting,
    input wire [     `SQ_TS_W-1:0] msg_rx_ts,
    input wire [  `SQ_EPOCH_W-1:0] msg_rx_epoch,
    input wire                     msg_rx_ts_valid,

    input wire                   tx_cpl_valid,
    input wire [  `SQ_TAG_W-1:0] tx_cpl_tag,
    input wire                   tx_cpl_abort,
    input wire [   `SQ_TS_W-1:0] tx_cpl_ts,
    input wire [`SQ_EPOCH_W-1:0] tx_cpl_epoch,

    output wire                 dreq_valid,
    input  wire                 dreq_ready,
    output wire [         15:0] dreq_seq,
    output wire [`SQ_TAG_W-1:0] dreq_tag,

    output wire                            xr_valid,
    output wire                            xr_kind,
    output wire [`SQ_SEC_W + `SQ_NS_W-1:0] xr_master_ts,
    output wire [            `SQ_TS_W-1:0] xr_slave_ts,
    output wire [         `SQ_EPOCH_W-1:0] xr_slave_epoch,
    output wire [            `SQ_TI_W-1:0] xr_correction,

    output wire                     sync_seen_valid,
    output wire [`SQ_PORT_ID_W-1:0] sync_seen_src,
    output wire                     sync_pair_valid,
    output wire [`SQ_PORT_ID_W-1:0] sync_pair_src,

    output wire        evt_followup_lost,
    output wire [31:0] evt_followup_lost_data,
    output wire        evt_seq_gap,
    output wire [31:0] evt_seq_gap_data,
    output wire        evt_delay_resp_lost
);

  `include "sq_defs.vh"

  localparam [15:0] PORT_NUMBER = 16'd1 + PORT[15:0];
  localparam [31:0] NS_LIMIT = {2'b00, SQ_NS_PER_SEC};

  // as many as a port's foreign-master table holds
  // The record selection below (oldest, free, hit_index) is written for four.
  localparam integer OTHER_RECORDS = 4;

  // Delay_Req tags are 4 to 7, Sync tags of the master side 0 to 3
  localparam DREQ_TAG_MSB = 1'b1;

  reg evt_delay_resp_lost_reg;
  reg evt_followup_lost_reg;
  reg [31:0] evt_followup_lost_data_reg;
  reg evt_seq_gap_reg;
  reg [31:0] evt_seq_gap_data_reg;
  reg [`SQ_PORT_ID_W-1:0] sync_pair_src_reg;
  reg sync_pair_valid_reg;
  reg [`SQ_PORT_ID_W-1:0] sync_seen_src_reg;
  reg sync_seen_valid_reg;
  reg [`SQ_TI_W-1:0] xr_correction_reg;
  reg xr_kind_reg;
  reg [`SQ_SEC_W + `SQ_NS_W-1:0] xr_master_ts_reg;
  reg [`SQ_EPOCH_W-1:0] xr_slave_epoch_reg;
  reg [`SQ_TS_W-1:0] xr_slave_ts_reg;
  reg xr_valid_reg;

  wire slave_mode = port_state == SQ_PS_UNCALIBRATED || port_state == SQ_PS_SLAVE;
  wire [SQ_PORT_ID_W-1:0] own_port_id = {cfg_clock_identity, PORT_NUMBER};
  wire ts_ok = msg_ts_ns < NS_LIMIT;

  // parent Sync record
  reg parent_active_reg;
  reg parent_stored_reg;
  reg [SQ_PORT_ID_W-1:0] parent_source_reg;
  reg [15:0] parent_seq_reg;
  reg [SQ_TS_W-1:0] parent_t2_reg;
  reg [SQ_EPOCH_W-1:0] parent_epoch_reg;
  reg parent_t2_valid_reg;
  reg [SQ_TI_W-1:0] parent_correction_reg;
  reg [31:0] parent_timer_reg;

  // Syncs of other sources, one record each
  reg [OTHER_RECORDS-1:0] other_active_reg;
  reg [OTHER_RECORDS*SQ_PORT_ID_W-1:0] other_source_reg;
  reg [OTHER_RECORDS*16-1:0] other_seq_reg;
  reg [OTHER_RECORDS*32-1:0] other_timer_reg;

  // Delay_Req in flight and its answer
  reg dreq_armed_reg;
  reg [31:0] dreq_timer_reg;
  reg dreq_due_reg;
  reg dreq_wait_cpl_reg;
  reg [1:0] dreq_tag_reg;
  reg [15:0] dreq_next_seq_reg;
  reg [15:0] dreq_sent_seq_reg;
  reg resp_wait_reg;
  reg [SQ_TS_W-1:0] t3_reg;
  reg [SQ_EPOCH_W-1:0] t3_epoch_reg;

  wire is_sync = msg_valid && msg_type == SQ_MSG_SYNC;
  wire is_follow_up = msg_valid && msg_type == SQ_MSG_FOLLOW_UP;
  wire is_delay_resp = msg_valid && msg_type == SQ_MSG_DELAY_RESP;

  wire sync_from_parent = slave_mode && msg_source == parent_port_id;
  wire parent_sync = is_sync && sync_from_parent;
  wire other_sync = is_sync && !sync_from_parent;
  wire parent_moved = parent_port_id != parent_source_reg;
  wire watched = parent_active_reg && slave_mode && !parent_moved;
  wire parent_timeout = parent_active_reg && parent_timer_reg == 32'd0;
  wire [15:0] seq_expected = parent_seq_reg + 16'd1;
  wire gap = parent_sync && parent_stored_reg && msg_source == parent_source_reg &&
      msg_seq != seq_expected;

  wire parent_pair = is_follow_up && parent_active_reg && msg_source == parent_source_reg &&
      msg_seq == parent_seq_reg && ts_ok;

  // other records: the source's own record, else a free one, else the oldest
  wire [OTHER_RECORDS-1:0] other_hit;
  wire [OTHER_RECORDS-1:0] other_timeout;
  wire [OTHER_RECORDS-1:0] other_pair_hit;
  wire [31:0] other_timer[0:OTHER_RECORDS-1];

  genvar record;
  generate
    for (record = 0; record < OTHER_RECORDS; record = record + 1) begin : g_other
      assign other_timer[record] = other_timer_reg[record*32+:32];
      assign other_hit[record] = other_active_reg[record] &&
          other_source_reg[record*SQ_PORT_ID_W+:SQ_PORT_ID_W] == msg_source;
      assign other_timeout[record] = other_active_reg[record] && other_timer[record] == 32'd0;
      assign other_pair_hit[record] = is_follow_up && other_hit[record] &&
          other_seq_reg[record*16+:16] == msg_seq && ts_ok;
    end
  endgenerate

  wire older_01 = other_timer[1] < other_timer[0];
  wire older_23 = other_timer[3] < other_timer[2];
  wire [31:0] oldest_timer_01 = older_01 ? other_timer[1] : other_timer[0];
  wire [31:0] oldest_timer_23 = older_23 ? other_timer[3] : other_timer[2];
  wire older_high = oldest_timer_23 < oldest_timer_01;
  wire [1:0] oldest = older_high ? {1'b1, older_23} : {1'b0, older_01};

  wire [1:0] free = !other_active_reg[0] ? 2'd0 : !other_active_reg[1] ? 2'd1 :
      !other_active_reg[2] ? 2'd2 : 2'd3;

  // a source is in at most one record, so the hits are one-hot
  wire [1:0] hit_index = {other_hit[3] || other_hit[2], other_hit[3] || other_hit[1]};

  wire all_active = &other_active_reg;
  wire [1:0] other_slot = |other_hit ? hit_index : all_active ? oldest : free;
  wire [OTHER_RECORDS-1:0] other_load = {OTHER_RECORDS{other_sync}} & (4'b0001 << other_slot);

  wire other_pair = |other_pair_hit;
  wire pair = parent_pair || other_pair;
  wire pair_parent = parent_pair && watched;

  wire resp_match = is_delay_resp && slave_mode && resp_wait_reg && msg_source == parent_port_id &&
      msg_requesting == own_port_id && msg_seq == dreq_sent_seq_reg && ts_ok;

  wire dreq_accept = dreq_valid && dreq_ready;
  wire dreq_cpl = tx_cpl_valid && dreq_wait_cpl_reg && tx_cpl_tag == {DREQ_TAG_MSB, dreq_tag_reg};

  assign dreq_valid = dreq_due_reg && !dreq_wait_cpl_reg;
  assign dreq_seq   = dreq_next_seq_reg;
  assign dreq_tag   = {DREQ_TAG_MSB, dreq_tag_reg};

  // Sync records
  always @(posedge clk) begin
    if (parent_sync) begin
      parent_source_reg     <= msg_source;
      parent_seq_reg        <= msg_seq;
      parent_t2_reg         <= msg_rx_ts;
      parent_epoch_reg      <= msg_rx_epoch;
      parent_correction_reg <= msg_correction;
    end
  end

  generate
    for (record = 0; record < OTHER_RECORDS; record = record + 1) begin : g_other_record
      always @(posedge clk) begin
        if (other_load[record]) begin
          other_source_reg[record*SQ_PORT_ID_W+:SQ_PORT_ID_W] <= msg_source;
          other_seq_reg[record*16+:16] <= msg_seq;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          other_active_reg[record] <= 1'b0;
          other_timer_reg[record*32+:32] <= 32'd0;
        end else if (other_load[record]) begin
          other_active_reg[record] <= 1'b1;
          other_timer_reg[record*32+:32] <= cfg_sync_interval;
        end else if (other_pair_hit[record] || other_timeout[record]) begin
          other_active_reg[record] <= 1'b0;
        end else if (other_active_reg[record]) begin
          other_timer_reg[record*32+:32] <= other_timer[record] - 32'd1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      parent_active_reg   <= 1'b0;
      parent_stored_reg   <= 1'b0;
      parent_t2_valid_reg <= 1'b0;
      parent_timer_reg    <= 32'd0;
    end else begin
      if (parent_sync) begin
        parent_active_reg   <= 1'b1;
        parent_stored_reg   <= 1'b1;
        parent_t2_valid_reg <= msg_rx_ts_valid;
        parent_timer_reg    <= cfg_sync_interval;
      end else if (parent_pair || parent_timeout) begin
        parent_active_reg <= 1'b0;
      end else if (parent_active_reg) begin
        parent_timer_reg <= parent_timer_reg - 32'd1;
      end

      // A gap is judged only between Syncs of one parent received as slave. The
      // record is dropped as soon as the parent changes, because a parent that
      // sends no Sync leaves the previous parent's record in place.
      if (!slave_mode || (!parent_sync && parent_moved)) begin
        parent_stored_reg <= 1'b0;
      end
    end
  end

  // Delay_Req scheduling
  always @(posedge clk) begin
    if (rst) begin
      dreq_armed_reg    <= 1'b0;
      dreq_timer_reg    <= 32'd0;
      dreq_due_reg      <= 1'b0;
      dreq_wait_cpl_reg <= 1'b0;
      dreq_tag_reg      <= 2'd0;
      dreq_next_seq_reg <= 16'd0;
      dreq_sent_seq_reg <= 16'd0;
      resp_wait_reg     <= 1'b0;
    end else begin
      if (!slave_mode) begin
        dreq_armed_reg <= 1'b0;
        dreq_due_reg   <= 1'b0;
      end else if (pair_parent) begin
        dreq_armed_reg <= 1'b1;
        dreq_timer_reg <= cfg_delay_req_delay;
      end else if (dreq_armed_reg) begin
        if (dreq_timer_reg == 32'd0) begin
          dreq_armed_reg <= 1'b0;
          dreq_due_reg   <= 1'b1;
        end else begin
          dreq_timer_reg <= dreq_timer_reg - 32'd1;
        end
      end

      if (dreq_accept) begin
        dreq_due_reg      <= 1'b0;
        dreq_wait_cpl_reg <= 1'b1;
        dreq_sent_seq_reg <= dreq_next_seq_reg;
        dreq_next_seq_reg <= dreq_next_seq_reg + 16'd1;
      end

      // the completion is awaited even after leaving slave mode, and only
      // then does the tag move on
      if (dreq_cpl) begin
        dreq_wait_cpl_reg <= 1'b0;
        dreq_tag_reg      <= dreq_tag_reg + 2'd1;
      end

      // We end the wait for a Delay_Resp when the parent changes, as we end
      // the gap check. The old parent's answer can no longer match, and the
      // next Delay_Req would report it lost.
      if (!slave_mode || dreq_accept || resp_match || parent_moved) begin
        resp_wait_reg <= 1'b0;
      end else if (dreq_cpl && !tx_cpl_abort) begin
        resp_wait_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dreq_cpl) begin
      t3_reg       <= tx_cpl_ts;
      t3_epoch_reg <= tx_cpl_epoch;
    end
  end

  // exchange records
  always @(posedge clk) begin
    if (rst) begin
      xr_valid_reg <= 1'b0;
    end else begin
      xr_valid_reg <= (pair_parent && parent_t2_valid_reg) || resp_match;
    end
  end

  always @(posedge clk) begin
    if (is_follow_up) begin
      xr_kind_reg        <= 1'b0;
      xr_slave_ts_reg    <= parent_t2_reg;
      xr_slave_epoch_reg <= parent_epoch_reg;
      xr_correction_reg  <= parent_correction_reg + msg_correction;
    end else if (is_delay_resp) begin
      xr_kind_reg        <= 1'b1;
      xr_slave_ts_reg    <= t3_reg;
      xr_slave_epoch_reg <= t3_epoch_reg;
      xr_correction_reg  <= msg_correction;
    end
    if (msg_valid) begin
      xr_master_ts_reg <= {msg_ts_sec, msg_ts_ns[SQ_NS_W-1:0]};
    end
  end

  // port selection feeds
  always @(posedge clk) begin
    if (rst) begin
      sync_seen_valid_reg <= 1'b0;
      sync_pair_valid_reg <= 1'b0;
    end else begin
      sync_seen_valid_reg <= is_sync;
      sync_pair_valid_reg <= pair;
    end
  end

  always @(posedge clk) begin
    if (is_sync) begin
      sync_seen_src_reg <= msg_source;
    end
    if (pair) begin
      sync_pair_src_reg <= msg_source;
    end
  end

  // events
  always @(posedge clk) begin
    if (rst) begin
      evt_followup_lost_reg      <= 1'b0;
      evt_followup_lost_data_reg <= 32'd0;
      evt_seq_gap_reg            <= 1'b0;
      evt_seq_gap_data_reg       <= 32'd0;
      evt_delay_resp_lost_reg    <= 1'b0;
    end else begin
      evt_followup_lost_reg   <= watched && (parent_sync || (parent_timeout && !parent_pair));
      evt_seq_gap_reg         <= gap;
      evt_delay_resp_lost_reg <= dreq_accept && resp_wait_reg && slave_mode;
      if (watched && (parent_sync || parent_timeout)) begin
        evt_followup_lost_data_reg <= {16'd0, parent_seq_reg};
      end
      if (gap) begin
        evt_seq_gap_data_reg <= {seq_expected, msg_seq};
      end
    end
  end

  assign evt_delay_resp_lost = evt_delay_resp_lost_reg;
  assign evt_followup_lost = evt_followup_lost_reg;
  assign evt_followup_lost_data = evt_followup_lost_data_reg;
  assign evt_seq_gap = evt_seq_gap_reg;
  assign evt_seq_gap_data = evt_seq_gap_data_reg;
  assign sync_pair_src = sync_pair_src_reg;
  assign sync_pair_valid = sync_pair_valid_reg;
  assign sync_seen_src = sync_seen_src_reg;
  assign sync_seen_valid = sync_seen_valid_reg;
  assign xr_correction = xr_correction_reg;
  assign xr_kind = xr_kind_reg;
  assign xr_master_ts = xr_master_ts_reg;
  assign xr_slave_epoch = xr_slave_epoch_reg;
  assign xr_slave_ts = xr_slave_ts_reg;
  assign xr_valid = xr_valid_reg;

endmodule
