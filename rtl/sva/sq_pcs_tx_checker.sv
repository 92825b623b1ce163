// Bound checker for sq_pcs_tx
module sq_pcs_tx_checker (
    input logic       clk,
    input logic       rst,
    input logic [2:0] tx_state_reg,
    input logic       s2_idle_reg,
    input logic       rd_reg,
    input logic       k_invalid0,
    input logic       k_invalid1,
    input logic [9:0] lane0,
    input logic [9:0] lane1
);

  localparam logic [9:0] S_NEG = 10'b0001011011;
  localparam logic [9:0] S_POS = 10'b1110100100;
  localparam logic [9:0] K28_5_NEG = 10'b0101111100;
  localparam logic [9:0] K28_5_POS = 10'b1010000011;

  assert property (@(posedge clk) disable iff (rst) tx_state_reg <= 3'd6)
  else $error("sq_pcs_tx: illegal state %0d", tx_state_reg);

  // only the five special groups of the state machine are ever asked for
  assert property (@(posedge clk) disable iff (rst) !k_invalid0 && !k_invalid1)
  else $error("sq_pcs_tx: invalid special code group requested");

  // every /I/ leaves the running disparity negative
  assert property (@(posedge clk) disable iff (rst) s2_idle_reg |=> !rd_reg)
  else $error("sq_pcs_tx: running disparity positive after /I/");

  // a word registered in reset is an idle and leaves the disparity negative
  assert property (@(posedge clk) rst |=> !rd_reg && (lane0 == K28_5_NEG || lane0 == K28_5_POS))
  else $error("sq_pcs_tx: word registered in reset is not an idle");

  // /S/ only ever goes out in lane 0
  assert property (@(posedge clk) disable iff (rst) lane1 != S_NEG && lane1 != S_POS)
  else $error("sq_pcs_tx: /S/ in lane 1");

endmodule

bind sq_pcs_tx sq_pcs_tx_checker checker_inst (
    .clk         (clk),
    .rst         (rst),
    .tx_state_reg(tx_state_reg),
    .s2_idle_reg (s2_idle_reg),
    .rd_reg      (rd_reg),
    .k_invalid0  (k_invalid0),
    .k_invalid1  (k_invalid1),
    .lane0       (serdes_tx_data[9:0]),
    .lane1       (serdes_tx_data[19:10])
);
