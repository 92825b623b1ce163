// Bound checker for sq_async_fifo. It holds the properties of the formal
// proof (dv/formal/sq_async_fifo_props.sv) as concurrent assertions: order
// and data against a reference queue that a flush empties, no stale word
// after a flush, the active rule around resets, and both sides active
// again within a bounded number of rounds.
module sq_async_fifo_checker #(
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst,
    input logic             wr_por,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_active,
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_por,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_active,
    input logic [ ADDR_W:0] wr_ptr,
    input logic [ ADDR_W:0] wr_gray,
    input logic [ ADDR_W:0] rd_ptr,
    input logic [ ADDR_W:0] rd_gray
);

  localparam int DEPTH = 1 << ADDR_W;

  // Both pointers are read here directly, so the occupancy is the true one,
  // not either side's delayed view of it. The read pointer is the pop pointer.
  logic [ADDR_W:0] occupancy;
  assign occupancy = wr_ptr - rd_ptr;

  // Nothing is checked before both sides have been through the power-on
  // reset and then a domain reset, as at power-up.
  logic wr_por_seen;
  logic rd_por_seen;
  logic wr_was_reset;
  logic rd_was_reset;
  logic ready;

  initial begin
    wr_por_seen  = 1'b0;
    rd_por_seen  = 1'b0;
    wr_was_reset = 1'b0;
    rd_was_reset = 1'b0;
  end

  always @(posedge wr_clk) begin
    if (wr_por) wr_por_seen <= 1'b1;
    if (wr_rst && wr_por_seen && !wr_por) wr_was_reset <= 1'b1;
  end

  always @(posedge rd_clk) begin
    if (rd_por) rd_por_seen <= 1'b1;
    if (rd_rst && rd_por_seen && !rd_por) rd_was_reset <= 1'b1;
  end

  assign ready = wr_was_reset && rd_was_reset;

  assert property (@(posedge wr_clk) ready && wr_active && rd_active |-> 32'(occupancy) <= DEPTH)
  else $error("sq_async_fifo: overflow, %0d words stored", occupancy);

  assert property (@(posedge rd_clk) ready && wr_active && rd_active |-> 32'(occupancy) <= DEPTH)
  else $error("sq_async_fifo: underflow, read pointer passed write pointer");

  // Gray pointers move one bit at a time, except the clear, which the other
  // side must not be sampling.
  logic [ADDR_W:0] wr_gray_last;
  logic [ADDR_W:0] rd_gray_last;
  logic            wr_checked;
  logic            rd_checked;
  logic            wr_jump;
  logic            rd_jump;

  // cleared for the first edge, when the last values are still random contents
  initial begin
    wr_checked = 1'b0;
    rd_checked = 1'b0;
  end

  always @(posedge wr_clk) begin
    wr_gray_last <= wr_gray;
    wr_checked   <= ready;
  end

  always @(posedge rd_clk) begin
    rd_gray_last <= rd_gray;
    rd_checked   <= ready;
  end

  assign wr_jump = wr_checked && ($countones(wr_gray ^ wr_gray_last) > 1);
  assign rd_jump = rd_checked && ($countones(rd_gray ^ rd_gray_last) > 1);

  assert property (@(posedge wr_clk) wr_jump |-> wr_gray == '0 && !rd_active)
  else $error("sq_async_fifo: write pointer jumped while the read side was active");

  assert property (@(posedge rd_clk) rd_jump |-> rd_gray == '0 && !wr_active)
  else $error("sq_async_fifo: read pointer jumped while the write side was active");

  // handshakes
  assert property (@(posedge wr_clk) wr_ready |-> wr_active && !wr_rst)
  else $error("sq_async_fifo: wr_ready while inactive");

  assert property (@(posedge rd_clk) rd_valid |-> rd_active && !rd_rst)
  else $error("sq_async_fifo: rd_valid while inactive");

  assert property (@(posedge wr_clk) wr_rst |=> !wr_active)
  else $error("sq_async_fifo: wr_active right after reset");

  assert property (@(posedge rd_clk) rd_rst |=> !rd_active)
  else $error("sq_async_fifo: rd_active right after reset");

  // head word held while stalled, unless a flush takes it away
  logic             rd_stalled;
  logic [WIDTH-1:0] rd_data_last;

  always @(posedge rd_clk) begin
    rd_stalled   <= rd_valid && !rd_ready;
    rd_data_last <= rd_data;
  end

  assert property (@(posedge rd_clk)
      rd_stalled && rd_active && !rd_rst |-> rd_valid && rd_data == rd_data_last)
  else $error("sq_async_fifo: head word dropped or changed while stalled");

  // Order and data. Every pushed word joins a reference queue and every
  // popped word must be its head. The queue is emptied at a read edge where
  // both sides are inactive and two read edges have passed since the write
  // side was last active, which is when the FIFO is known to be flushed (see
  // dv/formal/sq_async_fifo_props.sv), so a word from before a flush that is
  // read after it is caught as well.
  logic [WIDTH-1:0] expected             [$];
  logic             both_inactive;
  logic [      1:0] wr_idle_edges;
  logic [      1:0] wr_active_edges;
  logic [      1:0] wr_active_edges_seen;
  logic             flush;
  logic             read_unknown;
  logic             read_wrong;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] read_expected;

  assign both_inactive = !wr_active && !rd_active;
  assign flush         = both_inactive && wr_idle_edges == 2'd2;

  initial begin
    read_unknown         = 1'b0;
    read_wrong           = 1'b0;
    wr_idle_edges        = 2'd0;
    wr_active_edges      = 2'd0;
    wr_active_edges_seen = 2'd0;
  end

  // write edges with the write side active, so that the read side also sees
  // an active stretch shorter than its own cycle
  always @(posedge wr_clk) wr_active_edges <= wr_active_edges + 2'(wr_active);

  always @(posedge wr_clk) begin
    if (ready && wr_valid && wr_ready) expected.push_back(wr_data);
  end

  // The comparison is made at the read edge and reported as a registered
  // flag, so the assertion below never reads the queue while it changes.
  always @(posedge rd_clk) begin
    read_unknown <= 1'b0;
    read_wrong   <= 1'b0;
    if (ready && rd_valid && rd_ready) begin
      if (expected.size() == 0) begin
        read_unknown <= 1'b1;
      end else begin
        read_wrong    <= rd_data != expected[0];
        read_data     <= rd_data;
        read_expected <= expected[0];
      end
    end
    wr_active_edges_seen <= wr_active_edges;
    if (wr_active || wr_active_edges != wr_active_edges_seen) wr_idle_edges <= 2'd0;
    else if (wr_idle_edges != 2'd2) wr_idle_edges <= wr_idle_edges + 2'd1;
    if (flush) begin
      expected.delete();
    end else if (rd_valid && rd_ready && expected.size() != 0) begin
      void'(expected.pop_front());
    end
  end

  assert property (@(posedge rd_clk) !read_unknown)
  else $error("sq_async_fifo: word read that was never written, or read twice");

  assert property (@(posedge rd_clk) !read_wrong)
  else
    $error(
        "sq_async_fifo: read %h, expected %h (order, loss or a word from before a flush)",
        read_data,
        read_expected
    );

  // Active rule. A reset is taken by its own side at the first edge that
  // samples it. The other side must be inactive from its third edge after
  // that, and must not become active while that reset lasts.
  logic       wr_rst_taken;
  logic       rd_rst_taken;
  logic [2:0] rd_in_wr_reset;
  logic [2:0] wr_in_rd_reset;
  logic       wr_active_last;
  logic       rd_active_last;

  initial begin
    wr_rst_taken   = 1'b0;
    rd_rst_taken   = 1'b0;
    rd_in_wr_reset = 3'd0;
    wr_in_rd_reset = 3'd0;
    wr_active_last = 1'b0;
    rd_active_last = 1'b0;
  end

  always @(posedge wr_clk) begin
    wr_rst_taken   <= wr_rst;
    wr_active_last <= wr_active;
    if (!rd_rst_taken) wr_in_rd_reset <= 3'd0;
    else if (wr_in_rd_reset != 3'd7) wr_in_rd_reset <= wr_in_rd_reset + 3'd1;
  end

  always @(posedge rd_clk) begin
    rd_rst_taken   <= rd_rst;
    rd_active_last <= rd_active;
    if (!wr_rst_taken) rd_in_wr_reset <= 3'd0;
    else if (rd_in_wr_reset != 3'd7) rd_in_wr_reset <= rd_in_wr_reset + 3'd1;
  end

  assert property (@(posedge wr_clk) ready && wr_in_rd_reset >= 3'd3 |-> !wr_active)
  else $error("sq_async_fifo: write side active three edges into a read reset");

  assert property (@(posedge rd_clk) ready && rd_in_wr_reset >= 3'd3 |-> !rd_active)
  else $error("sq_async_fifo: read side active three edges into a write reset");

  assert property (@(posedge wr_clk)
      ready && wr_active && !wr_active_last |-> wr_in_rd_reset < 3'd3)
  else $error("sq_async_fifo: write side became active during a read reset");

  assert property (@(posedge rd_clk)
      ready && rd_active && !rd_active_last |-> rd_in_wr_reset < 3'd3)
  else $error("sq_async_fifo: read side became active during a write reset");

  // A side becomes active again after a reset of the other side only once
  // the other side has been inactive.
  logic wr_rst_seen;
  logic rd_rst_seen;
  logic rd_dropped;
  logic wr_dropped;

  initial begin
    wr_rst_seen = 1'b0;
    rd_rst_seen = 1'b0;
    rd_dropped  = 1'b1;
    wr_dropped  = 1'b1;
  end

  always @(posedge rd_clk) begin
    wr_rst_seen <= wr_rst;
    if (wr_rst && !wr_rst_seen) rd_dropped <= !rd_active;
    else if (!rd_active) rd_dropped <= 1'b1;
  end

  always @(posedge wr_clk) begin
    rd_rst_seen <= rd_rst;
    if (rd_rst && !rd_rst_seen) wr_dropped <= !wr_active;
    else if (!wr_active) wr_dropped <= 1'b1;
  end

  assert property (@(posedge wr_clk)
      ready && wr_active && !wr_active_last |-> wr_rst || rd_dropped || !rd_active)
  else $error("sq_async_fifo: write side active again before the read side dropped out");

  assert property (@(posedge rd_clk)
      ready && rd_active && !rd_active_last |-> rd_rst || wr_dropped || !wr_active)
  else $error("sq_async_fifo: read side active again before the write side dropped out");

  // Both sides active within 24 rounds (read edges with a write edge since
  // the last one) of both resets ending. Each write edge in reset flips a
  // mark, so the read side sees even a reset that falls between two of its
  // edges.
  logic       wr_tick;
  logic       wr_tick_seen;
  logic       wr_reset_mark;
  logic       wr_reset_mark_seen;
  logic [4:0] quiet_rounds;

  initial begin
    wr_tick            = 1'b0;
    wr_tick_seen       = 1'b0;
    wr_reset_mark      = 1'b0;
    wr_reset_mark_seen = 1'b0;
    quiet_rounds       = 5'd0;
  end

  always @(posedge wr_clk) begin
    wr_tick <= !wr_tick;
    if (wr_rst) wr_reset_mark <= !wr_reset_mark;
  end

  always @(posedge rd_clk) begin
    wr_tick_seen       <= wr_tick;
    wr_reset_mark_seen <= wr_reset_mark;
    if (wr_rst || rd_rst || wr_reset_mark != wr_reset_mark_seen) quiet_rounds <= 5'd0;
    else if (wr_tick != wr_tick_seen && quiet_rounds != 5'd31) quiet_rounds <= quiet_rounds + 5'd1;
  end

  assert property (@(posedge rd_clk)
      ready && quiet_rounds >= 5'd24 && !wr_rst && !rd_rst && wr_reset_mark == wr_reset_mark_seen
      |-> wr_active && rd_active)
  else $error("sq_async_fifo: not active 24 rounds after the resets");

endmodule

bind sq_async_fifo sq_async_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) checker_inst (
    .wr_clk   (wr_clk),
    .wr_rst   (wr_rst),
    .wr_por   (wr_por),
    .wr_valid (wr_valid),
    .wr_ready (wr_ready),
    .wr_data  (wr_data),
    .wr_active(wr_active),
    .rd_clk   (rd_clk),
    .rd_rst   (rd_rst),
    .rd_por   (rd_por),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .rd_data  (rd_data),
    .rd_active(rd_active),
    .wr_ptr   (wr_ptr_reg),
    .wr_gray  (wr_gray_reg),
    .rd_ptr   (rd_pop_ptr_reg),
    .rd_gray  (rd_gray_reg)
);
