// One forwarding direction of the transparent clock. The writer stores the
// frames it forwards in the buffer, each behind two header words, and counts
// them in with one push per frame. Beside the count we keep a step mark per
// frame slot, and the reader follows the frames through the buffer and sends
// them in order to the egress MAC TX with their correction.
`include "sq_widths.vh"

module sq_tc_path #(
    parameter integer ADDR_W = 10,
    parameter integer SLOTS_LOG2 = 5
) (
    input wire clk,
    input wire rst,

    input wire                          cfg_transparent,
    input wire [`SQ_TC_RESIDENCE_W-1:0] cfg_max_residence,
    input wire [                  31:0] cfg_tx_delay,
    input wire [                  31:0] cfg_rx_delay,
    input wire                          egress_link_up,
    input wire                          step,
    input wire [  `SQ_TC_ARRIVAL_W-1:0] cycle,
    input wire                          flush,

    input wire                       s_rx_valid,
    input wire                       s_rx_first,
    input wire                       s_rx_last,
    input wire [               15:0] s_rx_data,
    input wire [                1:0] s_rx_keep,
    input wire [`SQ_RX_STATUS_W-1:0] s_rx_status,
    input wire [       `SQ_TS_W-1:0] s_rx_ts,
    input wire                       s_rx_ts_valid,

    output wire        m_fwd_valid,
    input  wire        m_fwd_ready,
    output wire [15:0] m_fwd_data,
    output wire        m_fwd_first,
    output wire        m_fwd_last,
    output wire [ 1:0] m_fwd_keep,

    input wire                fwd_select,
    input wire [`SQ_TS_W-1:0] fwd_egress_ts,

    output wire                  inc_fwd,
    output wire                  inc_corrected,
    output wire                  inc_drop_space,
    output wire                  inc_drop_ts,
    output wire                  inc_drop_age,
    output wire [SLOTS_LOG2+1:0] inc_drop_flush,
    output wire                  residence_valid,
    output wire [  `SQ_TI_W-1:0] residence,

    output wire [SLOTS_LOG2:0] frame_count,
    output wire [    ADDR_W:0] commit_ptr,
    output wire [    ADDR_W:0] release_ptr,
    output wire                reader_held,
    output wire                reader_sending
);

  `include "sq_defs.vh"

  localparam integer SLOTS = 1 << SLOTS_LOG2;
  localparam integer COUNT_W = SLOTS_LOG2 + 1;
  localparam integer FLUSH_W = SLOTS_LOG2 + 2;
  localparam [SLOTS_LOG2+1:0] HELD_LIMIT = 1 << SLOTS_LOG2;

  // writer
  wire                  wr_en;
  wire [    ADDR_W-1:0] wr_addr;
  wire [          15:0] wr_data;
  wire                  slots_full;
  wire                  push_valid;
  wire                  push_mark;
  wire                  ingress_drop_space;
  wire                  ingress_drop_flush;

  // frame count and step marks
  wire                  slots_rst;
  wire                  head_valid;
  wire                  head_ready;
  wire                  pop;
  reg  [   COUNT_W-1:0] frame_count_reg;
  reg  [SLOTS_LOG2-1:0] push_slot_reg;
  reg  [SLOTS_LOG2-1:0] pop_slot_reg;
  reg  [     SLOTS-1:0] mark_reg;
  wire                  head_mark;

  // reader
  wire                  rd_en;
  wire [    ADDR_W-1:0] rd_addr;
  wire [          15:0] rd_data;
  wire                  reader_drop_flush;

  sq_tc_ingress #(
      .ADDR_W(ADDR_W)
  ) ingress (
      .clk            (clk),
      .rst            (rst),
      .cfg_transparent(cfg_transparent),
      .egress_link_up (egress_link_up),
      .flush          (flush),
      .step           (step),
      .cycle          (cycle),
      .s_rx_valid     (s_rx_valid),
      .s_rx_first     (s_rx_first),
      .s_rx_last      (s_rx_last),
      .s_rx_data      (s_rx_data),
      .s_rx_keep      (s_rx_keep),
      .s_rx_status    (s_rx_status),
      .s_rx_ts        (s_rx_ts),
      .s_rx_ts_valid  (s_rx_ts_valid),
      .release_ptr    (release_ptr),
      .commit_ptr     (commit_ptr),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .slots_full     (slots_full),
      .push_valid     (push_valid),
      .push_mark      (push_mark),
      .drop_space     (ingress_drop_space),
      .drop_flush     (ingress_drop_flush)
  );

  sq_ram_2p #(
      .WIDTH (16),
      .ADDR_W(ADDR_W)
  ) buffer (
      .wr_clk (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_clk (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // frame count and step marks
  // A flush empties every slot, so the slot numbers of the marks start again
  // from 0 together with the count. The writer never pushes in a flush cycle.
  assign slots_rst = rst || flush;
  assign pop = head_valid && head_ready;
  assign head_valid = frame_count_reg != {COUNT_W{1'b0}};
  // The frame the reader holds still counts among the waiting ones.
  assign slots_full = ({1'b0, frame_count_reg} + {{COUNT_W{1'b0}}, reader_held}) >= HELD_LIMIT;

  always @(posedge clk) begin
    if (slots_rst) begin
      frame_count_reg <= {COUNT_W{1'b0}};
      push_slot_reg   <= {SLOTS_LOG2{1'b0}};
      pop_slot_reg    <= {SLOTS_LOG2{1'b0}};
      mark_reg        <= {SLOTS{1'b0}};
    end else begin
      if (push_valid && !pop) begin
        frame_count_reg <= frame_count_reg + 1'b1;
      end else if (pop && !push_valid) begin
        frame_count_reg <= frame_count_reg - 1'b1;
      end
      if (push_valid) begin
        push_slot_reg <= push_slot_reg + 1'b1;
      end
      if (pop) begin
        pop_slot_reg <= pop_slot_reg + 1'b1;
      end
      if (step) begin
        mark_reg <= {SLOTS{1'b1}};
      end else if (push_valid) begin
        mark_reg[push_slot_reg] <= push_mark;
      end
    end
  end

  assign head_mark   = mark_reg[pop_slot_reg];
  assign frame_count = frame_count_reg;

  sq_tc_egress #(
      .ADDR_W    (ADDR_W),
      .SLOTS_LOG2(SLOTS_LOG2)
  ) egress (
      .clk              (clk),
      .rst              (rst),
      .cfg_transparent  (cfg_transparent),
      .cfg_max_residence(cfg_max_residence),
      .cfg_tx_delay     (cfg_tx_delay),
      .cfg_rx_delay     (cfg_rx_delay),
      .egress_link_up   (egress_link_up),
      .step             (step),
      .cycle            (cycle),
      .flush            (flush),
      .commit_ptr       (commit_ptr),
      .release_ptr      (release_ptr),
      .frame_count      (frame_count),
      .head_valid       (head_valid),
      .head_ready       (head_ready),
      .head_mark        (head_mark),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .rd_data          (rd_data),
      .m_fwd_valid      (m_fwd_valid),
      .m_fwd_ready      (m_fwd_ready),
      .m_fwd_data       (m_fwd_data),
      .m_fwd_first      (m_fwd_first),
      .m_fwd_last       (m_fwd_last),
      .m_fwd_keep       (m_fwd_keep),
      .fwd_select       (fwd_select),
      .fwd_egress_ts    (fwd_egress_ts),
      .inc_fwd          (inc_fwd),
      .inc_corrected    (inc_corrected),
      .inc_drop_ts      (inc_drop_ts),
      .inc_drop_age     (inc_drop_age),
      .drop_flush       (reader_drop_flush),
      .residence_valid  (residence_valid),
      .residence        (residence),
      .reader_held      (reader_held),
      .reader_sending   (reader_sending)
  );

  // counter increments
  // The writer makes no push in a flush cycle and counts its own frame, so a
  // flush adds the frames counted in, the reader's frame and the writer's.
  assign inc_drop_space = ingress_drop_space;
  assign inc_drop_flush = (flush ? {1'b0, frame_count_reg} : {FLUSH_W{1'b0}}) +
      {{(FLUSH_W - 1) {1'b0}}, reader_drop_flush} +
      {{(FLUSH_W - 1) {1'b0}}, ingress_drop_flush};

endmodule
