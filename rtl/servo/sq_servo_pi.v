// PI engine shared by the helper, main and time loops, one update at a time.
// Both gain terms come from a sequential 32 x 32 multiply made of four 16 x 16
// partial products. Each loop has a 32-bit saturating integrator here, which
// keeps its old value when the output clamps and the integral step would push
// further into the clamp (conditional integration).
module sq_servo_pi #(
    parameter integer NUM_LOOPS = 3,
    parameter integer LOOP_W    = 2
) (
    input wire clk,
    input wire rst,

    input  wire              req_valid,
    output wire              req_ready,
    input  wire [LOOP_W-1:0] req_loop,
    input  wire [      31:0] req_error,
    input  wire [      31:0] req_kp,
    input  wire [      31:0] req_ki,
    input  wire [      31:0] req_offset,
    input  wire [      31:0] req_low,
    input  wire [      31:0] req_high,
    input  wire              req_frac,

    input wire [NUM_LOOPS-1:0] acc_clear,

    output wire              rsp_valid,
    output wire [LOOP_W-1:0] rsp_loop,
    output wire [      31:0] rsp_value,
    output wire              rsp_clamped
);

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_ABS = 4'd1;
  localparam [STATE_W-1:0] STATE_MUL = 4'd2;
  localparam [STATE_W-1:0] STATE_TERM = 4'd3;
  localparam [STATE_W-1:0] STATE_ACC = 4'd4;
  localparam [STATE_W-1:0] STATE_SUM_TRY = 4'd5;
  localparam [STATE_W-1:0] STATE_OUT_TRY = 4'd6;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd7;
  localparam [STATE_W-1:0] STATE_SUM = 4'd8;
  localparam [STATE_W-1:0] STATE_OUT = 4'd9;
  localparam [STATE_W-1:0] STATE_DONE = 4'd10;

  // gains are Q8.24, so the product has 24 fraction bits
  localparam integer FRAC_SHIFT = 16;
  localparam integer PRODUCT_SHIFT_FRAC = 24 - FRAC_SHIFT;
  localparam integer PRODUCT_SHIFT_INT = 24;
  localparam [31:0] MAG_MAX = 32'h7fff_ffff;
  localparam [2:0] MUL_STEPS = 3'd4;

  reg [     STATE_W-1:0] state_reg;
  reg [      LOOP_W-1:0] loop_reg;
  reg [            31:0] error_reg;
  reg [            31:0] kp_reg;
  reg [            31:0] ki_reg;
  reg [            31:0] offset_reg;
  reg [            31:0] low_reg;
  reg [            31:0] high_reg;
  reg                    frac_reg;
  reg                    cancel_reg;

  reg [            31:0] error_mag_reg;
  reg [            31:0] kp_mag_reg;
  reg [            31:0] ki_mag_reg;
  reg                    kp_negative_reg;
  reg                    ki_negative_reg;
  reg                    second_reg;

  reg [             2:0] mul_step_reg;
  reg [            31:0] part_reg;
  reg [             1:0] part_shift_reg;
  reg                    part_valid_reg;
  reg [            63:0] product_reg;

  reg [            31:0] p_term_reg;
  reg [            31:0] i_term_reg;
  reg [            31:0] acc_old_reg;
  reg [            31:0] acc_try_reg;
  reg [            31:0] acc_new_reg;
  reg [            33:0] sum_reg;
  reg [            33:0] out_reg;

  reg                    rsp_valid_reg;
  reg [      LOOP_W-1:0] rsp_loop_reg;
  reg [            31:0] rsp_value_reg;
  reg                    rsp_clamped_reg;

  reg [NUM_LOOPS*32-1:0] acc_reg;

  // magnitude and sign helpers
  function automatic [31:0] magnitude;
    input [31:0] value;
    begin
      magnitude = value[31] ? (~value + 1'b1) : value;
    end
  endfunction

  function automatic [33:0] sext34;
    input [31:0] value;
    begin
      sext34 = {{2{value[31]}}, value};
    end
  endfunction

  // partial product operands
  wire [31:0] gain_mag = second_reg ? ki_mag_reg : kp_mag_reg;
  wire [15:0] part_a = mul_step_reg[1] ? error_mag_reg[31:16] : error_mag_reg[15:0];
  wire [15:0] part_b = mul_step_reg[0] ? gain_mag[31:16] : gain_mag[15:0];
  wire [1:0] part_shift = {1'b0, mul_step_reg[1]} + {1'b0, mul_step_reg[0]};
  wire [63:0] part_aligned = part_shift_reg == 2'd0 ? {32'h0, part_reg} :
      part_shift_reg == 2'd1 ? {16'h0, part_reg, 16'h0} : {part_reg, 32'h0};

  // scaled and saturated term
  wire [63:0] product_scaled = frac_reg ? (product_reg >> PRODUCT_SHIFT_FRAC) :
      (product_reg >> PRODUCT_SHIFT_INT);
  wire [31:0] term_mag = (|product_scaled[63:31]) ? MAG_MAX : product_scaled[31:0];
  wire term_negative = second_reg ? ki_negative_reg : kp_negative_reg;
  wire [31:0] term = term_negative ? (~term_mag + 1'b1) : term_mag;

  // saturating integrator step
  wire [32:0] acc_sum = {acc_old_reg[31], acc_old_reg} + {i_term_reg[31], i_term_reg};
  wire [31:0] acc_sat = (acc_sum[32] != acc_sum[31]) ? {acc_sum[32], {31{!acc_sum[32]}}} :
      acc_sum[31:0];

  // output scaling
  wire [33:0] sum_shifted = frac_reg ? {{FRAC_SHIFT{sum_reg[33]}}, sum_reg[33:FRAC_SHIFT]} :
      sum_reg;
  wire [33:0] out_shifted = sum_shifted + sext34(offset_reg);
  wire above_high = $signed(out_reg) > $signed(sext34(high_reg));
  wire below_low = $signed(out_reg) < $signed(sext34(low_reg));
  wire i_positive = !i_term_reg[31] && (|i_term_reg);
  wire freeze = (above_high && i_positive) || (below_low && i_term_reg[31]);

  wire take = req_valid && (state_reg == STATE_IDLE);

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= STATE_IDLE;
      loop_reg        <= {LOOP_W{1'b0}};
      error_reg       <= 32'h0;
      kp_reg          <= 32'h0;
      ki_reg          <= 32'h0;
      offset_reg      <= 32'h0;
      low_reg         <= 32'h0;
      high_reg        <= 32'h0;
      frac_reg        <= 1'b0;
      cancel_reg      <= 1'b0;
      error_mag_reg   <= 32'h0;
      kp_mag_reg      <= 32'h0;
      ki_mag_reg      <= 32'h0;
      kp_negative_reg <= 1'b0;
      ki_negative_reg <= 1'b0;
      second_reg      <= 1'b0;
      mul_step_reg    <= 3'd0;
      part_reg        <= 32'h0;
      part_shift_reg  <= 2'd0;
      part_valid_reg  <= 1'b0;
      product_reg     <= 64'h0;
      p_term_reg      <= 32'h0;
      i_term_reg      <= 32'h0;
      acc_old_reg     <= 32'h0;
      acc_try_reg     <= 32'h0;
      acc_new_reg     <= 32'h0;
      sum_reg         <= 34'h0;
      out_reg         <= 34'h0;
      rsp_valid_reg   <= 1'b0;
      rsp_loop_reg    <= {LOOP_W{1'b0}};
      rsp_value_reg   <= 32'h0;
      rsp_clamped_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= 1'b0;

      case (state_reg)
        STATE_IDLE: begin
          if (take) begin
            loop_reg   <= req_loop;
            error_reg  <= req_error;
            kp_reg     <= req_kp;
            ki_reg     <= req_ki;
            offset_reg <= req_offset;
            low_reg    <= req_low;
            high_reg   <= req_high;
            frac_reg   <= req_frac;
            cancel_reg <= 1'b0;
            state_reg  <= STATE_ABS;
          end
        end

        STATE_ABS: begin
          error_mag_reg   <= magnitude(error_reg);
          kp_mag_reg      <= magnitude(kp_reg);
          ki_mag_reg      <= magnitude(ki_reg);
          kp_negative_reg <= error_reg[31] ^ kp_reg[31];
          ki_negative_reg <= error_reg[31] ^ ki_reg[31];
          second_reg      <= 1'b0;
          mul_step_reg    <= 3'd0;
          part_valid_reg  <= 1'b0;
          product_reg     <= 64'h0;
          acc_old_reg     <= acc_reg[loop_reg*32+:32];
          state_reg       <= STATE_MUL;
        end

        STATE_MUL: begin
          if (part_valid_reg) begin
            product_reg <= product_reg + part_aligned;
          end
          if (mul_step_reg < MUL_STEPS) begin
            part_reg       <= part_a * part_b;
            part_shift_reg <= part_shift;
            part_valid_reg <= 1'b1;
            mul_step_reg   <= mul_step_reg + 1'b1;
          end else begin
            part_valid_reg <= 1'b0;
            state_reg      <= STATE_TERM;
          end
        end

        STATE_TERM: begin
          if (second_reg) begin
            i_term_reg <= term;
            state_reg  <= STATE_ACC;
          end else begin
            p_term_reg   <= term;
            second_reg   <= 1'b1;
            mul_step_reg <= 3'd0;
            product_reg  <= 64'h0;
            state_reg    <= STATE_MUL;
          end
        end

        STATE_ACC: begin
          acc_try_reg <= acc_sat;
          state_reg   <= STATE_SUM_TRY;
        end

        STATE_SUM_TRY: begin
          sum_reg   <= sext34(p_term_reg) + sext34(acc_try_reg);
          state_reg <= STATE_OUT_TRY;
        end

        STATE_OUT_TRY: begin
          out_reg   <= out_shifted;
          state_reg <= STATE_DECIDE;
        end

        STATE_DECIDE: begin
          acc_new_reg <= freeze ? acc_old_reg : acc_try_reg;
          state_reg   <= STATE_SUM;
        end

        STATE_SUM: begin
          sum_reg   <= sext34(p_term_reg) + sext34(acc_new_reg);
          state_reg <= STATE_OUT;
        end

        STATE_OUT: begin
          out_reg   <= out_shifted;
          state_reg <= STATE_DONE;
        end

        STATE_DONE: begin
          rsp_valid_reg   <= 1'b1;
          rsp_loop_reg    <= loop_reg;
          rsp_clamped_reg <= below_low || above_high;
          if (below_low) begin
            rsp_value_reg <= low_reg;
          end else if (above_high) begin
            rsp_value_reg <= high_reg;
          end else begin
            rsp_value_reg <= out_reg[31:0];
          end
          state_reg <= STATE_IDLE;
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase

      if (state_reg != STATE_IDLE && acc_clear[loop_reg]) begin
        cancel_reg <= 1'b1;
      end
    end
  end

  // integrators
  genvar loop;
  generate
    for (loop = 0; loop < NUM_LOOPS; loop = loop + 1) begin : g_acc
      always @(posedge clk) begin
        if (rst || acc_clear[loop]) begin
          acc_reg[loop*32+:32] <= 32'h0;
        end else if (state_reg == STATE_DONE && loop_reg == loop && !cancel_reg) begin
          acc_reg[loop*32+:32] <= acc_new_reg;
        end
      end
    end
  endgenerate

  assign req_ready   = state_reg == STATE_IDLE;
  assign rsp_valid   = rsp_valid_reg;
  assign rsp_loop    = rsp_loop_reg;
  assign rsp_value   = rsp_value_reg;
  assign rsp_clamped = rsp_clamped_reg;

endmodule
