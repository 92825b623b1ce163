// Bound checker for sq_sync_pulse. It holds the properties of the formal
// proof (dv/formal/sq_sync_pulse_props.sv) as concurrent assertions.
//
// Rule: source pulses are at least three destination cycles apart. Each is
// delivered as dst_pulse in the destination cycle after its third
// destination edge, or discarded when the destination was in reset at one of
// those three edges. A source reset discards nothing already sent.
module sq_sync_pulse_checker (
    input logic src_clk,
    input logic src_rst,
    input logic src_por,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst,
    input logic dst_por,
    input logic dst_pulse
);

  // destination edges, read from the source side to measure pulse spacing
  logic [15:0] dst_edges;
  logic [15:0] last_pulse_edge;
  logic        seen_pulse;
  logic        sent_pulse;
  logic        spacing_ok;

  assign sent_pulse = src_pulse && !src_rst;

  always @(posedge dst_clk) dst_edges <= dst_edges + 16'd1;

  always @(posedge src_clk) begin
    if (sent_pulse) begin
      seen_pulse      <= 1'b1;
      last_pulse_edge <= dst_edges;
    end
  end

  assign spacing_ok = !seen_pulse || 16'(dst_edges - last_pulse_edge) >= 16'd3;

  assert property (@(posedge src_clk) sent_pulse |-> spacing_ok)
  else $error("sq_sync_pulse: source pulses closer than three destination cycles");

  // Checking starts once both sides have been through the power-on reset and
  // then a domain reset, as at power-up. Pulses are numbered when sent and
  // settle in order at their third destination edge.
  logic       src_por_seen;
  logic       dst_por_seen;
  logic       src_was_reset;
  logic       dst_was_reset;
  logic       src_checking;
  logic       dst_checking;
  logic [2:0] sent;
  logic [2:0] settled_count;
  logic [2:0] outstanding;
  logic [1:0] age_first;
  logic [1:0] age_second;
  logic       reset_first;
  logic       reset_second;
  logic       settle;

  initial begin
    dst_edges     = 16'd0;
    seen_pulse    = 1'b0;
    src_por_seen  = 1'b0;
    dst_por_seen  = 1'b0;
    src_was_reset = 1'b0;
    dst_was_reset = 1'b0;
    src_checking  = 1'b0;
    dst_checking  = 1'b0;
    sent          = 3'd0;
    settled_count = 3'd0;
    age_first     = 2'd0;
    age_second    = 2'd0;
    reset_first   = 1'b0;
    reset_second  = 1'b0;
  end

  assign outstanding = sent - settled_count;
  assign settle      = dst_checking && outstanding != 3'd0 && age_first == 2'd3;

  always @(posedge src_clk) begin
    if (src_por) src_por_seen <= 1'b1;
    if (src_rst && src_por_seen && !src_por) src_was_reset <= 1'b1;
    src_checking <= src_was_reset && dst_was_reset;
    if (sent_pulse && src_checking) sent <= sent + 3'd1;
  end

  always @(posedge dst_clk) begin
    if (dst_por) dst_por_seen <= 1'b1;
    if (dst_rst && dst_por_seen && !dst_por) dst_was_reset <= 1'b1;
    dst_checking <= src_was_reset && dst_was_reset;
    if (settle) begin
      settled_count <= settled_count + 3'd1;
      age_first     <= outstanding >= 3'd2 ? age_second + 2'd1 : 2'd0;
      reset_first   <= outstanding >= 3'd2 && (reset_second || dst_rst);
      age_second    <= 2'd0;
      reset_second  <= 1'b0;
    end else begin
      age_first    <= outstanding != 3'd0 ? age_first + 2'd1 : 2'd0;
      reset_first  <= outstanding != 3'd0 && (reset_first || dst_rst);
      age_second   <= outstanding >= 3'd2 ? age_second + 2'd1 : 2'd0;
      reset_second <= outstanding >= 3'd2 && (reset_second || dst_rst);
    end
  end

  // no phantom, no doubled pulse, exact latency
  assert property (@(posedge dst_clk) dst_checking && dst_pulse |-> settle)
  else $error("sq_sync_pulse: pulse without a source pulse due (phantom, doubled or late)");

  // a pulse is discarded only by a destination reset in its flight
  assert property (@(posedge dst_clk) settle |-> dst_pulse || reset_first)
  else $error("sq_sync_pulse: pulse lost without a destination reset");

  assert property (@(posedge dst_clk) dst_checking |-> outstanding <= 3'd2)
  else $error("sq_sync_pulse: more than two pulses outstanding");

  assert property (@(posedge dst_clk) dst_pulse |=> !dst_pulse)
  else $error("sq_sync_pulse: dst_pulse longer than one cycle");

  assert property (@(posedge dst_clk) dst_rst |=> !dst_pulse)
  else $error("sq_sync_pulse: pulse out of reset");

endmodule

bind sq_sync_pulse sq_sync_pulse_checker checker_inst (
    .src_clk  (src_clk),
    .src_rst  (src_rst),
    .src_por  (src_por),
    .src_pulse(src_pulse),
    .dst_clk  (dst_clk),
    .dst_rst  (dst_rst),
    .dst_por  (dst_por),
    .dst_pulse(dst_pulse)
);
