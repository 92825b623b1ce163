// Bound checker for sq_sync_fifo
module sq_sync_fifo_checker #(
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [ ADDR_W:0] level
);

  localparam int DEPTH = 1 << ADDR_W;

  // reference queue from the port handshakes
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        assert (expected.size() > 0 && rd_data == expected[0])
        else $error("sq_sync_fifo: read word lost, duplicated or corrupted");
        if (expected.size() > 0) void'(expected.pop_front());
      end
      if (wr_valid && wr_ready) expected.push_back(wr_data);
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      assert (int'(level) == expected.size())
      else $error("sq_sync_fifo: level %0d, %0d words stored", level, expected.size());
      assert (!(wr_valid && wr_ready) || expected.size() < DEPTH)
      else $error("sq_sync_fifo: overflow");
      assert (!rd_valid || expected.size() > 0)
      else $error("sq_sync_fifo: underflow");
    end
  end

  assert property (@(posedge clk) rst |-> !wr_ready && !rd_valid)
  else $error("sq_sync_fifo: handshake in reset");

  // The head word is valid within one cycle of a word being stored, as in
  // the formal proof: never two cycles in a row with a word stored and no
  // rd_valid.
  logic waiting;

  initial waiting = 1'b0;

  always @(posedge clk) begin
    waiting <= !rst && level != '0 && !rd_valid;
  end

  assert property (@(posedge clk) waiting && !rst |-> rd_valid || level == '0)
  else $error("sq_sync_fifo: head word not valid within one cycle of being stored");

  logic             stalled;
  logic [WIDTH-1:0] rd_data_last;

  always @(posedge clk) begin
    stalled      <= rd_valid && !rd_ready;
    rd_data_last <= rd_data;
  end

  assert property (@(posedge clk) stalled && !rst |-> rd_valid && rd_data == rd_data_last)
  else $error("sq_sync_fifo: head word dropped or changed while stalled");

endmodule

bind sq_sync_fifo sq_sync_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) checker_inst (
    .clk     (clk),
    .rst     (rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .level   (level)
);
