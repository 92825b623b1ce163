// Assertions for the slave side: the Sync records of other sources, pairs and the gap check
`include "sq_widths.vh"

module sq_ptp_slave_checker #(
    parameter integer RECORDS = 4
) (
    input logic                             clk,
    input logic                             rst,
    input logic [             `SQ_PS_W-1:0] port_state,
    input logic [        `SQ_PORT_ID_W-1:0] parent_port_id,
    input logic [                     31:0] cfg_sync_interval,
    input logic                             msg_valid,
    input logic [                      3:0] msg_type,
    input logic [                     15:0] msg_seq,
    input logic [        `SQ_PORT_ID_W-1:0] msg_source,
    input logic [                     31:0] msg_ts_ns,
    input logic                             sync_pair_valid,
    input logic [        `SQ_PORT_ID_W-1:0] sync_pair_src,
    input logic                             evt_seq_gap,
    input logic [                     31:0] evt_seq_gap_data,
    input logic                             parent_active_reg,
    input logic [        `SQ_PORT_ID_W-1:0] parent_source_reg,
    input logic [                     15:0] parent_seq_reg,
    input logic [              RECORDS-1:0] other_active_reg,
    input logic [RECORDS*`SQ_PORT_ID_W-1:0] other_source_reg,
    input logic [           RECORDS*16-1:0] other_seq_reg,
    input logic [           RECORDS*32-1:0] other_timer_reg
);

  `include "sq_defs.vh"

  localparam logic [31:0] NS_LIMIT = 32'd1000000000;

  // message classes
  wire is_sync = msg_valid && msg_type == SQ_MSG_SYNC;
  wire is_follow_up = msg_valid && msg_type == SQ_MSG_FOLLOW_UP;
  wire slave_mode = port_state == SQ_PS_UNCALIBRATED || port_state == SQ_PS_SLAVE;
  wire parent_sync = is_sync && slave_mode && msg_source == parent_port_id;
  wire other_sync = is_sync && !parent_sync;
  wire ts_ok = msg_ts_ns < NS_LIMIT;

  // record fields
  logic [RECORDS-1:0][`SQ_PORT_ID_W-1:0] source;
  logic [RECORDS-1:0][15:0] seq;
  logic [RECORDS-1:0][31:0] timer;
  logic [RECORDS-1:0] holds_source;
  logic [RECORDS-1:0] completes;
  logic [RECORDS-1:0] oldest;
  logic parent_completes;

  always_comb begin
    source = other_source_reg;
    seq    = other_seq_reg;
    timer  = other_timer_reg;
    for (int record = 0; record < RECORDS; record++) begin
      holds_source[record] = other_active_reg[record] && source[record] == msg_source;
      completes[record] = is_follow_up && ts_ok && holds_source[record] && seq[record] == msg_seq;
      oldest[record] = 1'b1;
      for (int other = 0; other < RECORDS; other++) begin
        if (timer[other] < timer[record]) oldest[record] = 1'b0;
      end
    end
    parent_completes = is_follow_up && ts_ok && parent_active_reg &&
        parent_source_reg == msg_source && parent_seq_reg == msg_seq;
  end

  // the previous cycle, held here
  logic running_reg;
  logic other_sync_last_reg;
  logic [`SQ_PORT_ID_W-1:0] source_last_reg;
  logic [15:0] seq_last_reg;
  logic [31:0] interval_last_reg;
  logic pair_due_reg;
  logic [RECORDS-1:0] active_last_reg;
  logic [RECORDS-1:0][`SQ_PORT_ID_W-1:0] record_source_last_reg;
  logic [RECORDS-1:0][15:0] record_seq_last_reg;
  logic [RECORDS-1:0][31:0] timer_last_reg;
  logic [RECORDS-1:0] closable_last_reg;
  logic [RECORDS-1:0] replaceable_last_reg;

  always_ff @(posedge clk) begin
    running_reg            <= !rst;
    other_sync_last_reg    <= other_sync;
    source_last_reg        <= msg_source;
    seq_last_reg           <= msg_seq;
    interval_last_reg      <= cfg_sync_interval;
    pair_due_reg           <= completes != '0 || parent_completes;
    active_last_reg        <= other_active_reg;
    record_source_last_reg <= source;
    record_seq_last_reg    <= seq;
    timer_last_reg         <= timer;
    for (int record = 0; record < RECORDS; record++) begin
      closable_last_reg[record] <= completes[record] || timer[record] == 32'd0;
      replaceable_last_reg[record] <= &other_active_reg && holds_source == '0 && oldest[record];
    end
  end

  // open records hold distinct sources, so a message finds at most one
  generate
    for (genvar first = 0; first < RECORDS; first++) begin : g_distinct
      for (genvar second = first + 1; second < RECORDS; second++) begin : g_pair
        distinct_sources :
        assert property (@(posedge clk) disable iff (rst)
            !(other_active_reg[first] && other_active_reg[second] &&
              source[first] == source[second]))
        else $error("sq_ptp_slave: records %0d and %0d hold one source", first, second);
      end
    end
  endgenerate

  single_record_hit :
  assert property (@(posedge clk) disable iff (rst) msg_valid |-> $onehot0(holds_source))
  else $error("sq_ptp_slave: a message finds %b", holds_source);

  // every Sync that is not the parent's is held in the next cycle
  logic [RECORDS-1:0] holds_last_sync;

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      holds_last_sync[record] = other_active_reg[record] && source[record] == source_last_reg &&
          seq[record] == seq_last_reg;
    end
  end

  other_sync_held :
  assert property (@(posedge clk) disable iff (rst)
      running_reg && other_sync_last_reg |-> holds_last_sync != '0)
  else $error("sq_ptp_slave: a Sync of another source is not held");

  generate
    for (genvar record = 0; record < RECORDS; record++) begin : g_record
      // A load is a record that opens, or an open record whose timer did not
      // count down. It needs a Sync that is not the parent's in the cycle before.
      wire opened = other_active_reg[record] &&
          (!active_last_reg[record] || timer[record] != timer_last_reg[record] - 32'd1);
      wire kept = other_active_reg[record] && active_last_reg[record];

      load_on_other_sync :
      assert property (@(posedge clk) disable iff (rst)
          running_reg && opened |-> other_sync_last_reg && source[record] == source_last_reg &&
          seq[record] == seq_last_reg && timer[record] == interval_last_reg)
      else $error("sq_ptp_slave: record %0d loaded without a Sync of another source", record);

      fields_only_on_load :
      assert property (@(posedge clk) disable iff (rst)
          running_reg && kept && (source[record] != record_source_last_reg[record] ||
          seq[record] != record_seq_last_reg[record]) |-> other_sync_last_reg)
      else $error("sq_ptp_slave: record %0d changed without a Sync", record);

      // an open record goes to another source only when all are open, and to the oldest
      replace_oldest :
      assert property (@(posedge clk) disable iff (rst)
          running_reg && kept && source[record] != record_source_last_reg[record] |->
          replaceable_last_reg[record])
      else $error("sq_ptp_slave: record %0d replaced while not the oldest of four", record);

      closed_by_pair_or_timeout :
      assert property (@(posedge clk) disable iff (rst)
          running_reg && active_last_reg[record] && !other_active_reg[record] |->
          closable_last_reg[record])
      else $error("sq_ptp_slave: record %0d closed without its Follow_Up or timeout", record);
    end
  endgenerate

  // pairs for port selection
  pair_after_follow_up :
  assert property (@(posedge clk) disable iff (rst)
      running_reg && sync_pair_valid |-> pair_due_reg && sync_pair_src == source_last_reg)
  else $error("sq_ptp_slave: sync_pair_valid without a matching Follow_Up");

  pair_reported :
  assert property (@(posedge clk) disable iff (rst)
      running_reg && pair_due_reg |-> sync_pair_valid && sync_pair_src == source_last_reg)
  else $error("sq_ptp_slave: a matching Follow_Up gave no sync_pair_valid");

  // Shadow of the gap check. A parent Sync is judged only against the previous
  // parent Sync of an unbroken stretch in UNCALIBRATED or SLAVE with one parent.
  logic [`SQ_PORT_ID_W-1:0] last_parent_reg;
  logic stored_reg;
  logic [15:0] last_seq_reg;

  wire parent_changed = parent_port_id != last_parent_reg;
  wire first_sync = parent_sync && (parent_changed || !stored_reg);
  wire expect_gap = parent_sync && !first_sync && msg_seq != last_seq_reg + 16'd1;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_parent_reg <= '0;
      stored_reg      <= 1'b0;
      last_seq_reg    <= 16'd0;
    end else begin
      last_parent_reg <= parent_port_id;
      if (parent_sync) begin
        stored_reg   <= 1'b1;
        last_seq_reg <= msg_seq;
      end else if (!slave_mode || parent_changed) begin
        stored_reg <= 1'b0;
      end
    end
  end

  logic first_sync_last_reg;
  logic expect_gap_last_reg;
  logic [31:0] gap_data_last_reg;

  always_ff @(posedge clk) begin
    first_sync_last_reg <= first_sync;
    expect_gap_last_reg <= expect_gap;
    gap_data_last_reg   <= {last_seq_reg + 16'd1, msg_seq};
  end

  first_sync_not_judged :
  assert property (@(posedge clk) disable iff (rst)
      running_reg && first_sync_last_reg |-> !evt_seq_gap)
  else $error("sq_ptp_slave: gap judged on the first parent Sync");

  gap_exact :
  assert property (@(posedge clk) disable iff (rst)
      running_reg |-> evt_seq_gap == expect_gap_last_reg)
  else $error("sq_ptp_slave: evt_seq_gap %b, expected %b", evt_seq_gap, expect_gap_last_reg);

  gap_data :
  assert property (@(posedge clk) disable iff (rst)
      running_reg && evt_seq_gap |-> evt_seq_gap_data == gap_data_last_reg)
  else $error("sq_ptp_slave: gap data %h", evt_seq_gap_data);

endmodule

bind sq_ptp_slave sq_ptp_slave_checker checker_inst (
    .clk              (clk),
    .rst              (rst),
    .port_state       (port_state),
    .parent_port_id   (parent_port_id),
    .cfg_sync_interval(cfg_sync_interval),
    .msg_valid        (msg_valid),
    .msg_type         (msg_type),
    .msg_seq          (msg_seq),
    .msg_source       (msg_source),
    .msg_ts_ns        (msg_ts_ns),
    .sync_pair_valid  (sync_pair_valid),
    .sync_pair_src    (sync_pair_src),
    .evt_seq_gap      (evt_seq_gap),
    .evt_seq_gap_data (evt_seq_gap_data),
    .parent_active_reg(parent_active_reg),
    .parent_source_reg(parent_source_reg),
    .parent_seq_reg   (parent_seq_reg),
    .other_active_reg (other_active_reg),
    .other_source_reg (other_source_reg),
    .other_seq_reg    (other_seq_reg),
    .other_timer_reg  (other_timer_reg)
);
