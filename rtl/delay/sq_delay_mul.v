// Sequential signed 64 x unsigned 32 multiplier from 16 x 8 partial products.
// One partial product is formed per cycle and accumulated column by column,
// lowest byte column first, so the adder never exceeds 28 bits. The top limb
// of the multiplicand is signed, which makes the 96-bit product exact in two's
// complement, and floor(a * b / 2^32) is simply product[95:32].
module sq_delay_mul (
    input wire clk,
    input wire rst,

    input wire        start,
    input wire [63:0] a,
    input wire [31:0] b,

    output wire        busy,
    output wire        done,
    output wire [95:0] product
);

  localparam integer STEPS = 16;

  reg         [63:0] a_reg;
  reg         [31:0] b_reg;
  reg         [ 4:0] issue_reg;
  reg                pp_valid_reg;
  reg                pp_column_end_reg;
  reg                pp_last_reg;
  reg signed  [25:0] pp_reg;
  reg signed  [27:0] acc_reg;
  reg         [ 3:0] column_reg;
  reg         [95:0] product_reg;
  reg                done_reg;

  reg         [ 1:0] limb_a;
  reg         [ 1:0] limb_b;
  reg                column_end;
  wire        [15:0] a_part;
  wire        [ 7:0] b_part;
  wire signed [16:0] a_operand;
  wire signed [ 8:0] b_operand;
  wire signed [27:0] acc_sum;
  wire               issuing;

  // Partial products (a limb, b byte) in column order, the column being
  // 2 x a limb + b byte: (0,0) | (0,1) | (1,0) (0,2) | (1,1) (0,3) | (2,0) (1,2)
  // | (2,1) (1,3) | (3,0) (2,2) | (3,1) (2,3) | (3,2) | (3,3)
  always @(*) begin
    case (issue_reg[3:0])
      4'd0: {limb_a, limb_b, column_end} = {2'd0, 2'd0, 1'b1};
      4'd1: {limb_a, limb_b, column_end} = {2'd0, 2'd1, 1'b1};
      4'd2: {limb_a, limb_b, column_end} = {2'd1, 2'd0, 1'b0};
      4'd3: {limb_a, limb_b, column_end} = {2'd0, 2'd2, 1'b1};
      4'd4: {limb_a, limb_b, column_end} = {2'd1, 2'd1, 1'b0};
      4'd5: {limb_a, limb_b, column_end} = {2'd0, 2'd3, 1'b1};
      4'd6: {limb_a, limb_b, column_end} = {2'd2, 2'd0, 1'b0};
      4'd7: {limb_a, limb_b, column_end} = {2'd1, 2'd2, 1'b1};
      4'd8: {limb_a, limb_b, column_end} = {2'd2, 2'd1, 1'b0};
      4'd9: {limb_a, limb_b, column_end} = {2'd1, 2'd3, 1'b1};
      4'd10: {limb_a, limb_b, column_end} = {2'd3, 2'd0, 1'b0};
      4'd11: {limb_a, limb_b, column_end} = {2'd2, 2'd2, 1'b1};
      4'd12: {limb_a, limb_b, column_end} = {2'd3, 2'd1, 1'b0};
      4'd13: {limb_a, limb_b, column_end} = {2'd2, 2'd3, 1'b1};
      4'd14: {limb_a, limb_b, column_end} = {2'd3, 2'd2, 1'b1};
      default: {limb_a, limb_b, column_end} = {2'd3, 2'd3, 1'b1};
    endcase
  end

  assign issuing = (issue_reg != STEPS[4:0]);
  assign a_part = a_reg[limb_a*16+:16];
  assign b_part = b_reg[limb_b*8+:8];
  assign a_operand = {(limb_a == 2'd3) && a_part[15], a_part};
  assign b_operand = {1'b0, b_part};
  assign acc_sum = acc_reg + {{2{pp_reg[25]}}, pp_reg};

  always @(posedge clk) begin
    if (rst) begin
      a_reg             <= 64'd0;
      b_reg             <= 32'd0;
      issue_reg         <= STEPS[4:0];
      pp_valid_reg      <= 1'b0;
      pp_column_end_reg <= 1'b0;
      pp_last_reg       <= 1'b0;
      pp_reg            <= 26'sd0;
      acc_reg           <= 28'sd0;
      column_reg        <= 4'd0;
      product_reg       <= 96'd0;
      done_reg          <= 1'b0;
    end else begin
      done_reg <= 1'b0;

      // issue
      if (start) begin
        a_reg     <= a;
        b_reg     <= b;
        issue_reg <= 5'd0;
      end else if (issuing) begin
        issue_reg <= issue_reg + 5'd1;
      end
      pp_valid_reg      <= issuing && !start;
      pp_column_end_reg <= column_end;
      pp_last_reg       <= (issue_reg == STEPS[4:0] - 5'd1);
      pp_reg            <= a_operand * b_operand;

      // accumulate, one byte of the product per column
      if (start) begin
        acc_reg    <= 28'sd0;
        column_reg <= 4'd0;
      end else if (pp_valid_reg) begin
        if (pp_last_reg) begin
          product_reg[95:72] <= acc_sum[23:0];
          done_reg <= 1'b1;
        end else if (pp_column_end_reg) begin
          product_reg[column_reg*8+:8] <= acc_sum[7:0];
          acc_reg <= acc_sum >>> 8;
          column_reg <= column_reg + 4'd1;
        end else begin
          acc_reg <= acc_sum;
        end
      end
    end
  end

  assign busy    = issuing || pp_valid_reg;
  assign done    = done_reg;
  assign product = product_reg;

endmodule
