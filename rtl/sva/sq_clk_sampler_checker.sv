// Bound checker for sq_clk_sampler
module sq_clk_sampler_checker (
    input logic clk,
    input logic rst,
    input logic clk_in,
    input logic q
);

  logic [1:0] settled;

  initial settled = 2'd0;

  always @(posedge clk) begin
    if (rst) settled <= 2'd0;
    else if (settled != 2'd3) settled <= settled + 2'd1;
  end

  // An edge of clk_in in the same time step as the sampling edge may be taken
  // either way, so we compare against the value a flop of our own took at
  // that edge rather than against the preponed sample.
  logic taken_reg;

  always @(posedge clk) taken_reg <= clk_in;

  assert property (@(posedge clk) disable iff (rst) settled == 2'd3 |-> q == $past(taken_reg))
  else $error("sq_clk_sampler: q is not clk_in delayed by two cycles");

endmodule

bind sq_clk_sampler sq_clk_sampler_checker checker_inst (
    .clk   (clk),
    .rst   (rst),
    .clk_in(clk_in),
    .q     (q)
);
