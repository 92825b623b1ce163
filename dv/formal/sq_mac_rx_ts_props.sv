// Formal wrapper for sq_mac_rx_ts, with the rx side and the CDC FIFO free
module sq_mac_rx_ts_props #(
    parameter integer DMTD_LOG2N = 4,
    parameter integer FRAME_AGE = 6,
    parameter integer FLUSH_CYCLES = 5,
    parameter integer MAX_LAG = 2
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  rx_active,
    input logic                  sfd_toggle,
    input logic                  fifo_rd_valid,
    input logic [          32:0] fifo_rd_data,
    input logic                  fifo_rd_active,
    input logic [DMTD_LOG2N-1:0] dmtd_phase,
    input logic                  dmtd_phase_valid,
    input logic [           3:0] tod_epoch,
    input logic [          15:0] cfg_max_frame_len,
    input logic                  cnt_clear
);

  localparam integer ENTRY_FIRST = 32;
  localparam integer ENTRY_DATA_LSB = 9;
  localparam integer ENTRY_NUM_LSB = 6;
  localparam [4:0] SLIDE_MAX = 5'd19;
  localparam integer PIPE = 5;

  logic        fifo_rd_ready;
  logic        m_rx_valid;
  logic        m_rx_first;
  logic        m_rx_last;
  logic [15:0] m_rx_data;
  logic [ 1:0] m_rx_keep;
  logic [ 3:0] m_rx_status;
  logic [93:0] m_rx_ts;
  logic [ 3:0] m_rx_ts_epoch;
  logic        m_rx_ts_valid;
  logic [31:0] cnt_rx_frames;
  logic [31:0] cnt_rx_crc_err;
  logic [31:0] cnt_rx_code_err;
  logic [31:0] cnt_rx_runt;
  logic [31:0] cnt_rx_long;
  logic [31:0] cnt_ts_mismatch;
  logic        evt_crc_error;
  logic        evt_ts_mismatch;
  // The time of day is held at zero and its free epoch stands for the
  // captured time. The arithmetic after the lookup is left to simulation.
  sq_mac_rx_ts #(
      .DMTD_LOG2N(DMTD_LOG2N)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .sfd_toggle       (sfd_toggle),
      .fifo_rd_valid    (fifo_rd_valid),
      .fifo_rd_ready    (fifo_rd_ready),
      .fifo_rd_data     (fifo_rd_data),
      .fifo_rd_active   (fifo_rd_active),
      .tod              (94'd0),
      .tod_epoch        (tod_epoch),
      .dmtd_phase       (dmtd_phase),
      .dmtd_phase_valid (dmtd_phase_valid),
      .cfg_max_frame_len(cfg_max_frame_len),
      .m_rx_valid       (m_rx_valid),
      .m_rx_first       (m_rx_first),
      .m_rx_last        (m_rx_last),
      .m_rx_data        (m_rx_data),
      .m_rx_keep        (m_rx_keep),
      .m_rx_status      (m_rx_status),
      .m_rx_ts          (m_rx_ts),
      .m_rx_ts_epoch    (m_rx_ts_epoch),
      .m_rx_ts_valid    (m_rx_ts_valid),
      .cnt_clear        (cnt_clear),
      .cnt_rx_frames    (cnt_rx_frames),
      .cnt_rx_crc_err   (cnt_rx_crc_err),
      .cnt_rx_code_err  (cnt_rx_code_err),
      .cnt_rx_runt      (cnt_rx_runt),
      .cnt_rx_long      (cnt_rx_long),
      .cnt_ts_mismatch  (cnt_ts_mismatch),
      .evt_crc_error    (evt_crc_error),
      .evt_ts_mismatch  (evt_ts_mismatch)
  );

  sq_mac_rx_ts_clock steps (
      .clk       (clk),
      .ref_inputs({
        4'd0,
        1'b0,
        rst,
        rx_active,
        fifo_rd_valid,
        fifo_rd_data,
        fifo_rd_active,
        dmtd_phase,
        dmtd_phase_valid,
        tod_epoch,
        cfg_max_frame_len,
        cnt_clear
      }),
      .toggle    (sfd_toggle)
  );

  // start in reset
  logic started = 1'b0;
  logic checking = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    checking <= started && !rst;
  end

  always @(*) begin
    if (!started) assume (rst);
  end

  // FIFO word fields
  logic       head_first;
  logic [2:0] head_num;
  logic [4:0] head_slide;
  logic [2:0] head_marker;
  logic [4:0] head_slide_marker;

  assign head_first = fifo_rd_valid && fifo_rd_data[ENTRY_FIRST];
  assign head_num = fifo_rd_data[ENTRY_NUM_LSB+:3];
  assign head_slide = fifo_rd_data[4:0];
  assign head_marker = fifo_rd_data[ENTRY_DATA_LSB+:3];
  assign head_slide_marker = fifo_rd_data[ENTRY_DATA_LSB+3+:5];

  // SFD events of the rx side
  // rx_active stands for the FIFO's wr_active. The toggle and the event
  // count restart whenever it rises, as the numbering of MAC RX does.
  logic       toggle_last;
  logic       rx_active_last;
  logic       rd_active_last;
  logic       toggled;
  logic       event_now;
  logic [3:0] events;
  logic       events_wrapped;
  logic [3:0] events_now;
  logic       rd_seen;
  logic [2:0] rx_low_run;
  logic       flushed;

  assign toggled = sfd_toggle != toggle_last;
  assign event_now = toggled && rx_active;
  assign events_now = events + 4'(event_now);

  always @(posedge clk) begin
    toggle_last <= sfd_toggle;
    rx_active_last <= rx_active;
    rd_active_last <= fifo_rd_active;
    if (!rx_active) begin
      events <= '0;
      events_wrapped <= 1'b0;
    end else if (event_now) begin
      events <= events_now;
      if (events_now[2:0] == 3'd0) events_wrapped <= 1'b1;
    end
    if (!rx_active) rd_seen <= 1'b0;
    else if (fifo_rd_active) rd_seen <= 1'b1;
    if (rx_active) rx_low_run <= '0;
    else if (rx_low_run != 3'(FLUSH_CYCLES)) rx_low_run <= rx_low_run + 1'b1;
    if (fifo_rd_active) flushed <= 1'b0;
    else if (rx_low_run == 3'(FLUSH_CYCLES)) flushed <= 1'b1;
  end

  // Cycles since each event, by its index modulo 8
  logic [2:0] age[8];

  always @(posedge clk) begin
    for (int i = 0; i < 8; i++) begin
      if (event_now && events_now[2:0] == 3'(i)) age[i] <= '0;
      else if (age[i] != 3'(FRAME_AGE)) age[i] <= age[i] + 1'b1;
    end
  end

  // A frame's event index is its number plus one. Its distance from the
  // newest event, in events.
  logic [2:0] frame_index;
  logic [2:0] distance;
  logic       frame_known;
  logic [2:0] next_num;

  assign frame_index = head_num + 3'd1;
  assign distance = events[2:0] - frame_index;
  assign frame_known = distance != 3'd7 && (events_wrapped || {1'b0, distance} < events);

  // rx side and FIFO rules
  // The FIFO handshake holds the write side inactive, with the toggle at
  // zero, for FLUSH_CYCLES cycles before the read side turns active again,
  // and MAC RX ignores SFDs until the read side is active. Frames come in
  // order, each no earlier than FRAME_AGE cycles after its own event and no
  // more than MAX_LAG events behind the newest.
  always @(*) begin
    if (rst) assume (!fifo_rd_active);
    if (!rx_active) assume (!sfd_toggle);
    if (fifo_rd_valid) assume (fifo_rd_active);
    if (fifo_rd_active && !rd_active_last) begin
      assume (rx_active);
      assume (flushed);
    end
    if (rx_active && !rx_active_last) assume (!fifo_rd_active);
    if (event_now) assume (fifo_rd_active || rd_seen);
    if (head_first) begin
      assume (frame_known);
      assume (distance <= 3'(MAX_LAG));
      assume (head_num == next_num);
      assume (age[frame_index] == 3'(FRAME_AGE));
      assume (head_marker == head_num);
      assume (head_slide_marker == head_slide);
    end
  end

  // Frames that must bind: no more than two events behind the newest,
  // whatever happened to the frames before them. A late frame's miss keeps
  // the queue's numbering, so it cannot cost the frames after it their entries.
  logic must_bind;

  assign must_bind = head_first && distance <= 3'd2;

  always @(posedge clk) begin
    if (rst || !fifo_rd_active) begin
      next_num <= '0;
    end else if (head_first) begin
      next_num <= head_num + 3'd1;
    end
  end

  // Carried to the output with the frame. The lookup is two cycles after
  // the FIFO, and a frame whose queue is cleared before it need not bind.
  logic [PIPE-1:0] first_pipe;
  logic [PIPE-1:0] must_pipe;
  logic [PIPE-1:0] must_next;

  always @(*) begin
    must_next = {must_pipe[PIPE-2:0], must_bind};
    if (!fifo_rd_active) must_next[1:0] = 2'b00;
  end

  always @(posedge clk) begin
    if (rst) begin
      first_pipe <= '0;
      must_pipe  <= '0;
    end else begin
      first_pipe <= {first_pipe[PIPE-2:0], head_first};
      must_pipe  <= must_next;
    end
  end

  // Captures, numbered from 0 since the read side turned active, with the
  // epoch each one stored, and whether a frame has taken it. Each flip of
  // the toggle in an activation must give exactly one capture, so capture n
  // belongs to SFD event n.
  logic [3:0] shadow_epoch[8];
  logic [7:0] shadow_taken;
  logic [3:0] captures;
  logic [2:0] oldest_waiting;
  logic       out_first;
  logic       out_bound;
  logic [2:0] out_num;
  logic       phase_good;

  assign out_first = m_rx_valid && m_rx_first;
  assign out_bound = out_first && m_rx_ts_valid;
  assign out_num = m_rx_data[2:0];
  assign oldest_waiting = captures[2:0] + 3'd1;

  always @(posedge clk) begin
    if (rst || !fifo_rd_active) begin
      captures <= '0;
    end else if (dut.capture) begin
      captures <= captures + 1'b1;
      shadow_epoch[captures[2:0]] <= dut.tod_base[97:94];
      shadow_taken[captures[2:0]] <= 1'b0;
    end
    if (out_bound) shadow_taken[out_num] <= 1'b1;
    if (!started) phase_good <= 1'b1;
    else if (!dmtd_phase_valid) phase_good <= 1'b0;
  end

  // properties
  always @(posedge clk) begin
    if (checking && !rst) begin
      assert (out_first == first_pipe[PIPE-1]);
      assert (!out_bound || m_rx_ts_epoch == shadow_epoch[out_num]);
      assert (!out_bound || !shadow_taken[out_num]);
      if (rx_active && fifo_rd_active) begin
        assert (events - captures <= 4'd3);
        assert (events == captures || age[oldest_waiting] < 3'(FRAME_AGE));
      end
      assert (!evt_ts_mismatch || (out_first && !m_rx_ts_valid));
      assert (!out_first || m_rx_ts_valid || evt_ts_mismatch || !phase_good
              || m_rx_data[7:3] > SLIDE_MAX);
      assert (!must_pipe[PIPE-1] || !evt_ts_mismatch);
    end
  end

  // reachability
  logic [2:0] bound_count;

  always @(posedge clk) begin
    if (!started) begin
      bound_count <= '0;
    end else begin
      if (out_bound && bound_count != 3'd7) bound_count <= bound_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (checking && !rst) begin
      cover (out_bound);
      cover (out_bound && bound_count == 3'd2);
      cover (evt_ts_mismatch);
`ifndef SQ_MAC_HALF_STEPS
      cover (out_bound && events_wrapped);
`endif
      cover (out_bound && dut.count_reg == 3'd3);
    end
  end

endmodule
