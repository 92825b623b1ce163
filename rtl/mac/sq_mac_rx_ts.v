// RX timestamp capture and binding on clk_ref. Every change of the SFD toggle
// from the rx side is caught on both clock edges and turned, with the DDMTD
// phase, into the time of day of the recovered edge at which it flipped. These
// raw times wait in a four-entry queue numbered like the SFD events, and each
// frame's first word out of the CDC FIFO takes the entry with its own number,
// corrected for SFD latency, lane and bit-slide. No entry, no timestamp.
`include "sq_widths.vh"

module sq_mac_rx_ts #(
    parameter integer DMTD_LOG2N = 14
) (
    input wire clk,
    input wire rst,

    input wire sfd_toggle,

    input  wire        fifo_rd_valid,
    output wire        fifo_rd_ready,
    input  wire [32:0] fifo_rd_data,
    input  wire        fifo_rd_active,

    input wire [   `SQ_TS_W-1:0] tod,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input wire [ DMTD_LOG2N-1:0] dmtd_phase,
    input wire                   dmtd_phase_valid,
    input wire [           15:0] cfg_max_frame_len,

    output wire                       m_rx_valid,
    output wire                       m_rx_first,
    output wire                       m_rx_last,
    output wire [               15:0] m_rx_data,
    output wire [                1:0] m_rx_keep,
    output wire [`SQ_RX_STATUS_W-1:0] m_rx_status,
    output wire [       `SQ_TS_W-1:0] m_rx_ts,
    output wire [    `SQ_EPOCH_W-1:0] m_rx_ts_epoch,
    output wire                       m_rx_ts_valid,

    input  wire        cnt_clear,
    output wire [31:0] cnt_rx_frames,
    output wire [31:0] cnt_rx_crc_err,
    output wire [31:0] cnt_rx_code_err,
    output wire [31:0] cnt_rx_runt,
    output wire [31:0] cnt_rx_long,
    output wire [31:0] cnt_ts_mismatch,
    output wire        evt_crc_error,
    output wire        evt_ts_mismatch
);

  `include "sq_defs.vh"

  // FIFO entry {first, last, status, keep, data, sfd_num, sfd_lane, slide}
  localparam integer DATA_W = 16;
  localparam integer KEEP_W = 2;
  localparam integer ENTRY_SLIDE_LSB = 0;
  localparam integer ENTRY_LANE = ENTRY_SLIDE_LSB + SQ_SLIDE_W;
  localparam integer ENTRY_NUM_LSB = ENTRY_LANE + 1;
  localparam integer ENTRY_DATA_LSB = ENTRY_NUM_LSB + SQ_SFD_NUM_W;
  localparam integer ENTRY_KEEP_LSB = ENTRY_DATA_LSB + DATA_W;
  localparam integer ENTRY_STATUS_LSB = ENTRY_KEEP_LSB + KEEP_W;
  localparam integer ENTRY_LAST = ENTRY_STATUS_LSB + SQ_RX_STATUS_W;
  localparam integer ENTRY_FIRST = ENTRY_LAST + 1;
  localparam integer ENTRY_W = ENTRY_FIRST + 1;

  // closing word of a cut-off frame, one octet with a code error
  localparam [SQ_RX_STATUS_W-1:0] CUT_STATUS = {{(SQ_RX_STATUS_W - 1) {1'b0}}, 1'b1} << SQ_RX_STATUS_CODE;
  localparam [KEEP_W-1:0] CUT_KEEP = 2'b01;

  // queue entry {phase_valid, phase, epoch, time of day}
  localparam integer QUEUE_DEPTH = 4;
  localparam [2:0] QUEUE_FULL = 3'd4;
  localparam integer QUEUE_W = 1 + DMTD_LOG2N + SQ_EPOCH_W + SQ_TS_W;
  localparam integer TOD_W = SQ_EPOCH_W + SQ_TS_W;

  localparam integer ADJ_W = 25;
  localparam integer SUBNS_W = SQ_NS_W + SQ_FRAC_W;
  localparam integer SFD_LATENCY_SUBNS = SQ_RX_SFD_LATENCY << SQ_CYCLE_SUBNS_LOG2;
  localparam [SUBNS_W:0] SUBNS_PER_SEC = 47'd65536000000000;
  localparam [16:0] MIN_FRAME_OCTETS = 17'd64;
  localparam [16:0] FCS_OCTETS = 17'd4;
  localparam [4:0] SLIDE_MAX = 5'd19;

  // toggle capture
  wire                              sample_rise;
  wire                              sample_fall;
  reg     [         DMTD_LOG2N-1:0] phase_reg;
  reg                               phase_valid_reg;
  wire                              use_fall;
  wire                              base_late;
  wire                              sample_selected;
  reg                               seen_reg;
  wire                              capture;
  reg     [              TOD_W-1:0] tod_delay_reg      [0:3];
  wire    [              TOD_W-1:0] tod_base;

  // queue
  reg     [QUEUE_DEPTH*QUEUE_W-1:0] queue_reg;
  reg     [                    1:0] head_reg;
  reg     [                    2:0] count_reg;
  reg     [       SQ_SFD_NUM_W-1:0] head_num_reg;
  wire    [       SQ_SFD_NUM_W-1:0] offset;
  wire                              match;
  wire                              mismatch;
  wire    [       SQ_SFD_NUM_W-1:0] lag;
  reg     [                    2:0] pushed_count_reg;
  wire    [                    2:0] pushed_after_pop;
  wire                              pushed_out;
  wire                              renumber;
  wire    [       SQ_SFD_NUM_W-1:0] head_num_after_pop;
  wire    [                    2:0] pop_count;
  wire    [                    2:0] count_after_pop;
  wire    [                    1:0] head_after_pop;
  wire    [                    1:0] write_index;
  wire    [                    1:0] match_index;
  wire    [            QUEUE_W-1:0] match_entry;

  // FIFO side
  reg                               in_frame_reg;
  wire                              terminate;
  wire                              in_valid;
  wire    [            ENTRY_W-1:0] in_word;
  reg                               delay1_valid_reg;
  reg     [            ENTRY_W-1:0] delay1_word_reg;
  reg                               delay2_valid_reg;
  reg     [            ENTRY_W-1:0] delay2_word_reg;

  // binding
  wire                              bind_first;
  wire                              bind_last;
  wire    [                    1:0] bind_keep;
  wire    [       SQ_SFD_NUM_W-1:0] bind_num;
  wire                              bind_lane;
  wire    [         SQ_SLIDE_W-1:0] bind_slide;
  reg     [              ADJ_W-1:0] slide_subns;
  wire    [              ADJ_W-1:0] phase_subns;
  wire    [              ADJ_W-1:0] adjust;
  reg     [                   15:0] octet_count_reg;
  wire    [                   16:0] octets_so_far;
  wire    [                   16:0] frame_octets;
  wire                              runt;
  wire                              too_long;

  reg                               s1_valid_reg;
  reg                               s1_first_reg;
  reg                               s1_last_reg;
  reg     [                    1:0] s1_keep_reg;
  reg     [                   15:0] s1_data_reg;
  reg     [                    3:0] s1_status_reg;
  reg     [              TOD_W-1:0] s1_tod_reg;
  reg     [              ADJ_W-1:0] s1_adjust_reg;
  reg                               s1_ts_valid_reg;
  reg                               s1_mismatch_reg;

  reg                               s2_valid_reg;
  reg                               s2_first_reg;
  reg                               s2_last_reg;
  reg     [                    1:0] s2_keep_reg;
  reg     [                   15:0] s2_data_reg;
  reg     [                    3:0] s2_status_reg;
  reg     [           SQ_SEC_W-1:0] s2_sec_reg;
  reg     [              SUBNS_W:0] s2_subns_reg;
  reg     [                    3:0] s2_epoch_reg;
  reg                               s2_ts_valid_reg;
  reg                               s2_mismatch_reg;
  wire    [              SUBNS_W:0] s2_subns_next;
  wire    [            SUBNS_W-1:0] s2_subns_up;
  wire    [              SUBNS_W:0] s2_subns_down;

  reg                               out_valid_reg;
  wire                              out_valid;
  reg                               out_first_reg;
  reg                               out_last_reg;
  reg     [                    1:0] out_keep_reg;
  reg     [                   15:0] out_data_reg;
  reg     [                    3:0] out_status_reg;
  reg     [            SQ_TS_W-1:0] out_ts_reg;
  reg     [                    3:0] out_epoch_reg;
  reg                               out_ts_valid_reg;
  reg                               out_mismatch_reg;

  integer                           i;

  sq_dual_edge_sampler toggle_sampler (
      .clk   (clk),
      .rst   (rst),
      .d     (sfd_toggle),
      .q_rise(sample_rise),
      .q_fall(sample_fall)
  );

  // sample choice
  // The phase in use only changes while both samples agree, so the choice of
  // edge never switches between the two samples of one toggle change.
  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {DMTD_LOG2N{1'b0}};
      phase_valid_reg <= 1'b0;
    end else if (sample_rise == sample_fall) begin
      phase_reg <= dmtd_phase;
      phase_valid_reg <= dmtd_phase_valid;
    end
  end

  // Falling samples when the recovered edge is within a quarter cycle of a
  // rising edge. A change seen first in this cycle was sampled at the edge
  // three cycles back, so the recovered edge follows the rising edge four
  // cycles back, or three cycles back for a falling sample in the first half.
  assign use_fall = (phase_reg[DMTD_LOG2N-1] == phase_reg[DMTD_LOG2N-2]);
  assign base_late = use_fall && !phase_reg[DMTD_LOG2N-1];
  assign sample_selected = use_fall ? sample_fall : sample_rise;
  assign capture = (sample_selected != seen_reg) && fifo_rd_active;
  assign tod_base = base_late ? tod_delay_reg[2] : tod_delay_reg[3];

  always @(posedge clk) begin
    if (rst) begin
      seen_reg <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        tod_delay_reg[i] <= {TOD_W{1'b0}};
      end
    end else begin
      seen_reg <= sample_selected;
      tod_delay_reg[0] <= {tod_epoch, tod};
      for (i = 1; i < 4; i = i + 1) begin
        tod_delay_reg[i] <= tod_delay_reg[i-1];
      end
    end
  end

  // FIFO input
  // A frame cut off by the reset handshake is closed with a last word that
  // carries a code error, so every first on the bus has its last.
  assign terminate = !fifo_rd_active && in_frame_reg;
  assign in_valid = fifo_rd_valid || terminate;
  assign in_word = fifo_rd_valid ? fifo_rd_data :
      {1'b0, 1'b1, CUT_STATUS, CUT_KEEP, {DATA_W{1'b0}}, {(ENTRY_DATA_LSB) {1'b0}}};
  assign fifo_rd_ready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      delay1_valid_reg <= 1'b0;
      delay1_word_reg <= {ENTRY_W{1'b0}};
      delay2_valid_reg <= 1'b0;
      delay2_word_reg <= {ENTRY_W{1'b0}};
    end else begin
      if (in_valid) begin
        in_frame_reg <= !in_word[ENTRY_LAST];
      end
      delay1_valid_reg <= in_valid;
      delay1_word_reg  <= in_word;
      delay2_valid_reg <= delay1_valid_reg;
      delay2_word_reg  <= delay1_word_reg;
    end
  end

  // queue lookup
  assign bind_first = delay2_valid_reg && delay2_word_reg[ENTRY_FIRST];
  assign bind_last = delay2_word_reg[ENTRY_LAST];
  assign bind_keep = delay2_word_reg[ENTRY_KEEP_LSB+:KEEP_W];
  assign bind_num = delay2_word_reg[ENTRY_NUM_LSB+:SQ_SFD_NUM_W];
  assign bind_lane = delay2_word_reg[ENTRY_LANE];
  assign bind_slide = delay2_word_reg[ENTRY_SLIDE_LSB+:SQ_SLIDE_W];

  // A frame whose entry was pushed out of the full queue misses, and the queue
  // keeps its numbering because its later entries are still right. Any other
  // miss means captures and frames no longer agree, so the queue is emptied
  // and the next capture takes the number after the frame's.
  assign offset = bind_num - head_num_reg;
  assign lag = head_num_reg - bind_num;
  assign match = bind_first && (offset < count_reg);
  assign mismatch = bind_first && !match;
  assign pushed_out = (lag - 1'b1) < pushed_count_reg;
  assign renumber = mismatch && !pushed_out;
  assign pop_count = match ? offset + 1'b1 : (renumber ? count_reg : 3'd0);
  assign head_num_after_pop = renumber ? bind_num + 1'b1 : head_num_reg + pop_count;
  assign pushed_after_pop = (mismatch && pushed_out) ? lag - 1'b1 :
      (bind_first ? 3'd0 : pushed_count_reg);
  assign match_index = head_reg + offset[1:0];
  assign match_entry = queue_reg[match_index*QUEUE_W+:QUEUE_W];

  assign count_after_pop = count_reg - pop_count;
  assign head_after_pop = head_reg + pop_count[1:0];
  assign write_index = head_after_pop + count_after_pop[1:0];

  always @(posedge clk) begin
    if (rst || !fifo_rd_active) begin
      head_reg <= 2'd0;
      count_reg <= 3'd0;
      head_num_reg <= {SQ_SFD_NUM_W{1'b0}};
      pushed_count_reg <= 3'd0;
      queue_reg <= {(QUEUE_DEPTH * QUEUE_W) {1'b0}};
    end else begin
      head_reg <= head_after_pop;
      count_reg <= count_after_pop;
      head_num_reg <= head_num_after_pop;
      pushed_count_reg <= pushed_after_pop;
      if (capture) begin
        queue_reg[write_index*QUEUE_W+:QUEUE_W] <= {phase_valid_reg, phase_reg, tod_base};
        if (count_after_pop == QUEUE_FULL) begin
          // Full, the oldest entry gives way. We remember at most four numbers
          // pushed out, because a frame further behind aliases with three bits.
          head_reg <= head_after_pop + 1'b1;
          head_num_reg <= head_num_after_pop + 1'b1;
          if (pushed_after_pop != 3'd4) begin
            pushed_count_reg <= pushed_after_pop + 1'b1;
          end
        end else begin
          count_reg <= count_after_pop + 1'b1;
        end
      end
    end
  end

  // corrections
  // bit-slide delay, round(k * 0.8 ns * 2^16)
  always @* begin
    case (bind_slide)
      5'd0: slide_subns = 25'd0;
      5'd1: slide_subns = 25'd52429;
      5'd2: slide_subns = 25'd104858;
      5'd3: slide_subns = 25'd157286;
      5'd4: slide_subns = 25'd209715;
      5'd5: slide_subns = 25'd262144;
      5'd6: slide_subns = 25'd314573;
      5'd7: slide_subns = 25'd367002;
      5'd8: slide_subns = 25'd419430;
      5'd9: slide_subns = 25'd471859;
      5'd10: slide_subns = 25'd524288;
      5'd11: slide_subns = 25'd576717;
      5'd12: slide_subns = 25'd629146;
      5'd13: slide_subns = 25'd681574;
      5'd14: slide_subns = 25'd734003;
      5'd15: slide_subns = 25'd786432;
      5'd16: slide_subns = 25'd838861;
      5'd17: slide_subns = 25'd891290;
      5'd18: slide_subns = 25'd943718;
      5'd19: slide_subns = 25'd996147;
      default: slide_subns = 25'd0;
    endcase
  end

  assign phase_subns = {
    {(ADJ_W - SQ_CYCLE_SUBNS_LOG2) {1'b0}},
    match_entry[TOD_W+:DMTD_LOG2N],
    {(SQ_CYCLE_SUBNS_LOG2 - DMTD_LOG2N) {1'b0}}
  };
  assign adjust = phase_subns - SFD_LATENCY_SUBNS[ADJ_W-1:0] - slide_subns
      + (bind_lane ? SQ_LANE_OFFSET_SUBNS[ADJ_W-1:0] : {ADJ_W{1'b0}});

  // frame length
  assign octets_so_far = bind_first ? 17'd0 : {1'b0, octet_count_reg};
  assign frame_octets = octets_so_far + (bind_keep[1] ? 17'd2 : 17'd1) + FCS_OCTETS;
  assign runt = frame_octets < MIN_FRAME_OCTETS;
  assign too_long = frame_octets > {1'b0, cfg_max_frame_len};

  always @(posedge clk) begin
    if (rst) begin
      octet_count_reg <= 16'd0;
    end else if (delay2_valid_reg) begin
      octet_count_reg <= frame_octets[16] ? 16'hFFFF : frame_octets[15:0] - FCS_OCTETS[15:0];
    end
  end

  // stage 1, bind
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_first_reg <= 1'b0;
      s1_last_reg <= 1'b0;
      s1_keep_reg <= 2'b00;
      s1_data_reg <= 16'h0000;
      s1_status_reg <= 4'h0;
      s1_tod_reg <= {TOD_W{1'b0}};
      s1_adjust_reg <= {ADJ_W{1'b0}};
      s1_ts_valid_reg <= 1'b0;
      s1_mismatch_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= delay2_valid_reg;
      s1_first_reg  <= bind_first;
      s1_last_reg   <= delay2_valid_reg && bind_last;
      s1_keep_reg   <= bind_keep;
      s1_data_reg   <= delay2_word_reg[ENTRY_DATA_LSB+:DATA_W];
      s1_status_reg <= delay2_word_reg[ENTRY_STATUS_LSB+:SQ_RX_STATUS_W];
      if (bind_last) begin
        s1_status_reg[SQ_RX_STATUS_RUNT] <= runt;
        s1_status_reg[SQ_RX_STATUS_LONG] <= too_long;
      end
      if (bind_first) begin
        s1_tod_reg <= match_entry[TOD_W-1:0];
        s1_adjust_reg <= adjust;
        s1_ts_valid_reg <= match && match_entry[QUEUE_W-1] && (bind_slide <= SLIDE_MAX);
        s1_mismatch_reg <= mismatch;
      end
    end
  end

  // stage 2, add the correction
  assign s2_subns_next = {1'b0, s1_tod_reg[SUBNS_W-1:0]}
      + {{(SUBNS_W + 1 - ADJ_W) {s1_adjust_reg[ADJ_W-1]}}, s1_adjust_reg};

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_first_reg <= 1'b0;
      s2_last_reg <= 1'b0;
      s2_keep_reg <= 2'b00;
      s2_data_reg <= 16'h0000;
      s2_status_reg <= 4'h0;
      s2_sec_reg <= {SQ_SEC_W{1'b0}};
      s2_subns_reg <= {(SUBNS_W + 1) {1'b0}};
      s2_epoch_reg <= 4'd0;
      s2_ts_valid_reg <= 1'b0;
      s2_mismatch_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_first_reg <= s1_first_reg;
      s2_last_reg <= s1_last_reg;
      s2_keep_reg <= s1_keep_reg;
      s2_data_reg <= s1_data_reg;
      s2_status_reg <= s1_status_reg;
      s2_sec_reg <= s1_tod_reg[SQ_TS_SEC_LSB+:SQ_SEC_W];
      s2_subns_reg <= s2_subns_next;
      s2_epoch_reg <= s1_tod_reg[SQ_TS_W+:SQ_EPOCH_W];
      s2_ts_valid_reg <= s1_ts_valid_reg;
      s2_mismatch_reg <= s1_mismatch_reg;
    end
  end

  // stage 3, carry or borrow a second
  assign s2_subns_up   = s2_subns_reg[SUBNS_W-1:0] + SUBNS_PER_SEC[SUBNS_W-1:0];
  assign s2_subns_down = s2_subns_reg - SUBNS_PER_SEC;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg <= 1'b0;
      out_keep_reg <= 2'b00;
      out_data_reg <= 16'h0000;
      out_status_reg <= 4'h0;
      out_ts_reg <= {SQ_TS_W{1'b0}};
      out_epoch_reg <= 4'd0;
      out_ts_valid_reg <= 1'b0;
      out_mismatch_reg <= 1'b0;
    end else begin
      out_valid_reg <= s2_valid_reg;
      out_first_reg <= s2_first_reg;
      out_last_reg <= s2_last_reg;
      out_keep_reg <= s2_keep_reg;
      out_data_reg <= s2_data_reg;
      out_status_reg <= s2_status_reg;
      out_ts_valid_reg <= s2_ts_valid_reg;
      out_mismatch_reg <= s2_mismatch_reg;
      out_epoch_reg <= s2_epoch_reg;
      if (s2_subns_reg[SUBNS_W]) begin
        out_ts_reg <= {s2_sec_reg - 1'b1, s2_subns_up};
      end else if (!s2_subns_down[SUBNS_W]) begin
        out_ts_reg <= {s2_sec_reg + 1'b1, s2_subns_down[SUBNS_W-1:0]};
      end else begin
        out_ts_reg <= {s2_sec_reg, s2_subns_reg[SUBNS_W-1:0]};
      end
    end
  end

  // statistics and events
  assign out_valid = out_valid_reg && !rst;
  assign evt_crc_error = out_valid && out_last_reg && out_status_reg[SQ_RX_STATUS_CRC];
  assign evt_ts_mismatch = out_valid && out_first_reg && out_mismatch_reg;

  sq_counter frames_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(out_valid && out_last_reg),
      .count    (cnt_rx_frames)
  );

  sq_counter crc_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(evt_crc_error),
      .count    (cnt_rx_crc_err)
  );

  sq_counter code_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(out_valid && out_last_reg && out_status_reg[SQ_RX_STATUS_CODE]),
      .count    (cnt_rx_code_err)
  );

  sq_counter runt_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(out_valid && out_last_reg && out_status_reg[SQ_RX_STATUS_RUNT]),
      .count    (cnt_rx_runt)
  );

  sq_counter long_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(out_valid && out_last_reg && out_status_reg[SQ_RX_STATUS_LONG]),
      .count    (cnt_rx_long)
  );

  sq_counter mismatch_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(evt_ts_mismatch),
      .count    (cnt_ts_mismatch)
  );

  assign m_rx_valid = out_valid;
  assign m_rx_first = out_first_reg;
  assign m_rx_last = out_last_reg;
  assign m_rx_data = out_data_reg;
  assign m_rx_keep = out_keep_reg;
  assign m_rx_status = out_status_reg;
  assign m_rx_ts = out_ts_reg;
  assign m_rx_ts_epoch = out_epoch_reg;
  assign m_rx_ts_valid = out_ts_valid_reg;

endmodule
