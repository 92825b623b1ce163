// Held-word crossing with a two-phase request and acknowledge.
// The source holds the word and flips its request toggle, and the destination
// copies the word when it sees the toggle change and answers by copying the
// toggle into its acknowledge. The source takes the next word only once the
// acknowledge matches its request, so at most one word is in flight.
//
// Reset rule. Neither toggle is ever moved by a reset: the request moves only
// when a word is taken, and the acknowledge always follows the synchronized
// request. In reset the destination keeps following the request but delivers
// nothing, so a word whose request change reaches it while it is in reset is
// discarded, and every other word is delivered exactly once. A source reset
// only holds src_ready low, so a word it has taken is still delivered. No
// order or overlap of the two resets can deliver a word twice, because every
// request change is seen exactly once by the acknowledge. The toggles have no
// reset value: a destination reset of three destination cycles, with the
// source not in the middle of a take, aligns them at power-up.
module sq_sync_handshake #(
    parameter integer WIDTH = 1
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  // source side
  reg              request_reg;
  reg  [WIDTH-1:0] hold_reg;
  wire             acknowledge_sync;
  wire             take;

  reg              acknowledge_reg;

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) acknowledge_sync_inst (
      .clk(src_clk),
      .rst(1'b0),
      .d  (acknowledge_reg),
      .q  (acknowledge_sync)
  );

  assign src_ready = !src_rst && (request_reg == acknowledge_sync);
  assign take      = src_valid && src_ready;

  always @(posedge src_clk) begin
    if (take) begin
      request_reg <= ~request_reg;
      hold_reg    <= src_data;
    end
  end

  // destination side
  wire             request_sync;
  reg              valid_reg;
  reg  [WIDTH-1:0] data_reg;
  wire             arrive;

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) request_sync_inst (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (request_reg),
      .q  (request_sync)
  );

  assign arrive = !dst_rst && (request_sync != acknowledge_reg);

  always @(posedge dst_clk) begin
    acknowledge_reg <= request_sync;
  end

  always @(posedge dst_clk) begin
    if (dst_rst) begin
      valid_reg <= 1'b0;
      data_reg  <= {WIDTH{1'b0}};
    end else begin
      valid_reg <= arrive;
      if (arrive) begin
        data_reg <= hold_reg;
      end
    end
  end

  assign dst_valid = valid_reg;
  assign dst_data  = data_reg;

endmodule
