// Bound checker for sq_dual_edge_sampler
module sq_dual_edge_sampler_checker (
    input logic clk,
    input logic rst,
    input logic d,
    input logic q_rise,
    input logic q_fall
);

  logic       fall_sample;
  logic [2:0] settled;

  initial settled = 3'd0;

  always @(negedge clk) fall_sample <= d;

  always @(posedge clk) begin
    if (rst) settled <= 3'd0;
    else if (settled != 3'd5) settled <= settled + 3'd1;
  end

  // rising sample of edge m on q_rise from edge m + 3
  // A change of d in the same time step as the edge may be taken either way,
  // so the reference is a flop of our own rather than the preponed sample.
  logic rise_sample;

  always @(posedge clk) rise_sample <= d;

  assert property (@(posedge clk) disable iff (rst) settled == 3'd5 |-> q_rise == $past(
      rise_sample, 3
  ))
  else $error("sq_dual_edge_sampler: q_rise latency");

  // falling sample half a cycle after edge m on q_fall from edge m + 3
  logic [2:0] fall_history;

  always @(posedge clk) fall_history <= {fall_history[1:0], fall_sample};

  assert property (@(posedge clk) disable iff (rst) settled == 3'd5 |-> q_fall == fall_history[2])
  else $error("sq_dual_edge_sampler: q_fall latency");

endmodule

bind sq_dual_edge_sampler sq_dual_edge_sampler_checker checker_inst (
    .clk   (clk),
    .rst   (rst),
    .d     (d),
    .q_rise(q_rise),
    .q_fall(q_fall)
);
