// Assertions for the RX timestamp binder: output framing, queue, binding, reset
module sq_mac_rx_ts_checker #(
    parameter integer TOD_W = 98
) (
    input wire             clk,
    input wire             rst,
    input wire             fifo_rd_valid,
    input wire [     32:0] fifo_rd_data,
    input wire             fifo_rd_active,
    input wire             fifo_rd_ready,
    input wire             capture,
    input wire [TOD_W-1:0] tod_base,
    input wire             bind_first,
    input wire [      2:0] bind_num,
    input wire [      2:0] head_num,
    input wire [      2:0] head_num_after_pop,
    input wire [      2:0] count_after_pop,
    input wire [      4:0] bind_slide,
    input wire             match,
    input wire             entry_phase_valid,
    input wire [TOD_W-1:0] entry_tod,
    input wire             evt_ts_mismatch,
    input wire             m_rx_valid,
    input wire             m_rx_first,
    input wire             m_rx_last,
    input wire [      1:0] m_rx_keep,
    input wire [      3:0] m_rx_status,
    input wire [     93:0] m_rx_ts,
    input wire             m_rx_ts_valid,
    input wire [      2:0] queue_count
);

  localparam [29:0] NS_PER_SEC = 30'd1000000000;
  localparam [4:0] SLIDE_MAX = 5'd19;
  localparam integer PIPE = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  reg in_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
    end else if (m_rx_valid) begin
      in_frame_reg <= !m_rx_last;
    end
  end

  // Every capture is kept here under the number the queue gives it, and
  // stays valid until a frame takes it, a later frame or a renumbering miss
  // drops it, or the full queue pushes it out.
  reg  [TOD_W-1:0] shadow_tod_reg   [0:7];
  reg  [      7:0] shadow_valid_reg;
  wire [      2:0] write_num;
  reg  [      7:0] dropped;
  wire             late_frame;
  wire             push_out;
  wire [      2:0] head_num_next;

  assign write_num = head_num_after_pop + count_after_pop;
  assign push_out = capture && count_after_pop == 3'd4;
  assign head_num_next = head_num_after_pop + {2'b00, push_out};

  // Numbers pushed out of the full queue that no frame has passed yet. A
  // frame carrying one of them is late, and its miss must keep the numbering.
  // Only the four numbers behind the head can be told apart.
  reg [7:0] pushed_reg;
  reg [7:0] pushed_next;
  reg [2:0] distance;

  assign late_frame = pushed_reg[bind_num];

  always @* begin
    dropped = 8'd0;
    if (bind_first && match) begin
      for (integer k = 0; k < 8; k = k + 1) begin
        dropped[k] = (k[2:0] - head_num) <= (bind_num - head_num);
      end
    end else if (bind_first && !late_frame) begin
      dropped = 8'hFF;
    end
    if (push_out) begin
      dropped[head_num_after_pop] = 1'b1;
    end
  end

  always @* begin
    pushed_next = pushed_reg;
    if (bind_first && (match || !late_frame)) begin
      pushed_next = 8'd0;
    end else if (bind_first) begin
      for (integer k = 0; k < 8; k = k + 1) begin
        if (3'(head_num - k[2:0]) >= 3'(head_num - bind_num)) pushed_next[k] = 1'b0;
      end
    end
    if (push_out) begin
      pushed_next[head_num_after_pop] = 1'b1;
    end
    for (integer k = 0; k < 8; k = k + 1) begin
      distance = head_num_next - k[2:0];
      if (distance == 3'd0 || distance > 3'd4) pushed_next[k] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst || !fifo_rd_active) begin
      shadow_valid_reg <= 8'd0;
      pushed_reg <= 8'd0;
    end else begin
      shadow_valid_reg <= shadow_valid_reg & ~dropped;
      pushed_reg <= pushed_next;
      if (capture) begin
        shadow_tod_reg[write_num]   <= tod_base;
        shadow_valid_reg[write_num] <= 1'b1;
      end
    end
  end

  // first words from the FIFO head to the bus, and why a timestamp is left out
  reg [PIPE-1:0] first_pipe_reg;
  reg [     2:0] excused_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_pipe_reg   <= {PIPE{1'b0}};
      excused_pipe_reg <= 3'd0;
    end else begin
      first_pipe_reg <= {first_pipe_reg[PIPE-2:0], fifo_rd_valid && fifo_rd_data[32]};
      excused_pipe_reg <= {
        excused_pipe_reg[1:0], bind_first && (!entry_phase_valid || bind_slide > SLIDE_MAX)
      };
    end
  end

  // nothing moves while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_rx_valid && !fifo_rd_ready);

  // frame bus
  a_first_outside :
  assert property (m_rx_valid && m_rx_first |-> !in_frame_reg);
  a_word_inside :
  assert property (m_rx_valid && !m_rx_first |-> in_frame_reg);
  a_keep_full :
  assert property (m_rx_valid && !m_rx_last |-> m_rx_keep == 2'b11);
  a_keep_known :
  assert property (m_rx_valid |-> m_rx_keep[0]);
  a_status_on_last :
  assert property (m_rx_valid && !m_rx_last |-> m_rx_status == 4'h0);

  // timestamps
  a_ns_range :
  assert property (m_rx_valid && m_rx_first && m_rx_ts_valid |-> m_rx_ts[45:16] < NS_PER_SEC);
  a_queue_bound :
  assert property (queue_count <= 3'd4);

  // binding
  a_bind_own_number :
  assert property (bind_first && match
      |-> shadow_valid_reg[bind_num] && entry_tod == shadow_tod_reg[bind_num]);
  a_bind_present :
  assert property (bind_first && shadow_valid_reg[bind_num] |-> match);
  a_late_keeps_numbering :
  assert property (bind_first && !match && late_frame |-> head_num_after_pop == head_num);
  a_queue_count :
  assert property (queue_count == 3'($countones(shadow_valid_reg)));
  a_first_latency :
  assert property ((m_rx_valid && m_rx_first) == first_pipe_reg[PIPE-1]);
  a_mismatch_unbound :
  assert property (evt_ts_mismatch |-> m_rx_valid && m_rx_first && !m_rx_ts_valid);
  a_unbound_counted :
  assert property (m_rx_valid && m_rx_first && !m_rx_ts_valid
      |-> evt_ts_mismatch || excused_pipe_reg[2]);

endmodule

bind sq_mac_rx_ts sq_mac_rx_ts_checker #(
    .TOD_W(TOD_W)
) checker_inst (
    .clk               (clk),
    .rst               (rst),
    .fifo_rd_valid     (fifo_rd_valid),
    .fifo_rd_data      (fifo_rd_data),
    .fifo_rd_active    (fifo_rd_active),
    .fifo_rd_ready     (fifo_rd_ready),
    .capture           (capture),
    .tod_base          (tod_base),
    .bind_first        (bind_first),
    .bind_num          (bind_num),
    .head_num          (head_num_reg),
    .head_num_after_pop(head_num_after_pop),
    .count_after_pop   (count_after_pop),
    .bind_slide        (bind_slide),
    .match             (match),
    .entry_phase_valid (match_entry[QUEUE_W-1]),
    .entry_tod         (match_entry[TOD_W-1:0]),
    .evt_ts_mismatch   (evt_ts_mismatch),
    .m_rx_valid        (m_rx_valid),
    .m_rx_first        (m_rx_first),
    .m_rx_last         (m_rx_last),
    .m_rx_keep         (m_rx_keep),
    .m_rx_status       (m_rx_status),
    .m_rx_ts           (m_rx_ts),
    .m_rx_ts_valid     (m_rx_ts_valid),
    .queue_count       (count_reg)
);
