// Lock detector: locked after COUNT consecutive updates with |err| < THR
module sq_lock_detect #(
    parameter integer ERR_W = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             restart,
    input  wire             err_valid,
    input  wire [ERR_W-1:0] err,
    input  wire [     31:0] cfg_lock_thr,
    input  wire [     15:0] cfg_lock_count,
    output wire             locked
);

  // The window |err| < thr is one compare of the magnitude. For a negative
  // error we compare ~err, which is |err| - 1, against thr - 1.
  reg [31:0] thr_reg;
  reg [32:0] thr_less_one_reg;

  always @(posedge clk) begin
    if (rst) begin
      thr_reg          <= 32'd0;
      thr_less_one_reg <= 33'd0;
    end else begin
      thr_reg          <= cfg_lock_thr;
      thr_less_one_reg <= {1'b0, cfg_lock_thr} - 33'd1;
    end
  end

  wire             negative = err[ERR_W-1];
  wire [ERR_W-1:0] magnitude = err ^ {ERR_W{negative}};
  wire [     31:0] bound = negative ? thr_less_one_reg[31:0] : thr_reg;
  wire             bound_ok = !(negative && thr_less_one_reg[32]);
  wire             fits;
  wire             in_window = bound_ok && fits && (magnitude[31:0] < bound);

  generate
    if (ERR_W > 32) begin : g_wide
      assign fits = magnitude[ERR_W-1:32] == {(ERR_W - 32) {1'b0}};
    end else begin : g_narrow
      assign fits = 1'b1;
    end
  endgenerate

  // window compare
  reg sample_valid_reg;
  reg sample_inside_reg;

  always @(posedge clk) begin
    if (rst || restart) begin
      sample_valid_reg  <= 1'b0;
      sample_inside_reg <= 1'b0;
    end else begin
      sample_valid_reg  <= err_valid;
      sample_inside_reg <= in_window;
    end
  end

  // consecutive count
  reg [15:0] count_reg;
  reg        locked_reg;

  always @(posedge clk) begin
    if (rst || restart) begin
      count_reg  <= 16'd0;
      locked_reg <= 1'b0;
    end else if (sample_valid_reg) begin
      if (!sample_inside_reg) begin
        count_reg  <= 16'd0;
        locked_reg <= 1'b0;
      end else if (!locked_reg) begin
        count_reg  <= count_reg + 16'd1;
        locked_reg <= count_reg + 16'd1 >= cfg_lock_count;
      end
    end
  end

  assign locked = locked_reg;

endmodule
