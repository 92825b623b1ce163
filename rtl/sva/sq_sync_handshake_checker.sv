// Bound checker for sq_sync_handshake. It holds the properties of the formal
// proof (dv/formal/sq_sync_handshake_props.sv) as concurrent assertions.
//
// Rule: a taken word reaches the destination at its third destination edge.
// Out of reset it shows with dst_valid in the cycle that edge starts, with its
// data. In a destination reset alone it waits and shows at the first edge out
// of reset. It is discarded only at an edge in reset that also sees the
// source reset, through two flops. Out of reset the source is ready again
// within six rounds (stretches in which both clocks have risen).
module sq_sync_handshake_checker #(
    parameter integer WIDTH = 1
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             src_por,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             dst_por,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data
);

  // Checking starts once both sides have been through the power-on reset and
  // then a domain reset, as at power-up.
  logic             src_por_seen;
  logic             dst_por_seen;
  logic             src_was_reset;
  logic             dst_was_reset;
  logic             src_checking;
  logic             dst_checking;

  // Words are numbered when taken and settle in order. A word's stage counts
  // its request through the two synchronizer flops (0 to 2) to the answer
  // (3), after which it settles at the next edge. At most two are
  // outstanding: one about to settle and the next one taken.
  logic [      2:0] taken;
  logic [      2:0] settled_count;
  logic [      2:0] outstanding;
  logic [WIDTH-1:0] taken_data     [4];
  logic [      1:0] stage_first;
  logic [      1:0] stage_second;
  logic             discard_first;
  logic             discard_second;
  logic             src_rst_meta;
  logic             src_rst_seen;
  logic             answer;
  logic             settle;
  logic             take;

  initial begin
    src_por_seen   = 1'b0;
    dst_por_seen   = 1'b0;
    src_was_reset  = 1'b0;
    dst_was_reset  = 1'b0;
    src_checking   = 1'b0;
    dst_checking   = 1'b0;
    taken          = 3'd0;
    settled_count  = 3'd0;
    stage_first    = 2'd0;
    stage_second   = 2'd0;
    discard_first  = 1'b0;
    discard_second = 1'b0;
    src_rst_meta   = 1'b1;
    src_rst_seen   = 1'b1;
  end

  function automatic logic [1:0] next_stage(input logic [1:0] stage, input logic go);
    next_stage = stage == 2'd2 ? (go ? 2'd3 : 2'd2) : stage + 2'd1;
  endfunction

  assign take        = src_valid && src_ready;
  assign outstanding = taken - settled_count;
  assign answer      = !dst_rst || src_rst_seen;
  assign settle      = dst_checking && outstanding != 3'd0 && stage_first == 2'd3;

  always @(posedge src_clk) begin
    if (src_por) src_por_seen <= 1'b1;
    if (src_rst && src_por_seen && !src_por) src_was_reset <= 1'b1;
    src_checking <= src_was_reset && dst_was_reset;
    if (take && src_checking) begin
      taken                  <= taken + 3'd1;
      taken_data[taken[1:0]] <= src_data;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_por) dst_por_seen <= 1'b1;
    if (dst_rst && dst_por_seen && !dst_por) dst_was_reset <= 1'b1;
    dst_checking <= src_was_reset && dst_was_reset;
    src_rst_meta <= src_rst;
    src_rst_seen <= src_rst_meta;
    if (settle) begin
      settled_count  <= settled_count + 3'd1;
      stage_first    <= outstanding >= 3'd2 ? next_stage(stage_second, answer) : 2'd0;
      discard_first  <= outstanding >= 3'd2 && stage_second == 2'd2 && answer && dst_rst;
      stage_second   <= 2'd0;
      discard_second <= 1'b0;
    end else begin
      stage_first <= outstanding != 3'd0 ? next_stage(stage_first, answer) : 2'd0;
      discard_first  <= outstanding != 3'd0 && (discard_first
          || (stage_first == 2'd2 && answer && dst_rst));
      stage_second <= outstanding >= 3'd2 ? next_stage(stage_second, answer) : 2'd0;
      discard_second <= outstanding >= 3'd2 && (discard_second
          || (stage_second == 2'd2 && answer && dst_rst));
    end
  end

  // Rounds the source has waited for src_ready, out of both resets. A round
  // ends at a source edge with a destination edge since the previous round.
  logic       dst_tick;
  logic       dst_tick_seen;
  logic [3:0] stall_rounds;

  initial begin
    dst_tick      = 1'b0;
    dst_tick_seen = 1'b0;
    stall_rounds  = 4'd0;
  end

  always @(posedge dst_clk) dst_tick <= !dst_tick;

  always @(posedge src_clk) begin
    if (src_ready || src_rst || dst_rst || !src_checking) begin
      stall_rounds <= 4'd0;
    end else if (dst_tick != dst_tick_seen && stall_rounds != 4'd15) begin
      stall_rounds <= stall_rounds + 4'd1;
    end
    dst_tick_seen <= dst_tick;
  end

  assert property (@(posedge src_clk) src_rst |-> !src_ready)
  else $error("sq_sync_handshake: src_ready in reset");

  // no phantom, no second delivery, exact latency
  assert property (@(posedge dst_clk) dst_checking && dst_valid |-> settle && !discard_first)
  else $error("sq_sync_handshake: dst_valid without a word due (phantom, doubled or late)");

  // a word is discarded only in a destination reset that sees the source reset
  assert property (@(posedge dst_clk) settle |-> dst_valid || discard_first)
  else $error("sq_sync_handshake: word lost without both resets");

  // delivered with its own data
  assert property (@(posedge dst_clk) settle && dst_valid |-> dst_data == taken_data[settled_count[1:0]])
  else
    $error("sq_sync_handshake: delivered %h, taken %h", dst_data, taken_data[settled_count[1:0]]);

  assert property (@(posedge dst_clk) dst_checking |-> outstanding <= 3'd2)
  else $error("sq_sync_handshake: more than two words outstanding");

  assert property (@(posedge src_clk) stall_rounds <= 4'd6)
  else $error("sq_sync_handshake: src_ready low for more than six rounds");

  assert property (@(posedge dst_clk) dst_valid |=> !dst_valid)
  else $error("sq_sync_handshake: dst_valid longer than one cycle");

  assert property (@(posedge dst_clk) dst_rst |=> !dst_valid)
  else $error("sq_sync_handshake: dst_valid out of reset");

  logic             dst_rst_last;
  logic [WIDTH-1:0] dst_data_last;
  logic             dst_data_moved;

  always @(posedge dst_clk) begin
    dst_rst_last  <= dst_rst;
    dst_data_last <= dst_data;
  end

  assign dst_data_moved = dst_was_reset && !dst_rst_last && (dst_data != dst_data_last);

  assert property (@(posedge dst_clk) dst_data_moved |-> dst_valid)
  else $error("sq_sync_handshake: dst_data changed without dst_valid");

endmodule

bind sq_sync_handshake sq_sync_handshake_checker #(
    .WIDTH(WIDTH)
) checker_inst (
    .src_clk  (src_clk),
    .src_rst  (src_rst),
    .src_por  (src_por),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .src_data (src_data),
    .dst_clk  (dst_clk),
    .dst_rst  (dst_rst),
    .dst_por  (dst_por),
    .dst_valid(dst_valid),
    .dst_data (dst_data)
);
