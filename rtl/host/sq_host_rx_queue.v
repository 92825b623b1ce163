// One port's host RX store. Every frame from MAC RX is written as it comes,
// two bus words to a RAM word, past the commit pointer. At the frame engine's
// decision the frame is committed with a length descriptor when it is wanted,
// clean and complete, and otherwise the write pointer moves back over it.
// The merge logic in sq_host_rx reads committed frames through the
// descriptor and fetch ports.
`include "sq_widths.vh"

module sq_host_rx_queue #(
    parameter integer ADDR_W = 10,
    parameter integer DESC_ADDR_W = 6,
    parameter integer LEN_W = 13,
    parameter integer DECISION_WAIT = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    // frame bus from MAC RX
    input  wire                       s_valid,
    input  wire                       s_first,
    input  wire                       s_last,
    input  wire [               15:0] s_data,
    input  wire [                1:0] s_keep,
    input  wire [`SQ_RX_STATUS_W-1:0] s_status,
    input  wire                       fwd_valid,
    input  wire                       fwd,
    input  wire [               16:0] limit,
    // read side
    output wire                       desc_valid,
    output wire [          LEN_W-1:0] desc_length,
    input  wire                       desc_pop,
    input  wire                       fetch,
    output wire [               31:0] word,
    // outcome pulses
    output wire                       kept,
    output wire                       drop_crc,
    output wire                       drop_long,
    output wire                       drop_overflow
);

  `include "sq_defs.vh"

  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] DEPTH = 1 << ADDR_W;
  localparam integer COUNT_W = 17;
  localparam integer WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_LAST = DECISION_WAIT[WAIT_W-1:0];

  // reason codes of a finished frame
  localparam [1:0] REASON_NONE = 2'd0;
  localparam [1:0] REASON_CRC = 2'd1;
  localparam [1:0] REASON_LONG = 2'd2;
  localparam [1:0] REASON_OVERFLOW = 2'd3;

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] commit_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;

  reg                in_frame_reg;
  reg                upper_reg;
  reg  [       15:0] low_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                overflow_reg;
  reg                long_reg;

  reg                pending_reg;
  reg  [        1:0] pending_reason_reg;
  reg  [  LEN_W-1:0] pending_length_reg;
  reg  [ WAIT_W-1:0] wait_reg;

  wire               word_in;
  wire               start;
  wire               abort;
  wire               resolve;
  wire               desc_room;
  wire               keep;
  wire               wanted;
  wire [  PTR_W-1:0] wr_base;
  wire [COUNT_W-1:0] count_next;
  wire               long_now;
  wire               need_write;
  wire               room;
  wire               overflow_now;
  wire               write;
  wire [       31:0] write_data;
  wire               status_bad;
  wire [        1:0] reason;

  // frame tracking
  // Words outside a frame, as after a reset in mid-frame, are ignored.
  assign word_in = s_valid && (s_first || in_frame_reg);
  assign start = s_valid && s_first;
  assign abort = start && in_frame_reg;

  // decision
  // A new frame, or no decision within DECISION_WAIT cycles, ends the wait
  // as if the frame was not wanted.
  assign resolve = pending_reg && (fwd_valid || (wait_reg == WAIT_LAST) || start);
  assign wanted = resolve && fwd_valid && fwd;
  assign keep = wanted && (pending_reason_reg == REASON_NONE) && desc_room;

  // write pointer
  assign wr_base = ((resolve && !keep) || abort) ? commit_ptr_reg : wr_ptr_reg;
  assign count_next = (s_first ? {COUNT_W{1'b0}} : count_reg) + {{(COUNT_W - 2) {1'b0}},
      s_keep[1] ? 2'd2 : {1'b0, s_keep[0]}};
  assign long_now = (!s_first && long_reg) || (count_next > limit);
  assign need_write = word_in && !long_now && (upper_reg && !s_first || s_last);
  assign room = (wr_base - rd_ptr_reg) != DEPTH;
  assign overflow_now = (!s_first && overflow_reg) || (need_write && !room);
  assign write = need_write && !overflow_now;
  assign write_data = (upper_reg && !s_first) ? {s_data, low_reg} : {16'd0, s_data};

  assign status_bad = s_status[SQ_RX_STATUS_CRC] || s_status[SQ_RX_STATUS_CODE] ||
      s_status[SQ_RX_STATUS_RUNT];
  assign reason = status_bad ? REASON_CRC :
      (long_now || s_status[SQ_RX_STATUS_LONG]) ? REASON_LONG :
      overflow_now ? REASON_OVERFLOW : REASON_NONE;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_base + {{(PTR_W - 1) {1'b0}}, write};
      if (keep) begin
        commit_ptr_reg <= wr_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      upper_reg    <= 1'b0;
      low_reg      <= 16'd0;
      count_reg    <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
      long_reg     <= 1'b0;
    end else if (word_in) begin
      in_frame_reg <= !s_last;
      upper_reg    <= s_first || !upper_reg;
      count_reg    <= count_next;
      overflow_reg <= overflow_now;
      long_reg     <= long_now;
      if (s_first || !upper_reg) begin
        low_reg <= s_data;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg        <= 1'b0;
      pending_reason_reg <= REASON_NONE;
      pending_length_reg <= {LEN_W{1'b0}};
      wait_reg           <= {WAIT_W{1'b0}};
    end else if (word_in && s_last) begin
      pending_reg        <= 1'b1;
      pending_reason_reg <= reason;
      pending_length_reg <= count_next[LEN_W-1:0];
      wait_reg           <= {WAIT_W{1'b0}};
    end else if (resolve) begin
      pending_reg <= 1'b0;
    end else if (pending_reg) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  // storage
  /* verilator lint_off PINCONNECTEMPTY */
  sq_sync_fifo #(
      .WIDTH (LEN_W),
      .ADDR_W(DESC_ADDR_W)
  ) descriptors (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(keep),
      .wr_ready(desc_room),
      .wr_data (pending_length_reg),
      .rd_valid(desc_valid),
      .rd_ready(desc_pop),
      .rd_data (desc_length),
      .level   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sq_ram_2p #(
      .WIDTH (32),
      .ADDR_W(ADDR_W)
  ) ram (
      .wr_clk (clk),
      .wr_en  (write),
      .wr_addr(wr_base[ADDR_W-1:0]),
      .wr_data(write_data),
      .rd_clk (clk),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg[ADDR_W-1:0]),
      .rd_data(word)
  );

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else if (fetch) begin
      rd_ptr_reg <= rd_ptr_reg + 1'b1;
    end
  end

  // outcomes
  // An aborted frame, cut short by a new first word, counts as a CRC drop.
  assign kept = keep;
  assign drop_crc = (wanted && pending_reason_reg == REASON_CRC) || abort;
  assign drop_long = wanted && pending_reason_reg == REASON_LONG;
  assign drop_overflow = wanted && !keep &&
      (pending_reason_reg == REASON_OVERFLOW || pending_reason_reg == REASON_NONE);

endmodule
