// Frequency memory of the main loop, a running average of the main DAC code
// taken from every main update while the sequencer is locked. The first sample
// loads the average, and each later one moves it by 2^-FREQ_MEM_LOG2 of the
// difference. The memory becomes valid after 2^FREQ_MEM_LOG2 samples.
module sq_servo_freq_mem #(
    parameter integer FREQ_MEM_LOG2 = 6
) (
    input wire clk,
    input wire rst,

    input wire        code_valid,
    input wire [15:0] code,
    input wire        locked,

    output wire        valid,
    output wire [15:0] average
);

  localparam integer COUNT_W = FREQ_MEM_LOG2 + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = 1 << FREQ_MEM_LOG2;

  // average with 16 fraction bits
  reg  [       31:0] average_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                valid_reg;
  reg                sample_reg;
  reg  [       15:0] code_reg;
  reg                add_reg;
  reg                first_reg;
  // the low bits of the difference fall off the averaging shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       32:0] delta_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       15:0] average_code_reg;
  wire [       16:0] rounded = {1'b0, average_reg[31:16]} + {16'h0, average_reg[15]};
  wire [       31:0] step = {{(FREQ_MEM_LOG2 - 1) {delta_reg[32]}}, delta_reg[32:FREQ_MEM_LOG2]};

  always @(posedge clk) begin
    if (rst) begin
      average_reg      <= 32'h0;
      count_reg        <= {COUNT_W{1'b0}};
      valid_reg        <= 1'b0;
      sample_reg       <= 1'b0;
      code_reg         <= 16'h0;
      add_reg          <= 1'b0;
      first_reg        <= 1'b0;
      delta_reg        <= 33'h0;
      average_code_reg <= 16'h0000;
    end else begin
      sample_reg       <= code_valid && locked;
      add_reg          <= sample_reg;
      average_code_reg <= rounded[16] ? 16'hffff : rounded[15:0];

      if (code_valid) begin
        code_reg <= code;
      end

      if (sample_reg) begin
        first_reg <= count_reg == {COUNT_W{1'b0}};
        delta_reg <= {1'b0, code_reg, 16'h0} - {1'b0, average_reg};
      end

      if (add_reg) begin
        average_reg <= first_reg ? {code_reg, 16'h0} : average_reg + step;
        if (count_reg != COUNT_FULL) begin
          count_reg <= count_reg + 1'b1;
        end
        if (count_reg + 1'b1 == COUNT_FULL) begin
          valid_reg <= 1'b1;
        end
      end
    end
  end

  assign valid   = valid_reg;
  assign average = average_code_reg;

endmodule
