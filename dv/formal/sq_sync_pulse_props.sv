// Formal wrapper for sq_sync_pulse, both clocks free, resets in any order
// and overlap
module sq_sync_pulse_props (
    input logic src_clk,
    input logic src_rst_in,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst_in
);

  localparam integer COUNT_W = 3;

  logic       src_rst;
  logic       dst_rst;
  logic       src_por;
  logic       dst_por;
  logic       settled;

  sq_formal_domains domains (
      .a_clk         (src_clk),
      .a_rst_in      (src_rst_in),
      .a_rst         (src_rst),
      .b_clk         (dst_clk),
      .b_rst_in      (dst_rst_in),
      .b_rst         (dst_rst),
      .a_por         (src_por),
      .b_por         (dst_por),
      .settled       (settled),
      .quiet_rounds  (),
      .a_stall       (1'b0),
      .a_stall_rounds(),
      .a_rise        (),
      .b_rise        (),
      .a_mark        (1'b0),
      .b_edges_since_mark(),
      .b_edges_since_mark_now(),
      .por_round_count(),
      .a_in_round(),
      .b_in_round()
  );

  logic dst_pulse;

  sq_sync_pulse dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_por  (src_por),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_por  (dst_por),
      .dst_pulse(dst_pulse)
  );

  // Source pulses are at least three destination edges apart. The source
  // flips a mark on each pulse and the destination counts its edges since it
  // last saw the mark move.
  logic       sent_pulse;
  logic       mark = 1'b0;
  logic       mark_seen = 1'b0;
  logic [1:0] since_mark = 2'd3;

  assign sent_pulse = src_pulse && !src_rst;

  always @(posedge src_clk) begin
    if (sent_pulse) mark <= !mark;
  end

  always @(posedge dst_clk) begin
    if (mark_seen != mark) begin
      mark_seen  <= mark;
      since_mark <= 2'd1;
    end else if (since_mark != 2'd3) begin
      since_mark <= since_mark + 2'd1;
    end
  end

  always @(*) begin
    if (sent_pulse) assume (mark_seen == mark && since_mark == 2'd3);
  end

  // The toggle change of a pulse reaches the destination's last stage at
  // the third destination edge after the pulse, so dst_pulse shows it at the
  // fourth. A pulse is discarded only when the destination was in reset at
  // one of the first three. Pulses are numbered when sent and settle in
  // order, by delivery or as discarded, at age three.
  logic [COUNT_W-1:0] sent = '0;
  logic [COUNT_W-1:0] settled_count = '0;
  logic [COUNT_W-1:0] outstanding;

  assign outstanding = sent - settled_count;

  always @(posedge src_clk) begin
    if (sent_pulse) sent <= sent + 1'b1;
  end

  logic [1:0] age_first = '0;
  logic [1:0] age_second = '0;
  logic       reset_first = 1'b0;
  logic       reset_second = 1'b0;
  logic       settle;

  assign settle = outstanding != '0 && age_first == 2'd3;

  always @(posedge dst_clk) begin
    if (settle) begin
      settled_count <= settled_count + 1'b1;
      age_first     <= outstanding >= 2 ? age_second + 2'd1 : 2'd0;
      reset_first   <= outstanding >= 2 && (reset_second || dst_rst);
      age_second    <= 2'd0;
      reset_second  <= 1'b0;
    end else begin
      age_first     <= outstanding != '0 ? age_first + 2'd1 : 2'd0;
      reset_first   <= outstanding != '0 && (reset_first || dst_rst);
      age_second    <= outstanding >= 2 ? age_second + 2'd1 : 2'd0;
      reset_second  <= outstanding >= 2 && (reset_second || dst_rst);
    end
  end

  // properties
  always @(posedge dst_clk) begin
    if (settled) begin
      // no phantom, no second delivery, and the latency is exact
      assert (!dst_pulse || settle);
      // a pulse is discarded only by a destination reset in its flight
      assert (!settle || dst_pulse || reset_first);
    end
  end

  always @(*) begin
    if (settled) assert (outstanding <= 2);
  end

  // reachability
  logic dst_reset_seen = 1'b0;
  logic src_reset_seen = 1'b0;

  always @(posedge dst_clk) begin
    if (settled && dst_rst) dst_reset_seen <= 1'b1;
  end

  always @(posedge src_clk) begin
    if (settled && src_rst) src_reset_seen <= 1'b1;
  end

  always @(posedge dst_clk) begin
    if (settled) begin
      cover (dst_pulse && settled_count == 3'd2);
      cover (dst_pulse && src_rst);
      cover (dst_pulse && dst_reset_seen && src_reset_seen);
      cover (settle && !dst_pulse && src_rst);
    end
  end

endmodule
