// One side of the flush handshake of sq_async_fifo, placed once per side.
// A reset of this side raises its request, once the other side's
// acknowledge of the previous flush is low again, and is remembered as
// pending until then. The hold level tells the other side of the reset at
// once. The acknowledge follows the other side's request, in reset or not.
// The side is active only while neither channel is busy and it is out of
// reset, and it clears its pointers when the other side acknowledges or
// while it acknowledges the other side's request.
module sq_async_fifo_flush (
    input  wire clk,
    input  wire rst,
    input  wire por,
    output wire request,
    output wire acknowledge,
    output wire hold,
    input  wire far_request,
    input  wire far_acknowledge,
    input  wire far_hold,
    output wire clear,
    output wire active
);

  reg  pending_reg;
  reg  request_reg;
  reg  acknowledge_reg;
  reg  hold_reg;
  reg  active_reg;
  wire far_request_sync;
  wire far_acknowledge_sync;
  wire far_hold_sync;
  wire want;
  wire raise;
  wire accept;
  wire pending_next;
  wire request_next;

  // The synchronizer is never reset, so this side always sees the true
  // state of the other side's channel, also during and right after its own
  // reset.
  sq_sync_level #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) far_sync (
      .clk(clk),
      .rst(1'b0),
      .d  ({far_request, far_acknowledge, far_hold}),
      .q  ({far_request_sync, far_acknowledge_sync, far_hold_sync})
  );

  // The request falls, and the pointers are cleared, at the first edge out
  // of reset that sees the acknowledge.
  assign want         = pending_reg || rst;
  assign raise        = want && !request_reg && !far_acknowledge_sync;
  assign accept       = request_reg && far_acknowledge_sync && !rst;
  assign request_next = raise || (request_reg && !accept);
  assign pending_next = want && !request_next;

  always @(posedge clk) begin
    if (por) begin
      pending_reg     <= 1'b0;
      request_reg     <= 1'b0;
      hold_reg        <= 1'b0;
      acknowledge_reg <= 1'b0;
      active_reg      <= 1'b0;
    end else begin
      pending_reg <= pending_next;
      request_reg <= request_next;
      hold_reg <= pending_next || request_next;
      acknowledge_reg <= far_request_sync;
      active_reg      <= !rst && !want && !request_reg && !acknowledge_reg
          && !far_request_sync && !far_acknowledge_sync && !far_hold_sync;
    end
  end

  assign request     = request_reg;
  assign acknowledge = acknowledge_reg;
  assign hold        = hold_reg;
  assign clear       = accept || acknowledge_reg;
  assign active      = active_reg;

endmodule
