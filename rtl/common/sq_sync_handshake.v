// Held-word crossing with a two-phase request and acknowledge.
// The source holds the word and flips its request toggle, and the destination
// copies the word when it sees the toggle change and answers by copying the
// toggle into its acknowledge. Only the power-on reset of each side clears
// its toggle. A domain reset never moves one, because a moved toggle would
// look like a word. In a reset of its own the destination holds its
// acknowledge, so the word waits, unless it also sees the source in reset,
// in which case it takes the request without delivering the word.
module sq_sync_handshake #(
    parameter integer WIDTH = 1
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             src_por,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst,
    input  wire             dst_por,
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
    if (src_por) begin
      request_reg <= 1'b0;
    end else if (take) begin
      request_reg <= ~request_reg;
    end
  end

  // The held word is read only after a take has loaded it.
  always @(posedge src_clk) begin
    if (take) begin
      hold_reg <= src_data;
    end
  end

  // destination side
  wire             request_sync;
  wire             src_rst_seen;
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

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) src_rst_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (src_rst),
      .q  (src_rst_seen)
  );

  assign arrive = !dst_rst && (request_sync != acknowledge_reg);

  // in reset, the request is taken without delivery only while the source
  // is seen in reset too
  always @(posedge dst_clk) begin
    if (dst_por) begin
      acknowledge_reg <= 1'b0;
    end else if (!dst_rst || src_rst_seen) begin
      acknowledge_reg <= request_sync;
    end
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
